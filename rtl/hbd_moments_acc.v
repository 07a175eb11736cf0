// Band accumulator field for every tile column, with its carry chain split in halves.
module hbd_moments_acc #(
    parameter W     = 52,
    parameter IN_W  = 43,
    parameter COLS  = 8,
    parameter COL_W = 3
) (
    input              clk,
    // F3 READ AND LOW HALF
    input  [COL_W-1:0] f3_col,
    input              f3_first,  // first line of the band, write instead of add
    input  [ IN_W-1:0] f3_value,
    // F4 HIGH HALF AND WRITE
    input              f4_write,
    input  [COL_W-1:0] f4_col,
    input              f4_first,
    output [    W-1:0] f4_sum
);

  localparam integer LO_W = (W + 1) / 2;
  localparam integer HI_W = W - LO_W;

  // COLUMN REGISTERS
  wire [COLS*LO_W-1:0] acc_lo_flat;
  wire [COLS*HI_W-1:0] acc_hi_flat;
  reg  [     LO_W-1:0] acc_lo_f4;
  reg                  acc_cy_f4;
  reg  [     HI_W-1:0] acc_hi_in_f4;
  wire [     HI_W-1:0] acc_hi_sum;

  genvar c;
  generate
    for (c = 0; c < COLS; c = c + 1) begin : g_col
      reg [LO_W-1:0] col_lo;
      reg [HI_W-1:0] col_hi;

      always @(posedge clk) begin
        if (f4_write && (f4_col == c)) begin
          col_lo <= acc_lo_f4;
          col_hi <= acc_hi_sum;
        end
      end

      assign acc_lo_flat[c*LO_W+:LO_W] = col_lo;
      assign acc_hi_flat[c*HI_W+:HI_W] = col_hi;
    end
  endgenerate

  // F3 LOW HALF
  reg [W-1:0] acc_value;

  always @(*) begin
    acc_value = {W{1'b0}};
    acc_value[IN_W-1:0] = f3_value;
  end

  wire [LO_W-1:0] acc_lo_base = f3_first ? {LO_W{1'b0}} : acc_lo_flat[f3_col*LO_W+:LO_W];
  wire [  LO_W:0] acc_lo_add = {1'b0, acc_lo_base} + {1'b0, acc_value[LO_W-1:0]};

  always @(posedge clk) begin
    acc_lo_f4    <= acc_lo_add[LO_W-1:0];
    acc_cy_f4    <= acc_lo_add[LO_W];
    acc_hi_in_f4 <= acc_value[W-1:LO_W];
  end

  // F4 HIGH HALF
  wire [HI_W-1:0] acc_hi_base = f4_first ? {HI_W{1'b0}} : acc_hi_flat[f4_col*HI_W+:HI_W];

  assign acc_hi_sum = acc_hi_base + acc_hi_in_f4 + {{(HI_W - 1) {1'b0}}, acc_cy_f4};
  assign f4_sum     = {acc_hi_sum, acc_lo_f4};

endmodule
