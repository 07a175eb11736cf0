module hbd_div_checker #(
    parameter NUM_W = 88,
    parameter DEN_W = 87,
    parameter SH_W  = 5,
    parameter Q_W   = 24
) (
    input             clk,
    input             rst_n,
    input             in_valid,
    input [NUM_W-1:0] in_num,
    input [DEN_W-1:0] in_den,
    input [ SH_W-1:0] in_shift,
    input             out_valid,
    input [  Q_W-1:0] out_q,
    input             out_sat
);

  `include "hbd_arith.vh"

  localparam logic [Q_W-1:0] Q_MAX = {1'b0, {(Q_W - 1) {1'b1}}};
  localparam logic [Q_W-1:0] Q_MIN = {1'b1, {(Q_W - 1) {1'b0}}};

  localparam int unsigned REPORTED = 10;  // failures printed, the rest only counted

  int unsigned failures = 0;
  logic [DIV_LAT-1:0] chk_valid_pipe;

  // reference valid pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_valid_pipe <= '0;
    end else begin
      chk_valid_pipe <= {chk_valid_pipe[DIV_LAT-2:0], in_valid};
    end
  end

  a_den_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> in_den != '0)
  else begin
    failures++;
    if (failures <= REPORTED) $error("hbd_div: zero divisor with in_valid");
  end

  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == chk_valid_pipe[DIV_LAT-1])
  else begin
    failures++;
    if (failures <= REPORTED) $error("hbd_div: out_valid is not in_valid delayed by DIV_LAT");
  end

  a_sat_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && out_sat |-> out_q == Q_MAX || out_q == Q_MIN)
  else begin
    failures++;
    if (failures <= REPORTED) $error("hbd_div: saturated result is not a limit");
  end

endmodule

bind hbd_div hbd_div_checker #(
    .NUM_W(NUM_W),
    .DEN_W(DEN_W),
    .SH_W (SH_W),
    .Q_W  (Q_W)
) u_hbd_div_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_num   (in_num),
    .in_den   (in_den),
    .in_shift (in_shift),
    .out_valid(out_valid),
    .out_q    (out_q),
    .out_sat  (out_sat)
);
