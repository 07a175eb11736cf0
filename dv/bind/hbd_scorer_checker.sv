module hbd_scorer_checker #(
    parameter PIXEL_W  = 16,
    parameter TILE_MAX = 512,
    parameter LANES    = 16,
    parameter TREES    = 256,
    parameter DEPTH    = 6
) (
    clk,
    rst_n,
    ft_valid,
    ft_kind,
    inj_valid,
    inj_ready,
    inj_kind,
    inj_tile,
    inj_data,
    q_in_ready,
    q_out_valid,
    q_out_ready,
    q_count,
    sc_head_kind,
    sc_head_tile,
    sc_issue_slot,
    sc_issue_sof,
    sc_slot_q,
    sc_read,
    sc_read_next,
    lane_first_read,
    lane_last_read,
    lane_prefix,
    sc_root_prefix,
    sc_leaf_prefix,
    sc_vec_load,
    sc_tag1_tile,
    mnt_req_valid,
    mnt_req_ready,
    mnt_req_write,
    mnt_req_level,
    mnt_req_group,
    mnt_req_mask,
    mnt_req_addr,
    mnt_req_wdata,
    mnt_req_done,
    mnt_rsp_valid,
    sc_mnt_spare_valid,
    sc_mnt_valid_s0,
    sc_mnt_write_s0,
    sc_mnt_level_s0,
    sc_mnt_copy,
    sc_mnt_rsel,
    ctx_in_ready,
    ctx_out_valid,
    sc_out_sof,
    sr_valid,
    sr_data,
    sr_eof_valid
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hbd_params.vh"
  `include "hbd_score.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer QUEUE_DEPTH = TILES_X_MAX + 2;
  localparam integer QUEUE_CW = $clog2(QUEUE_DEPTH + 1);

  input clk;
  input rst_n;
  input ft_valid;
  input [1:0] ft_kind;
  input inj_valid;
  input inj_ready;
  input [1:0] inj_kind;
  input [TILE_IDX_W-1:0] inj_tile;
  input [FTOK_W-1:0] inj_data;
  input q_in_ready;
  input q_out_valid;
  input q_out_ready;
  input [QUEUE_CW-1:0] q_count;
  input [1:0] sc_head_kind;
  input [TILE_IDX_W-1:0] sc_head_tile;
  input sc_issue_slot;
  input sc_issue_sof;
  input [SLOT_W-1:0] sc_slot_q;
  input [LEVELS-1:0] sc_read;
  input [LEVELS-1:0] sc_read_next;
  input [LEVELS-1:0] lane_first_read;
  input [LEVELS-1:0] lane_last_read;
  input [LEVELS*(SLOT_W+1)-1:0] lane_prefix;
  input [SLOT_W:0] sc_root_prefix;
  input [SLOT_W:0] sc_leaf_prefix;
  input [LEVELS-1:0] sc_vec_load;
  input [TILE_IDX_W-1:0] sc_tag1_tile;
  input mnt_req_valid;
  input mnt_req_ready;
  input mnt_req_write;
  input [LEVEL_W-1:0] mnt_req_level;
  input [GROUP_W-1:0] mnt_req_group;
  input [3:0] mnt_req_mask;
  input [MEM_AW-1:0] mnt_req_addr;
  input [4*CODE_W-1:0] mnt_req_wdata;
  input mnt_req_done;
  input mnt_rsp_valid;
  input sc_mnt_spare_valid;
  input sc_mnt_valid_s0;
  input sc_mnt_write_s0;
  input [LEVELS-1:0] sc_mnt_level_s0;
  input [LANES*(LEVELS+3)-1:0] sc_mnt_copy;
  input [LANES*LEVELS-1:0] sc_mnt_rsel;
  input ctx_in_ready;
  input ctx_out_valid;
  input sc_out_sof;
  input sr_valid;
  input [SR_W-1:0] sr_data;
  input sr_eof_valid;

  // BUILD
  initial begin
    a_slots_min :
    assert (SLOTS >= 4)
    else $error("the vector copy-down needs at least four slots per tile");
  end

  // INPUT STREAMS
  a_streams_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(ft_valid && inj_valid));

  a_ft_kind :
  assert property (@(posedge clk) disable iff (!rst_n) ft_valid |-> ft_kind != 2'd3);

  a_inj_kind :
  assert property (@(posedge clk) disable iff (!rst_n) inj_valid |-> inj_kind != 2'd3);

  a_inj_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      inj_valid && !inj_ready |=> inj_valid && $stable(
      inj_kind
  ) && $stable(
      inj_tile
  ) && $stable(
      inj_data
  ));

  // QUEUE BOUND
  // The feature stream never meets a full queue, and by construction of the
  // pixel path it never holds more than a band of vectors and two control
  // tokens.
  reg [QUEUE_CW-1:0] chk_tiles_q;
  reg [QUEUE_CW-1:0] chk_ctrl_q;
  wire chk_push = (ft_valid || inj_valid) && q_in_ready;
  wire chk_push_kind_tile = ft_valid ? (ft_kind == TOK_TILE) : (inj_kind == TOK_TILE);
  wire chk_pop = q_out_valid && q_out_ready;
  wire chk_pop_kind_tile = (sc_head_kind == TOK_TILE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_tiles_q <= {QUEUE_CW{1'b0}};
      chk_ctrl_q  <= {QUEUE_CW{1'b0}};
    end else begin
      chk_tiles_q <= chk_tiles_q + (chk_push && chk_push_kind_tile)
          - (chk_pop && chk_pop_kind_tile);
      chk_ctrl_q <= chk_ctrl_q + (chk_push && !chk_push_kind_tile)
          - (chk_pop && !chk_pop_kind_tile);
    end
  end

  a_ft_room :
  assert property (@(posedge clk) disable iff (!rst_n) ft_valid |-> q_in_ready);

  a_ft_tile_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      ft_valid && ft_kind == TOK_TILE |-> chk_tiles_q < TILES_X_MAX);

  a_ft_ctrl_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      ft_valid && ft_kind != TOK_TILE |-> chk_ctrl_q < 2);

  a_queue_count :
  assert property (@(posedge clk) disable iff (!rst_n) q_count == chk_tiles_q + chk_ctrl_q);

  // LOCKSTEP ISSUE
  // A tile issues SLOTS slots on consecutive cycles, the same slot to every
  // lane, and the counter rests at zero between tiles.
  a_slot_idle_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !sc_issue_slot |-> sc_slot_q == 0);

  a_slot_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      sc_issue_slot && sc_slot_q != SLOTS - 1 |=>
      sc_issue_slot && sc_slot_q == $past(
      sc_slot_q
  ) + 1 && sc_head_tile == $past(
      sc_head_tile
  ));

  a_pop_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      q_out_ready == (q_out_valid && (!sc_issue_slot || sc_slot_q == SLOTS - 1)));

  a_vec_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      sc_vec_load[0] |-> sc_issue_slot && sc_head_tile == sc_tag1_tile);

  // MAINTENANCE PRIORITY
  // Ready is the skid buffer's own register, and an access is made only at a
  // level with no lane read in that cycle.
  a_ready_register :
  assert property (@(posedge clk) disable iff (!rst_n) mnt_req_ready == !sc_mnt_spare_valid);

  genvar level;
  generate
    for (level = 0; level < LEVELS; level = level + 1) begin : g_level
      a_no_port_conflict :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(sc_read[level] && mnt_req_done && sc_mnt_level_s0[level]));

      a_read_next :
      assert property (@(posedge clk) disable iff (!rst_n) sc_read_next[level] |=> sc_read[level]);

      if (level > 0) begin : g_march
        a_read_march :
        assert property (@(posedge clk) disable iff (!rst_n)
            sc_read[level-1] |-> ##3 sc_read[level]);
      end
    end
  endgenerate

  a_made_when_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      sc_mnt_valid_s0 && (sc_mnt_level_s0 & ~sc_read) != 0 |-> mnt_req_done);

  a_made_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      mnt_req_done |-> sc_mnt_valid_s0 && $onehot(sc_mnt_level_s0));

  // Requests in the port: the skid buffer's two entries and the copy stage
  reg [2:0] chk_port_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_port_q <= 3'd0;
    end else begin
      chk_port_q <= chk_port_q + (mnt_req_valid && mnt_req_ready) - mnt_req_done;
    end
  end

  a_port_bound :
  assert property (@(posedge clk) disable iff (!rst_n) chk_port_q <= 3);

  a_port_made :
  assert property (@(posedge clk) disable iff (!rst_n) mnt_req_done |-> chk_port_q != 0);

  a_port_full :
  assert property (@(posedge clk) disable iff (!rst_n) chk_port_q == 3 |-> !mnt_req_ready);

  // Every lane's copy of the request and of the read schedule gives the same
  // decision as the reference copy.
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_copy
      a_copy_agrees :
      assert property (@(posedge clk) disable iff (!rst_n)
          sc_mnt_copy[lane*(LEVELS+3)+:LEVELS+3]
          == {mnt_req_done, sc_mnt_write_s0, sc_mnt_level_s0, sc_mnt_valid_s0});
    end
  endgenerate

  a_rsel_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(sc_mnt_rsel));

  c_mnt_held :
  cover property (@(posedge clk) sc_mnt_valid_s0 && !mnt_req_done);

  c_mnt_ready_low :
  cover property (@(posedge clk) mnt_req_valid && !mnt_req_ready);

  // LANE COPIES
  a_lane_first_copy :
  assert property (@(posedge clk) disable iff (!rst_n) lane_first_read == sc_read);

  a_lane_last_copy :
  assert property (@(posedge clk) disable iff (!rst_n) lane_last_read == sc_read);

  a_lane_root_prefix :
  assert property (@(posedge clk) disable iff (!rst_n)
      sc_read[0] |-> lane_prefix[0+:SLOT_W+1] == sc_root_prefix);

  a_lane_leaf_prefix :
  assert property (@(posedge clk) disable iff (!rst_n)
      sc_read[DEPTH] |-> lane_prefix[DEPTH*(SLOT_W+1)+:SLOT_W+1] == sc_leaf_prefix);

  a_mnt_level :
  assert property (@(posedge clk) disable iff (!rst_n) mnt_req_valid |-> mnt_req_level <= DEPTH);

  a_mnt_addr :
  assert property (@(posedge clk) disable iff (!rst_n)
      mnt_req_valid |-> (mnt_req_addr >> (1 + SLOT_W + mnt_req_level)) == 0);

  a_mnt_group :
  assert property (@(posedge clk) disable iff (!rst_n) mnt_req_valid |-> mnt_req_group < GROUPS);

  a_mnt_read_mask :
  assert property (@(posedge clk) disable iff (!rst_n) mnt_req_valid && !mnt_req_write |-> $onehot(
      mnt_req_mask
  ));

  a_rsp_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      mnt_req_done && !sc_mnt_write_s0 |-> ##MNT_RSP_DLY mnt_rsp_valid);

  a_rsp_only_reads :
  assert property (@(posedge clk) disable iff (!rst_n) mnt_rsp_valid |-> $past(
      mnt_req_done && !sc_mnt_write_s0, MNT_RSP_DLY
  ));

  // CONTEXT FIFO
  a_ctx_room :
  assert property (@(posedge clk) disable iff (!rst_n) sc_issue_sof |-> ctx_in_ready);

  a_ctx_present :
  assert property (@(posedge clk) disable iff (!rst_n) sc_out_sof |-> ctx_out_valid);

  // SLOT RESULT ORDER
  // Frames leave as SOF, tiles of SLOTS consecutive slot results, EOF.
  wire [1:0] chk_sr_kind = sr_data[SR_KIND_LSB+:2];
  wire chk_sr_slot = sr_valid && chk_sr_kind == TOK_TILE;
  reg chk_in_frame_q;
  reg chk_in_tile_q;
  reg [SLOT_W-1:0] chk_sr_slot_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_in_frame_q <= 1'b0;
      chk_in_tile_q  <= 1'b0;
      chk_sr_slot_q  <= {SLOT_W{1'b0}};
    end else if (sr_valid) begin
      if (chk_sr_kind == TOK_SOF) begin
        chk_in_frame_q <= 1'b1;
      end else if (chk_sr_kind == TOK_EOF) begin
        chk_in_frame_q <= 1'b0;
      end else begin
        chk_in_tile_q <= !sr_data[SR_LAST];
        chk_sr_slot_q <= sr_data[SR_LAST] ? {SLOT_W{1'b0}} : chk_sr_slot_q + 1'b1;
      end
    end
  end

  a_sr_sof_outside :
  assert property (@(posedge clk) disable iff (!rst_n)
      sr_valid && chk_sr_kind == TOK_SOF |-> !chk_in_frame_q);

  a_sr_eof_inside :
  assert property (@(posedge clk) disable iff (!rst_n)
      sr_valid && chk_sr_kind == TOK_EOF |-> chk_in_frame_q && !chk_in_tile_q);

  a_sr_slot_inside :
  assert property (@(posedge clk) disable iff (!rst_n) chk_sr_slot |-> chk_in_frame_q);

  a_sr_tile_unbroken :
  assert property (@(posedge clk) disable iff (!rst_n) chk_in_tile_q |-> chk_sr_slot);

  a_sr_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_sr_slot |-> sr_data[SR_FIRST] == (chk_sr_slot_q == 0));

  a_sr_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_sr_slot |-> sr_data[SR_LAST] == (chk_sr_slot_q == SLOTS - 1));

  a_sr_kind :
  assert property (@(posedge clk) disable iff (!rst_n) sr_valid |-> chk_sr_kind != 2'd3);

  a_sr_eof_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      sr_eof_valid == (sr_valid && chk_sr_kind == TOK_EOF));

endmodule

bind hbd_scorer hbd_scorer_checker #(
    .PIXEL_W (PIXEL_W),
    .TILE_MAX(TILE_MAX),
    .LANES   (LANES),
    .TREES   (TREES),
    .DEPTH   (DEPTH)
) u_hbd_scorer_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .ft_valid       (ft_valid),
    .ft_kind        (ft_kind),
    .inj_valid      (inj_valid),
    .inj_ready      (inj_ready),
    .inj_kind       (inj_kind),
    .inj_tile       (inj_tile),
    .inj_data       (inj_data),
    .q_in_ready     (q_in_ready),
    .q_out_valid    (q_out_valid),
    .q_out_ready    (q_out_ready),
    .q_count        (q_count),
    .sc_head_kind   (sc_head_kind),
    .sc_head_tile   (sc_head_tile),
    .sc_issue_slot  (sc_issue_slot),
    .sc_issue_sof   (sc_issue_sof),
    .sc_slot_q      (sc_slot_q),
    .sc_read        (sc_read),
    .sc_read_next   (sc_read_next),
    .lane_first_read(g_lane[0].u_lane.ln_read_s0),
    .lane_last_read (g_lane[LANES-1].u_lane.ln_read_s0),
    .lane_prefix    (g_lane[LANES-1].u_lane.ln_prefix_s0),
    .sc_root_prefix ({sc_tag_s[0][TAG_BANK], sc_tag_s[0][TAG_SLOT_LSB+:SLOT_W]}),
    .sc_leaf_prefix ({sc_tag_s[3*DEPTH][TAG_BANK], sc_tag_s[3*DEPTH][TAG_SLOT_LSB+:SLOT_W]}),
    .sc_vec_load    (sc_vec_load),
    .sc_tag1_tile   (sc_tag_s[1][TAG_TILE_LSB+:TILE_IDX_W]),
    .mnt_req_valid  (mnt_req_valid),
    .mnt_req_ready  (mnt_req_ready),
    .mnt_req_write  (mnt_req_write),
    .mnt_req_level  (mnt_req_level),
    .mnt_req_group  (mnt_req_group),
    .mnt_req_mask   (mnt_req_mask),
    .mnt_req_addr   (mnt_req_addr),
    .mnt_req_wdata  (mnt_req_wdata),
    .mnt_req_done   (mnt_req_done),
    .mnt_rsp_valid  (mnt_rsp_valid),
    .sc_mnt_spare_valid(sc_mnt_spare_valid),
    .sc_mnt_valid_s0(sc_mnt_valid_s0),
    .sc_mnt_write_s0(sc_mnt_write_s0),
    .sc_mnt_level_s0(sc_mnt_level_s0),
    .sc_mnt_copy    (sc_mnt_copy),
    .sc_mnt_rsel    (sc_mnt_rsel),
    .ctx_in_ready   (ctx_in_ready),
    .ctx_out_valid  (ctx_out_valid),
    .sc_out_sof     (sc_out_sof),
    .sr_valid       (sr_valid),
    .sr_data        (sr_data),
    .sr_eof_valid   (sr_eof_valid)
);
