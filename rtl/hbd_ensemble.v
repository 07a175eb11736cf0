// Class scores, margins, tile and frame winners, persistence and validity.
module hbd_ensemble #(
    parameter PIXEL_W  = 16,
    parameter TILE_MAX = 512,
    parameter LANES    = 16,
    parameter TREES    = 256,
    parameter DEPTH    = 6
) (
    clk,
    rst_n,
    sr_valid,
    sr_data,
    ms_bank_corrupt,
    er_valid,
    er_kind,
    er_data,
    dec_valid,
    dec_trigger,
    dec_injected,
    dec_trig_width,
    ens_eof_valid,
    ens_eof_injected,
    ev_decision
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hbd_params.vh"  // shared definitions, most of them unused here
  `include "hbd_score.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SUM_W = LEAF_W + LANE_W;
  localparam integer VEC_FIFO_DEPTH = 2;
  localparam integer VEC_FIFO_CW = $clog2(VEC_FIFO_DEPTH + 1);
  localparam integer FRAME_FIFO_DEPTH = 4;
  localparam integer FRAME_FIFO_CW = $clog2(FRAME_FIFO_DEPTH + 1);
  localparam integer PERSIST_CNT_W = $clog2(PERSIST_W + 1);

  // Frame fields kept until the frame's EOF has been decided
  localparam integer FR_FRAME_LSB = 0;
  localparam integer FR_TS_LSB = FR_FRAME_LSB + 32;
  localparam integer FR_MODEL_LSB = FR_TS_LSB + 64;
  localparam integer FR_TCOUNT_LSB = FR_MODEL_LSB + 32;
  localparam integer FR_BANK = FR_TCOUNT_LSB + TCOUNT_W;
  localparam integer FR_BANK_VALID = FR_BANK + 1;
  localparam integer FR_INJECTED = FR_BANK_VALID + 1;
  localparam integer FR_HIST_RESET = FR_INJECTED + 1;
  localparam integer FR_CLR_PERSIST = FR_HIST_RESET + 1;
  localparam integer FR_RMODE_LSB = FR_CLR_PERSIST + 1;
  localparam integer FR_K_LSB = FR_RMODE_LSB + 2;
  localparam integer FR_N_LSB = FR_K_LSB + 5;
  localparam integer FR_TWIDTH_LSB = FR_N_LSB + 5;
  localparam integer FR_W = FR_TWIDTH_LSB + 8;

  // Token tag beside the sums
  localparam integer TAG_KIND_LSB = 0;
  localparam integer TAG_FIRST = 2;
  localparam integer TAG_LAST = 3;
  localparam integer TAG_DERR = 4;
  localparam integer TAG_TILE_LSB = 5;
  localparam integer TAG_EOF_LSB = TAG_TILE_LSB + TILE_IDX_W;
  localparam integer TAG_W = TAG_EOF_LSB + EOF_W;
  localparam integer TAG_STAGES = 5;

  input clk;
  input rst_n;

  // SLOT RESULTS AND BANK STATE
  input sr_valid;
  input [SR_W-1:0] sr_data;
  input [1:0] ms_bank_corrupt;

  // RESULTS
  output er_valid;
  output er_kind;
  output [ER_W-1:0] er_data;
  output dec_valid;
  output dec_trigger;
  output dec_injected;
  output [7:0] dec_trig_width;
  output ens_eof_valid;
  output ens_eof_injected;
  output ev_decision;

  // INPUT FIELDS
  wire [              1:0] ens_kind_s0 = sr_data[SR_KIND_LSB+:2];
  wire [ LANES*LEAF_W-1:0] ens_leaf_s0 = sr_data[SR_LEAF_LSB+:LANES*LEAF_W];
  wire [LANES*CLASS_W-1:0] ens_class_s0 = sr_data[SR_CLASS_LSB+:LANES*CLASS_W];
  wire [       FTOK_W-1:0] ens_pay_s0 = sr_data[SR_PAY_LSB+:FTOK_W];
  wire                     ens_slot_s0 = sr_valid && (ens_kind_s0 == TOK_TILE);
  wire                     ens_sof_s0 = sr_valid && (ens_kind_s0 == TOK_SOF);

  wire [        TAG_W-1:0] ens_tag_s0;

  assign ens_tag_s0[TAG_KIND_LSB+:2]          = ens_kind_s0;
  assign ens_tag_s0[TAG_FIRST]                = sr_data[SR_FIRST];
  assign ens_tag_s0[TAG_LAST]                 = sr_data[SR_LAST];
  assign ens_tag_s0[TAG_DERR]                 = sr_data[SR_DERR];
  assign ens_tag_s0[TAG_TILE_LSB+:TILE_IDX_W] = sr_data[SR_TILE_LSB+:TILE_IDX_W];
  assign ens_tag_s0[TAG_EOF_LSB+:EOF_W]       = ens_pay_s0[EOF_W-1:0];

  // TAG PIPELINE
  // Index s holds the token whose sums are in stage s.
  reg [TAG_STAGES:1] ens_valid_s;
  reg [TAG_W-1:0] ens_tag_s[1:TAG_STAGES];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ens_valid_s <= {TAG_STAGES{1'b0}};
    end else begin
      ens_valid_s <= {ens_valid_s[TAG_STAGES-1:1], sr_valid};
    end
  end

  always @(posedge clk) begin
    ens_tag_s[1] <= ens_tag_s0;
  end

  genvar stage;
  generate
    for (stage = 2; stage <= TAG_STAGES; stage = stage + 1) begin : g_tag
      always @(posedge clk) begin
        ens_tag_s[stage] <= ens_tag_s[stage-1];
      end
    end
  endgenerate

  wire ens_slot_s2 = ens_valid_s[2] && (ens_tag_s[2][TAG_KIND_LSB+:2] == TOK_TILE);
  wire ens_last_s3 = ens_valid_s[3] && (ens_tag_s[3][TAG_KIND_LSB+:2] == TOK_TILE) &&
      ens_tag_s[3][TAG_LAST];
  wire ens_last_s4 = ens_valid_s[4] && (ens_tag_s[4][TAG_KIND_LSB+:2] == TOK_TILE) &&
      ens_tag_s[4][TAG_LAST];
  wire ens_last_s5 = ens_valid_s[5] && (ens_tag_s[5][TAG_KIND_LSB+:2] == TOK_TILE) &&
      ens_tag_s[5][TAG_LAST];
  wire ens_sof_s5 = ens_valid_s[5] && (ens_tag_s[5][TAG_KIND_LSB+:2] == TOK_SOF);
  wire ens_eof_s5 = ens_valid_s[5] && (ens_tag_s[5][TAG_KIND_LSB+:2] == TOK_EOF);

  // FRAME SCORE TERMS
  // Base scores and base minus threshold are taken as the SOF arrives. A
  // tile reads them with its first slot, which always comes before the next
  // SOF can arrive.
  reg [BASE_W-1:0] ens_base_q[0:CLASSES-1];
  reg signed [MARGIN_W-1:0] ens_offset_q[0:CLASSES-1];  // base minus threshold
  reg [CLASS_W-1:0] ens_classes_q;  // class count minus one

  integer pair_cls;
  integer tile_cls;
  integer win_cls;
  integer out_cls;

  genvar term;
  generate
    for (term = 0; term < CLASSES; term = term + 1) begin : g_term
      wire [BASE_W-1:0] base = ens_pay_s0[CTX_BASE_LSB+term*BASE_W+:BASE_W];
      wire [THR_W-1:0] thr = ens_pay_s0[CTX_THR_LSB+term*THR_W+:THR_W];
      wire [MARGIN_W-1:0] base_wide = {{(MARGIN_W - BASE_W) {base[BASE_W-1]}}, base};
      wire [MARGIN_W-1:0] thr_wide = {thr[THR_W-1], thr};

      always @(posedge clk) begin
        if (ens_sof_s0) begin
          ens_base_q[term]   <= base;
          ens_offset_q[term] <= base_wide - thr_wide;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (ens_sof_s0) begin
      ens_classes_q <= ens_pay_s0[CTX_CLASSES_LSB+:CLASS_W];
    end
  end

  // FRAME FIFO
  wire [FR_W-1:0] ens_frame_in;

  assign ens_frame_in[FR_FRAME_LSB+:32]        = ens_pay_s0[CTX_FRAME_LSB+:32];
  assign ens_frame_in[FR_TS_LSB+:64]           = ens_pay_s0[CTX_TS_LSB+:64];
  assign ens_frame_in[FR_MODEL_LSB+:32]        = ens_pay_s0[CTX_MODEL_ID_LSB+:32];
  assign ens_frame_in[FR_TCOUNT_LSB+:TCOUNT_W] = ens_pay_s0[CTX_TCOUNT_LSB+:TCOUNT_W];
  assign ens_frame_in[FR_BANK]                 = ens_pay_s0[CTX_BANK];
  assign ens_frame_in[FR_BANK_VALID]           = ens_pay_s0[CTX_BANK_VALID];
  assign ens_frame_in[FR_INJECTED]             = ens_pay_s0[CTX_INJECTED];
  assign ens_frame_in[FR_HIST_RESET]           = ens_pay_s0[CTX_HIST_RESET];
  assign ens_frame_in[FR_CLR_PERSIST]          = ens_pay_s0[CTX_CLR_PERSIST];
  assign ens_frame_in[FR_RMODE_LSB+:2]         = ens_pay_s0[CTX_RMODE_LSB+:2];
  assign ens_frame_in[FR_K_LSB+:5]             = ens_pay_s0[CTX_K_LSB+:5];
  assign ens_frame_in[FR_N_LSB+:5]             = ens_pay_s0[CTX_N_LSB+:5];
  assign ens_frame_in[FR_TWIDTH_LSB+:8]        = ens_pay_s0[CTX_TWIDTH_LSB+:8];

  wire [FR_W-1:0] ens_frame;
  /* verilator lint_off UNUSEDSIGNAL */
  wire ens_frame_in_ready;  // read by the bound checker
  wire ens_frame_valid;  // read by the bound checker
  wire [FRAME_FIFO_CW-1:0] ens_frame_count;  // read by the bound checker
  /* verilator lint_on UNUSEDSIGNAL */

  hbd_fifo #(
      .WIDTH(FR_W),
      .DEPTH(FRAME_FIFO_DEPTH)
  ) u_frame_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ens_sof_s0),
      .in_ready (ens_frame_in_ready),
      .in_data  (ens_frame_in),
      .out_valid(ens_frame_valid),
      .out_ready(ens_eof_s5),
      .out_data (ens_frame),
      .count    (ens_frame_count)
  );

  // VECTOR FIFO
  // The vector comes with the tile's last slot and leaves with the tile's
  // result five cycles later.
  wire [FTOK_TILE_W-1:0] ens_vec;
  /* verilator lint_off UNUSEDSIGNAL */
  wire ens_vec_in_ready;  // read by the bound checker
  wire ens_vec_valid;  // read by the bound checker
  wire [VEC_FIFO_CW-1:0] ens_vec_count;  // read by the bound checker
  /* verilator lint_on UNUSEDSIGNAL */

  hbd_fifo #(
      .WIDTH(FTOK_TILE_W),
      .DEPTH(VEC_FIFO_DEPTH)
  ) u_vec_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ens_slot_s0 && sr_data[SR_LAST]),
      .in_ready (ens_vec_in_ready),
      .in_data  (ens_pay_s0[FTOK_TILE_W-1:0]),
      .out_valid(ens_vec_valid),
      .out_ready(ens_last_s5),
      .out_data (ens_vec),
      .count    (ens_vec_count)
  );

  // S0 AND S1 CLASS SUMS OF THE SLOT
  wire [CLASSES*SUM_W-1:0] ens_sum_s2;

  hbd_class_sum #(
      .PIXEL_W (PIXEL_W),
      .TILE_MAX(TILE_MAX),
      .LANES   (LANES),
      .TREES   (TREES),
      .DEPTH   (DEPTH)
  ) u_class_sum (
      .clk     (clk),
      .cs_leaf (ens_leaf_s0),
      .cs_class(ens_class_s0),
      .cs_sum  (ens_sum_s2)
  );

  // S2 ACCUMULATE OVER THE TILE
  // The first slot starts from the base score and from base minus
  // threshold, so that the margin needs no further add.
  reg [SCORE_W-1:0] ens_score_s3[0:CLASSES-1];
  reg signed [MARGIN_W-1:0] ens_margin_s3[0:CLASSES-1];
  reg ens_derr_s3;
  reg [CLASS_W-1:0] ens_classes_s3;

  wire ens_first_s2 = ens_tag_s[2][TAG_FIRST];

  generate
    for (term = 0; term < CLASSES; term = term + 1) begin : g_acc
      wire [SUM_W-1:0] sum = ens_sum_s2[term*SUM_W+:SUM_W];
      wire [SCORE_W-1:0] sum_score = {{(SCORE_W - SUM_W) {sum[SUM_W-1]}}, sum};
      wire [MARGIN_W-1:0] sum_margin = {{(MARGIN_W - SUM_W) {sum[SUM_W-1]}}, sum};
      wire [SCORE_W-1:0] base = {
        {(SCORE_W - BASE_W) {ens_base_q[term][BASE_W-1]}}, ens_base_q[term]
      };

      wire [SCORE_W-1:0] score_from = ens_first_s2 ? base : ens_score_s3[term];
      wire [MARGIN_W-1:0] margin_from = ens_first_s2 ? ens_offset_q[term] : ens_margin_s3[term];

      always @(posedge clk) begin
        if (ens_slot_s2) begin
          ens_score_s3[term]  <= score_from + sum_score;
          ens_margin_s3[term] <= margin_from + sum_margin;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (ens_slot_s2) begin
      ens_derr_s3 <= (ens_derr_s3 && !ens_first_s2) || ens_tag_s[2][TAG_DERR];
      if (ens_first_s2) begin
        ens_classes_s3 <= ens_classes_q;
      end
    end
  end

  // S3 CLASS PAIRS
  reg signed [MARGIN_W-1:0] ens_low_margin_s4;  // classes 0 and 1
  reg ens_low_class_s4;
  reg signed [MARGIN_W-1:0] ens_high_margin_s4;  // classes 2 and 3
  reg ens_high_class_s4;
  reg ens_high_used_s4;
  reg [SCORE_W-1:0] ens_score_s4[0:CLASSES-1];
  reg ens_derr_s4;

  wire ens_pick1_s3 = (ens_classes_s3 >= 2'd1) && (ens_margin_s3[1] > ens_margin_s3[0]);
  wire ens_pick3_s3 = (ens_classes_s3 == 2'd3) && (ens_margin_s3[3] > ens_margin_s3[2]);

  always @(posedge clk) begin
    if (ens_last_s3) begin
      ens_low_margin_s4  <= ens_pick1_s3 ? ens_margin_s3[1] : ens_margin_s3[0];
      ens_low_class_s4   <= ens_pick1_s3;
      ens_high_margin_s4 <= ens_pick3_s3 ? ens_margin_s3[3] : ens_margin_s3[2];
      ens_high_class_s4  <= ens_pick3_s3;
      ens_high_used_s4   <= (ens_classes_s3 >= 2'd2);
      for (pair_cls = 0; pair_cls < CLASSES; pair_cls = pair_cls + 1) begin
        ens_score_s4[pair_cls] <= ens_score_s3[pair_cls];
      end
      ens_derr_s4 <= ens_derr_s3;
    end
  end

  // S4 TILE WINNER
  reg signed [MARGIN_W-1:0] ens_tile_margin_s5;
  reg [CLASS_W-1:0] ens_tile_class_s5;
  reg [SCORE_W-1:0] ens_tile_score_s5[0:CLASSES-1];
  reg ens_tile_derr_s5;

  wire ens_pick_high_s4 = ens_high_used_s4 && (ens_high_margin_s4 > ens_low_margin_s4);

  always @(posedge clk) begin
    if (ens_last_s4) begin
      ens_tile_margin_s5 <= ens_pick_high_s4 ? ens_high_margin_s4 : ens_low_margin_s4;
      ens_tile_class_s5  <= ens_pick_high_s4 ? {1'b1, ens_high_class_s4} : {1'b0, ens_low_class_s4};
      for (tile_cls = 0; tile_cls < CLASSES; tile_cls = tile_cls + 1) begin
        ens_tile_score_s5[tile_cls] <= ens_score_s4[tile_cls];
      end
      ens_tile_derr_s5 <= ens_derr_s4;
    end
  end

  // S5 FRAME WINNER
  // Tiles arrive in index order, so only a strictly larger margin replaces
  // the running winner and a tie stays with the lower tile.
  reg ens_win_valid_q;
  reg ens_frame_derr_q;
  reg signed [MARGIN_W-1:0] ens_win_margin_q;
  reg [CLASS_W-1:0] ens_win_class_q;
  reg [TILE_IDX_W-1:0] ens_win_tile_q;
  reg [SCORE_W-1:0] ens_win_score_q[0:CLASSES-1];
  reg [FTOK_TILE_W-1:0] ens_win_vec_q;

  wire ens_win_take = ens_last_s5 && (!ens_win_valid_q || (ens_tile_margin_s5 > ens_win_margin_q));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ens_win_valid_q  <= 1'b0;
      ens_frame_derr_q <= 1'b0;
    end else if (ens_sof_s5) begin
      ens_win_valid_q  <= 1'b0;
      ens_frame_derr_q <= 1'b0;
    end else if (ens_last_s5) begin
      ens_win_valid_q  <= 1'b1;
      ens_frame_derr_q <= ens_frame_derr_q || ens_tile_derr_s5;
    end
  end

  always @(posedge clk) begin
    if (ens_win_take) begin
      ens_win_margin_q <= ens_tile_margin_s5;
      ens_win_class_q  <= ens_tile_class_s5;
      ens_win_tile_q   <= ens_tag_s[5][TAG_TILE_LSB+:TILE_IDX_W];
      for (win_cls = 0; win_cls < CLASSES; win_cls = win_cls + 1) begin
        ens_win_score_q[win_cls] <= ens_tile_score_s5[win_cls];
      end
      ens_win_vec_q <= ens_vec;
    end
  end

  // S5 DECISION
  wire                    ens_accepted = ens_tag_s[5][TAG_EOF_LSB+EOF_ACCEPTED];
  wire                    ens_bank = ens_frame[FR_BANK];
  wire                    ens_bank_valid = ens_frame[FR_BANK_VALID];
  wire                    ens_corrupt = ms_bank_corrupt[ens_bank];
  wire                    ens_valid = ens_bank_valid && !ens_corrupt && !ens_frame_derr_q;
  wire                    ens_hit = ens_win_valid_q && !ens_win_margin_q[MARGIN_W-1];
  wire    [          4:0] ens_k = ens_frame[FR_K_LSB+:5];
  wire    [          4:0] ens_n = ens_frame[FR_N_LSB+:5];

  // The history keeps the 15 decided frames before this one, bit 0 the
  // latest. A clear-persistence frame empties it as its SOF passes, so the
  // clear holds even when the frame is discarded later.
  reg     [PERSIST_W-2:0] ens_hist_q;
  wire    [PERSIST_W-1:0] ens_hist_next = {ens_hist_q, ens_hit && ens_valid};
  reg     [PERSIST_W-1:0] ens_window;

  integer                 bit_index;
  always @* begin
    for (bit_index = 0; bit_index < PERSIST_W; bit_index = bit_index + 1) begin
      ens_window[bit_index] = (bit_index < ens_n);
    end
  end

  wire [PERSIST_W-1:0] ens_hist_kept = ens_hist_next & ens_window;

  function [PERSIST_CNT_W-1:0] count_ones;
    input [PERSIST_W-1:0] bits;
    reg [PERSIST_CNT_W-1:0] part[0:PERSIST_W-1];
    integer width;
    integer index;
    begin
      for (index = 0; index < PERSIST_W; index = index + 1) begin
        part[index] = {{(PERSIST_CNT_W - 1) {1'b0}}, bits[index]};
      end
      for (width = PERSIST_W; width > 1; width = width >> 1) begin
        for (index = 0; index < (width >> 1); index = index + 1) begin
          part[index] = part[2*index] + part[2*index+1];
        end
      end
      count_ones = part[0];
    end
  endfunction

  wire ens_trigger = ens_hit && ens_valid && (count_ones(ens_hist_kept) >= ens_k);
  wire ens_decide = ens_eof_s5 && ens_accepted;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ens_hist_q <= {(PERSIST_W - 1) {1'b0}};
    end else if (ens_sof_s5 && ens_frame[FR_CLR_PERSIST]) begin
      ens_hist_q <= {(PERSIST_W - 1) {1'b0}};
    end else if (ens_decide) begin
      ens_hist_q <= ens_hist_next[PERSIST_W-2:0];
    end
  end

  // RESULT
  wire [7:0] ens_tile_flags;
  wire [7:0] ens_frame_flags;

  assign ens_tile_flags[RF_INJECTED]     = ens_frame[FR_INJECTED];
  assign ens_tile_flags[RF_INVALID]      = ens_tile_derr_s5 || !ens_bank_valid;
  assign ens_tile_flags[RF_HIT]          = !ens_tile_margin_s5[MARGIN_W-1];
  assign ens_tile_flags[RF_TRIGGER]      = 1'b0;
  assign ens_tile_flags[RF_HIST_RESET]   = ens_frame[FR_HIST_RESET];
  assign ens_tile_flags[RF_CLR_PERSIST]  = ens_frame[FR_CLR_PERSIST];
  assign ens_tile_flags[RF_DERR]         = ens_tile_derr_s5;
  assign ens_tile_flags[RF_NO_MODEL]     = !ens_bank_valid;

  assign ens_frame_flags[RF_INJECTED]    = ens_frame[FR_INJECTED];
  assign ens_frame_flags[RF_INVALID]     = !ens_valid;
  assign ens_frame_flags[RF_HIT]         = ens_hit;
  assign ens_frame_flags[RF_TRIGGER]     = ens_trigger;
  assign ens_frame_flags[RF_HIST_RESET]  = ens_frame[FR_HIST_RESET];
  assign ens_frame_flags[RF_CLR_PERSIST] = ens_frame[FR_CLR_PERSIST];
  assign ens_frame_flags[RF_DERR]        = ens_frame_derr_q;
  assign ens_frame_flags[RF_NO_MODEL]    = !ens_bank_valid;

  reg [ER_W-1:0] ens_result;

  always @* begin
    ens_result = {ER_W{1'b0}};
    ens_result[ER_FRAME_LSB+:32] = ens_frame[FR_FRAME_LSB+:32];
    ens_result[ER_TS_LSB+:64] = ens_frame[FR_TS_LSB+:64];
    ens_result[ER_MODEL_LSB+:32] = ens_frame[FR_MODEL_LSB+:32];
    ens_result[ER_TCOUNT_LSB+:TCOUNT_W] = ens_frame[FR_TCOUNT_LSB+:TCOUNT_W];
    ens_result[ER_BANK] = ens_bank;
    ens_result[ER_RMODE_LSB+:2] = ens_frame[FR_RMODE_LSB+:2];
    if (ens_eof_s5) begin
      ens_result[ER_TILE_LSB+:TILE_IDX_W] = ens_win_tile_q;
      ens_result[ER_CLASS_LSB+:CLASS_W] = ens_win_class_q;
      ens_result[ER_FLAGS_LSB+:8] = ens_frame_flags;
      ens_result[ER_FFLAGS_LSB+:FEATURES] = ens_win_vec_q[FTOK_FLAGS_LSB+:FEATURES];
      ens_result[ER_PHIST_LSB+:PERSIST_W] = ens_hist_kept;
      for (out_cls = 0; out_cls < CLASSES; out_cls = out_cls + 1) begin
        ens_result[ER_SCORE_LSB+out_cls*SCORE_W+:SCORE_W] = ens_win_score_q[out_cls];
      end
      ens_result[ER_VEC_LSB+:FVEC_W] = ens_win_vec_q[FTOK_VEC_LSB+:FVEC_W];
    end else begin
      ens_result[ER_TILE_LSB+:TILE_IDX_W] = ens_tag_s[5][TAG_TILE_LSB+:TILE_IDX_W];
      ens_result[ER_CLASS_LSB+:CLASS_W] = ens_tile_class_s5;
      ens_result[ER_FLAGS_LSB+:8] = ens_tile_flags;
      ens_result[ER_FFLAGS_LSB+:FEATURES] = ens_vec[FTOK_FLAGS_LSB+:FEATURES];
      for (out_cls = 0; out_cls < CLASSES; out_cls = out_cls + 1) begin
        ens_result[ER_SCORE_LSB+out_cls*SCORE_W+:SCORE_W] = ens_tile_score_s5[out_cls];
      end
      ens_result[ER_VEC_LSB+:FVEC_W] = ens_vec[FTOK_VEC_LSB+:FVEC_W];
    end
  end

  reg            er_valid_q;
  reg            er_kind_q;
  reg [ER_W-1:0] er_data_q;
  reg            dec_valid_q;
  reg            dec_trigger_q;
  reg            dec_injected_q;
  reg [     7:0] dec_trig_width_q;
  reg            ens_eof_valid_q;
  reg            ens_eof_injected_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      er_valid_q      <= 1'b0;
      dec_valid_q     <= 1'b0;
      ens_eof_valid_q <= 1'b0;
    end else begin
      er_valid_q      <= ens_last_s5 || ens_decide;
      dec_valid_q     <= ens_decide;
      ens_eof_valid_q <= ens_eof_s5;
    end
  end

  always @(posedge clk) begin
    if (ens_last_s5 || ens_decide) begin
      er_kind_q <= ens_eof_s5 ? ER_FRAME : ER_TILE;
      er_data_q <= ens_result;
    end
    if (ens_eof_s5) begin
      dec_trigger_q      <= ens_trigger;
      dec_injected_q     <= ens_frame[FR_INJECTED];
      dec_trig_width_q   <= ens_frame[FR_TWIDTH_LSB+:8];
      ens_eof_injected_q <= ens_tag_s[5][TAG_EOF_LSB+EOF_INJECTED];
    end
  end

  assign er_valid = er_valid_q;
  assign er_kind = er_kind_q;
  assign er_data = er_data_q;
  assign dec_valid = dec_valid_q;
  assign dec_trigger = dec_trigger_q;
  assign dec_injected = dec_injected_q;
  assign dec_trig_width = dec_trig_width_q;
  assign ens_eof_valid = ens_eof_valid_q;
  assign ens_eof_injected = ens_eof_injected_q;
  assign ev_decision = dec_valid_q;

endmodule
