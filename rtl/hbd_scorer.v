// Feature queue, lockstep slot issue and the tree lanes.
module hbd_scorer #(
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
    ft_tile,
    ft_data,
    inj_valid,
    inj_ready,
    inj_kind,
    inj_tile,
    inj_data,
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
    mnt_rsp_rdata,
    sr_valid,
    sr_data,
    sr_eof_valid,
    sr_eof_bank,
    sr_eof_bank_valid,
    sc_ecc_corr_cnt,
    sc_ecc_uncorr_cnt,
    sc_derr_valid,
    sc_derr_bank
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hbd_params.vh"  // shared definitions, most of them unused here
  `include "hbd_score.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer STAGES = 3 * LEVELS;  // issue register to leaf result
  localparam integer PREFIX_W = SLOT_W + 1;
  localparam integer QUEUE_DEPTH = TILES_X_MAX + 2;  // a band of vectors and two control tokens
  localparam integer QUEUE_CW = $clog2(QUEUE_DEPTH + 1);
  localparam integer QTOK_W = 2 + TILE_IDX_W + FTOK_W;
  localparam integer CTX_FIFO_DEPTH = 4;
  localparam integer CTX_FIFO_CW = $clog2(CTX_FIFO_DEPTH + 1);
  localparam integer SLOT_LAST_INT = SLOTS - 1;
  localparam [SLOT_W-1:0] SLOT_LAST = SLOT_LAST_INT[SLOT_W-1:0];

  // Job tag carried beside the lanes
  localparam integer TAG_KIND_LSB = 0;
  localparam integer TAG_FIRST = 2;
  localparam integer TAG_LAST = 3;
  localparam integer TAG_BANK = 4;
  localparam integer TAG_BANK_VALID = 5;
  localparam integer TAG_TILE_LSB = 6;
  localparam integer TAG_EOF_LSB = TAG_TILE_LSB + TILE_IDX_W;
  localparam integer TAG_SLOT_LSB = TAG_EOF_LSB + EOF_W;
  localparam integer TAG_W = TAG_SLOT_LSB + SLOT_W;

  input clk;
  input rst_n;

  // FEATURE AND INJECTOR STREAMS
  input ft_valid;
  input [1:0] ft_kind;
  input [TILE_IDX_W-1:0] ft_tile;
  input [FTOK_W-1:0] ft_data;
  input inj_valid;
  output inj_ready;
  input [1:0] inj_kind;
  input [TILE_IDX_W-1:0] inj_tile;
  input [FTOK_W-1:0] inj_data;

  // MAINTENANCE PORT
  input mnt_req_valid;
  output mnt_req_ready;
  input mnt_req_write;
  input [LEVEL_W-1:0] mnt_req_level;
  input [GROUP_W-1:0] mnt_req_group;
  input [3:0] mnt_req_mask;
  input [MEM_AW-1:0] mnt_req_addr;
  input [4*CODE_W-1:0] mnt_req_wdata;
  output mnt_req_done;  // a taken request reached the memories
  output mnt_rsp_valid;
  output [CODE_W-1:0] mnt_rsp_rdata;

  // SLOT RESULTS
  output sr_valid;
  output [SR_W-1:0] sr_data;
  output sr_eof_valid;
  output sr_eof_bank;
  output sr_eof_bank_valid;
  output [LANE_W:0] sc_ecc_corr_cnt;
  output [LANE_W:0] sc_ecc_uncorr_cnt;
  output sc_derr_valid;
  output sc_derr_bank;

  // FEATURE QUEUE
  // The two streams never overlap. The feature stream has no flow control,
  // so the injector is held off in any cycle that carries a feature token.
  wire q_in_valid = ft_valid | inj_valid;
  wire q_in_ready;
  wire [QTOK_W-1:0] q_in_ft = {ft_data, ft_tile, ft_kind};
  wire [QTOK_W-1:0] q_in_inj = {inj_data, inj_tile, inj_kind};
  wire [QTOK_W-1:0] q_in_data = ft_valid ? q_in_ft : q_in_inj;
  wire q_out_valid;
  wire q_out_ready;
  wire [QTOK_W-1:0] q_out_data;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [QUEUE_CW-1:0] q_count;  // read by the bound checker
  /* verilator lint_on UNUSEDSIGNAL */

  assign inj_ready = q_in_ready & ~ft_valid;

  hbd_fifo #(
      .WIDTH(QTOK_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (q_in_valid),
      .in_ready (q_in_ready),
      .in_data  (q_in_data),
      .out_valid(q_out_valid),
      .out_ready(q_out_ready),
      .out_data (q_out_data),
      .count    (q_count)
  );

  wire [           1:0] sc_head_kind = q_out_data[1:0];
  wire [TILE_IDX_W-1:0] sc_head_tile = q_out_data[2+:TILE_IDX_W];
  wire [    FTOK_W-1:0] sc_head_data = q_out_data[2+TILE_IDX_W+:FTOK_W];

  // ISSUE
  // A tile token stays at the queue head for its SLOTS issue cycles and a
  // control token for one.
  reg  [    SLOT_W-1:0] sc_slot_q;
  reg                   sc_bank_q;
  reg                   sc_bank_valid_q;

  wire                  sc_issue_slot = q_out_valid && (sc_head_kind == TOK_TILE);
  wire                  sc_issue_sof = q_out_valid && (sc_head_kind == TOK_SOF);
  wire                  sc_slot_last = (sc_slot_q == SLOT_LAST);

  assign q_out_ready = q_out_valid && (!sc_issue_slot || sc_slot_last);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sc_slot_q       <= {SLOT_W{1'b0}};
      sc_bank_q       <= 1'b0;
      sc_bank_valid_q <= 1'b0;
    end else begin
      if (sc_issue_slot) begin
        sc_slot_q <= sc_slot_last ? {SLOT_W{1'b0}} : sc_slot_q + 1'b1;
      end
      if (sc_issue_sof) begin
        sc_bank_q       <= sc_head_data[CTX_BANK];
        sc_bank_valid_q <= sc_head_data[CTX_BANK_VALID];
      end
    end
  end

  wire [TAG_W-1:0] sc_issue_tag;

  assign sc_issue_tag[TAG_KIND_LSB+:2]          = sc_head_kind;
  assign sc_issue_tag[TAG_FIRST]                = sc_issue_slot && (sc_slot_q == {SLOT_W{1'b0}});
  assign sc_issue_tag[TAG_LAST]                 = sc_issue_slot && sc_slot_last;
  assign sc_issue_tag[TAG_BANK]                 = sc_bank_q;
  assign sc_issue_tag[TAG_BANK_VALID]           = sc_bank_valid_q;
  assign sc_issue_tag[TAG_TILE_LSB+:TILE_IDX_W] = sc_head_tile;
  assign sc_issue_tag[TAG_EOF_LSB+:EOF_W]       = sc_head_data[EOF_W-1:0];
  assign sc_issue_tag[TAG_SLOT_LSB+:SLOT_W]     = sc_slot_q;

  // TAG PIPELINE
  reg [STAGES-1:0] sc_valid_s;
  reg [ TAG_W-1:0] sc_tag_s   [0:STAGES-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sc_valid_s <= {STAGES{1'b0}};
    end else begin
      sc_valid_s <= {sc_valid_s[STAGES-2:0], q_out_valid};
    end
  end

  always @(posedge clk) begin
    sc_tag_s[0] <= sc_issue_tag;
  end

  genvar stage;
  generate
    for (stage = 1; stage < STAGES; stage = stage + 1) begin : g_tag
      always @(posedge clk) begin
        sc_tag_s[stage] <= sc_tag_s[stage-1];
      end
    end
  endgenerate

  // Stage p holds a slot job when its tag is a tile token
  wire [STAGES-1:0] sc_job_s;

  generate
    for (stage = 0; stage < STAGES; stage = stage + 1) begin : g_job
      assign sc_job_s[stage] = sc_valid_s[stage] && (sc_tag_s[stage][TAG_KIND_LSB+:2] == TOK_TILE);
    end
  endgenerate

  // LEVEL GROUP READS
  // Group d reads its memory in stage 3d. The lanes register their own copy
  // of the read enable and {bank, slot} prefix, so they are driven one stage
  // early, from the issue values for group 0 and from stage 3d - 1 for the
  // others.
  wire [         LEVELS-1:0] sc_read;  // lane reads in this cycle
  wire [         LEVELS-1:0] sc_read_next;
  wire [LEVELS*PREFIX_W-1:0] sc_prefix_next;
  wire                       sc_model_next = sc_tag_s[3*DEPTH-1][TAG_BANK_VALID];

  assign sc_read_next[0] = sc_issue_slot;
  assign sc_prefix_next[0+:PREFIX_W] = {sc_bank_q, sc_slot_q};

  genvar level;
  generate
    for (level = 0; level < LEVELS; level = level + 1) begin : g_read
      assign sc_read[level] = sc_job_s[3*level];

      if (level > 0) begin : g_next
        assign sc_read_next[level] = sc_job_s[3*level-1];
        assign sc_prefix_next[level*PREFIX_W+:PREFIX_W] = {
          sc_tag_s[3*level-1][TAG_BANK], sc_tag_s[3*level-1][TAG_SLOT_LSB+:SLOT_W]
        };
      end
    end
  endgenerate

  // VECTOR REGISTERS
  // Group d takes the tile's vector from group d - 1 when the tile's first
  // slot is in its stage 3d + 1, one cycle before its compare. Tiles are at
  // least four slots long, so the source still holds the same tile then.
  // Group 0 copies from the queue head, which keeps the tile until its last
  // slot issues. Each group has its own register, and they are joined in a
  // flat bus so that synthesis never sees an array it could map to memory.
  wire [LEVELS*FTOK_TILE_W-1:0] sc_vec_chain;
  wire [      DEPTH*FVEC_W-1:0] sc_vec_lanes;
  wire [            LEVELS-1:0] sc_vec_load;

  generate
    for (level = 0; level < LEVELS; level = level + 1) begin : g_vec
      wire [FTOK_TILE_W-1:0] source;
      reg  [FTOK_TILE_W-1:0] sc_vec_q;

      if (level == 0) begin : g_head
        assign source = sc_head_data[FTOK_TILE_W-1:0];
      end else begin : g_chain
        assign source = sc_vec_chain[(level-1)*FTOK_TILE_W+:FTOK_TILE_W];
      end

      assign sc_vec_load[level] = sc_job_s[3*level+1] && sc_tag_s[3*level+1][TAG_FIRST];

      always @(posedge clk) begin
        if (sc_vec_load[level]) begin
          sc_vec_q <= source;
        end
      end

      assign sc_vec_chain[level*FTOK_TILE_W+:FTOK_TILE_W] = sc_vec_q;

      if (level < DEPTH) begin : g_lanes
        assign sc_vec_lanes[level*FVEC_W+:FVEC_W] = sc_vec_q[FTOK_VEC_LSB+:FVEC_W];
      end
    end
  endgenerate

  // MAINTENANCE QUEUE
  // A taken request waits in a two-entry skid buffer, so ready is a register
  // and never depends on the request. The head goes to a copy in every lane,
  // and each copy makes the access in the first cycle in which its level has
  // no lane read. The reference copy here decides the same from the same
  // registers and moves the head on.
  localparam [LEVELS-1:0] LEVEL_ONE = 1;

  wire [LANES-1:0] sc_mnt_req_lanes;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_mnt_lanes
      localparam integer GROUP = lane >> 2;
      localparam [GROUP_W-1:0] GROUP_ID = GROUP[GROUP_W-1:0];

      assign sc_mnt_req_lanes[lane] = (mnt_req_group == GROUP_ID) && mnt_req_mask[lane&3];
    end
  endgenerate

  reg                 sc_mnt_head_valid;
  reg                 sc_mnt_head_write;
  reg  [ LEVEL_W-1:0] sc_mnt_head_level;
  reg  [   LANES-1:0] sc_mnt_head_lanes;
  reg  [  MEM_AW-1:0] sc_mnt_head_addr;
  reg  [4*CODE_W-1:0] sc_mnt_head_wdata;
  reg                 sc_mnt_spare_valid;
  reg                 sc_mnt_spare_write;
  reg  [ LEVEL_W-1:0] sc_mnt_spare_level;
  reg  [   LANES-1:0] sc_mnt_spare_lanes;
  reg  [  MEM_AW-1:0] sc_mnt_spare_addr;
  reg  [4*CODE_W-1:0] sc_mnt_spare_wdata;

  // Reference copy
  reg                 sc_mnt_valid_s0;
  reg                 sc_mnt_write_s0;
  reg  [  LEVELS-1:0] sc_mnt_level_s0;  // one-hot

  wire                sc_mnt_made = sc_mnt_valid_s0 && (|(sc_mnt_level_s0 & ~sc_read));
  wire                sc_mnt_take = !sc_mnt_valid_s0 || sc_mnt_made;
  wire                sc_mnt_head_free = !sc_mnt_head_valid || sc_mnt_take;
  wire                sc_mnt_accept = mnt_req_valid && mnt_req_ready;

  assign mnt_req_ready = !sc_mnt_spare_valid;
  assign mnt_req_done  = sc_mnt_made;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sc_mnt_head_valid  <= 1'b0;
      sc_mnt_spare_valid <= 1'b0;
      sc_mnt_valid_s0    <= 1'b0;
      sc_mnt_write_s0    <= 1'b0;
      sc_mnt_level_s0    <= {LEVELS{1'b0}};
    end else begin
      if (sc_mnt_head_free) begin
        sc_mnt_head_valid  <= sc_mnt_spare_valid || sc_mnt_accept;
        sc_mnt_spare_valid <= 1'b0;
      end else begin
        sc_mnt_spare_valid <= sc_mnt_spare_valid || sc_mnt_accept;
      end
      if (sc_mnt_take) begin
        sc_mnt_valid_s0 <= sc_mnt_head_valid;
        sc_mnt_write_s0 <= sc_mnt_head_write;
        sc_mnt_level_s0 <= LEVEL_ONE << sc_mnt_head_level;
      end
    end
  end

  // The spare is only ever full while the head waits, so a request that
  // finds the head free goes straight to it.
  always @(posedge clk) begin
    if (sc_mnt_head_free && sc_mnt_spare_valid) begin
      sc_mnt_head_write <= sc_mnt_spare_write;
      sc_mnt_head_level <= sc_mnt_spare_level;
      sc_mnt_head_lanes <= sc_mnt_spare_lanes;
      sc_mnt_head_addr  <= sc_mnt_spare_addr;
      sc_mnt_head_wdata <= sc_mnt_spare_wdata;
    end else if (sc_mnt_head_free && sc_mnt_accept) begin
      sc_mnt_head_write <= mnt_req_write;
      sc_mnt_head_level <= mnt_req_level;
      sc_mnt_head_lanes <= sc_mnt_req_lanes;
      sc_mnt_head_addr  <= mnt_req_addr;
      sc_mnt_head_wdata <= mnt_req_wdata;
    end
    if (!sc_mnt_head_free && sc_mnt_accept) begin
      sc_mnt_spare_write <= mnt_req_write;
      sc_mnt_spare_level <= mnt_req_level;
      sc_mnt_spare_lanes <= sc_mnt_req_lanes;
      sc_mnt_spare_addr  <= mnt_req_addr;
      sc_mnt_spare_wdata <= mnt_req_wdata;
    end
  end

  // LANES
  wire [       LANES*LEAF_W-1:0] sc_leaf;
  wire [      LANES*CLASS_W-1:0] sc_class;
  wire [              LANES-1:0] sc_corr;
  wire [              LANES-1:0] sc_uncorr;
  wire [LANES*LEVELS*CODE_W-1:0] sc_mnt_rdata;
  wire [       LANES*LEVELS-1:0] sc_mnt_rsel;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [   LANES*(LEVELS+3)-1:0] sc_mnt_copy;  // read by the bound checker
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      localparam integer WORD = lane & 3;

      hbd_tree_lane #(
          .PIXEL_W (PIXEL_W),
          .TILE_MAX(TILE_MAX),
          .LANES   (LANES),
          .TREES   (TREES),
          .DEPTH   (DEPTH)
      ) u_lane (
          .clk           (clk),
          .rst_n         (rst_n),
          .ln_read_next  (sc_read_next),
          .ln_prefix_next(sc_prefix_next),
          .ln_model_next (sc_model_next),
          .ln_vec        (sc_vec_lanes),
          .ln_leaf       (sc_leaf[lane*LEAF_W+:LEAF_W]),
          .ln_class      (sc_class[lane*CLASS_W+:CLASS_W]),
          .ln_corr       (sc_corr[lane]),
          .ln_uncorr     (sc_uncorr[lane]),
          .mnt_head_valid(sc_mnt_head_valid),
          .mnt_head_write(sc_mnt_head_write),
          .mnt_head_level(sc_mnt_head_level),
          .mnt_head_hit  (sc_mnt_head_lanes[lane]),
          .mnt_head_addr (sc_mnt_head_addr),
          .mnt_head_wdata(sc_mnt_head_wdata[WORD*CODE_W+:CODE_W]),
          .mnt_rdata     (sc_mnt_rdata[lane*LEVELS*CODE_W+:LEVELS*CODE_W]),
          .mnt_rsel      (sc_mnt_rsel[lane*LEVELS+:LEVELS]),
          .mnt_copy      (sc_mnt_copy[lane*(LEVELS+3)+:LEVELS+3])
      );
    end
  endgenerate

  // MAINTENANCE READ RESPONSE
  // Each group of four lanes registers the word that its own lanes read,
  // and the group registers are then combined. A lane that made no read
  // selects nothing, so both steps are plain OR trees.
  localparam integer GROUP_WORDS = 4 * LEVELS;

  function [CODE_W-1:0] pick_word;
    input [GROUP_WORDS*CODE_W-1:0] words;
    input [GROUP_WORDS-1:0] sel;
    integer index;
    begin
      pick_word = {CODE_W{1'b0}};
      for (index = 0; index < GROUP_WORDS; index = index + 1) begin
        pick_word = pick_word | (words[index*CODE_W+:CODE_W] & {CODE_W{sel[index]}});
      end
    end
  endfunction

  wire [GROUPS*CODE_W-1:0] sc_rsp_group_s2;

  genvar group;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_rsp_group
      reg [CODE_W-1:0] rdata_q;

      always @(posedge clk) begin
        rdata_q <= pick_word(
            sc_mnt_rdata[group*GROUP_WORDS*CODE_W+:GROUP_WORDS*CODE_W],
            sc_mnt_rsel[group*GROUP_WORDS+:GROUP_WORDS]
        );
      end

      assign sc_rsp_group_s2[group*CODE_W+:CODE_W] = rdata_q;
    end
  endgenerate

  reg              sc_rsp_valid_s1;
  reg              sc_rsp_valid_s2;
  reg              sc_rsp_valid_s3;
  reg [CODE_W-1:0] sc_rsp_rdata_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sc_rsp_valid_s1 <= 1'b0;
      sc_rsp_valid_s2 <= 1'b0;
      sc_rsp_valid_s3 <= 1'b0;
    end else begin
      sc_rsp_valid_s1 <= sc_mnt_made && !sc_mnt_write_s0;
      sc_rsp_valid_s2 <= sc_rsp_valid_s1;
      sc_rsp_valid_s3 <= sc_rsp_valid_s2;
    end
  end

  integer rsp_group;
  reg [CODE_W-1:0] sc_rsp_mux_s2;

  always @* begin
    sc_rsp_mux_s2 = {CODE_W{1'b0}};
    for (rsp_group = 0; rsp_group < GROUPS; rsp_group = rsp_group + 1) begin
      sc_rsp_mux_s2 = sc_rsp_mux_s2 | sc_rsp_group_s2[rsp_group*CODE_W+:CODE_W];
    end
  end

  always @(posedge clk) begin
    if (sc_rsp_valid_s2) begin
      sc_rsp_rdata_s3 <= sc_rsp_mux_s2;
    end
  end

  assign mnt_rsp_valid = sc_rsp_valid_s3;
  assign mnt_rsp_rdata = sc_rsp_rdata_s3;

  // FRAME CONTEXT FIFO
  // The SOF token leaves the queue at issue and its context waits here
  // until the token reaches the end of the lanes.
  localparam integer OUT = STAGES - 1;

  wire [TAG_W-1:0] sc_out_tag = sc_tag_s[OUT];
  wire sc_out_valid = sc_valid_s[OUT];
  wire sc_out_slot = sc_job_s[OUT];
  wire sc_out_sof = sc_out_valid && (sc_out_tag[TAG_KIND_LSB+:2] == TOK_SOF);
  wire sc_out_eof = sc_out_valid && (sc_out_tag[TAG_KIND_LSB+:2] == TOK_EOF);

  wire [CTX_W-1:0] ctx_out_data;
  /* verilator lint_off UNUSEDSIGNAL */
  wire ctx_in_ready;  // read by the bound checker
  wire ctx_out_valid;  // read by the bound checker
  wire [CTX_FIFO_CW-1:0] ctx_count;  // read by the bound checker
  /* verilator lint_on UNUSEDSIGNAL */

  hbd_fifo #(
      .WIDTH(CTX_W),
      .DEPTH(CTX_FIFO_DEPTH)
  ) u_ctx_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (sc_issue_sof),
      .in_ready (ctx_in_ready),
      .in_data  (sc_head_data[CTX_W-1:0]),
      .out_valid(ctx_out_valid),
      .out_ready(sc_out_sof),
      .out_data (ctx_out_data),
      .count    (ctx_count)
  );

  // SLOT RESULT
  // The lanes zero the leaves and drop the ECC events of a frame without a
  // bank.
  wire sc_pay_load = sc_out_sof || sc_out_eof || (sc_out_slot && sc_out_tag[TAG_LAST]);

  function [LANE_W:0] count_ones;
    input [LANES-1:0] bits;
    reg [LANE_W:0] part[0:LANES-1];
    integer width;
    integer index;
    begin
      for (index = 0; index < LANES; index = index + 1) begin
        part[index] = {{LANE_W{1'b0}}, bits[index]};
      end
      for (width = LANES; width > 1; width = width >> 1) begin
        for (index = 0; index < (width >> 1); index = index + 1) begin
          part[index] = part[2*index] + part[2*index+1];
        end
      end
      count_ones = part[0];
    end
  endfunction

  reg [FTOK_W-1:0] sc_pay_next;

  always @* begin
    sc_pay_next = {FTOK_W{1'b0}};
    if (sc_out_sof) begin
      sc_pay_next[CTX_W-1:0] = ctx_out_data;
    end else if (sc_out_eof) begin
      sc_pay_next[EOF_W-1:0] = sc_out_tag[TAG_EOF_LSB+:EOF_W];
    end else begin
      sc_pay_next[FTOK_TILE_W-1:0] = sc_vec_chain[DEPTH*FTOK_TILE_W+:FTOK_TILE_W];
    end
  end

  reg                     sr_valid_q;
  reg [              1:0] sr_kind_q;
  reg                     sr_first_q;
  reg                     sr_last_q;
  reg                     sr_derr_q;
  reg [   TILE_IDX_W-1:0] sr_tile_q;
  reg [ LANES*LEAF_W-1:0] sr_leaf_q;
  reg [LANES*CLASS_W-1:0] sr_class_q;
  reg [       FTOK_W-1:0] sr_pay_q;
  reg                     sr_eof_valid_q;
  reg                     sr_eof_bank_q;
  reg                     sr_eof_bank_valid_q;
  reg [         LANE_W:0] sc_corr_cnt_q;
  reg [         LANE_W:0] sc_uncorr_cnt_q;
  reg                     sc_derr_valid_q;
  reg                     sc_derr_bank_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sr_valid_q      <= 1'b0;
      sr_eof_valid_q  <= 1'b0;
      sc_corr_cnt_q   <= {(LANE_W + 1) {1'b0}};
      sc_uncorr_cnt_q <= {(LANE_W + 1) {1'b0}};
      sc_derr_valid_q <= 1'b0;
    end else begin
      sr_valid_q      <= sc_out_valid;
      sr_eof_valid_q  <= sc_out_eof;
      sc_corr_cnt_q   <= count_ones(sc_corr);
      sc_uncorr_cnt_q <= count_ones(sc_uncorr);
      sc_derr_valid_q <= |sc_uncorr;
    end
  end

  always @(posedge clk) begin
    sr_kind_q           <= sc_out_tag[TAG_KIND_LSB+:2];
    sr_first_q          <= sc_out_tag[TAG_FIRST];
    sr_last_q           <= sc_out_tag[TAG_LAST];
    sr_derr_q           <= |sc_uncorr;
    sr_tile_q           <= sc_out_tag[TAG_TILE_LSB+:TILE_IDX_W];
    sr_leaf_q           <= sc_leaf;
    sr_class_q          <= sc_class;
    sr_eof_bank_q       <= sc_out_tag[TAG_EOF_LSB+EOF_BANK];
    sr_eof_bank_valid_q <= sc_out_tag[TAG_EOF_LSB+EOF_BANK_VALID];
    sc_derr_bank_q      <= sc_out_tag[TAG_BANK];
    if (sc_pay_load) begin
      sr_pay_q <= sc_pay_next;
    end
  end

  assign sr_valid = sr_valid_q;
  assign sr_data = {
    sr_pay_q, sr_class_q, sr_leaf_q, sr_tile_q, sr_derr_q, sr_last_q, sr_first_q, sr_kind_q
  };
  assign sr_eof_valid = sr_eof_valid_q;
  assign sr_eof_bank = sr_eof_bank_q;
  assign sr_eof_bank_valid = sr_eof_bank_valid_q;
  assign sc_ecc_corr_cnt = sc_corr_cnt_q;
  assign sc_ecc_uncorr_cnt = sc_uncorr_cnt_q;
  assign sc_derr_valid = sc_derr_valid_q;
  assign sc_derr_bank = sc_derr_bank_q;

endmodule
