// Registered validity check of the shadowed frame set.
module hbd_regs_check #(
    parameter PIXEL_W  = 16,
    parameter TILE_MAX = 512,
    parameter LANES    = 16,
    parameter TREES    = 256,
    parameter DEPTH    = 6
) (
    clk,
    rst_n,
    chk_frame_w,
    chk_frame_h,
    chk_tile_log2,
    chk_grid_x0,
    chk_grid_y0,
    chk_tiles_x,
    chk_tiles_y,
    chk_persist_k,
    chk_persist_n,
    chk_record_mode,
    chk_trig_width,
    chk_ok_q,
    chk_tcount_q
);

  /* verilator lint_off UNUSEDPARAM */  // shared includes, each unit uses a subset
  `include "hbd_params.vh"
  `include "hbd_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input clk;
  input rst_n;
  input [DIM_W-1:0] chk_frame_w;
  input [DIM_W-1:0] chk_frame_h;
  input [TLOG2_W-1:0] chk_tile_log2;
  input [DIM_W-1:0] chk_grid_x0;
  input [DIM_W-1:0] chk_grid_y0;
  input [TILES_X_W-1:0] chk_tiles_x;
  input [TILES_Y_W-1:0] chk_tiles_y;
  input [4:0] chk_persist_k;
  input [4:0] chk_persist_n;
  input [1:0] chk_record_mode;
  input [7:0] chk_trig_width;
  output reg chk_ok_q;
  output reg [TCOUNT_W-1:0] chk_tcount_q;

  localparam integer QUAD_W = DIM_W - 2;  // W/4 and H/4
  localparam integer AREA_W = 2 * QUAD_W;
  localparam integer SHIFT_MAX = (1 << TLOG2_W) - 1;
  localparam integer SPAN_X_W = TILES_X_W + SHIFT_MAX;
  localparam integer SPAN_Y_W = TILES_Y_W + SHIFT_MAX;
  localparam integer END_W = SPAN_Y_W + 1;
  localparam integer PROD_W = TILES_X_W + TILES_Y_W;
  localparam integer AREA_MIN_INT = LATENCY / 4;
  localparam integer TCOUNT_RESET_INT = RST_TILES_X * RST_TILES_Y;

  localparam [DIM_W-1:0] DIM_MIN = 64;
  localparam [DIM_W-1:0] DIM_MAX = 4096;
  localparam [TLOG2_W-1:0] LOG2_MIN = TILE_LOG2_MIN[TLOG2_W-1:0];
  localparam [TLOG2_W-1:0] LOG2_MAX = TILE_LOG2_MAX[TLOG2_W-1:0];
  localparam [TILES_X_W-1:0] ACROSS_MAX = TILES_X_MAX[TILES_X_W-1:0];
  localparam [TILES_Y_W-1:0] DOWN_MAX = TILES_MAX[TILES_Y_W-1:0];
  localparam [PROD_W-1:0] TOTAL_MAX = TILES_MAX[PROD_W-1:0];
  localparam [4:0] PERSIST_MAX = 5'd16;

  // W * H / 4 > L, written as (W/4) * (H/4) > floor(L/4) for multiples of 4
  localparam [AREA_W-1:0] AREA_MIN = AREA_MIN_INT[AREA_W-1:0];
  localparam [TCOUNT_W-1:0] TCOUNT_RESET = TCOUNT_RESET_INT[TCOUNT_W-1:0];

  // SIZE RULES
  wire dim_w_ok = (chk_frame_w[1:0] == 2'b00) && (chk_frame_w >= DIM_MIN) &&
      (chk_frame_w <= DIM_MAX);
  wire dim_h_ok = (chk_frame_h[1:0] == 2'b00) && (chk_frame_h >= DIM_MIN) &&
      (chk_frame_h <= DIM_MAX);
  wire tile_ok = (chk_tile_log2 >= LOG2_MIN) && (chk_tile_log2 <= LOG2_MAX);
  wire x0_ok = (chk_grid_x0[1:0] == 2'b00);

  // GRID SHAPE
  wire [PROD_W-1:0] tile_product = chk_tiles_x * chk_tiles_y;
  wire grid_ok = (chk_tiles_x != 0) && (chk_tiles_x <= ACROSS_MAX) && (chk_tiles_y != 0) &&
      (chk_tiles_y <= DOWN_MAX) && (tile_product <= TOTAL_MAX);

  // GRID INSIDE THE FRAME
  wire [SPAN_X_W-1:0] span_x = {{SHIFT_MAX{1'b0}}, chk_tiles_x} << chk_tile_log2;
  wire [SPAN_Y_W-1:0] span_y = {{SHIFT_MAX{1'b0}}, chk_tiles_y} << chk_tile_log2;
  wire [END_W-1:0] end_x = {{(END_W - DIM_W) {1'b0}}, chk_grid_x0} +
      {{(END_W - SPAN_X_W) {1'b0}}, span_x};
  wire [END_W-1:0] end_y = {{(END_W - DIM_W) {1'b0}}, chk_grid_y0} +
      {{(END_W - SPAN_Y_W) {1'b0}}, span_y};
  wire fit_ok = (end_x <= {{(END_W - DIM_W) {1'b0}}, chk_frame_w}) &&
      (end_y <= {{(END_W - DIM_W) {1'b0}}, chk_frame_h});

  // FRAME LONGER THAN L
  wire [AREA_W-1:0] quad_area = chk_frame_w[DIM_W-1:2] * chk_frame_h[DIM_W-1:2];
  wire area_ok = (quad_area > AREA_MIN);

  // DECISION SETTINGS
  wire persist_ok = (chk_persist_k != 0) && (chk_persist_k <= chk_persist_n) &&
      (chk_persist_n <= PERSIST_MAX);
  wire mode_ok = (chk_record_mode <= RMODE_TILE);
  wire width_ok = (chk_trig_width != 8'd0);

  wire set_ok = dim_w_ok && dim_h_ok && tile_ok && x0_ok && grid_ok && fit_ok && area_ok &&
      persist_ok && mode_ok && width_ok;

  // The reset set is valid, so the check starts passed.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_ok_q     <= 1'b1;
      chk_tcount_q <= TCOUNT_RESET;
    end else begin
      chk_ok_q     <= set_ok;
      chk_tcount_q <= tile_product[TCOUNT_W-1:0];
    end
  end

endmodule
