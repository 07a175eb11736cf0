module hbd_model_store_checker #(
    parameter DEPTH     = 6,
    parameter SLOT_W    = 4,
    parameter LEVEL_W   = 3,
    parameter MEM_AW    = 11,
    parameter FRAMES_W  = 6,
    parameter IMG_BEATS = 8133
) (
    input                clk,
    input                rst_n,
    input [         2:0] bank0_state,
    input [         2:0] bank1_state,
    input [FRAMES_W-1:0] bank0_frames,
    input [FRAMES_W-1:0] bank1_frames,
    input                load_bank,
    input                load_wait,
    input                load_go,
    input                reg_load_cmd,
    input                load_accept,
    input                load_start_now,
    input                load_start_wait,
    input                reg_swap_pend,
    input                sof_req,
    input                ms_sof_valid,
    input                ms_sof_bank,
    input                ms_sof_bank_valid,
    input                ms_swap_taken,
    input                sr_eof_valid,
    input                sr_eof_bank,
    input                sr_eof_bank_valid,
    input                mom_release_valid,
    input                mom_release_bank,
    input                mom_release_bank_valid,
    input                ld_wr_valid,
    input [ LEVEL_W-1:0] ld_wr_level,
    input [  MEM_AW-1:0] ld_wr_addr,
    input                mnt_req_valid,
    input                mnt_req_ready,
    input                mnt_req_write,
    input [ LEVEL_W-1:0] mnt_req_level,
    input [         3:0] mnt_req_mask,
    input [  MEM_AW-1:0] mnt_req_addr,
    input                mnt_rsp_valid,
    input                mnt_req_done,
    input [         1:0] port_count,
    input [         1:0] ld_pend,
    input [         1:0] scrub_port_count,
    input                ld_done,
    input [        23:0] reg_scrub_interval,
    input [         3:0] scrub_open,
    input                scrub_fix,
    input                scrub_fix_slot_busy,
    input                scrub_rsp_slot_busy,
    input [         3:0] scrub_in_use,
    input                rd_rsp_valid,
    input                rd_rsp_ready,
    input                rd_rsp_last,
    input [         1:0] load_start,
    input                scrub_uncorr,
    input                scrub_uncorr_bank,
    input                sc_derr_valid,
    input                sc_derr_bank,
    input [         1:0] ready_lost,
    input                ev_bank_lost,
    input [        31:0] ms_model_id0,
    input [        31:0] ms_model_id1
);

  localparam logic [2:0] EMPTY = 3'd0;
  localparam logic [2:0] LOADING = 3'd1;
  localparam logic [2:0] READY = 3'd2;
  localparam logic [2:0] LIVE = 3'd3;
  localparam logic [2:0] RETIRING = 3'd4;
  localparam int SCRUB_OPS = 8;
  localparam int FRAMES_MAX = (1 << FRAMES_W) - 1;

  // Failed assertions, read by testbenches for their summary line
  int unsigned fails = 0;

  function automatic void fail(string what);
    fails++;
    $error("hbd_model_store_checker: %s", what);
  endfunction

  function automatic logic [2:0] state_of(logic bank);
    return bank ? bank1_state : bank0_state;
  endfunction

  function automatic int frames_of(logic bank);
    return bank ? int'(bank1_frames) : int'(bank0_frames);
  endfunction

  // Bank bit of a level memory address {bank, slot, node}
  function automatic logic bank_of(logic [LEVEL_W-1:0] level, logic [MEM_AW-1:0] addr);
    return addr[SLOT_W+int'(level)];
  endfunction

  function automatic logic scrubbed(logic [2:0] state);
    return state == READY || state == LIVE || state == RETIRING;
  endfunction

  wire ld_write = ld_wr_valid && mnt_req_ready;
  wire ld_wr_bank = bank_of(ld_wr_level, ld_wr_addr);
  wire scrub_req = mnt_req_valid && !ld_wr_valid;
  wire scrub_bank = bank_of(mnt_req_level, mnt_req_addr);

  // LOADER WRITES
  // The loader writes only its own LOADING bank, which no frame holds.
  a_loader_bank_free :
  assert property (@(posedge clk) disable iff (!rst_n) ld_write |-> frames_of(ld_wr_bank) == 0)
  else fail("loader writes a bank that a frame holds");

  a_loader_bank_loading :
  assert property (@(posedge clk) disable iff (!rst_n) ld_write |-> state_of(
      ld_wr_bank
  ) == LOADING && ld_wr_bank == load_bank)
  else fail("loader writes a bank that is not its LOADING target");

  a_loader_full_mask :
  assert property (@(posedge clk) disable iff (!rst_n)
      ld_wr_valid |-> mnt_req_valid && mnt_req_write && mnt_req_mask == 4'hF)
  else fail("loader request is not a four-lane write");

  a_write_address_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      mnt_req_valid |-> int'(mnt_req_level) <= DEPTH
      && (int'(mnt_req_addr) >> (SLOT_W + int'(mnt_req_level) + 1)) == 0)
  else fail("maintenance address outside its level memory");

  // FRAMES
  // A frame's bank is LIVE at its start, and the frame count keeps every
  // frame's bank away from the loader until the frame is released.
  a_frame_bank_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      ms_sof_valid && ms_sof_bank_valid |-> state_of(
      ms_sof_bank
  ) == LIVE)
  else fail("frame started on a bank that is not LIVE");

  a_frame_bank_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      ms_sof_valid && ms_sof_bank_valid |-> frames_of(
      ms_sof_bank
  ) > 0)
  else fail("frame start not counted");

  a_sof_service :
  assert property (@(posedge clk) disable iff (!rst_n) sof_req |=> ms_sof_valid)
  else fail("no ms_sof_valid after sof_req");

  a_sof_valid_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) ms_sof_valid |-> $past(sof_req))
  else fail("ms_sof_valid without sof_req");

  // State after a swap taken this cycle, as seen by a frame start
  function automatic logic [2:0] state_after_swap(int bank);
    logic [2:0] state;
    logic swap;
    state = (bank != 0) ? bank1_state : bank0_state;
    swap  = sof_req && reg_swap_pend && (bank0_state == READY || bank1_state == READY);
    if (swap && state == READY) return LIVE;
    if (swap && state == LIVE) return RETIRING;
    return state;
  endfunction

  generate
    for (genvar b = 0; b < 2; b++) begin : g_bank
      wire [2:0] state = b ? bank1_state : bank0_state;
      wire [FRAMES_W-1:0] frames = b ? bank1_frames : bank0_frames;
      wire inc = ms_sof_valid && ms_sof_bank_valid && ms_sof_bank == b;
      wire dec_eof = sr_eof_valid && sr_eof_bank_valid && sr_eof_bank == b;
      wire dec_release = mom_release_valid && mom_release_bank_valid && mom_release_bank == b;

      a_no_underflow :
      assert property (@(posedge clk) disable iff (!rst_n)
          int'(dec_eof) + int'(dec_release) <= int'(frames) + int'(sof_req && state_after_swap(
          b
      ) == LIVE))
      else fail($sformatf("bank %0d frame count underflow", b));

      a_no_overflow :
      assert property (@(posedge clk) disable iff (!rst_n) int'(frames) < FRAMES_MAX)
      else fail($sformatf("bank %0d frame count at its limit", b));

      a_idle_bank_unheld :
      assert property (@(posedge clk) disable iff (!rst_n)
          state == EMPTY || state == LOADING || state == READY |-> frames == 0)
      else fail($sformatf("bank %0d held while EMPTY, LOADING or READY", b));

      a_state_legal :
      assert property (@(posedge clk) disable iff (!rst_n) state <= RETIRING)
      else fail($sformatf("bank %0d illegal state", b));

      a_ready_lost :
      assert property (@(posedge clk) disable iff (!rst_n)
          ready_lost[b] |-> state == READY ##1 (state == EMPTY || state == LOADING))
      else fail($sformatf("bank %0d kept READY after an uncorrectable word", b));

      a_model_id_cleared :
      assert property (@(posedge clk) disable iff (!rst_n)
          state == EMPTY || state == LOADING |-> (b ? ms_model_id1 : ms_model_id0) == 32'd0)
      else fail($sformatf("bank %0d shows a model ID while EMPTY or LOADING", b));

      a_retiring_held :
      assert property (@(posedge clk) disable iff (!rst_n) state == RETIRING |-> frames != 0)
      else fail($sformatf("bank %0d RETIRING with no frame left", b));

      // Own count of frames, raised one cycle late at ms_sof_valid
      int mirror = 0;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          mirror <= 0;
        end else begin
          mirror <= mirror + int'(inc) - int'(dec_eof) - int'(dec_release);
        end
      end

      a_count_matches :
      assert property (@(posedge clk) disable iff (!rst_n) int'(frames) == mirror + int'(inc))
      else fail($sformatf("bank %0d frame count differs from the frames seen", b));
    end
  endgenerate

  // BANK PAIR
  a_one_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(bank0_state == LIVE && bank1_state == LIVE))
  else fail("two LIVE banks");

  a_one_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(bank0_state == READY && bank1_state == READY))
  else fail("two READY banks");

  a_one_loading :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(bank0_state == LOADING && bank1_state == LOADING))
  else fail("two LOADING banks");

  a_retiring_has_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      (bank0_state != RETIRING || bank1_state == LIVE)
      && (bank1_state != RETIRING || bank0_state == LIVE))
  else fail("RETIRING bank without a LIVE partner");

  a_load_wait_target :
  assert property (@(posedge clk) disable iff (!rst_n) load_wait |-> (state_of(
      load_bank
  ) == RETIRING || state_of(
      load_bank
  ) == EMPTY) && state_of(
      !load_bank
  ) == LIVE)
  else fail("load waits on a bank that is not RETIRING");

  a_load_go_loading :
  assert property (@(posedge clk) disable iff (!rst_n) load_go |-> state_of(load_bank) == LOADING)
  else fail("loader started on a bank that is not LOADING");

  a_load_cmd_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_accept |-> load_start_now || load_start_wait)
  else fail("accepted load command neither started nor waits");

  a_load_cmd_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_load_cmd |-> load_accept || (load_wait || bank0_state == LOADING
      || bank1_state == LOADING))
  else fail("load command neither accepted nor refused while busy");

  // SWAP
  a_swap_at_sof :
  assert property (@(posedge clk) disable iff (!rst_n) ms_swap_taken |-> $past(
      sof_req
  ) && $past(
      reg_swap_pend
  ))
  else fail("swap taken without a pending request at a frame start");

  a_swap_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      ms_swap_taken |-> ms_sof_bank_valid && state_of(
      ms_sof_bank
  ) == LIVE && (ms_sof_bank ? $past(
      bank1_state
  ) : $past(
      bank0_state
  )) == READY)
  else fail("swap did not make the READY bank LIVE");

  a_bank_lost_event :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> ev_bank_lost == $past(|ready_lost))
  else fail("ev_bank_lost does not follow the lost READY bank");

  // SCRUBBER
  a_scrub_one_lane :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_req |-> $onehot(mnt_req_mask))
  else fail("scrubber request is not one lane");

  a_scrub_bank_scrubbed :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_req && mnt_req_ready |-> scrubbed(
      state_of(scrub_bank)
  ))
  else fail("scrubber access to a bank that is not scrubbed");

  // Lane reads of a frame without a bank report no error, so a lane error
  // always names a bank that a frame can hold.
  a_lane_error_held_bank :
  assert property (@(posedge clk) disable iff (!rst_n) sc_derr_valid |-> state_of(
      sc_derr_bank
  ) == LIVE || state_of(
      sc_derr_bank
  ) == RETIRING)
  else fail("lane error reported for a bank that no frame can hold");

  a_scrub_write_not_loading :
  assert property (@(posedge clk) disable iff (!rst_n)
      scrub_req && mnt_req_write && mnt_req_ready |-> !load_start[scrub_bank])
  else fail("scrub write-back made in the cycle a load starts into its bank");

  a_scrub_idle_on_load_cmd :
  assert property (@(posedge clk) disable iff (!rst_n) reg_load_cmd |-> !scrub_req)
  else fail("scrub request in the cycle of a load command");

  a_scrub_find_not_loading :
  assert property (@(posedge clk) disable iff (!rst_n)
      scrub_uncorr |-> state_of(scrub_uncorr_bank) != LOADING)
  else fail("uncorrectable scrub find reported for a bank that is loading");

  // Scrub reads in flight and cycles since the last one
  int unsigned scrub_reads_out = 0;
  int unsigned scrub_since = 0;
  wire scrub_read = scrub_req && !mnt_req_write && mnt_req_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_reads_out <= 0;
      scrub_since <= 0;
    end else begin
      scrub_reads_out <= scrub_reads_out + (scrub_read ? 1 : 0) - (mnt_rsp_valid ? 1 : 0);
      scrub_since <= scrub_read ? 1 : (scrub_since == 32'hFFFF_FFFF ? scrub_since : scrub_since + 1);
    end
  end

  a_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n) mnt_rsp_valid |-> scrub_reads_out != 0)
  else fail("maintenance response with no read waiting");

  a_scrub_read_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      scrub_read |-> reg_scrub_interval != 24'd0 && (scrub_since == 0 ||
      scrub_since >= 32'(reg_scrub_interval)))
  else fail("scrub read sooner than SCRUB_INT cycles after the previous one");

  a_scrub_open_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(scrub_open) <= SCRUB_OPS)
  else fail("more scrub read-modify-writes open than the queues hold");

  a_scrub_rsp_slot :
  assert property (@(posedge clk) disable iff (!rst_n) mnt_rsp_valid |-> scrub_rsp_slot_busy)
  else fail("maintenance response finds no scrub read in flight");

  a_scrub_open_count :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_open == scrub_in_use)
  else fail("scrub open count differs from the entries in use");

  a_scrub_rewrite_room :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_fix |-> !scrub_fix_slot_busy)
  else fail("scrub rewrite queue overwritten");

  // PORT QUEUE
  // The scorer holds at most three requests, and a load ends only once its
  // writes have left them.
  a_port_done :
  assert property (@(posedge clk) disable iff (!rst_n) mnt_req_done |-> port_count != 2'd0)
  else fail("maintenance access made with no request queued");

  a_port_full :
  assert property (@(posedge clk) disable iff (!rst_n) port_count == 2'd3 |-> !mnt_req_ready)
  else fail("maintenance port ready with three requests queued");

  a_port_loader :
  assert property (@(posedge clk) disable iff (!rst_n) ld_pend <= port_count)
  else fail("loader writes counted beyond the queued requests");

  a_load_end_drained :
  assert property (@(posedge clk) disable iff (!rst_n) ld_done |-> ld_pend == 2'd0)
  else fail("load ended with a write still queued");

  a_scrub_port_count :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_port_count == port_count)
  else fail("scrubber's view of the port queue differs from the port count");

  // LOADER READ CLIENT
  int unsigned beats_in = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_in <= 0;
    end else if (load_go) begin
      beats_in <= 0;
    end else if (rd_rsp_valid && rd_rsp_ready) begin
      if (rd_rsp_last != (beats_in == IMG_BEATS - 1))
        fail("rd_rsp_last not on the image's last beat");
      beats_in <= beats_in + 1;
    end
  end

endmodule

bind hbd_model_store hbd_model_store_checker #(
    .DEPTH    (DEPTH),
    .SLOT_W   (SLOT_W),
    .LEVEL_W  (LEVEL_W),
    .MEM_AW   (MEM_AW),
    .FRAMES_W (FRAMES_W),
    .IMG_BEATS(IMG_BEATS)
) u_hbd_model_store_checker (
    .clk(clk),
    .rst_n(rst_n),
    .bank0_state(state_q[0]),
    .bank1_state(state_q[1]),
    .bank0_frames(frames_q[0]),
    .bank1_frames(frames_q[1]),
    .load_bank(load_bank_q),
    .load_wait(load_wait_q),
    .load_go(load_go_q),
    .reg_load_cmd(reg_load_cmd),
    .load_accept(cmd_accept),
    .load_start_now(start_now),
    .load_start_wait(start_wait),
    .reg_swap_pend(reg_swap_pend),
    .sof_req(sof_req),
    .ms_sof_valid(ms_sof_valid),
    .ms_sof_bank(ms_sof_bank),
    .ms_sof_bank_valid(ms_sof_bank_valid),
    .ms_swap_taken(ms_swap_taken),
    .sr_eof_valid(sr_eof_valid),
    .sr_eof_bank(sr_eof_bank),
    .sr_eof_bank_valid(sr_eof_bank_valid),
    .mom_release_valid(mom_release_valid),
    .mom_release_bank(mom_release_bank),
    .mom_release_bank_valid(mom_release_bank_valid),
    .ld_wr_valid(ld_wr_valid),
    .ld_wr_level(ld_wr_level),
    .ld_wr_addr(ld_wr_addr),
    .mnt_req_valid(mnt_req_valid),
    .mnt_req_ready(mnt_req_ready),
    .mnt_req_write(mnt_req_write),
    .mnt_req_level(mnt_req_level),
    .mnt_req_mask(mnt_req_mask),
    .mnt_req_addr(mnt_req_addr),
    .mnt_rsp_valid(mnt_rsp_valid),
    .mnt_req_done(mnt_req_done),
    .port_count(port_count_q),
    .ld_pend(ld_pend_q),
    .scrub_port_count(u_scrubber.port_count_q),
    .ld_done(ld_done),
    .reg_scrub_interval(reg_scrub_interval),
    .scrub_open(u_scrubber.open_q),
    .scrub_fix(u_scrubber.ck_fix),
    .scrub_fix_slot_busy(u_scrubber.rw_valid[u_scrubber.rw_tail_q]),
    .scrub_rsp_slot_busy(u_scrubber.fl_valid[u_scrubber.fl_head_q]),
    .scrub_in_use(4'($countones(
        u_scrubber.fl_valid
    ) + $countones(
        u_scrubber.rw_valid
    ) + u_scrubber.ck_valid_q)),
    .rd_rsp_valid(rd_rsp_valid),
    .rd_rsp_ready(rd_rsp_ready),
    .rd_rsp_last(rd_rsp_last),
    .load_start(load_start),
    .scrub_uncorr(ev_ecc_uncorr_scrub),
    .scrub_uncorr_bank(scrub_uncorr_bank),
    .sc_derr_valid(sc_derr_valid),
    .sc_derr_bank(sc_derr_bank),
    .ready_lost(ready_lost),
    .ev_bank_lost(ev_bank_lost),
    .ms_model_id0(ms_model_id0),
    .ms_model_id1(ms_model_id1)
);
