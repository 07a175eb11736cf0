// Node level of a tree lane: word read, SECDED correction, feature compare.
module hbd_lane_level #(
    parameter PIXEL_W  = 16,
    parameter TILE_MAX = 512,
    parameter LANES    = 16,
    parameter TREES    = 256,
    parameter DEPTH    = 6,
    parameter LEVEL    = 0
) (
    clk,
    lv_read,
    lv_prefix,
    lv_node_in,
    lv_flags_in,
    lv_vec,
    lv_node_out,
    lv_flags_out,
    mnt_en,
    mnt_we,
    mnt_addr,
    mnt_wdata,
    mnt_rdata
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hbd_params.vh"  // shared definitions, most of them unused here
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NODE_IN_W = (LEVEL > 0) ? LEVEL : 1;
  localparam integer AW = 1 + SLOT_W + LEVEL;  // {bank, slot, node}
  localparam integer WORDS = 2 * SLOTS * (1 << LEVEL);
  localparam integer MACRO_SMALL = (WORDS == 32 || WORDS == 64) ? 1 : 0;
  localparam integer NODE_THR_W = FEAT_W;
  localparam integer WORD_W = NODE_THR_LSB + NODE_THR_W;

  input clk;

  // LANE READ (STAGE 0)
  input lv_read;
  input [SLOT_W:0] lv_prefix;  // {bank, slot}
  /* verilator lint_off UNUSEDSIGNAL */
  input [NODE_IN_W-1:0] lv_node_in;  // level 0 has no node bits and leaves this unused
  /* verilator lint_on UNUSEDSIGNAL */
  input [1:0] lv_flags_in;  // {uncorrectable, corrected}
  input [FVEC_W-1:0] lv_vec;
  output [LEVEL:0] lv_node_out;
  output [1:0] lv_flags_out;

  // MAINTENANCE ACCESS
  input mnt_en;
  input mnt_we;
  input [AW-1:0] mnt_addr;
  input [CODE_W-1:0] mnt_wdata;
  output [CODE_W-1:0] mnt_rdata;

  // MEMORY
  wire [    AW-1:0] lv_addr_s0;
  wire [CODE_W-1:0] lv_code_s1;

  generate
    if (LEVEL > 0) begin : g_node_addr
      assign lv_addr_s0 = {lv_prefix, lv_node_in};
    end else begin : g_root_addr
      assign lv_addr_s0 = lv_prefix;
    end
  endgenerate

  // A lane read owns the port. The lane's maintenance copy never makes an
  // access in a cycle with a read, so the write gate is only a second guard.
  wire lv_ram_en = lv_read | mnt_en;
  wire lv_ram_we = mnt_en & mnt_we & ~lv_read;
  wire [AW-1:0] lv_ram_addr = lv_read ? lv_addr_s0 : mnt_addr;

  hbd_ram_sp #(
      .WORDS      (WORDS),
      .WIDTH      (CODE_W),
      .AW         (AW),
      .MACRO_SMALL(MACRO_SMALL)
  ) u_ram (
      .clk  (clk),
      .en   (lv_ram_en),
      .we   (lv_ram_we),
      .addr (lv_ram_addr),
      .wdata(mnt_wdata),
      .rdata(lv_code_s1)
  );

  assign mnt_rdata = lv_code_s1;

  // STAGE 1 CORRECTION
  reg [1:0] lv_flags_s1;

  always @(posedge clk) begin
    lv_flags_s1 <= lv_flags_in;
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire [DATA_W-1:0] lv_data_s1;  // bits 31:29 of a node word are zero
  /* verilator lint_on UNUSEDSIGNAL */
  wire lv_single_s1;
  wire lv_double_s1;

  hbd_secded_dec u_dec (
      .in_code   (lv_code_s1),
      .out_data  (lv_data_s1),
      .out_single(lv_single_s1),
      .out_double(lv_double_s1)
  );

  reg [WORD_W-1:0] lv_word_s2;
  reg [1:0] lv_flags_s2;

  always @(posedge clk) begin
    lv_word_s2  <= lv_data_s1[WORD_W-1:0];
    lv_flags_s2 <= lv_flags_s1 | {lv_double_s1, lv_single_s1};
  end

  // STAGE 2 FEATURE SELECT AND COMPARE
  wire [FEAT_IDX_W-1:0] lv_feat_idx_s2 = lv_word_s2[NODE_FEAT_LSB+:FEAT_IDX_W];
  wire [NODE_THR_W-1:0] lv_thr_s2 = lv_word_s2[NODE_THR_LSB+:NODE_THR_W];
  wire [    FEAT_W-1:0] lv_feat_s2 = lv_vec[lv_feat_idx_s2*FEAT_W+:FEAT_W];
  wire                  lv_right_s2 = $signed(lv_feat_s2) > $signed(lv_thr_s2);

  reg  [       LEVEL:0] lv_node_s3;
  reg  [           1:0] lv_flags_s3;

  generate
    if (LEVEL > 0) begin : g_node_next
      reg [LEVEL-1:0] lv_node_s1;
      reg [LEVEL-1:0] lv_node_s2;

      always @(posedge clk) begin
        lv_node_s1 <= lv_node_in;
        lv_node_s2 <= lv_node_s1;
        lv_node_s3 <= {lv_node_s2, lv_right_s2};
      end
    end else begin : g_root_next
      always @(posedge clk) begin
        lv_node_s3 <= lv_right_s2;
      end
    end
  endgenerate

  always @(posedge clk) begin
    lv_flags_s3 <= lv_flags_s2;
  end

  assign lv_node_out  = lv_node_s3;
  assign lv_flags_out = lv_flags_s3;

endmodule
