module hbd_fifo_checker #(
    parameter WIDTH = 32,
    parameter DEPTH = 4,
    parameter CW = $clog2(DEPTH + 1)
) (
    input             clk,
    input             rst_n,
    input             in_valid,
    input             in_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input [WIDTH-1:0] in_data,    // bind connects every port, ordering is left to the scoreboard
    /* verilator lint_on UNUSEDSIGNAL */
    input             out_valid,
    input             out_ready,
    input [WIDTH-1:0] out_data,
    input [   CW-1:0] count
);

  wire push = in_valid && in_ready;
  wire pop = out_valid && out_ready;

  // OCCUPANCY
  a_count_max :
  assert property (@(posedge clk) disable iff (!rst_n) count <= DEPTH);

  a_push_not_full :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> count < DEPTH);

  a_pop_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> count > 0);

  a_count_up :
  assert property (@(posedge clk) disable iff (!rst_n) push && !pop |=> count == $past(count) + 1);

  a_count_down :
  assert property (@(posedge clk) disable iff (!rst_n) pop && !push |=> count == $past(count) - 1);

  a_count_hold :
  assert property (@(posedge clk) disable iff (!rst_n) push == pop |=> $stable(count));

  // FLAGS
  a_ready_is_not_full :
  assert property (@(posedge clk) disable iff (!rst_n) in_ready == (count != DEPTH));

  a_valid_is_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (count != 0));

  // OUTPUT HOLD
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));

  // RESET
  // Checked from the second cycle of reset on. The simulator models the
  // asynchronous reset as an edge, so a reset that starts low from random
  // initial state only clears the flops at the first clock edge.
  a_reset_empty :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> count == 0 && !out_valid && in_ready);

endmodule

bind hbd_fifo hbd_fifo_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH),
    .CW   (CW)
) u_hbd_fifo_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    (count)
);
