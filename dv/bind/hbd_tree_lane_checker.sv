module hbd_tree_lane_checker #(
    parameter PIXEL_W  = 16,
    parameter TILE_MAX = 512,
    parameter LANES    = 16,
    parameter TREES    = 256,
    parameter DEPTH    = 6
) (
    clk,
    rst_n,
    ln_read,
    mnt_en,
    mnt_we
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hbd_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  input clk;
  input rst_n;
  input [LEVELS-1:0] ln_read;
  input [LEVELS-1:0] mnt_en;
  input mnt_we;

  // MEMORY PORTS
  // A maintenance access never shares a cycle with a lane read of the same
  // level, and it addresses one level at a time.
  a_port_free :
  assert property (@(posedge clk) disable iff (!rst_n) (ln_read & mnt_en) == {LEVELS{1'b0}});

  a_one_level :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(mnt_en));

  // COVER
  c_write :
  cover property (@(posedge clk) (|mnt_en) && mnt_we);

endmodule

bind hbd_tree_lane hbd_tree_lane_checker #(
    .PIXEL_W (PIXEL_W),
    .TILE_MAX(TILE_MAX),
    .LANES   (LANES),
    .TREES   (TREES),
    .DEPTH   (DEPTH)
) u_hbd_tree_lane_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .ln_read(ln_read_s0),
    .mnt_en (mnt_en_s0),
    .mnt_we (mnt_write_s0)
);
