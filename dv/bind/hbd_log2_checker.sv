module hbd_log2_checker #(
    parameter IN_W   = 36,
    parameter INT_W  = 6,
    parameter FRAC_W = 34
) (
    input                    clk,
    input                    rst_n,
    input                    in_valid,
    input [        IN_W-1:0] in_x,
    input                    out_valid,
    input [INT_W+FRAC_W-1:0] out_y
);

  `include "hbd_arith.vh"

  localparam int unsigned REPORTED = 10;  // failures printed, the rest only counted

  int unsigned failures = 0;
  logic [LOG2_LAT-1:0] chk_valid_pipe;

  // reference valid pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_valid_pipe <= '0;
    end else begin
      chk_valid_pipe <= {chk_valid_pipe[LOG2_LAT-2:0], in_valid};
    end
  end

  a_input_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> in_x != '0)
  else begin
    failures++;
    if (failures <= REPORTED) $error("hbd_log2: zero input with in_valid");
  end

  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == chk_valid_pipe[LOG2_LAT-1])
  else begin
    failures++;
    if (failures <= REPORTED) $error("hbd_log2: out_valid is not in_valid delayed by LOG2_LAT");
  end

  a_integer_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid |-> out_y[INT_W+FRAC_W-1:FRAC_W] <= INT_W'(IN_W - 1))
  else begin
    failures++;
    if (failures <= REPORTED) $error("hbd_log2: integer part above IN_W - 1");
  end

endmodule

bind hbd_log2 hbd_log2_checker #(
    .IN_W  (IN_W),
    .INT_W (INT_W),
    .FRAC_W(FRAC_W)
) u_hbd_log2_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_x     (in_x),
    .out_valid(out_valid),
    .out_y    (out_y)
);
