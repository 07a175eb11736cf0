// Reset synchronizer with asynchronous assertion and synchronous release.
module hbd_rst_sync (
    input  clk,
    input  rst_n_in,
    output rst_n_out
);

  localparam integer STAGES = 2;

  reg [STAGES-1:0] sync_q;

  always @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      sync_q <= {STAGES{1'b0}};
    end else begin
      sync_q <= {sync_q[STAGES-2:0], 1'b1};
    end
  end

  assign rst_n_out = sync_q[STAGES-1];

endmodule
