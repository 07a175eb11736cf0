// Shared adder of the feature schedule, split in two halves with a registered carry.
module hbd_features_adder #(
    parameter W   = 88,
    parameter LAT = 3    // users schedule on this, it must equal the stage count
) (
    clk,
    in_valid,
    in_a,
    in_b,
    in_cin,
    out_sum
);

  localparam integer STAGES = 3;
  localparam integer LO_W = (W + 1) / 2;
  localparam integer HI_W = W - LO_W;

  input clk;
  input in_valid;
  input [W-1:0] in_a;
  input [W-1:0] in_b;
  input in_cin;
  output [W-1:0] out_sum;

  generate
    if (LAT != STAGES) begin : g_latency_check
      hbd_features_adder_lat_differs_from_stage_count u_latency_check ();
    end
  endgenerate

  // S1 OPERAND REGISTERS
  // The operands are registered first because each adder takes a wide mux
  // of schedule sources. The register holds while no operation is issued.
  reg [W-1:0] add_a_s1;
  reg [W-1:0] add_b_s1;
  reg         add_cin_s1;

  always @(posedge clk) begin
    if (in_valid) begin
      add_a_s1   <= in_a;
      add_b_s1   <= in_b;
      add_cin_s1 <= in_cin;
    end
  end

  // S2 LOW HALF
  wire [LO_W:0] add_lo_sum = {1'b0, add_a_s1[LO_W-1:0]} + {1'b0, add_b_s1[LO_W-1:0]}
                           + {{LO_W{1'b0}}, add_cin_s1};

  reg [LO_W-1:0] add_lo_s2;
  reg add_cy_s2;
  reg [HI_W-1:0] add_a_hi_s2;
  reg [HI_W-1:0] add_b_hi_s2;

  always @(posedge clk) begin
    add_lo_s2   <= add_lo_sum[LO_W-1:0];
    add_cy_s2   <= add_lo_sum[LO_W];
    add_a_hi_s2 <= add_a_s1[W-1:LO_W];
    add_b_hi_s2 <= add_b_s1[W-1:LO_W];
  end

  // S3 HIGH HALF
  reg [W-1:0] add_sum_s3;

  always @(posedge clk) begin
    add_sum_s3 <= {add_a_hi_s2 + add_b_hi_s2 + {{(HI_W - 1) {1'b0}}, add_cy_s2}, add_lo_s2};
  end

  assign out_sum = add_sum_s3;

endmodule
