module fakeregfile_32x46 (
    input             rclk,
    input             wclk,
    input             ren_in,
    input             wen_in,
    input      [ 4:0] raddr_in,
    input      [ 4:0] waddr_in,
    input      [45:0] wdata_in,
    input      [45:0] wmask_in,
    output reg [45:0] rdata_out
);

  reg [45:0] mem[0:31];

  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // The output is undefined except after a read, and a read of the word
  // being written in the same cycle is undefined too. Both clocks are taken
  // to be the same clock for the collision check.
  always @(posedge rclk) begin
    if (ren_in && !(wen_in && waddr_in == raddr_in)) begin
      rdata_out <= mem[raddr_in];
    end else begin
      rdata_out <= {46{1'bx}};
    end
  end

endmodule
