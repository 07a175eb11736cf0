module hbd_ensemble_checker #(
    parameter PIXEL_W  = 16,
    parameter TILE_MAX = 512,
    parameter LANES    = 16,
    parameter TREES    = 256,
    parameter DEPTH    = 6
) (
    clk,
    rst_n,
    ens_sof_s0,
    ens_slot_s0,
    sr_last,
    ens_last_s5,
    ens_sof_s5,
    ens_eof_s5,
    ens_decide,
    ens_win_valid_q,
    ens_vec_in_ready,
    ens_vec_valid,
    ens_frame_in_ready,
    ens_frame_valid,
    er_valid,
    er_kind,
    dec_valid,
    ens_eof_valid,
    ev_decision
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hbd_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer TILE_GAP = 16;

  input clk;
  input rst_n;
  input ens_sof_s0;
  input ens_slot_s0;
  input sr_last;
  input ens_last_s5;
  input ens_sof_s5;
  input ens_eof_s5;
  input ens_decide;
  input ens_win_valid_q;
  input ens_vec_in_ready;
  input ens_vec_valid;
  input ens_frame_in_ready;
  input ens_frame_valid;
  input er_valid;
  input er_kind;
  input dec_valid;
  input ens_eof_valid;
  input ev_decision;

  // FIFOS
  a_vec_room :
  assert property (@(posedge clk) disable iff (!rst_n) ens_slot_s0 && sr_last |-> ens_vec_in_ready);

  a_vec_present :
  assert property (@(posedge clk) disable iff (!rst_n) ens_last_s5 |-> ens_vec_valid);

  a_frame_room :
  assert property (@(posedge clk) disable iff (!rst_n) ens_sof_s0 |-> ens_frame_in_ready);

  a_frame_present :
  assert property (@(posedge clk) disable iff (!rst_n)
      ens_last_s5 || ens_sof_s5 || ens_eof_s5 |-> ens_frame_valid);

  // RESULTS
  // Tile results keep the stated spacing, and an accepted frame has scored
  // at least one tile before it is decided.
  reg [4:0] chk_tile_gap_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_tile_gap_q <= 5'd31;
    end else if (er_valid && er_kind == ER_TILE) begin
      chk_tile_gap_q <= 5'd1;
    end else if (chk_tile_gap_q != 5'd31) begin
      chk_tile_gap_q <= chk_tile_gap_q + 1'b1;
    end
  end

  a_tile_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      er_valid && er_kind == ER_TILE |-> chk_tile_gap_q >= TILE_GAP);

  a_decided_has_tile :
  assert property (@(posedge clk) disable iff (!rst_n) ens_decide |-> ens_win_valid_q);

  a_frame_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      er_valid && er_kind == ER_FRAME |-> dec_valid);

  a_decision_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_valid |-> er_valid && er_kind == ER_FRAME && ens_eof_valid);

  a_event :
  assert property (@(posedge clk) disable iff (!rst_n) ev_decision == dec_valid);

endmodule

bind hbd_ensemble hbd_ensemble_checker #(
    .PIXEL_W (PIXEL_W),
    .TILE_MAX(TILE_MAX),
    .LANES   (LANES),
    .TREES   (TREES),
    .DEPTH   (DEPTH)
) u_hbd_ensemble_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .ens_sof_s0        (ens_sof_s0),
    .ens_slot_s0       (ens_slot_s0),
    .sr_last           (sr_data[SR_LAST]),
    .ens_last_s5       (ens_last_s5),
    .ens_sof_s5        (ens_sof_s5),
    .ens_eof_s5        (ens_eof_s5),
    .ens_decide        (ens_decide),
    .ens_win_valid_q   (ens_win_valid_q),
    .ens_vec_in_ready  (ens_vec_in_ready),
    .ens_vec_valid     (ens_vec_valid),
    .ens_frame_in_ready(ens_frame_in_ready),
    .ens_frame_valid   (ens_frame_valid),
    .er_valid          (er_valid),
    .er_kind           (er_kind),
    .dec_valid         (dec_valid),
    .ens_eof_valid     (ens_eof_valid),
    .ev_decision       (ev_decision)
);
