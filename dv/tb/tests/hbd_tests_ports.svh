typedef class hbd_tests_spec;
typedef class hbd_tests_review;

class hbd_tests_ports extends hbd_tests_base;
  hbd_tests_spec spec;
  hbd_tests_review review;

  function new();
    spec = new;
    review = new;
  endfunction

  function longint unsigned budget(string name);
    case (name)
      "port_pprot": return 6000000;
      "port_axi": return 8000000;
      default: return 0;
    endcase
  endfunction

  task run(string name);
    case (name)
      "port_pprot": port_pprot();
      "port_axi": port_axi();
    endcase
  endtask

  // RANDOM PPROT
  // Every APB access carries a random pprot, which the block ignores. The
  // register map test and the test of requests that meet run under it, with
  // every read and record compared with the model as usual.
  task port_pprot();
    apb_pprot_random(1);
    spec.spec_registers();
    reset(8);
    spec.spec_meet();
    `CHECK(apb_pprot_values() == 'hFF, ("pprot values driven on accesses 0x%02x, all eight expected",
                                        apb_pprot_values()))
  endtask

  // WRONG RLAST AND NON-ZERO IDS
  // The read memory drives rlast wrong on about half of the beats, both early
  // on a beat that is not its burst's last and missing on the last one, and
  // both memories answer with random non-zero rid and bid. Loads, injections
  // with read errors and records are compared with the model as usual.
  task port_axi();
    axi_quirks(QUIRK_RLAST | QUIRK_RID | QUIRK_BID);
    spec.spec_meet();
    reset(8);
    review.review_inject_error();
    reset(8);
    spec.spec_inject();
    info($sformatf("rlast early on %0d beats and missing on %0d, non-zero rid on %0d beats and bid on %0d responses",
                   rlast_early_beats(), rlast_missing_beats(), rid_values_driven(), bid_values_driven()));
    `CHECK(rlast_early_beats() > 0 && rlast_missing_beats() > 0,
           ("rlast driven early on %0d beats and missing on %0d, both expected", rlast_early_beats(),
            rlast_missing_beats()))
    `CHECK(rid_values_driven() > 0 && bid_values_driven() > 0,
           ("%0d read beats with a non-zero rid and %0d responses with a non-zero bid", rid_values_driven(),
            bid_values_driven()))
  endtask
endclass
