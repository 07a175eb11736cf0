// Bank of 32-bit wrapping event counters with a common clear.
module hbd_regs_counters #(
    parameter COUNTERS   = 18,
    parameter INC_W      = 6,
    parameter LOAD_INDEX = 8
) (
    input                       clk,
    input                       rst_n,
    input                       cnt_clear,
    input  [              31:0] cnt_load_value,
    input  [COUNTERS*INC_W-1:0] cnt_inc,
    output [   COUNTERS*32-1:0] cnt_value
);

  localparam integer CNT_W = 32;

  // An event in the clear cycle is counted on top of the cleared value. One
  // counter is loaded instead of cleared, so that an identity between
  // counters and a live level survives the clear.
  genvar i;
  generate
    for (i = 0; i < COUNTERS; i = i + 1) begin : g_cnt
      reg  [CNT_W-1:0] cnt_q;
      wire [CNT_W-1:0] cnt_inc_ext = {{(CNT_W - INC_W) {1'b0}}, cnt_inc[i*INC_W+:INC_W]};
      wire [CNT_W-1:0] cnt_base;

      if (i == LOAD_INDEX) begin : g_load
        assign cnt_base = cnt_clear ? cnt_load_value : cnt_q;
      end else begin : g_clear
        assign cnt_base = cnt_clear ? {CNT_W{1'b0}} : cnt_q;
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cnt_q <= {CNT_W{1'b0}};
        end else begin
          cnt_q <= cnt_base + cnt_inc_ext;
        end
      end

      assign cnt_value[i*CNT_W+:CNT_W] = cnt_q;
    end
  endgenerate

endmodule
