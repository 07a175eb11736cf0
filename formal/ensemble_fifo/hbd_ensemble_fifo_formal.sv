// Formal harness of hbd_ensemble: the frame and vector FIFOs always have room and data.
module hbd_ensemble_fifo_formal #(
    parameter PIXEL_W  = 12,
    parameter TILE_MAX = 64,
    parameter LANES    = 4,
    parameter TREES    = 64,
    parameter DEPTH    = 4,
    parameter REACH    = 0
) (
    clk,
    rst_n,
    fv_go,
    fv_end_frame,
    fv_content,
    ms_bank_corrupt
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hbd_params.vh"
  `include "hbd_score.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SLOT_LAST_INT = SLOTS - 1;
  localparam [SLOT_W-1:0] SLOT_LAST = SLOT_LAST_INT[SLOT_W-1:0];

  // Fullest levels. A vector waits five cycles and the last slots of two
  // tiles are at least SLOTS apart. A frame waits from its SOF to five cycles
  // after its EOF, and a frame is at least SLOTS + 2 tokens long, so only the
  // previous frame can still be waiting when a SOF arrives.
  localparam integer VEC_PEAK = 1 + 4 / SLOTS;
  localparam integer FRAME_PEAK = 2;

  input clk;
  input rst_n;
  input fv_go;  // emit the next token of the stream this cycle
  input fv_end_frame;  // between tiles, end the frame instead of starting a tile
  input [SR_W-1:0] fv_content;  // free token fields
  input [1:0] ms_bank_corrupt;

  // STREAM GENERATOR
  // Frames of SOF, tiles of SLOTS slots each and EOF, with stalls anywhere.
  // A frame can also end before its first tile, which then holds back the
  // next SOF until the ensemble is empty.
  reg fv_in_frame_q;
  reg fv_in_tile_q;
  reg fv_has_tile_q;
  reg fv_drain_q;  // a frame without tiles has ended
  reg [SLOT_W-1:0] fv_slot_q;

  wire fv_empty = (u_dut.ens_frame_count == 0);
  wire fv_sof = fv_go && !fv_in_frame_q;
  wire fv_eof = fv_go && fv_in_frame_q && !fv_in_tile_q && fv_end_frame;
  wire fv_slot = fv_go && fv_in_frame_q && !fv_eof;
  wire fv_first = fv_slot && !fv_in_tile_q;
  wire fv_last = fv_slot && (fv_slot_q == SLOT_LAST);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_in_frame_q <= 1'b0;
      fv_in_tile_q  <= 1'b0;
      fv_has_tile_q <= 1'b0;
      fv_drain_q    <= 1'b0;
      fv_slot_q     <= {SLOT_W{1'b0}};
    end else begin
      if (fv_sof) begin
        fv_in_frame_q <= 1'b1;
        fv_has_tile_q <= 1'b0;
      end else if (fv_eof) begin
        fv_in_frame_q <= 1'b0;
      end

      if (fv_eof && !fv_has_tile_q) begin
        fv_drain_q <= 1'b1;
      end else if (fv_empty) begin
        fv_drain_q <= 1'b0;
      end

      if (fv_slot) begin
        fv_in_tile_q <= !fv_last;
        fv_slot_q    <= fv_last ? {SLOT_W{1'b0}} : fv_slot_q + 1'b1;
        if (fv_last) fv_has_tile_q <= 1'b1;
      end
    end
  end

  reg  [SR_W-1:0] sr_data;
  wire            sr_valid = fv_sof || fv_eof || fv_slot;

  always @* begin
    sr_data = fv_content;
    sr_data[SR_KIND_LSB+:2] = fv_sof ? TOK_SOF : (fv_eof ? TOK_EOF : TOK_TILE);
    sr_data[SR_FIRST] = fv_first;
    sr_data[SR_LAST] = fv_last;
  end

  // DUT
  /* verilator lint_off UNUSEDSIGNAL */
  wire            er_valid;
  wire            er_kind;
  wire [ER_W-1:0] er_data;
  wire            dec_valid;
  wire            dec_trigger;
  wire            dec_injected;
  wire [     7:0] dec_trig_width;
  wire            ens_eof_valid;
  wire            ens_eof_injected;
  wire            ev_decision;
  /* verilator lint_on UNUSEDSIGNAL */

  hbd_ensemble #(
      .PIXEL_W (PIXEL_W),
      .TILE_MAX(TILE_MAX),
      .LANES   (LANES),
      .TREES   (TREES),
      .DEPTH   (DEPTH)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .sr_valid        (sr_valid),
      .sr_data         (sr_data),
      .ms_bank_corrupt (ms_bank_corrupt),
      .er_valid        (er_valid),
      .er_kind         (er_kind),
      .er_data         (er_data),
      .dec_valid       (dec_valid),
      .dec_trigger     (dec_trigger),
      .dec_injected    (dec_injected),
      .dec_trig_width  (dec_trig_width),
      .ens_eof_valid   (ens_eof_valid),
      .ens_eof_injected(ens_eof_injected),
      .ev_decision     (ev_decision)
  );

  // RESET AT START
  /* verilator lint_off PROCASSINIT */  // proof-only register starts from its initial value
  reg fv_first_q = 1'b1;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk) fv_first_q <= 1'b0;

  // ENVIRONMENT RULES
  // Every tile has exactly SLOTS slot results, TREES / LANES, which the
  // build rules keep at 4 or more (Build parameters: TREES at least 64 and
  // LANES at most 16). The generator makes only such tiles.
  // A frame without tiles is an injected frame aborted before its first
  // vector. No later frame starts until its end has left the ensemble
  // (Feature injection, Read errors).
  always @* begin
    if (fv_first_q) assume (!rst_n);
    if (rst_n && fv_sof) assume (!fv_drain_q || fv_empty);
  end

  // PROPERTIES
  wire vec_push = u_dut.ens_slot_s0 && sr_data[SR_LAST];
  wire vec_room = !vec_push || u_dut.ens_vec_in_ready;
  wire vec_present = !u_dut.ens_last_s5 || u_dut.ens_vec_valid;
  wire frame_room = !u_dut.ens_sof_s0 || u_dut.ens_frame_in_ready;
  wire frame_present =
      !(u_dut.ens_last_s5 || u_dut.ens_sof_s5 || u_dut.ens_eof_s5) || u_dut.ens_frame_valid;

  always @* begin
    if (rst_n && REACH == 0) begin
      a_vec_room : assert (vec_room);
      a_vec_present : assert (vec_present);
      a_vec_level : assert (u_dut.ens_vec_count <= VEC_PEAK);
      a_frame_room : assert (frame_room);
      a_frame_present : assert (frame_present);
      a_frame_level : assert (u_dut.ens_frame_count <= FRAME_PEAK);
    end
  end

  // INDUCTION INVARIANTS
  // The FIFO counts equal the vectors and frames that the tag pipeline and
  // the generator still hold.
  reg [3:0] fv_lasts;
  reg [3:0] fv_eofs;
  integer fv_stage;

  always @* begin
    fv_lasts = 4'd0;
    fv_eofs  = 4'd0;
    for (fv_stage = 1; fv_stage <= 5; fv_stage = fv_stage + 1) begin
      if (u_dut.ens_valid_s[fv_stage]) begin
        case (u_dut.ens_tag_s[fv_stage][1:0])
          TOK_TILE: fv_lasts = fv_lasts + {3'd0, u_dut.ens_tag_s[fv_stage][u_dut.TAG_LAST]};
          TOK_EOF:  fv_eofs = fv_eofs + 4'd1;
          default:  ;
        endcase
      end
    end
  end

  always @* begin
    if (rst_n && REACH == 0) begin
      h_vec_count : assert (u_dut.ens_vec_count == fv_lasts);
      h_frame_count : assert (u_dut.ens_frame_count == {3'd0, fv_in_frame_q} + fv_eofs);
      h_tile : assert (!fv_in_tile_q || fv_in_frame_q);
      h_slot : assert (fv_in_tile_q || (fv_slot_q == {SLOT_W{1'b0}}));
    end
  end

  // REACHABILITY
  // Each FIFO reaches its fullest level.
  reg fv_reached;

  always @* begin
    case (REACH)
      1: fv_reached = (u_dut.ens_vec_count == VEC_PEAK);
      2: fv_reached = (u_dut.ens_frame_count == FRAME_PEAK);
      default: fv_reached = 1'b0;
    endcase
  end

  always @* begin
    if (rst_n && REACH != 0) begin
      r_not_reached : assert (!fv_reached);
    end
  end

endmodule
