// Proof harness for the model store's bank safety at a small build.
module hbd_model_store_formal #(
    parameter PIXEL_W  = 12,
    parameter TILE_MAX = 64,
    parameter LANES    = 4,
    parameter TREES    = 8,
    parameter DEPTH    = 2,
    parameter FROM_INV = 0,
    parameter REACH    = 0
) (
    input clk,
    input rst_n,

    // FREE INPUTS
    input         reg_load_cmd,
    input [ 31:0] reg_model_addr,
    input [ 31:0] reg_model_len,
    input         reg_swap_pend,
    input [ 23:0] reg_scrub_interval,
    input         reg_ecc_inj_arm,
    input         reg_ecc_inj_double,
    input [  5:0] reg_ecc_inj_bit_a,
    input [  5:0] reg_ecc_inj_bit_b,
    input [ 23:0] reg_ecc_inj_word,
    input         sof_req,
    input         mom_release_valid,
    input         mom_release_bank,
    input         mom_release_bank_valid,
    input         sr_eof_valid,
    input         sr_eof_bank,
    input         sr_eof_bank_valid,
    input         sc_derr_valid,
    input         sc_derr_bank,
    input         mnt_req_ready,
    input         mnt_req_done,
    input         mnt_rsp_valid,
    input [ 38:0] mnt_rsp_rdata,
    input         rd_req_ready,
    input         rd_rsp_valid,
    input [127:0] rd_rsp_data,
    input         rd_rsp_err,
    input         rd_rsp_last
);

  `include "hbd_params.vh"

  wire                      ms_ecc_inj_done;
  wire                      ms_sof_valid;
  wire                      ms_sof_bank;
  wire                      ms_sof_bank_valid;
  wire [              31:0] ms_sof_model_id;
  wire [CLASSES*BASE_W-1:0] ms_sof_base;
  wire [       CLASS_W-1:0] ms_sof_classes;
  wire                      ms_swap_taken;
  wire                      mnt_req_valid;
  wire                      mnt_req_write;
  wire [       LEVEL_W-1:0] mnt_req_level;
  wire [       GROUP_W-1:0] mnt_req_group;
  wire [               3:0] mnt_req_mask;
  wire [        MEM_AW-1:0] mnt_req_addr;
  wire [      4*CODE_W-1:0] mnt_req_wdata;
  wire                      rd_req_valid;
  wire [              31:0] rd_req_addr;
  wire [    RD_BEATS_W-1:0] rd_req_beats;
  wire                      rd_abort;
  wire                      rd_rsp_ready;
  wire [               2:0] ms_bank0_state;
  wire [               2:0] ms_bank1_state;
  wire [               1:0] ms_bank_corrupt;
  wire [              31:0] ms_model_id0;
  wire [              31:0] ms_model_id1;
  wire                      ms_load_busy;
  wire [               3:0] ms_load_err_code;
  wire                      ms_load_bank;
  wire                      ev_load_ok;
  wire                      ev_load_err;
  wire                      ev_swap;
  wire                      ev_ecc_corr_scrub;
  wire                      ev_ecc_uncorr_scrub;
  wire                      ev_bank_lost;

  hbd_model_store #(
      .PIXEL_W (PIXEL_W),
      .TILE_MAX(TILE_MAX),
      .LANES   (LANES),
      .TREES   (TREES),
      .DEPTH   (DEPTH)
  ) u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .reg_load_cmd          (reg_load_cmd),
      .reg_model_addr        (reg_model_addr),
      .reg_model_len         (reg_model_len),
      .reg_swap_pend         (reg_swap_pend),
      .reg_scrub_interval    (reg_scrub_interval),
      .reg_ecc_inj_arm       (reg_ecc_inj_arm),
      .reg_ecc_inj_double    (reg_ecc_inj_double),
      .reg_ecc_inj_bit_a     (reg_ecc_inj_bit_a),
      .reg_ecc_inj_bit_b     (reg_ecc_inj_bit_b),
      .reg_ecc_inj_word      (reg_ecc_inj_word),
      .ms_ecc_inj_done       (ms_ecc_inj_done),
      .sof_req               (sof_req),
      .ms_sof_valid          (ms_sof_valid),
      .ms_sof_bank           (ms_sof_bank),
      .ms_sof_bank_valid     (ms_sof_bank_valid),
      .ms_sof_model_id       (ms_sof_model_id),
      .ms_sof_base           (ms_sof_base),
      .ms_sof_classes        (ms_sof_classes),
      .ms_swap_taken         (ms_swap_taken),
      .mom_release_valid     (mom_release_valid),
      .mom_release_bank      (mom_release_bank),
      .mom_release_bank_valid(mom_release_bank_valid),
      .sr_eof_valid          (sr_eof_valid),
      .sr_eof_bank           (sr_eof_bank),
      .sr_eof_bank_valid     (sr_eof_bank_valid),
      .sc_derr_valid         (sc_derr_valid),
      .sc_derr_bank          (sc_derr_bank),
      .mnt_req_valid         (mnt_req_valid),
      .mnt_req_ready         (mnt_req_ready),
      .mnt_req_write         (mnt_req_write),
      .mnt_req_level         (mnt_req_level),
      .mnt_req_group         (mnt_req_group),
      .mnt_req_mask          (mnt_req_mask),
      .mnt_req_addr          (mnt_req_addr),
      .mnt_req_wdata         (mnt_req_wdata),
      .mnt_req_done          (mnt_req_done),
      .mnt_rsp_valid         (mnt_rsp_valid),
      .mnt_rsp_rdata         (mnt_rsp_rdata),
      .rd_req_valid          (rd_req_valid),
      .rd_req_ready          (rd_req_ready),
      .rd_req_addr           (rd_req_addr),
      .rd_req_beats          (rd_req_beats),
      .rd_abort              (rd_abort),
      .rd_rsp_valid          (rd_rsp_valid),
      .rd_rsp_ready          (rd_rsp_ready),
      .rd_rsp_data           (rd_rsp_data),
      .rd_rsp_err            (rd_rsp_err),
      .rd_rsp_last           (rd_rsp_last),
      .ms_bank0_state        (ms_bank0_state),
      .ms_bank1_state        (ms_bank1_state),
      .ms_bank_corrupt       (ms_bank_corrupt),
      .ms_model_id0          (ms_model_id0),
      .ms_model_id1          (ms_model_id1),
      .ms_load_busy          (ms_load_busy),
      .ms_load_err_code      (ms_load_err_code),
      .ms_load_bank          (ms_load_bank),
      .ev_load_ok            (ev_load_ok),
      .ev_load_err           (ev_load_err),
      .ev_swap               (ev_swap),
      .ev_ecc_corr_scrub     (ev_ecc_corr_scrub),
      .ev_ecc_uncorr_scrub   (ev_ecc_uncorr_scrub),
      .ev_bank_lost          (ev_bank_lost)
  );

  // RESET
  // With FROM_INV the task starts out of reset, in any state that meets the
  // assertions below, which its script turns into assumptions.
  reg init_q = 1'b1;

  always @(posedge clk) init_q <= 1'b0;

  always @(*) begin
    if (init_q && FROM_INV == 0)
      assume (!rst_n);
      else assume (rst_n);
  end

  // FRAMES HELD PER BANK
  // Counted from the frame starts the model store reports, one cycle after
  // the request, so a frame reported this cycle is added in.
  localparam integer HELD_W = 4;

  wire [       1:0] started;
  wire [       1:0] released_eof;
  wire [       1:0] released_mom;
  reg  [HELD_W-1:0] held0_q;
  reg  [HELD_W-1:0] held1_q;

  genvar b;
  generate
    for (b = 0; b < 2; b = b + 1) begin : g_events
      assign started[b] = ms_sof_valid && ms_sof_bank_valid && (ms_sof_bank == b);
      assign released_eof[b] = sr_eof_valid && sr_eof_bank_valid && (sr_eof_bank == b);
      assign released_mom[b] = mom_release_valid && mom_release_bank_valid
          && (mom_release_bank == b);
    end
  endgenerate

  wire [HELD_W-1:0] held0_now = held0_q + {{(HELD_W - 1) {1'b0}}, started[0]};
  wire [HELD_W-1:0] held1_now = held1_q + {{(HELD_W - 1) {1'b0}}, started[1]};
  wire [HELD_W:0] released0 = {{HELD_W{1'b0}}, released_eof[0]} + {{HELD_W{1'b0}}, released_mom[0]};
  wire [HELD_W:0] released1 = {{HELD_W{1'b0}}, released_eof[1]} + {{HELD_W{1'b0}}, released_mom[1]};

  always @(posedge clk) begin
    if (!rst_n) begin
      held0_q <= {HELD_W{1'b0}};
      held1_q <= {HELD_W{1'b0}};
    end else begin
      held0_q <= held0_now - released0[HELD_W-1:0];
      held1_q <= held1_now - released1[HELD_W-1:0];
    end
  end

  // Releases only for frames that were started, and the counts stay small
  always @(*) begin
    assume ({1'b0, held0_now} >= released0);
    assume ({1'b0, held1_now} >= released1);
    assume (held0_now != {HELD_W{1'b1}});
    assume (held1_now != {HELD_W{1'b1}});
  end

  // A maintenance response comes only for a scrub read in flight, after any
  // latency
  always @(*) begin
    assume (!mnt_rsp_valid || u_dut.u_scrubber.fl_valid[u_dut.u_scrubber.fl_head_q]);
  end

  // The scorer holds at most three taken requests and makes only those
  always @(*) begin
    assume (!mnt_req_done || u_dut.port_count_q != 2'd0);
    assume (!mnt_req_ready || u_dut.port_count_q != 2'd3);
  end

  // LOADER WRITES
  // The loader writes four lanes at once and the scrubber one lane.
  wire loader_write = mnt_req_valid && mnt_req_ready && mnt_req_write && (mnt_req_mask == 4'hF);
  wire write_bank = mnt_req_addr[SLOT_W+mnt_req_level];
  wire [2:0] write_bank_state = write_bank ? ms_bank1_state : ms_bank0_state;
  wire [HELD_W-1:0] write_bank_held = write_bank ? held1_now : held0_now;
  wire [2:0] sof_bank_state = ms_sof_bank ? ms_bank1_state : ms_bank0_state;

  // PROPERTIES
  // The loader never writes a bank that a frame holds.
  p_loader_bank_unheld :
  assert property (@(posedge clk) !rst_n || !loader_write || write_bank_held == {HELD_W{1'b0}});

  // The loader writes only a LOADING bank, never a LIVE or RETIRING one.
  p_loader_bank_loading :
  assert property (@(posedge clk) !rst_n || !loader_write || write_bank_state == BANK_LOADING);

  // A frame's bank is LIVE at its start.
  p_frame_bank_live :
  assert property (@(posedge clk)
      !rst_n || !(ms_sof_valid && ms_sof_bank_valid) || sof_bank_state == BANK_LIVE);

  // A held bank stays LIVE or RETIRING until its frames are released.
  p_held_bank_in_use :
  assert property (@(posedge clk)
      !rst_n || held0_q == {HELD_W{1'b0}} || ms_bank0_state == BANK_LIVE
      || ms_bank0_state == BANK_RETIRING);

  p_held_bank_in_use_1 :
  assert property (@(posedge clk)
      !rst_n || held1_q == {HELD_W{1'b0}} || ms_bank1_state == BANK_LIVE
      || ms_bank1_state == BANK_RETIRING);



  // A scrub write-back is never made in the cycle a load starts into its bank.
  wire scrub_write = mnt_req_valid && mnt_req_ready && mnt_req_write && (mnt_req_mask != 4'hF);

  p_scrub_write_not_loading :
  assert property (@(posedge clk) !rst_n || !scrub_write || !u_dut.load_start[write_bank]);

  // A READY bank with an uncorrectable word leaves READY at once and is
  // never made LIVE by a swap in the same cycle.
  p_lost_bank_0 :
  assert property (@(posedge clk)
      !rst_n || !u_dut.ready_lost[0] || u_dut.state_next[0] == BANK_EMPTY
      || u_dut.state_next[0] == BANK_LOADING);

  p_lost_bank_1 :
  assert property (@(posedge clk)
      !rst_n || !u_dut.ready_lost[1] || u_dut.state_next[1] == BANK_EMPTY
      || u_dut.state_next[1] == BANK_LOADING);

  // INDUCTION INVARIANTS
  // These tie the model store's and the loader's internal state to each
  // other and to the frames seen here, so that k-induction closes. They are
  // proved along with the properties above.
  wire [2:0] state0 = ms_bank0_state;
  wire [2:0] state1 = ms_bank1_state;
  wire       load_bank = u_dut.load_bank_q;
  wire [2:0] load_state = load_bank ? state1 : state0;
  wire [2:0] other_state = load_bank ? state0 : state1;
  wire       unheld0 = (state0 == BANK_EMPTY) || (state0 == BANK_LOADING) || (state0 == BANK_READY);
  wire       unheld1 = (state1 == BANK_EMPTY) || (state1 == BANK_LOADING) || (state1 == BANK_READY);
  wire [5:0] frames0 = u_dut.frames_q[0];
  wire [5:0] frames1 = u_dut.frames_q[1];

  i_count0 :
  assert property (@(posedge clk) !rst_n || frames0 == {2'b00, held0_now});

  i_count1 :
  assert property (@(posedge clk) !rst_n || frames1 == {2'b00, held1_now});

  i_port_loader :
  assert property (@(posedge clk) !rst_n || u_dut.ld_pend_q <= u_dut.port_count_q);

  i_scrub_port :
  assert property (@(posedge clk) !rst_n || u_dut.u_scrubber.port_count_q == u_dut.port_count_q);

  i_legal :
  assert property (@(posedge clk) !rst_n || (state0 <= BANK_RETIRING && state1 <= BANK_RETIRING));

  i_pair :
  assert property (@(posedge clk)
      !rst_n || !(state0 == state1 && state0 != BANK_EMPTY && state0 != BANK_RETIRING));

  i_loading0 :
  assert property (@(posedge clk)
      !rst_n || state0 != BANK_LOADING || state1 == BANK_EMPTY || state1 == BANK_LIVE);

  i_loading1 :
  assert property (@(posedge clk)
      !rst_n || state1 != BANK_LOADING || state0 == BANK_EMPTY || state0 == BANK_LIVE);

  i_retiring0 :
  assert property (@(posedge clk) !rst_n || state0 != BANK_RETIRING || state1 == BANK_LIVE);

  i_retiring1 :
  assert property (@(posedge clk) !rst_n || state1 != BANK_RETIRING || state0 == BANK_LIVE);

  i_unheld0 :
  assert property (@(posedge clk) !rst_n || !unheld0 || frames0 == 6'd0);

  i_unheld1 :
  assert property (@(posedge clk) !rst_n || !unheld1 || frames1 == 6'd0);

  i_retiring_held0 :
  assert property (@(posedge clk) !rst_n || state0 != BANK_RETIRING || frames0 != 6'd0);

  i_retiring_held1 :
  assert property (@(posedge clk) !rst_n || state1 != BANK_RETIRING || frames1 != 6'd0);

  i_loading_other :
  assert property (@(posedge clk) !rst_n || other_state != BANK_LOADING);

  i_loading_owner :
  assert property (@(posedge clk)
      !rst_n || load_state != BANK_LOADING || u_dut.load_go_q || u_dut.u_loader.run_q);

  i_go :
  assert property (@(posedge clk)
      !rst_n || !u_dut.load_go_q
      || (load_state == BANK_LOADING && !u_dut.u_loader.run_q && !u_dut.load_wait_q));

  i_wait :
  assert property (@(posedge clk)
      !rst_n || !u_dut.load_wait_q
      || ((load_state == BANK_RETIRING || load_state == BANK_EMPTY) && other_state == BANK_LIVE
      && !u_dut.u_loader.run_q));

  i_run :
  assert property (@(posedge clk)
      !rst_n || !u_dut.u_loader.run_q
      || (load_state == BANK_LOADING && u_dut.u_loader.bank_q == load_bank && !u_dut.load_go_q
      && !u_dut.load_wait_q));

  i_write_register :
  assert property (@(posedge clk)
      !rst_n || !u_dut.u_loader.wr_valid_q
      || (u_dut.u_loader.run_q && u_dut.u_loader.wr_level_q <= DEPTH
      && u_dut.u_loader.wr_addr_q[SLOT_W+u_dut.u_loader.wr_level_q] == load_bank
      && (u_dut.u_loader.wr_addr_q >> (SLOT_W + u_dut.u_loader.wr_level_q + 1)) == 0));

  // The scrubber's walk stays inside the bank, and its word address holds
  // the bank of its operation
  i_scrub_walk :
  assert property (@(posedge clk)
      !rst_n || (u_dut.u_scrubber.walk_level_q <= DEPTH
      && u_dut.u_scrubber.walk_node_max_q == (1 << u_dut.u_scrubber.walk_level_q) - 1
      && u_dut.u_scrubber.walk_node_q <= u_dut.u_scrubber.walk_node_max_q));

  // Every open scrub word's address holds the bank of its tag, so a
  // rewrite's address names the bank it checks for a load start.
  localparam integer SCRUB_OPS = 8;
  localparam integer SCRUB_TAG_W = 1 + LEVEL_W + LANE_W + MEM_AW;

  // Tags of the check stage, then the flight and rewrite slots
  localparam integer SCRUB_TAGS = 1 + 2 * SCRUB_OPS;
  wire [SCRUB_TAGS*SCRUB_TAG_W-1:0] scrub_tags = {
    u_dut.u_scrubber.rw_tags, u_dut.u_scrubber.fl_tags, u_dut.u_scrubber.ck_tag_q
  };
  wire [SCRUB_TAGS-1:0] scrub_used = {
    u_dut.u_scrubber.rw_valid, u_dut.u_scrubber.fl_valid, u_dut.u_scrubber.ck_valid_q
  };

  i_scrub_pointers :
  assert property (@(posedge clk)
      !rst_n || (u_dut.u_scrubber.fl_head_q < SCRUB_OPS && u_dut.u_scrubber.fl_tail_q < SCRUB_OPS
      && u_dut.u_scrubber.rw_head_q < SCRUB_OPS && u_dut.u_scrubber.rw_tail_q < SCRUB_OPS));

  genvar scrub_slot;
  generate
    for (scrub_slot = 0; scrub_slot < SCRUB_TAGS; scrub_slot = scrub_slot + 1) begin : g_scrub_tag
      wire [SCRUB_TAG_W-1:0] tag = scrub_tags[scrub_slot*SCRUB_TAG_W+:SCRUB_TAG_W];
      wire [LEVEL_W-1:0] level = tag[MEM_AW+LANE_W+:LEVEL_W];
      wire [MEM_AW-1:0] addr = tag[MEM_AW-1:0];
      wire bank_bit = addr[SLOT_W+level];

      i_scrub_tag :
      assert property (@(posedge clk)
          !rst_n || !scrub_used[scrub_slot]
          || (level <= DEPTH && bank_bit == tag[SCRUB_TAG_W-1]));
    end
  endgenerate

  // Loader position implied by the body beats written so far
  localparam integer QUADS = TREES / 4;  // beats per node of one level
  localparam integer QUAD_SH = $clog2(QUADS);
  localparam integer GROUP_SH = $clog2(GROUPS);
  localparam integer POSITION_W = LEVEL_W + DEPTH + SLOT_W + GROUP_W;
  localparam [RD_BEATS_W-1:0] BODY_END = IMG_BODY_BEATS;

  function [POSITION_W-1:0] position;
    input [RD_BEATS_W-1:0] body;
    integer d;
    reg [RD_BEATS_W-1:0] rest;
    reg [LEVEL_W-1:0] level;
    reg [RD_BEATS_W-1:0] quad;
    begin
      rest  = body;
      level = 0;
      for (d = 0; d <= DEPTH; d = d + 1) begin
        if (level == d && rest >= (QUADS << d)) begin
          rest  = rest - (QUADS << d);
          level = d + 1;
        end
      end
      quad = rest & (QUADS - 1);
      position = {
        level,
        rest[DEPTH+QUAD_SH-1:QUAD_SH],
        quad[SLOT_W+GROUP_SH-1:GROUP_SH],
        GROUP_W'(quad & (GROUPS - 1))
      };
    end
  endfunction

  wire [RD_BEATS_W-1:0] beat = u_dut.u_loader.beat_q;
  wire [RD_BEATS_W-1:0] body = u_dut.u_loader.body_q;
  wire [RD_BEATS_W-1:0] body_expected = (beat < IMG_HDR_BEATS) ? 0 :
      (beat > BODY_END + IMG_HDR_BEATS) ? BODY_END : beat - IMG_HDR_BEATS;
  wire [DEPTH-1:0] node_max_expected = (1 << u_dut.u_loader.level_q) - 1;
  wire [POSITION_W-1:0] position_expected = position(body);
  wire [POSITION_W-1:0] position_now = {
    u_dut.u_loader.level_q, u_dut.u_loader.node_q, u_dut.u_loader.slot_q, u_dut.u_loader.group_q
  };

  i_beat :
  assert property (@(posedge clk) !rst_n || beat <= IMG_BEATS);

  i_last :
  assert property (@(posedge clk) !rst_n || !u_dut.u_loader.last_q || beat == IMG_BEATS);

  i_end :
  assert property (@(posedge clk)
      !rst_n || beat != IMG_BEATS || u_dut.u_loader.last_q || u_dut.u_loader.fail_q);

  // A failed body beat counts as taken but is not written
  i_body :
  assert property (@(posedge clk)
      !rst_n || body == body_expected || (u_dut.u_loader.fail_q && body + 1 == body_expected));

  i_position :
  assert property (@(posedge clk) !rst_n || position_now == position_expected);

  i_node_max :
  assert property (@(posedge clk)
      !rst_n || u_dut.u_loader.level_q > DEPTH || u_dut.u_loader.node_max_q == node_max_expected);

  // REACHABILITY
  wire [HELD_W-1:0] other_bank_held = write_bank ? held0_now : held1_now;
  wire [2:0] load_bank_state = ms_load_bank ? ms_bank1_state : ms_bank0_state;

  c_loader_write :
  cover property (@(posedge clk) rst_n && loader_write);

  c_load_ok :
  cover property (@(posedge clk) rst_n && ev_load_ok);

  c_write_beside_held :
  cover property (@(posedge clk) rst_n && loader_write && other_bank_held != {HELD_W{1'b0}});

  c_lost_at_swap :
  cover property (@(posedge clk) rst_n && |u_dut.ready_lost && sof_req && reg_swap_pend);

  // A load that waits for a RETIRING bank needs two full loads ahead of it,
  // which cover mode is slow to get through from reset. The reach task
  // therefore asserts that it never happens and expects that assertion to
  // fail, and its script drops every other assertion.
  if (REACH == 1) begin : g_reach
    r_no_load_waits_retiring :
    assert property (@(posedge clk) !(rst_n && ms_load_busy && load_bank_state == BANK_RETIRING));
  end

  // From a state that meets the invariants the same load is covered, with
  // its start inside the trace.
  reg load_started_q = 1'b0;
  reg load_busy_q = 1'b1;

  always @(posedge clk) begin
    load_busy_q <= ms_load_busy;
    if (ms_load_busy && !load_busy_q) load_started_q <= 1'b1;
  end

  if (REACH == 2) begin : g_retiring
    c_load_waits_retiring :
    cover property (@(posedge clk)
        rst_n && load_started_q && ms_load_busy && load_bank_state == BANK_RETIRING);
  end

endmodule
