// Pipelined unsigned multiplier from 16x16 partial products.
module hbd_mul_wide #(
    parameter A_W = 43,  // up to 64
    parameter B_W = 52   // up to 64
) (
    input                clk,
    input                rst_n,
    input                in_valid,
    input  [    A_W-1:0] in_a,
    input  [    B_W-1:0] in_b,
    output               out_valid,
    output [A_W+B_W-1:0] out_p
);

  /* verilator lint_off UNUSEDPARAM */  // shared definitions, most unused here
  `include "hbd_arith.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LIMB_W = 16;
  localparam integer PP_W = 2 * LIMB_W;
  localparam integer A_LIMBS = (A_W + LIMB_W - 1) / LIMB_W;
  localparam integer B_LIMBS = (B_W + LIMB_W - 1) / LIMB_W;
  localparam integer A_PAD_W = A_LIMBS * LIMB_W;
  localparam integer B_PAD_W = B_LIMBS * LIMB_W;
  localparam integer PP_N = A_LIMBS * B_LIMBS;
  localparam integer P_W = A_W + B_W;
  localparam integer ROWS = 8;  // two rows per limb of a 64-bit operand
  localparam integer LO_W = (P_W + 1) / 2;
  localparam integer HI_W = P_W - LO_W;

  // 3:2 COMPRESSOR
  function [P_W-1:0] csa_sum;
    input [P_W-1:0] x;
    input [P_W-1:0] y;
    input [P_W-1:0] z;
    begin
      csa_sum = x ^ y ^ z;
    end
  endfunction

  function [P_W-1:0] csa_carry;
    input [P_W-1:0] x;
    input [P_W-1:0] y;
    input [P_W-1:0] z;
    // The carry out of the top bit is dropped because the rows are summed
    // modulo 2^P_W, and the product itself fits in P_W bits.
    /* verilator lint_off UNUSEDSIGNAL */
    reg [P_W-1:0] majority;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      majority  = (x & y) | (x & z) | (y & z);
      csa_carry = {majority[P_W-2:0], 1'b0};
    end
  endfunction

  // The compressor tree holds two rows per A limb for four limbs, and each
  // half of the final add stays within 64 bits only up to 64 x 64. A wider
  // operand stops elaboration on this missing module.
  generate
    if (A_LIMBS > 4 || B_LIMBS > 4) begin : g_width_check
      hbd_mul_wide_operand_wider_than_64_bits u_width_check ();
    end
  endgenerate

  // VALID PIPELINE
  reg [MUL_LAT-1:0] mul_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mul_valid <= {MUL_LAT{1'b0}};
    end else begin
      mul_valid <= {mul_valid[MUL_LAT-2:0], in_valid};
    end
  end

  // S1 OPERAND REGISTERS
  // The operands are registered first because the feature engine muxes
  // several sources onto these ports.
  reg [A_W-1:0] mul_a_s1;
  reg [B_W-1:0] mul_b_s1;
  reg [A_PAD_W-1:0] mul_a_pad;
  reg [B_PAD_W-1:0] mul_b_pad;

  always @(posedge clk) begin
    mul_a_s1 <= in_a;
    mul_b_s1 <= in_b;
  end

  always @(*) begin
    mul_a_pad = {A_PAD_W{1'b0}};
    mul_b_pad = {B_PAD_W{1'b0}};
    mul_a_pad[A_W-1:0] = mul_a_s1;
    mul_b_pad[B_W-1:0] = mul_b_s1;
  end

  // S2 PARTIAL PRODUCTS
  reg [PP_N*PP_W-1:0] mul_pp_s2;

  genvar i, j;
  generate
    for (i = 0; i < A_LIMBS; i = i + 1) begin : g_limb_a
      for (j = 0; j < B_LIMBS; j = j + 1) begin : g_limb_b
        always @(posedge clk) begin
          mul_pp_s2[(i*B_LIMBS+j)*PP_W+:PP_W] <= mul_a_pad[i*LIMB_W+:LIMB_W]
                                                * mul_b_pad[j*LIMB_W+:LIMB_W];
        end
      end
    end
  endgenerate

  // S3 CARRY-SAVE COMPRESSION
  // Products of one A limb with the even (or odd) B limbs do not overlap, so
  // each pair shares a row and the column height stays at most seven.
  reg [ROWS*P_W-1:0] mul_rows;
  /* verilator lint_off UNUSEDSIGNAL */  // bits above the product width are always zero
  reg [A_PAD_W+B_PAD_W-1:0] mul_row_build;
  /* verilator lint_on UNUSEDSIGNAL */
  integer row;
  integer a_idx;
  integer b_idx;

  always @(*) begin
    mul_rows = {(ROWS * P_W) {1'b0}};
    for (row = 0; row < ROWS; row = row + 1) begin
      mul_row_build = {(A_PAD_W + B_PAD_W) {1'b0}};
      for (a_idx = 0; a_idx < A_LIMBS; a_idx = a_idx + 1) begin
        for (b_idx = 0; b_idx < B_LIMBS; b_idx = b_idx + 1) begin
          if (2 * a_idx + (b_idx & 1) == row) begin
            mul_row_build[(a_idx+b_idx)*LIMB_W+:PP_W] = mul_pp_s2[(a_idx*B_LIMBS+b_idx)*PP_W+:PP_W];
          end
        end
      end
      mul_rows[row*P_W+:P_W] = mul_row_build[P_W-1:0];
    end
  end

  wire [P_W-1:0] mul_row0 = mul_rows[0*P_W+:P_W];
  wire [P_W-1:0] mul_row1 = mul_rows[1*P_W+:P_W];
  wire [P_W-1:0] mul_row2 = mul_rows[2*P_W+:P_W];
  wire [P_W-1:0] mul_row3 = mul_rows[3*P_W+:P_W];
  wire [P_W-1:0] mul_row4 = mul_rows[4*P_W+:P_W];
  wire [P_W-1:0] mul_row5 = mul_rows[5*P_W+:P_W];
  wire [P_W-1:0] mul_row6 = mul_rows[6*P_W+:P_W];
  wire [P_W-1:0] mul_row7 = mul_rows[7*P_W+:P_W];

  // eight rows to six
  wire [P_W-1:0] mul_l1_s0 = csa_sum(mul_row0, mul_row1, mul_row2);
  wire [P_W-1:0] mul_l1_c0 = csa_carry(mul_row0, mul_row1, mul_row2);
  wire [P_W-1:0] mul_l1_s1 = csa_sum(mul_row3, mul_row4, mul_row5);
  wire [P_W-1:0] mul_l1_c1 = csa_carry(mul_row3, mul_row4, mul_row5);

  // six rows to four
  wire [P_W-1:0] mul_l2_s0 = csa_sum(mul_l1_s0, mul_l1_c0, mul_l1_s1);
  wire [P_W-1:0] mul_l2_c0 = csa_carry(mul_l1_s0, mul_l1_c0, mul_l1_s1);
  wire [P_W-1:0] mul_l2_s1 = csa_sum(mul_l1_c1, mul_row6, mul_row7);
  wire [P_W-1:0] mul_l2_c1 = csa_carry(mul_l1_c1, mul_row6, mul_row7);

  // four rows to three
  wire [P_W-1:0] mul_l3_s0 = csa_sum(mul_l2_s0, mul_l2_c0, mul_l2_s1);
  wire [P_W-1:0] mul_l3_c0 = csa_carry(mul_l2_s0, mul_l2_c0, mul_l2_s1);

  // three rows to two
  wire [P_W-1:0] mul_l4_s0 = csa_sum(mul_l3_s0, mul_l3_c0, mul_l2_c1);
  wire [P_W-1:0] mul_l4_c0 = csa_carry(mul_l3_s0, mul_l3_c0, mul_l2_c1);

  reg  [P_W-1:0] mul_sum_s3;
  reg  [P_W-1:0] mul_carry_s3;

  always @(posedge clk) begin
    mul_sum_s3   <= mul_l4_s0;
    mul_carry_s3 <= mul_l4_c0;
  end

  // S4 LOW HALF ADD
  reg  [LO_W-1:0] mul_lo_s4;
  reg             mul_cy_s4;
  reg  [HI_W-1:0] mul_sum_hi_s4;
  reg  [HI_W-1:0] mul_carry_hi_s4;
  wire [  LO_W:0] mul_lo_add = {1'b0, mul_sum_s3[LO_W-1:0]} + {1'b0, mul_carry_s3[LO_W-1:0]};

  always @(posedge clk) begin
    mul_lo_s4       <= mul_lo_add[LO_W-1:0];
    mul_cy_s4       <= mul_lo_add[LO_W];
    mul_sum_hi_s4   <= mul_sum_s3[P_W-1:LO_W];
    mul_carry_hi_s4 <= mul_carry_s3[P_W-1:LO_W];
  end

  // S5 HIGH HALF ADD
  reg [LO_W-1:0] mul_lo_s5;
  reg [HI_W-1:0] mul_hi_s5;

  always @(posedge clk) begin
    mul_lo_s5 <= mul_lo_s4;
    mul_hi_s5 <= mul_sum_hi_s4 + mul_carry_hi_s4 + {{(HI_W - 1) {1'b0}}, mul_cy_s4};
  end

  assign out_valid = mul_valid[MUL_LAT-1];
  assign out_p     = {mul_hi_s5, mul_lo_s5};

endmodule
