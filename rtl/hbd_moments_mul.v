// Unsigned product from registered 16x16 digit products, two cycles.
module hbd_moments_mul #(
    parameter A_W = 10,
    parameter B_W = 26
) (
    input                    clk,
    input      [    A_W-1:0] mul_a,
    input      [    B_W-1:0] mul_b,
    output reg [A_W+B_W-1:0] mul_p
);

  localparam integer DIGIT_W = 16;
  localparam integer A_DIGITS = (A_W + DIGIT_W - 1) / DIGIT_W;
  localparam integer B_DIGITS = (B_W + DIGIT_W - 1) / DIGIT_W;
  localparam integer PP_W = 2 * DIGIT_W;
  localparam integer PAD_W = (A_DIGITS + B_DIGITS) * DIGIT_W;
  localparam integer P_W = A_W + B_W;

  reg [A_DIGITS*DIGIT_W-1:0] mul_a_pad;
  reg [B_DIGITS*DIGIT_W-1:0] mul_b_pad;

  always @(*) begin
    mul_a_pad = {(A_DIGITS * DIGIT_W) {1'b0}};
    mul_b_pad = {(B_DIGITS * DIGIT_W) {1'b0}};
    mul_a_pad[A_W-1:0] = mul_a;
    mul_b_pad[B_W-1:0] = mul_b;
  end

  // S1 DIGIT PRODUCTS
  reg [A_DIGITS*B_DIGITS*PP_W-1:0] mul_pp;

  genvar i, j;
  generate
    for (i = 0; i < A_DIGITS; i = i + 1) begin : g_digit_a
      for (j = 0; j < B_DIGITS; j = j + 1) begin : g_digit_b
        always @(posedge clk) begin
          mul_pp[(i*B_DIGITS+j)*PP_W+:PP_W] <= mul_a_pad[i*DIGIT_W+:DIGIT_W]
                                              * mul_b_pad[j*DIGIT_W+:DIGIT_W];
        end
      end
    end
  endgenerate

  // S2 SUM
  // Bits above the product width are always zero, since the product fits.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [PAD_W-1:0] mul_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [PAD_W-1:0] mul_term;
  integer a_idx;
  integer b_idx;

  always @(*) begin
    mul_sum = {PAD_W{1'b0}};
    for (a_idx = 0; a_idx < A_DIGITS; a_idx = a_idx + 1) begin
      for (b_idx = 0; b_idx < B_DIGITS; b_idx = b_idx + 1) begin
        mul_term = {PAD_W{1'b0}};
        mul_term[(a_idx+b_idx)*DIGIT_W+:PP_W] = mul_pp[(a_idx*B_DIGITS+b_idx)*PP_W+:PP_W];
        mul_sum = mul_sum + mul_term;
      end
    end
  end

  always @(posedge clk) begin
    mul_p <= mul_sum[P_W-1:0];
  end

endmodule
