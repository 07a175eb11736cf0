module hbd_moments_checker #(
    parameter PIXEL_W  = 16,
    parameter TILE_MAX = 512,
    parameter LANES    = 16,
    parameter TREES    = 256,
    parameter DEPTH    = 6
) (
    clk,
    rst_n,
    ing_beat_valid,
    ing_beat,
    mom_valid,
    mom_kind,
    mom_tile,
    mom_data,
    mom_release_valid,
    fold_read,
    sof_now,
    tile_now,
    eof_now,
    release_f5,
    release_f6
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hbd_params.vh"
  `include "hbd_pixel.vh"
  /* verilator lint_on UNUSEDPARAM */

  // accept beat at the moments input to its EOF token
  localparam integer MOM_EOF_LAT = 10;

  input clk;
  input rst_n;
  input ing_beat_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  input [ING_BEAT_W-1:0] ing_beat;  // flags only
  input [MTOK_W-1:0] mom_data;  // EOF bits only
  /* verilator lint_on UNUSEDSIGNAL */
  input mom_valid;
  input [1:0] mom_kind;
  input [TILE_IDX_W-1:0] mom_tile;
  input mom_release_valid;
  input fold_read;  // internal, F3 reads a band column
  input sof_now;
  input tile_now;
  input eof_now;
  input release_f5;
  input release_f6;

  wire tok_sof = mom_valid && (mom_kind == TOK_SOF);
  wire tok_tile = mom_valid && (mom_kind == TOK_TILE);
  wire tok_eof = mom_valid && (mom_kind == TOK_EOF);

  // STREAM STATE
  reg chk_open;  // SOF sent, EOF not yet
  reg chk_any_tile;
  reg [TILE_IDX_W-1:0] chk_last_tile;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_open      <= 1'b0;
      chk_any_tile  <= 1'b0;
      chk_last_tile <= {TILE_IDX_W{1'b0}};
    end else if (tok_sof) begin
      chk_open     <= 1'b1;
      chk_any_tile <= 1'b0;
    end else if (tok_tile) begin
      chk_any_tile  <= 1'b1;
      chk_last_tile <= mom_tile;
    end else if (tok_eof) begin
      chk_open <= 1'b0;
    end
  end

  // TOKEN ORDER
  a_kind_legal :
  assert property (@(posedge clk) disable iff (!rst_n) mom_valid |-> (mom_kind != 2'd3));

  a_sof_between_frames :
  assert property (@(posedge clk) disable iff (!rst_n) tok_sof |-> !chk_open);

  a_tile_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n) tok_tile |-> chk_open);

  a_tile_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      (tok_tile && chk_any_tile) |-> (mom_tile > chk_last_tile));

  a_eof_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n) tok_eof |-> chk_open);

  a_eof_not_injected :
  assert property (@(posedge clk) disable iff (!rst_n) tok_eof |-> !mom_data[EOF_INJECTED]);

  a_release_between_frames :
  assert property (@(posedge clk) disable iff (!rst_n) mom_release_valid |-> !chk_open);

  // RATES
  a_tile_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) tok_tile |=> (!tok_tile) [* 15]);

  a_fold_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) fold_read |=> (!fold_read) [* 15]);

  a_one_token :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({sof_now, tile_now, eof_now}));

  a_one_release :
  assert property (@(posedge clk) disable iff (!rst_n) !(release_f5 && release_f6));

  // LATENCY
  a_eof_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ing_beat_valid && ing_beat[ING_ACCEPT]) |-> ##MOM_EOF_LAT (tok_eof && mom_data[EOF_ACCEPTED]));

endmodule

bind hbd_moments hbd_moments_checker #(
    .PIXEL_W (PIXEL_W),
    .TILE_MAX(TILE_MAX),
    .LANES   (LANES),
    .TREES   (TREES),
    .DEPTH   (DEPTH)
) u_hbd_moments_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .ing_beat_valid   (ing_beat_valid),
    .ing_beat         (ing_beat),
    .mom_valid        (mom_valid),
    .mom_kind         (mom_kind),
    .mom_tile         (mom_tile),
    .mom_data         (mom_data),
    .mom_release_valid(mom_release_valid),
    .fold_read        (fold_f3),
    .sof_now          (sof_now),
    .tile_now         (tile_now),
    .eof_now          (eof_now),
    .release_f5       (release_f5),
    .release_f6       (release_f6)
);
