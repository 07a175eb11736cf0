// Tree lane: one stage group per node level and one for the leaves.
module hbd_tree_lane #(
    parameter PIXEL_W  = 16,
    parameter TILE_MAX = 512,
    parameter LANES    = 16,
    parameter TREES    = 256,
    parameter DEPTH    = 6
) (
    clk,
    ln_read,
    ln_prefix,
    ln_vec,
    ln_leaf,
    ln_class,
    ln_corr,
    ln_uncorr,
    mnt_en,
    mnt_we,
    mnt_addr,
    mnt_wdata,
    mnt_rdata
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hbd_params.vh"  // shared definitions, most of them unused here
  /* verilator lint_on UNUSEDPARAM */

  localparam integer PREFIX_W = SLOT_W + 1;
  localparam integer NODE_BUS_W = (DEPTH * (DEPTH + 1)) >> 1;

  input clk;

  // LANE READS, ONE PER LEVEL GROUP
  input [LEVELS-1:0] ln_read;
  input [LEVELS*PREFIX_W-1:0] ln_prefix;  // {bank, slot} per level
  input [DEPTH*FVEC_W-1:0] ln_vec;  // vector per node level
  output [LEAF_W-1:0] ln_leaf;
  output [CLASS_W-1:0] ln_class;
  output ln_corr;
  output ln_uncorr;

  // MAINTENANCE ACCESS
  input [LEVELS-1:0] mnt_en;
  input mnt_we;
  input [MEM_AW-1:0] mnt_addr;
  input [CODE_W-1:0] mnt_wdata;
  output [LEVELS*CODE_W-1:0] mnt_rdata;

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
          .lv_read     (ln_read[level]),
          .lv_prefix   (ln_prefix[level*PREFIX_W+:PREFIX_W]),
          .lv_node_in  (node_in),
          .lv_flags_in (flags_in),
          .lv_vec      (ln_vec[level*FVEC_W+:FVEC_W]),
          .lv_node_out (ln_node[OUT_LSB+:level+1]),
          .lv_flags_out(ln_flags[2*level+:2]),
          .mnt_en      (mnt_en[level]),
          .mnt_we      (mnt_we),
          .mnt_addr    (mnt_addr[AW-1:0]),
          .mnt_wdata   (mnt_wdata),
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
      .lf_read    (ln_read[DEPTH]),
      .lf_prefix  (ln_prefix[DEPTH*PREFIX_W+:PREFIX_W]),
      .lf_node_in (ln_node[NODE_BUS_W-DEPTH+:DEPTH]),
      .lf_flags_in(ln_flags[2*(DEPTH-1)+:2]),
      .lf_leaf    (ln_leaf),
      .lf_class   (ln_class),
      .lf_flags   (ln_leaf_flags),
      .mnt_en     (mnt_en[DEPTH]),
      .mnt_we     (mnt_we),
      .mnt_addr   (mnt_addr),
      .mnt_wdata  (mnt_wdata),
      .mnt_rdata  (mnt_rdata[DEPTH*CODE_W+:CODE_W])
  );

  assign ln_corr   = ln_leaf_flags[0];
  assign ln_uncorr = ln_leaf_flags[1];

endmodule
