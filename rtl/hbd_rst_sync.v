// Reset synchronizer with asynchronous assertion and synchronous release.
module hbd_rst_sync (
    input  clk,
    input  rst_n_in,
    output rst_n_out
);

  // Two separate flops, because the second one drives asynchronous resets
  // and must not share a vector with the first one's data path.
  reg meta_q;
  reg sync_q;

  always @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      meta_q <= 1'b0;
      sync_q <= 1'b0;
    end else begin
      meta_q <= 1'b1;
      sync_q <= meta_q;
    end
  end

  assign rst_n_out = sync_q;

endmodule
