#include <cstdint>

#include "tb_env.h"

namespace tb {

// RANDOM PPROT
// Every APB access carries a random pprot, which the block ignores. The
// register map test and the test of requests that meet run under it, with
// every read and record compared with the model as usual.
void test_port_pprot() {
  apb_pprot_random(true);
  test_spec_registers();
  reset(8);
  test_spec_meet();
  check(apb_pprot_values() == 0xFFu, "pprot values driven on accesses 0x%02x, all eight expected",
        apb_pprot_values());
}

// WRONG RLAST AND NON-ZERO IDS
// The read memory drives rlast wrong on about half of the beats, both on a
// beat that is not its burst's last and missing on the last one, and both
// memories answer with random non-zero rid and bid. Loads, injections with
// read errors and records are compared with the model as usual.
void test_port_axi() {
  axi_quirks(QUIRK_RLAST | QUIRK_RID | QUIRK_BID);
  test_spec_meet();
  reset(8);
  test_review_inject_error();
  reset(8);
  test_spec_inject();
  info("rlast early on %llu beats and missing on %llu, non-zero rid on %llu beats and bid on %llu responses",
       (unsigned long long)rlast_early_beats(), (unsigned long long)rlast_missing_beats(),
       (unsigned long long)rid_values_driven(), (unsigned long long)bid_values_driven());
  check(rlast_early_beats() > 0 && rlast_missing_beats() > 0,
        "rlast driven early on %llu beats and missing on %llu, both expected",
        (unsigned long long)rlast_early_beats(), (unsigned long long)rlast_missing_beats());
  check(rid_values_driven() > 0 && bid_values_driven() > 0, "%llu read beats with a non-zero rid and %llu responses with a non-zero bid",
        (unsigned long long)rid_values_driven(), (unsigned long long)bid_values_driven());
}

}  // namespace tb
