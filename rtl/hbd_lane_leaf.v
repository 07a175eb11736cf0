// Leaf level of a tree lane: leaf word read and SECDED correction.
module hbd_lane_leaf #(
    parameter PIXEL_W  = 16,
    parameter TILE_MAX = 512,
    parameter LANES    = 16,
    parameter TREES    = 256,
    parameter DEPTH    = 6
) (
    clk,
    rst_n,
    lf_read,
    lf_model,
    lf_prefix,
    lf_node_in,
    lf_flags_in,
    lf_leaf,
    lf_class,
    lf_flags,
    mnt_en,
    mnt_we,
    mnt_addr,
    mnt_wdata,
    mnt_rdata
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hbd_params.vh"  // shared definitions, most of them unused here
  /* verilator lint_on UNUSEDPARAM */

  localparam integer WORDS = 2 * SLOTS * (1 << DEPTH);
  localparam integer MACRO_SMALL = (WORDS == 32 || WORDS == 64) ? 1 : 0;

  input clk;
  input rst_n;

  // LANE READ (STAGE 0)
  input lf_read;
  input lf_model;  // the job's frame has a bank
  input [SLOT_W:0] lf_prefix;  // {bank, slot}
  input [DEPTH-1:0] lf_node_in;
  input [1:0] lf_flags_in;  // {uncorrectable, corrected}
  output [LEAF_W-1:0] lf_leaf;
  output [CLASS_W-1:0] lf_class;
  output [1:0] lf_flags;

  // MAINTENANCE ACCESS
  input mnt_en;
  input mnt_we;
  input [MEM_AW-1:0] mnt_addr;
  input [CODE_W-1:0] mnt_wdata;
  output [CODE_W-1:0] mnt_rdata;

  // MEMORY
  wire              lf_ram_en = lf_read | mnt_en;
  wire              lf_ram_we = mnt_en & mnt_we & ~lf_read;
  wire [MEM_AW-1:0] lf_ram_addr = lf_read ? {lf_prefix, lf_node_in} : mnt_addr;
  wire [CODE_W-1:0] lf_code_s1;

  hbd_ram_sp #(
      .WORDS      (WORDS),
      .WIDTH      (CODE_W),
      .AW         (MEM_AW),
      .MACRO_SMALL(MACRO_SMALL)
  ) u_ram (
      .clk  (clk),
      .en   (lf_ram_en),
      .we   (lf_ram_we),
      .addr (lf_ram_addr),
      .wdata(mnt_wdata),
      .rdata(lf_code_s1)
  );

  assign mnt_rdata = lf_code_s1;

  // JOB PIPELINE
  reg lf_job_s1;
  reg lf_job_s2;
  reg lf_model_s1;
  reg lf_model_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lf_job_s1   <= 1'b0;
      lf_job_s2   <= 1'b0;
      lf_model_s1 <= 1'b0;
      lf_model_s2 <= 1'b0;
    end else begin
      lf_job_s1   <= lf_read;
      lf_job_s2   <= lf_job_s1;
      lf_model_s1 <= lf_model;
      lf_model_s2 <= lf_model_s1;
    end
  end

  // STAGE 1 CORRECTION
  reg [1:0] lf_flags_s1;

  always @(posedge clk) begin
    lf_flags_s1 <= lf_flags_in;
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire [DATA_W-1:0] lf_data_s1;  // bits 31:18 of a leaf word are zero
  /* verilator lint_on UNUSEDSIGNAL */
  wire lf_single_s1;
  wire lf_double_s1;

  hbd_secded_dec u_dec (
      .in_code   (lf_code_s1),
      .out_data  (lf_data_s1),
      .out_single(lf_single_s1),
      .out_double(lf_double_s1)
  );

  reg [ LEAF_W-1:0] lf_leaf_s2;
  reg [CLASS_W-1:0] lf_class_s2;
  reg [        1:0] lf_flags_s2;

  always @(posedge clk) begin
    lf_leaf_s2  <= lf_data_s1[LEAF_VAL_LSB+:LEAF_W];
    lf_class_s2 <= lf_data_s1[LEAF_CLS_LSB+:CLASS_W];
    lf_flags_s2 <= lf_flags_s1 | {lf_double_s1, lf_single_s1};
  end

  // RESULT
  // A frame without a bank reads whatever its bank bit selects, so its
  // leaves are forced to zero and its ECC events are dropped. Otherwise an
  // empty or loading bank could be marked corrupt.
  assign lf_leaf  = lf_leaf_s2 & {LEAF_W{lf_model_s2}};
  assign lf_class = lf_class_s2 & {CLASS_W{lf_model_s2}};
  assign lf_flags = lf_flags_s2 & {2{lf_job_s2 & lf_model_s2}};

endmodule
