// Feature engine: a fixed 16-cycle schedule from moment tokens to feature vectors.
module hbd_features #(
    parameter PIXEL_W  = 16,
    parameter TILE_MAX = 512,
    parameter LANES    = 16,
    parameter TREES    = 256,
    parameter DEPTH    = 6
) (
    clk,
    rst_n,
    mom_valid,
    mom_kind,
    mom_tile,
    mom_data,
    ft_valid,
    ft_kind,
    ft_tile,
    ft_data
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hbd_params.vh"  // shared build definitions, most unused here
  `include "hbd_arith.vh"
  /* verilator lint_on UNUSEDPARAM */

  // SCHEDULE
  // Offsets count cycles from the one in which the tile token arrives. Each
  // shared unit serves one tile within a window of 16 offsets and every
  // register is read within 16 cycles of its write, so tiles arriving any
  // 16 or more cycles apart never meet on a unit or a register.
  localparam integer II = 16;
  localparam integer ADD_LAT = 3;  // hbd_features_adder
  localparam integer T_TOK = 1;  // token registers hold the tile from here for II cycles
  localparam integer T_MUL = T_TOK;
  localparam integer T_LOG = T_TOK;
  localparam integer T_SUB = T_MUL + MUL_LAT;
  localparam integer T_DIV = T_SUB + ADD_LAT - 1;
  localparam integer T_DIVOUT = T_DIV + DIV_LAT;
  localparam integer T_OUT = T_DIVOUT + II - 1;
  localparam integer T_LADD = T_LOG + LOG2_LAT;
  localparam integer H_PREV = T_TOK + 2;
  localparam integer H_MIN = T_TOK + HIST_FRAMES + 1;
  localparam integer H_WR = T_TOK + HIST_FRAMES;
  localparam integer FEAT_LAT = T_OUT + 1;  // mom_valid to ft_valid, every token kind
  localparam integer AGE_W = T_OUT + 1;

  // Control tokens come at most twice per 1,024 cycles, so two can be in
  // flight at once.
  localparam integer CTRL_DEPTH = 2;
  localparam integer CF_W = 2 + TILE_IDX_W + CTX_W;

  input clk;
  input rst_n;

  // MOMENT TOKENS
  input mom_valid;
  input [1:0] mom_kind;
  input [TILE_IDX_W-1:0] mom_tile;
  input [MTOK_W-1:0] mom_data;

  // FEATURE TOKENS
  output ft_valid;
  output [1:0] ft_kind;
  output [TILE_IDX_W-1:0] ft_tile;
  output [FTOK_W-1:0] ft_data;

  generate
    if (FEAT_LAT > LAT_FEAT || H_WR < T_LADD + 1 || H_WR > T_TOK + II - 1 ||
        H_WR > T_LADD + II) begin : g_schedule_check
      hbd_features_schedule_exceeds_budget u_schedule_check ();
    end
  endgenerate

  wire tile_in = mom_valid && (mom_kind == TOK_TILE);
  wire ctrl_in = mom_valid && (mom_kind != TOK_TILE);
  wire sof_in = mom_valid && (mom_kind == TOK_SOF);

  // AGE LINES
  // Bit k of the tile line is set k cycles after a tile token, and every
  // step of the schedule is a tap of it.
  reg [T_OUT:1] tile_age_q;
  reg [T_OUT:1] ctrl_age_q;
  wire [AGE_W-1:0] age = {tile_age_q, tile_in};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tile_age_q <= {T_OUT{1'b0}};
      ctrl_age_q <= {T_OUT{1'b0}};
    end else begin
      tile_age_q <= {tile_age_q[T_OUT-1:1], tile_in};
      ctrl_age_q <= {ctrl_age_q[T_OUT-1:1], ctrl_in};
    end
  end

  // FRAME CONTEXT
  reg [TLOG2_W-1:0] frame_tlog2_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_tlog2_q <= TILE_LOG2_MIN[TLOG2_W-1:0];
    end else if (sof_in) begin
      frame_tlog2_q <= mom_data[CTX_TLOG2_LSB+:TLOG2_W];
    end
  end

  // TOKEN REGISTERS
  reg [MOM_W-1:0] tok_data_q;
  reg [TILE_IDX_W-1:0] tok_tile_q;
  reg [TLOG2_W-1:0] tok_tlog2_q;
  reg tok_a_empty_q;
  reg tok_b_empty_q;

  always @(posedge clk) begin
    if (tile_in) begin
      tok_data_q    <= mom_data[MOM_W-1:0];
      tok_tile_q    <= mom_tile;
      tok_tlog2_q   <= frame_tlog2_q;
      tok_a_empty_q <= ~|mom_data[MOM_ALL_LSB+SET_M00_LSB+:M00_W];
      tok_b_empty_q <= ~|mom_data[MOM_BRIGHT_LSB+SET_M00_LSB+:M00_W];
    end
  end

  wire [SET_W-1:0] tok_set_a = tok_data_q[MOM_ALL_LSB+:SET_W];
  wire [SET_W-1:0] tok_set_b = tok_data_q[MOM_BRIGHT_LSB+:SET_W];
  wire [M00_W-1:0] tok_na = tok_set_a[SET_M00_LSB+:M00_W];
  wire [M00_W-1:0] tok_nb = tok_set_b[SET_M00_LSB+:M00_W];
  wire [PIXEL_W-1:0] tok_peak = tok_data_q[MOM_PEAK_LSB+:PIXEL_W];

  // HISTORY
  wire hist_none;
  wire [M00_W-1:0] prev_n;
  wire [M10_W-1:0] prev_m10;
  wire [M10_W-1:0] prev_m01;
  wire [PIXEL_W-1:0] prev_peak;
  wire [LOG_W-1:0] prev_log;
  wire prev_empty;
  wire min_valid;
  wire [LOG_W-1:0] min_log;
  wire [LOG_W-1:0] log_a;

  hbd_history #(
      .PIXEL_W (PIXEL_W),
      .TILE_MAX(TILE_MAX),
      .LANES   (LANES),
      .TREES   (TREES),
      .DEPTH   (DEPTH),
      .PREV_AT (H_PREV),
      .MIN_AT  (H_MIN)
  ) u_history (
      .clk           (clk),
      .rst_n         (rst_n),
      .tok_valid     (mom_valid),
      .tok_kind      (mom_kind),
      .tok_tile      (mom_tile),
      .tok_hist_reset(mom_data[CTX_HIST_RESET]),
      .tok_accepted  (mom_data[EOF_ACCEPTED]),
      .wr_valid      (age[H_WR]),
      .wr_n          (tok_na),
      .wr_m10        (tok_set_a[SET_M10_LSB+:M10_W]),
      .wr_m01        (tok_set_a[SET_M01_LSB+:M10_W]),
      .wr_peak       (tok_peak),
      .wr_log        (log_a),
      .hist_none     (hist_none),
      .prev_n        (prev_n),
      .prev_m10      (prev_m10),
      .prev_m01      (prev_m01),
      .prev_peak     (prev_peak),
      .prev_log      (prev_log),
      .prev_empty    (prev_empty),
      .min_valid     (min_valid),
      .min_log       (min_log)
  );

  // DIVISION FEATURES
  wire [  FVEC_W-1:0] shape_vec;
  wire [FEATURES-1:0] shape_flags;

  hbd_features_shape #(
      .PIXEL_W (PIXEL_W),
      .TILE_MAX(TILE_MAX),
      .LANES   (LANES),
      .TREES   (TREES),
      .DEPTH   (DEPTH),
      .AGE_W   (AGE_W),
      .T_TOK   (T_TOK),
      .T_HIST  (H_PREV),
      .T_MUL   (T_MUL),
      .T_SUB   (T_SUB),
      .T_DIV   (T_DIV),
      .T_OUT   (T_OUT),
      .ADD_LAT (ADD_LAT)
  ) u_shape (
      .clk        (clk),
      .rst_n      (rst_n),
      .age        (age),
      .tok_set_a  (tok_set_a),
      .tok_set_b  (tok_set_b),
      .tok_a_empty(tok_a_empty_q),
      .tok_b_empty(tok_b_empty_q),
      .tok_tlog2  (tok_tlog2_q),
      .hist_none  (hist_none),
      .prev_n     (prev_n),
      .prev_m10   (prev_m10),
      .prev_m01   (prev_m01),
      .prev_empty (prev_empty),
      .out_vec    (shape_vec),
      .out_flags  (shape_flags)
  );

  // FLUX, AREA AND PEAK FEATURES
  wire [FVEC_W-1:0] flux_vec;
  wire [FEATURES-1:0] flux_flags;
  wire [TILE_IDX_W-1:0] flux_tile;

  hbd_features_flux #(
      .PIXEL_W (PIXEL_W),
      .TILE_MAX(TILE_MAX),
      .LANES   (LANES),
      .TREES   (TREES),
      .DEPTH   (DEPTH),
      .AGE_W   (AGE_W),
      .T_TOK   (T_TOK),
      .T_HIST  (H_PREV),
      .T_MIN   (H_MIN),
      .T_LOG   (T_LOG),
      .T_LADD  (T_LADD),
      .T_OUT   (T_OUT),
      .ADD_LAT (ADD_LAT)
  ) u_flux (
      .clk        (clk),
      .rst_n      (rst_n),
      .age        (age),
      .tok_na     (tok_na),
      .tok_nb     (tok_nb),
      .tok_a_empty(tok_a_empty_q),
      .tok_b_empty(tok_b_empty_q),
      .tok_peak   (tok_peak),
      .tok_nbright(tok_data_q[MOM_NBRIGHT_LSB+:CNT_W]),
      .tok_nsat   (tok_data_q[MOM_NSAT_LSB+:CNT_W]),
      .tok_tlog2  (tok_tlog2_q),
      .tok_tile   (tok_tile_q),
      .hist_none  (hist_none),
      .prev_peak  (prev_peak),
      .prev_log   (prev_log),
      .prev_empty (prev_empty),
      .min_valid  (min_valid),
      .min_log    (min_log),
      .log_a      (log_a),
      .out_vec    (flux_vec),
      .out_flags  (flux_flags),
      .out_tile   (flux_tile)
  );

  // CONTROL TOKENS
  // SOF and EOF tokens wait in a FIFO and leave when their age line says
  // FEAT_LAT cycles have passed, in order with the tiles around them.
  wire ctrl_pop = ctrl_age_q[T_OUT];
  wire [CF_W-1:0] ctrl_fifo_out;
  /* verilator lint_off UNUSEDSIGNAL */
  wire ctrl_fifo_in_ready;  // the bound checker asserts room and data, the age line times the pop
  wire ctrl_fifo_out_valid;
  wire [$clog2(CTRL_DEPTH+1)-1:0] ctrl_fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */

  hbd_fifo #(
      .WIDTH(CF_W),
      .DEPTH(CTRL_DEPTH)
  ) u_ctrl_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ctrl_in),
      .in_ready (ctrl_fifo_in_ready),
      .in_data  ({mom_kind, mom_tile, mom_data[CTX_W-1:0]}),
      .out_valid(ctrl_fifo_out_valid),
      .out_ready(ctrl_pop),
      .out_data (ctrl_fifo_out),
      .count    (ctrl_fifo_count)
  );

  wire [1:0] ctrl_kind = ctrl_fifo_out[CF_W-1-:2];
  wire [TILE_IDX_W-1:0] ctrl_tile = ctrl_fifo_out[CTX_W+:TILE_IDX_W];
  wire [FTOK_W-1:0] ctrl_payload = {{(FTOK_W - CTX_W) {1'b0}}, ctrl_fifo_out[CTX_W-1:0]};

  // OUTPUT REGISTER
  wire tile_out = age[T_OUT];
  wire [FTOK_TILE_W-1:0] tile_payload = {shape_flags | flux_flags, shape_vec | flux_vec};

  reg ft_valid_q;
  reg [1:0] ft_kind_q;
  reg [TILE_IDX_W-1:0] ft_tile_q;
  reg [FTOK_W-1:0] ft_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ft_valid_q <= 1'b0;
      ft_kind_q  <= TOK_TILE;
      ft_tile_q  <= {TILE_IDX_W{1'b0}};
    end else begin
      ft_valid_q <= tile_out || ctrl_pop;
      if (tile_out) begin
        ft_kind_q <= TOK_TILE;
        ft_tile_q <= flux_tile;
      end else if (ctrl_pop) begin
        ft_kind_q <= ctrl_kind;
        ft_tile_q <= ctrl_tile;
      end
    end
  end

  generate
    if (FTOK_W > FTOK_TILE_W) begin : g_tile_pad
      always @(posedge clk) begin
        if (tile_out) begin
          ft_data_q <= {{(FTOK_W - FTOK_TILE_W) {1'b0}}, tile_payload};
        end else if (ctrl_pop) begin
          ft_data_q <= ctrl_payload;
        end
      end
    end else begin : g_tile_full
      always @(posedge clk) begin
        if (tile_out) begin
          ft_data_q <= tile_payload;
        end else if (ctrl_pop) begin
          ft_data_q <= ctrl_payload;
        end
      end
    end
  endgenerate

  assign ft_valid = ft_valid_q;
  assign ft_kind  = ft_kind_q;
  assign ft_tile  = ft_tile_q;
  assign ft_data  = ft_data_q;

endmodule
