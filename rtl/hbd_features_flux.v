// Flux, area and peak features of one tile, with their temporal differences.
module hbd_features_flux #(
    parameter PIXEL_W  = 16,
    parameter TILE_MAX = 512,
    parameter LANES    = 16,
    parameter TREES    = 256,
    parameter DEPTH    = 6,
    parameter AGE_W    = 80,  // tile age line, bit k: a tile token arrived k cycles ago
    parameter T_TOK    = 1,   // token inputs hold the tile for 16 cycles from here
    parameter T_HIST   = 3,   // prev_* hold the tile for 16 cycles from here
    parameter T_MIN    = 10,  // min_* hold the tile from here to T_HIST + 15
    parameter T_LOG    = 1,   // log2 of NA, NB one cycle later
    parameter T_LADD   = 7,   // first step of the log adder
    parameter T_OUT    = 78,  // features presented on out_*
    parameter ADD_LAT  = 3
) (
    clk,
    rst_n,
    age,
    tok_na,
    tok_nb,
    tok_a_empty,
    tok_b_empty,
    tok_peak,
    tok_nbright,
    tok_nsat,
    tok_tlog2,
    tok_tile,
    hist_none,
    prev_peak,
    prev_log,
    prev_empty,
    min_valid,
    min_log,
    log_a,
    out_vec,
    out_flags,
    out_tile
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hbd_params.vh"  // shared build definitions, most unused here
  `include "hbd_arith.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer II = 16;
  localparam integer LA_W = LOG_W + 1;  // signed difference of two log2 values
  localparam integer RND_LOG = LOG_FRAC_W - FRAC_LOG;  // fraction bits dropped at F = FRAC_LOG
  localparam integer RND_DLOG = LOG_FRAC_W - FRAC_DLOG;  // and at F = FRAC_DLOG
  localparam integer AREA_W = TLOG2_W + 2;  // -2t, signed
  localparam [FEAT_W-1:0] FEAT_MIN = 1 << (FEAT_W - 1);
  localparam [FEAT_W-1:0] FEAT_MAX = ~FEAT_MIN;
  localparam [DIV_SH_W-1:0] SH_AREA = FRAC_UNIT[DIV_SH_W-1:0];

  // LOG ADDER STEPS (offset T_LADD + step)
  // A rounding step takes the difference from the adder output ADD_LAT
  // cycles after the step that formed it.
  localparam integer LS_DPEAK = 0;  // P - Pp
  localparam integer LS_RND_A = 1;  // round log2 NA - 2t
  localparam integer LS_RND_B = 2;  // round log2 NB - 2t
  localparam integer LS_DFRAC = 3;  // log2 NB - log2 NA
  localparam integer LS_DFLUX = 4;  // log2 NA - log2 Np
  localparam integer LS_DMIN = 5;  // log2 NA - log2 min
  localparam integer LS_RND_FRAC = LS_DFRAC + ADD_LAT;
  localparam integer LS_RND_FLUX = LS_DFLUX + ADD_LAT;
  localparam integer LS_RND_MIN = LS_DMIN + ADD_LAT;

  // EARLY FEATURES
  // Every result is taken from the adder output ADD_LAT cycles after its
  // step, and the set is complete at T_EARLY. It is then copied forward
  // every 16 cycles until T_OUT.
  localparam integer T_FLAGS = T_LADD + LS_DPEAK + ADD_LAT;
  localparam integer T_EARLY = T_LADD + LS_RND_MIN + ADD_LAT + 1;
  localparam integer STAGES = (T_OUT - T_EARLY + II - 1) / II;

  localparam integer E_DPEAK = 0;
  localparam integer E_LOGFLUX_A = E_DPEAK + FEAT_W;
  localparam integer E_LOGFLUX_B = E_LOGFLUX_A + FEAT_W;
  localparam integer E_FRAC_B = E_LOGFLUX_B + FEAT_W;
  localparam integer E_DLOGFLUX = E_FRAC_B + FEAT_W;
  localparam integer E_DLOGMIN = E_DLOGFLUX + FEAT_W;
  localparam integer E_AREA_B = E_DLOGMIN + FEAT_W;
  localparam integer E_AREA_SAT = E_AREA_B + FEAT_W;
  localparam integer E_PEAK = E_AREA_SAT + FEAT_W;
  localparam integer E_TILE = E_PEAK + PIXEL_W;
  localparam integer E_FLAGS = E_TILE + TILE_IDX_W;  // default flags
  localparam integer EF_LOGFLUX_A = 0;
  localparam integer EF_LOGFLUX_B = 1;
  localparam integer EF_FRAC_B = 2;
  localparam integer EF_DLOGFLUX = 3;
  localparam integer EF_DLOGMIN = 4;
  localparam integer EF_DPEAK = 5;
  localparam integer EF_W = 6;
  localparam integer E_W = E_FLAGS + EF_W;

  input clk;
  input rst_n;
  /* verilator lint_off UNUSEDSIGNAL */
  input [AGE_W-1:0] age;  // each unit taps only its own offsets
  /* verilator lint_on UNUSEDSIGNAL */

  // TILE TOKEN, HELD FOR 16 CYCLES FROM T_TOK
  input [M00_W-1:0] tok_na;
  input [M00_W-1:0] tok_nb;
  input tok_a_empty;
  input tok_b_empty;
  input [PIXEL_W-1:0] tok_peak;
  input [CNT_W-1:0] tok_nbright;
  input [CNT_W-1:0] tok_nsat;
  input [TLOG2_W-1:0] tok_tlog2;
  input [TILE_IDX_W-1:0] tok_tile;

  // HISTORY
  input hist_none;
  input [PIXEL_W-1:0] prev_peak;
  input [LOG_W-1:0] prev_log;
  input prev_empty;
  input min_valid;
  input [LOG_W-1:0] min_log;

  output [LOG_W-1:0] log_a;  // unrounded log2 NA for the history entry

  // FEATURES AT OFFSET T_OUT, OTHER SLOTS ZERO
  output [FVEC_W-1:0] out_vec;
  output [FEATURES-1:0] out_flags;
  output [TILE_IDX_W-1:0] out_tile;

  // Token and history inputs are read only while they hold this tile, and
  // the first early register is still valid when the set is copied.
  localparam SCHEDULE_OK = (T_LADD == T_LOG + LOG2_LAT) && (STAGES >= 1) && (AGE_W > T_OUT)
                        && (T_LOG >= T_TOK) && (T_LOG + 1 <= T_TOK + II - 1)
                        && (T_LADD + LS_DPEAK >= T_HIST) && (T_LADD + LS_DPEAK <= T_TOK + II - 1)
                        && (T_FLAGS >= T_MIN) && (T_FLAGS <= T_TOK + II - 1)
                        && (T_LADD + LS_DMIN >= T_MIN) && (T_LADD + LS_DMIN <= T_HIST + II - 1)
                        && (T_EARLY <= T_FLAGS + II);

  generate
    if (!SCHEDULE_OK) begin : g_schedule_check
      hbd_features_flux_schedule_mismatch u_schedule_check ();
    end
  endgenerate

  // LOG2 OF BOTH SETS
  wire log_step_a = age[T_LOG];
  wire log_step_b = age[T_LOG+1];
  wire log_in_valid = (log_step_a & ~tok_a_empty) | (log_step_b & ~tok_b_empty);
  wire [LOG_IN_W-1:0] log_in_x = ({LOG_IN_W{log_step_a}} & tok_na)
                              | ({LOG_IN_W{log_step_b}} & tok_nb);
  wire [LOG_W-1:0] log_out_y;
  /* verilator lint_off UNUSEDSIGNAL */
  wire log_out_valid;  // the schedule knows when results arrive, the checker compares
  /* verilator lint_on UNUSEDSIGNAL */

  hbd_log2 #(
      .IN_W  (LOG_IN_W),
      .INT_W (LOG_INT_W),
      .FRAC_W(LOG_FRAC_W)
  ) u_log2 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (log_in_valid),
      .in_x     (log_in_x),
      .out_valid(log_out_valid),
      .out_y    (log_out_y)
  );

  reg [LOG_W-1:0] log_a_q;
  reg [LOG_W-1:0] log_b_q;

  always @(posedge clk) begin
    if (age[T_LOG+LOG2_LAT]) log_a_q <= log_out_y;
    if (age[T_LOG+1+LOG2_LAT]) log_b_q <= log_out_y;
  end

  assign log_a = log_a_q;

  // ROUNDING
  // RNE on a two's-complement value: floor by the shift, then add one when
  // the dropped part is above one half, or exactly one half with an odd
  // result.
  function [LA_W-1:0] rnd_floor_log;
    input [LA_W-1:0] x;
    begin
      rnd_floor_log = {{RND_LOG{x[LA_W-1]}}, x[LA_W-1:RND_LOG]};
    end
  endfunction

  function rnd_up_log;
    input [LA_W-1:0] x;
    begin
      rnd_up_log = x[RND_LOG-1] & (x[RND_LOG] | (|x[RND_LOG-2:0]));
    end
  endfunction

  function [LA_W-1:0] rnd_floor_dlog;
    input [LA_W-1:0] x;
    begin
      rnd_floor_dlog = {{RND_DLOG{x[LA_W-1]}}, x[LA_W-1:RND_DLOG]};
    end
  endfunction

  function rnd_up_dlog;
    input [LA_W-1:0] x;
    begin
      rnd_up_dlog = x[RND_DLOG-1] & (x[RND_DLOG] | (|x[RND_DLOG-2:0]));
    end
  endfunction

  // Saturation to the feature range, for the bright fraction and the flux
  // changes. The log2 flux itself always fits.
  function [FEAT_W-1:0] saturate;
    input [LA_W-1:0] x;
    begin
      if (x[LA_W-1] && !(&x[LA_W-2:FEAT_W-1])) begin
        saturate = FEAT_MIN;
      end else if (!x[LA_W-1] && (|x[LA_W-2:FEAT_W-1])) begin
        saturate = FEAT_MAX;
      end else begin
        saturate = x[FEAT_W-1:0];
      end
    end
  endfunction

  // LOG ADDER OPERANDS
  wire ls_dpeak = age[T_LADD+LS_DPEAK];
  wire ls_rnd_a = age[T_LADD+LS_RND_A];
  wire ls_rnd_b = age[T_LADD+LS_RND_B];
  wire ls_dfrac = age[T_LADD+LS_DFRAC];
  wire ls_dflux = age[T_LADD+LS_DFLUX];
  wire ls_dmin = age[T_LADD+LS_DMIN];
  wire ls_rnd_frac = age[T_LADD+LS_RND_FRAC];
  wire ls_rnd_dlog = age[T_LADD+LS_RND_FLUX] | age[T_LADD+LS_RND_MIN];

  wire [LA_W-1:0] la_l = {1'b0, log_a_q};
  wire [LA_W-1:0] lb_l = {1'b0, log_b_q};
  wire [LA_W-1:0] lprev_l = {1'b0, prev_log};
  wire [LA_W-1:0] lmin_l = {1'b0, min_log};
  wire [LA_W-1:0] peak_l = {{(LA_W - PIXEL_W) {1'b0}}, tok_peak};
  wire [LA_W-1:0] prev_peak_l = {{(LA_W - PIXEL_W) {1'b0}}, prev_peak};
  wire [LA_W-1:0] log_sum;

  // The mean over the tile is log2 N - 2t, and the integer 2t is taken off
  // in the rounding step, where it leaves the dropped bits alone.
  wire [AREA_W-1:0] area_neg = ~{1'b0, tok_tlog2, 1'b0} + {{(AREA_W - 1) {1'b0}}, 1'b1};
  wire [LA_W-1:0] area_l = {
    {(LA_W - AREA_W - FRAC_LOG) {area_neg[AREA_W-1]}}, area_neg, {FRAC_LOG{1'b0}}
  };

  wire [LA_W-1:0] floor_a = rnd_floor_log(la_l);
  wire [LA_W-1:0] floor_b = rnd_floor_log(lb_l);
  wire [LA_W-1:0] floor_frac = rnd_floor_log(log_sum);
  wire [LA_W-1:0] floor_dlog = rnd_floor_dlog(log_sum);
  wire up_a = rnd_up_log(la_l);
  wire up_b = rnd_up_log(lb_l);
  wire up_frac = rnd_up_log(log_sum);
  wire up_dlog = rnd_up_dlog(log_sum);

  wire [LA_W-1:0] log_add_a = ({LA_W{ls_dpeak}} & peak_l)
                            | ({LA_W{ls_rnd_a}} & floor_a)
                            | ({LA_W{ls_rnd_b}} & floor_b)
                            | ({LA_W{ls_dfrac}} & lb_l)
                            | ({LA_W{ls_dflux | ls_dmin}} & la_l)
                            | ({LA_W{ls_rnd_frac}} & floor_frac)
                            | ({LA_W{ls_rnd_dlog}} & floor_dlog);

  wire [LA_W-1:0] log_add_b = ({LA_W{ls_dpeak}} & ~prev_peak_l)
                            | ({LA_W{ls_rnd_a | ls_rnd_b}} & area_l)
                            | ({LA_W{ls_dfrac}} & ~la_l)
                            | ({LA_W{ls_dflux}} & ~lprev_l)
                            | ({LA_W{ls_dmin}} & ~lmin_l);

  wire log_add_cin = ls_dpeak | ls_dfrac | ls_dflux | ls_dmin
                   | (ls_rnd_a & up_a) | (ls_rnd_b & up_b)
                   | (ls_rnd_frac & up_frac) | (ls_rnd_dlog & up_dlog);

  wire log_add_valid = ls_dpeak | ls_rnd_a | ls_rnd_b | ls_dfrac | ls_dflux | ls_dmin
                     | ls_rnd_frac | ls_rnd_dlog;

  hbd_features_adder #(
      .W  (LA_W),
      .LAT(ADD_LAT)
  ) u_log_adder (
      .clk     (clk),
      .in_valid(log_add_valid),
      .in_a    (log_add_a),
      .in_b    (log_add_b),
      .in_cin  (log_add_cin),
      .out_sum (log_sum)
  );

  // EARLY FEATURE REGISTERS
  wire [FEAT_W-1:0] log_feat = saturate(log_sum);

  wire [DIV_SH_W-1:0] sh_area = SH_AREA - {{(DIV_SH_W - TLOG2_W - 1) {1'b0}}, tok_tlog2, 1'b0};
  wire [FEAT_W-1:0] area_b = {{(FEAT_W - CNT_W) {1'b0}}, tok_nbright} << sh_area;
  wire [FEAT_W-1:0] area_sat = {{(FEAT_W - CNT_W) {1'b0}}, tok_nsat} << sh_area;

  reg [FEAT_W-1:0] e_dpeak_q;
  reg [FEAT_W-1:0] e_logflux_a_q;
  reg [FEAT_W-1:0] e_logflux_b_q;
  reg [FEAT_W-1:0] e_frac_b_q;
  reg [FEAT_W-1:0] e_dlogflux_q;
  reg [FEAT_W-1:0] e_dlogmin_q;
  reg [FEAT_W-1:0] e_area_b_q;
  reg [FEAT_W-1:0] e_area_sat_q;
  reg [PIXEL_W-1:0] e_peak_q;
  reg [TILE_IDX_W-1:0] e_tile_q;
  reg [EF_W-1:0] e_flags_q;

  always @(posedge clk) begin
    if (age[T_LADD+LS_DPEAK+ADD_LAT]) e_dpeak_q <= log_feat;
    if (age[T_LADD+LS_RND_A+ADD_LAT]) e_logflux_a_q <= log_feat;
    if (age[T_LADD+LS_RND_B+ADD_LAT]) e_logflux_b_q <= log_feat;
    if (age[T_LADD+LS_RND_FRAC+ADD_LAT]) e_frac_b_q <= log_feat;
    if (age[T_LADD+LS_RND_FLUX+ADD_LAT]) e_dlogflux_q <= log_feat;
    if (age[T_LADD+LS_RND_MIN+ADD_LAT]) e_dlogmin_q <= log_feat;

    if (age[T_FLAGS]) begin
      e_area_b_q <= area_b;
      e_area_sat_q <= area_sat;
      e_peak_q <= tok_peak;
      e_tile_q <= tok_tile;
      e_flags_q[EF_LOGFLUX_A] <= tok_a_empty;
      e_flags_q[EF_LOGFLUX_B] <= tok_b_empty;
      e_flags_q[EF_FRAC_B] <= tok_a_empty | tok_b_empty;
      e_flags_q[EF_DLOGFLUX] <= tok_a_empty | hist_none | prev_empty;
      e_flags_q[EF_DLOGMIN] <= tok_a_empty | ~min_valid;
      e_flags_q[EF_DPEAK] <= hist_none;
    end
  end

  // CARRY TO THE OUTPUT
  wire [E_W-1:0] early_s0 = {
    e_flags_q,
    e_tile_q,
    e_peak_q,
    e_area_sat_q,
    e_area_b_q,
    e_dlogmin_q,
    e_dlogflux_q,
    e_frac_b_q,
    e_logflux_b_q,
    e_logflux_a_q,
    e_dpeak_q
  };

  reg [E_W-1:0] early_q[1:STAGES];
  integer stage;

  always @(posedge clk) begin
    if (age[T_EARLY]) early_q[1] <= early_s0;
    for (stage = 2; stage <= STAGES; stage = stage + 1) begin
      if (age[T_EARLY+II*(stage-1)]) early_q[stage] <= early_q[stage-1];
    end
  end

  wire [E_W-1:0] early = early_q[STAGES];
  wire [EF_W-1:0] early_flags = early[E_FLAGS+:EF_W];

  // OUTPUTS WITH DEFAULTS
  wire [FEAT_W-1:0] feat_logflux_a = early_flags[EF_LOGFLUX_A] ? FEAT_MIN
                                                   : early[E_LOGFLUX_A+:FEAT_W];
  wire [FEAT_W-1:0] feat_logflux_b = early_flags[EF_LOGFLUX_B] ? FEAT_MIN
                                                   : early[E_LOGFLUX_B+:FEAT_W];
  wire [FEAT_W-1:0] feat_frac_b = early_flags[EF_FRAC_B] ? FEAT_MIN : early[E_FRAC_B+:FEAT_W];
  wire [FEAT_W-1:0] feat_dlogflux = early_flags[EF_DLOGFLUX] ? {FEAT_W{1'b0}}
                                                   : early[E_DLOGFLUX+:FEAT_W];
  wire [FEAT_W-1:0] feat_dlogmin = early_flags[EF_DLOGMIN] ? {FEAT_W{1'b0}}
                                                   : early[E_DLOGMIN+:FEAT_W];
  wire [FEAT_W-1:0] feat_dpeak = early_flags[EF_DPEAK] ? {FEAT_W{1'b0}} : early[E_DPEAK+:FEAT_W];

  genvar slot;
  generate
    for (slot = 0; slot < FEATURES; slot = slot + 1) begin : g_slot
      if (slot == F_LOGFLUX_A) begin : g_logflux_a
        assign out_vec[slot*FEAT_W+:FEAT_W] = feat_logflux_a;
        assign out_flags[slot] = early_flags[EF_LOGFLUX_A];
      end else if (slot == F_LOGFLUX_B) begin : g_logflux_b
        assign out_vec[slot*FEAT_W+:FEAT_W] = feat_logflux_b;
        assign out_flags[slot] = early_flags[EF_LOGFLUX_B];
      end else if (slot == F_AREA_B) begin : g_area_b
        assign out_vec[slot*FEAT_W+:FEAT_W] = early[E_AREA_B+:FEAT_W];
        assign out_flags[slot] = 1'b0;
      end else if (slot == F_AREA_SAT) begin : g_area_sat
        assign out_vec[slot*FEAT_W+:FEAT_W] = early[E_AREA_SAT+:FEAT_W];
        assign out_flags[slot] = 1'b0;
      end else if (slot == F_PEAK) begin : g_peak
        assign out_vec[slot*FEAT_W+:FEAT_W] = {{(FEAT_W - PIXEL_W) {1'b0}}, early[E_PEAK+:PIXEL_W]};
        assign out_flags[slot] = 1'b0;
      end else if (slot == F_FRAC_B) begin : g_frac_b
        assign out_vec[slot*FEAT_W+:FEAT_W] = feat_frac_b;
        assign out_flags[slot] = early_flags[EF_FRAC_B];
      end else if (slot == F_DLOGFLUX) begin : g_dlogflux
        assign out_vec[slot*FEAT_W+:FEAT_W] = feat_dlogflux;
        assign out_flags[slot] = early_flags[EF_DLOGFLUX];
      end else if (slot == F_DLOGMIN) begin : g_dlogmin
        assign out_vec[slot*FEAT_W+:FEAT_W] = feat_dlogmin;
        assign out_flags[slot] = early_flags[EF_DLOGMIN];
      end else if (slot == F_DPEAK) begin : g_dpeak
        assign out_vec[slot*FEAT_W+:FEAT_W] = feat_dpeak;
        assign out_flags[slot] = early_flags[EF_DPEAK];
      end else begin : g_zero
        assign out_vec[slot*FEAT_W+:FEAT_W] = {FEAT_W{1'b0}};
        assign out_flags[slot] = 1'b0;
      end
    end
  endgenerate

  assign out_tile = early[E_TILE+:TILE_IDX_W];

endmodule
