// Left shifter built as log stages, largest step first.
module hbd_norm #(
    parameter W  = 36,
    parameter CW = 6
) (
    input  [ W-1:0] in_x,
    input  [CW-1:0] in_shift,
    output [ W-1:0] out_x
);

  wire [(CW+1)*W-1:0] norm_stage;

  assign norm_stage[CW*W+:W] = in_x;

  // SHIFT STAGES
  genvar k;
  generate
    for (k = CW - 1; k >= 0; k = k - 1) begin : g_stage
      localparam integer STEP = 1 << k;
      wire [W-1:0] stage_in = norm_stage[(k+1)*W+:W];

      if (STEP >= W) begin : g_clear
        assign norm_stage[k*W+:W] = in_shift[k] ? {W{1'b0}} : stage_in;
      end else begin : g_shift
        assign norm_stage[k*W+:W] = in_shift[k] ? {stage_in[W-1-STEP:0], {STEP{1'b0}}} : stage_in;
      end
    end
  endgenerate

  assign out_x = norm_stage[W-1:0];

endmodule
