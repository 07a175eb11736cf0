module fakeram_64x20 (
    input             clk,
    input             ce_in,
    input             we_in,
    input      [ 5:0] addr_in,
    input      [19:0] wd_in,
    output reg [19:0] rd_out
);

  reg [19:0] mem[0:63];

  // The output is undefined except after a read.
  always @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= {20{1'bx}};
    end
  end

endmodule
