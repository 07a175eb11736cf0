// Tree lane: one stage group per node level and one for the leaves.
(* keep_hierarchy *)
module hbd_tree_lane #(
    parameter PIXEL_W  = 16,
    parameter TILE_MAX = 512,
    parameter LANES    = 16,
    parameter TREES    = 256,
    parameter DEPTH    = 6
) (
    clk,
    rst_n,
    ln_read_next,
    ln_prefix_next,
    ln_model_next,
    ln_vec,
    ln_leaf,
    ln_class,
    ln_corr,
    ln_uncorr,
    mnt_head_valid,
    mnt_head_write,
    mnt_head_level,
    mnt_head_hit,
    mnt_head_addr,
    mnt_head_wdata,
    mnt_rdata,
    mnt_rsel,
    mnt_copy
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hbd_params.vh"  // shared definitions, most of them unused here
  /* verilator lint_on UNUSEDPARAM */

  localparam integer PREFIX_W = SLOT_W + 1;
  localparam integer NODE_BUS_W = (DEPTH * (DEPTH + 1)) >> 1;

  input clk;
  input rst_n;

  // LANE READS, ONE CYCLE AHEAD
  input [LEVELS-1:0] ln_read_next;
  input [LEVELS*PREFIX_W-1:0] ln_prefix_next;  // {bank, slot} per level
  input ln_model_next;  // leaf read belongs to a frame with a bank
  input [DEPTH*FVEC_W-1:0] ln_vec;  // vector per node level
  output [LEAF_W-1:0] ln_leaf;
  output [CLASS_W-1:0] ln_class;
  output ln_corr;
  output ln_uncorr;

  // MAINTENANCE QUEUE HEAD
  input mnt_head_valid;
  input mnt_head_write;
  input [LEVEL_W-1:0] mnt_head_level;
  input mnt_head_hit;  // the request addresses this lane
  input [MEM_AW-1:0] mnt_head_addr;
  input [CODE_W-1:0] mnt_head_wdata;
  output [LEVELS*CODE_W-1:0] mnt_rdata;
  output [LEVELS-1:0] mnt_rsel;  // level of the read made in the previous cycle
  output [LEVELS+2:0] mnt_copy;  // {made, write, level, valid}

  // LANE COPIES
  // Each lane registers its own read enables and prefixes. The module keeps
  // its hierarchy through synthesis, so the copies are never merged and no
  // net drives the memories of two lanes.
  reg [         LEVELS-1:0] ln_read_s0;
  reg [LEVELS*PREFIX_W-1:0] ln_prefix_s0;
  reg                       ln_model_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ln_read_s0  <= {LEVELS{1'b0}};
      ln_model_s0 <= 1'b0;
    end else begin
      ln_read_s0  <= ln_read_next;
      ln_model_s0 <= ln_model_next;
    end
  end

  always @(posedge clk) begin
    ln_prefix_s0 <= ln_prefix_next;
  end

  // MAINTENANCE COPY
  // The lane takes the queue head into its own copy and makes the access in
  // the first cycle in which the level has no lane read. The scorer keeps a
  // reference copy that decides the same from the same registered inputs,
  // so the head moves on exactly when every lane has taken it.
  localparam [LEVELS-1:0] LEVEL_ONE = 1;

  reg               mnt_valid_s0;
  reg               mnt_write_s0;
  reg               mnt_hit_s0;
  reg  [LEVELS-1:0] mnt_level_s0;  // one-hot
  reg  [MEM_AW-1:0] mnt_addr_s0;
  reg  [CODE_W-1:0] mnt_wdata_s0;
  reg  [LEVELS-1:0] mnt_rsel_s1;

  wire [LEVELS-1:0] mnt_free = mnt_level_s0 & ~ln_read_s0;
  wire              mnt_made = mnt_valid_s0 && (|mnt_free);
  wire              mnt_take = !mnt_valid_s0 || mnt_made;
  wire [LEVELS-1:0] mnt_en_s0 = mnt_free & {LEVELS{mnt_valid_s0 && mnt_hit_s0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mnt_valid_s0 <= 1'b0;
      mnt_write_s0 <= 1'b0;
      mnt_hit_s0   <= 1'b0;
      mnt_level_s0 <= {LEVELS{1'b0}};
      mnt_rsel_s1  <= {LEVELS{1'b0}};
    end else begin
      if (mnt_take) begin
        mnt_valid_s0 <= mnt_head_valid;
        mnt_write_s0 <= mnt_head_write;
        mnt_hit_s0   <= mnt_head_hit;
        mnt_level_s0 <= LEVEL_ONE << mnt_head_level;
      end
      mnt_rsel_s1 <= mnt_en_s0 & {LEVELS{!mnt_write_s0}};
    end
  end

  always @(posedge clk) begin
    if (mnt_take) begin
      mnt_addr_s0  <= mnt_head_addr;
      mnt_wdata_s0 <= mnt_head_wdata;
    end
  end

  assign mnt_rsel = mnt_rsel_s1;
  assign mnt_copy = {mnt_made, mnt_write_s0, mnt_level_s0, mnt_valid_s0};

  // NODE LEVELS
  // Level d hands d + 1 node bits to level d + 1. They are packed with level
  // d at bit d(d+1)/2.
  wire [NODE_BUS_W-1:0] ln_node;
  wire [2*DEPTH-1:0] ln_flags;

  genvar level;
  generate
    for (level = 0; level < DEPTH; level = level + 1) begin : g_level
      localparam integer NODE_IN_W = (level > 0) ? level : 1;
      localparam integer IN_LSB = ((level - 1) * level) >> 1;
      localparam integer OUT_LSB = (level * (level + 1)) >> 1;
      localparam integer AW = 1 + SLOT_W + level;

      wire [NODE_IN_W-1:0] node_in;
      wire [          1:0] flags_in;

      if (level > 0) begin : g_chain
        assign node_in  = ln_node[IN_LSB+:level];
        assign flags_in = ln_flags[2*(level-1)+:2];
      end else begin : g_root
        assign node_in  = 1'b0;
        assign flags_in = 2'b00;
      end

      hbd_lane_level #(
          .PIXEL_W (PIXEL_W),
          .TILE_MAX(TILE_MAX),
          .LANES   (LANES),
          .TREES   (TREES),
          .DEPTH   (DEPTH),
          .LEVEL   (level)
      ) u_level (
          .clk         (clk),
          .lv_read     (ln_read_s0[level]),
          .lv_prefix   (ln_prefix_s0[level*PREFIX_W+:PREFIX_W]),
          .lv_node_in  (node_in),
          .lv_flags_in (flags_in),
          .lv_vec      (ln_vec[level*FVEC_W+:FVEC_W]),
          .lv_node_out (ln_node[OUT_LSB+:level+1]),
          .lv_flags_out(ln_flags[2*level+:2]),
          .mnt_en      (mnt_en_s0[level]),
          .mnt_we      (mnt_write_s0),
          .mnt_addr    (mnt_addr_s0[AW-1:0]),
          .mnt_wdata   (mnt_wdata_s0),
          .mnt_rdata   (mnt_rdata[level*CODE_W+:CODE_W])
      );
    end
  endgenerate

  // LEAF GROUP
  wire [1:0] ln_leaf_flags;

  hbd_lane_leaf #(
      .PIXEL_W (PIXEL_W),
      .TILE_MAX(TILE_MAX),
      .LANES   (LANES),
      .TREES   (TREES),
      .DEPTH   (DEPTH)
  ) u_leaf (
      .clk        (clk),
      .rst_n      (rst_n),
      .lf_read    (ln_read_s0[DEPTH]),
      .lf_model   (ln_model_s0),
      .lf_prefix  (ln_prefix_s0[DEPTH*PREFIX_W+:PREFIX_W]),
      .lf_node_in (ln_node[NODE_BUS_W-DEPTH+:DEPTH]),
      .lf_flags_in(ln_flags[2*(DEPTH-1)+:2]),
      .lf_leaf    (ln_leaf),
      .lf_class   (ln_class),
      .lf_flags   (ln_leaf_flags),
      .mnt_en     (mnt_en_s0[DEPTH]),
      .mnt_we     (mnt_write_s0),
      .mnt_addr   (mnt_addr_s0),
      .mnt_wdata  (mnt_wdata_s0),
      .mnt_rdata  (mnt_rdata[DEPTH*CODE_W+:CODE_W])
  );

  assign ln_corr   = ln_leaf_flags[0];
  assign ln_uncorr = ln_leaf_flags[1];

endmodule
