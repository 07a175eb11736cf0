// Segment sum with its carry chain split in halves and the carry registered.
module hbd_moments_seg #(
    parameter W = 34
) (
    input          clk,
    input          add_valid,
    input          add_first,  // first beat of the segment, load instead of add
    input  [W-1:0] add_value,
    output [W-1:0] seg_sum     // valid in the cycle after the segment's last add
);

  localparam integer LO_W = (W + 1) / 2;
  localparam integer HI_W = W - LO_W;

  reg  [LO_W-1:0] seg_lo;
  reg  [HI_W-1:0] seg_hi;
  reg             seg_cy;  // carry out of the low half, not yet in seg_hi

  wire [LO_W-1:0] seg_lo_base = add_first ? {LO_W{1'b0}} : seg_lo;
  wire [HI_W-1:0] seg_hi_base = add_first ? {HI_W{1'b0}} : seg_hi;
  wire            seg_cy_base = !add_first && seg_cy;
  wire [  LO_W:0] seg_lo_add = {1'b0, seg_lo_base} + {1'b0, add_value[LO_W-1:0]};

  always @(posedge clk) begin
    if (add_valid) begin
      seg_lo <= seg_lo_add[LO_W-1:0];
      seg_cy <= seg_lo_add[LO_W];
      seg_hi <= seg_hi_base + add_value[W-1:LO_W] + {{(HI_W - 1) {1'b0}}, seg_cy_base};
    end
  end

  assign seg_sum = {seg_hi + {{(HI_W - 1) {1'b0}}, seg_cy}, seg_lo};

endmodule
