// Division features of one tile: centroids, second moments, elongation, offsets and shifts.
module hbd_features_shape #(
    parameter PIXEL_W  = 16,
    parameter TILE_MAX = 512,
    parameter LANES    = 16,
    parameter TREES    = 256,
    parameter DEPTH    = 6,
    parameter AGE_W    = 80,  // tile age line, bit k: a tile token arrived k cycles ago
    parameter T_TOK    = 1,   // token inputs hold the tile for 16 cycles from here
    parameter T_HIST   = 3,   // prev_* hold the tile for 16 cycles from here
    parameter T_MUL    = 1,   // first multiply
    parameter T_SUB    = 6,   // first subtraction, takes the first products
    parameter T_DIV    = 8,   // first division
    parameter T_OUT    = 78,  // all 16 quotients valid, the last one on the divider output
    parameter ADD_LAT  = 3
) (
    clk,
    rst_n,
    age,
    tok_set_a,
    tok_set_b,
    tok_a_empty,
    tok_b_empty,
    tok_tlog2,
    hist_none,
    prev_n,
    prev_m10,
    prev_m01,
    prev_empty,
    out_vec,
    out_flags
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hbd_params.vh"  // shared build definitions, most unused here
  `include "hbd_arith.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer II = 16;
  localparam integer WIDE_W = DIV_NUM_W;  // wide adder, signed
  localparam integer N2_W = 2 * M00_W;  // N * N, N * Np
  localparam integer DIV_OPS = 16;
  localparam integer T_DIVOUT = T_DIV + DIV_LAT;
  localparam [FEAT_W-1:0] FEAT_HALF = 1 << (FRAC_CENT - 1);
  localparam [DIV_SH_W-1:0] SH_CENT = FRAC_CENT[DIV_SH_W-1:0];
  localparam [DIV_SH_W-1:0] SH_MOM2 = FRAC_MOM2[DIV_SH_W-1:0];
  localparam [DIV_SH_W-1:0] SH_ELONG = FRAC_UNIT[DIV_SH_W-1:0];

  // MULTIPLIER STEPS (offset T_MUL + step, mul0 and mul1)
  localparam integer MS_MU20A = 0;  // NA M20A, M10A M10A
  localparam integer MS_MU02A = 1;  // NA M02A, M01A M01A
  localparam integer MS_MU20B = 2;  // NB M20B, M10B M10B
  localparam integer MS_MU02B = 3;  // NB M02B, M01B M01B
  localparam integer MS_NN = 4;  // NA NA, NB NB
  localparam integer MS_MU11A = 7;  // NA M11A, M10A M01A
  localparam integer MS_MU11B = 8;  // NB M11B, M10B M01B
  localparam integer MS_NX = 9;  // NA NB, NA Np
  localparam integer MS_OFFX = 10;  // NA M10B, NB M10A
  localparam integer MS_OFFY = 11;  // NA M01B, NB M01A
  localparam integer MS_DCX = 12;  // Np M10A, NA M10p
  localparam integer MS_DCY = 13;  // Np M01A, NA M01p

  // WIDE ADDER STEPS (offset T_SUB + step)
  // A step that matches a multiplier step subtracts that step's products.
  // The other four use steps the multipliers leave free for ADD_LAT = 3.
  localparam integer AS_ELN_A = MS_MU02A + ADD_LAT;  // mu20A - mu02A, mu02A from the adder output
  localparam integer AS_ELN_B = MS_MU02B + ADD_LAT;  // mu20B - mu02B, mu02B from the adder output
  localparam integer AS_ELD_A = 9;  // mu20A + mu02A, divisor of ELONG_A
  localparam integer AS_ELD_B = 14;  // mu20B + mu02B, divisor of ELONG_B

  // DIVIDER STEPS (offset T_DIV + step)
  localparam integer DV_CX_A = 0;
  localparam integer DV_CY_A = 1;
  localparam integer DV_CX_B = 2;
  localparam integer DV_CY_B = 3;
  localparam integer DV_VARX_A = 4;
  localparam integer DV_VARY_A = 5;
  localparam integer DV_VARX_B = 6;
  localparam integer DV_VARY_B = 7;
  localparam integer DV_COV_A = 8;  // numerator from the adder output
  localparam integer DV_COV_B = 9;
  localparam integer DV_ELONG_A = 10;  // divisor from the adder output
  localparam integer DV_OFFX = 11;  // numerators from the adder output up to DV_DCY
  localparam integer DV_OFFY = 12;
  localparam integer DV_DCX = 13;
  localparam integer DV_DCY = 14;
  localparam integer DV_ELONG_B = 15;  // divisor from the adder output

  function integer div_slot;
    input integer step;
    begin
      case (step)
        DV_CX_A: div_slot = F_CX_A;
        DV_CY_A: div_slot = F_CY_A;
        DV_CX_B: div_slot = F_CX_B;
        DV_CY_B: div_slot = F_CY_B;
        DV_VARX_A: div_slot = F_VARX_A;
        DV_VARY_A: div_slot = F_VARY_A;
        DV_VARX_B: div_slot = F_VARX_B;
        DV_VARY_B: div_slot = F_VARY_B;
        DV_COV_A: div_slot = F_COV_A;
        DV_COV_B: div_slot = F_COV_B;
        DV_ELONG_A: div_slot = F_ELONG_A;
        DV_OFFX: div_slot = F_OFFX_B;
        DV_OFFY: div_slot = F_OFFY_B;
        DV_DCX: div_slot = F_DCX;
        DV_DCY: div_slot = F_DCY;
        default: div_slot = F_ELONG_B;
      endcase
    end
  endfunction

  input clk;
  input rst_n;
  /* verilator lint_off UNUSEDSIGNAL */
  input [AGE_W-1:0] age;  // each unit taps only its own offsets
  /* verilator lint_on UNUSEDSIGNAL */

  // TILE TOKEN, HELD FOR 16 CYCLES FROM T_TOK
  input [SET_W-1:0] tok_set_a;
  input [SET_W-1:0] tok_set_b;
  input tok_a_empty;
  input tok_b_empty;
  input [TLOG2_W-1:0] tok_tlog2;

  // PREVIOUS ENTRY
  input hist_none;
  input [M00_W-1:0] prev_n;
  input [M10_W-1:0] prev_m10;
  input [M10_W-1:0] prev_m01;
  input prev_empty;

  // QUOTIENTS AT OFFSET T_OUT, OTHER SLOTS ZERO
  output [FVEC_W-1:0] out_vec;
  output [FEATURES-1:0] out_flags;

  // Products go straight from the multipliers into the wide adder, and
  // wide adder step s feeds divider step s + 1 straight from its output.
  // Token and history inputs are read only while they hold this tile.
  localparam SCHEDULE_OK = (ADD_LAT == 3) && (T_SUB == T_MUL + MUL_LAT)
                        && (T_DIV == T_SUB + ADD_LAT - 1)
                        && (MS_MU11A + 1 == DV_COV_A) && (AS_ELD_A + 1 == DV_ELONG_A)
                        && (MS_OFFX + 1 == DV_OFFX) && (AS_ELD_B + 1 == DV_ELONG_B)
                        && (T_OUT == T_DIVOUT + DIV_OPS - 1) && (AGE_W > T_OUT)
                        && (T_MUL >= T_TOK) && (T_MUL + MS_DCY <= T_TOK + II - 1)
                        && (T_DIV + DV_CY_B <= T_TOK + II - 1)
                        && (T_DIV - 1 >= T_HIST) && (T_DIV - 1 <= T_TOK + II - 1)
                        && (T_MUL + MS_NX >= T_HIST) && (T_MUL + MS_DCY <= T_HIST + II - 1);

  generate
    if (!SCHEDULE_OK) begin : g_schedule_check
      hbd_features_shape_schedule_mismatch u_schedule_check ();
    end
  endgenerate

  // MOMENT FIELDS
  wire [M00_W-1:0] na = tok_set_a[SET_M00_LSB+:M00_W];
  wire [M10_W-1:0] m10a = tok_set_a[SET_M10_LSB+:M10_W];
  wire [M10_W-1:0] m01a = tok_set_a[SET_M01_LSB+:M10_W];
  wire [M20_W-1:0] m20a = tok_set_a[SET_M20_LSB+:M20_W];
  wire [M20_W-1:0] m11a = tok_set_a[SET_M11_LSB+:M20_W];
  wire [M20_W-1:0] m02a = tok_set_a[SET_M02_LSB+:M20_W];
  wire [M00_W-1:0] nb = tok_set_b[SET_M00_LSB+:M00_W];
  wire [M10_W-1:0] m10b = tok_set_b[SET_M10_LSB+:M10_W];
  wire [M10_W-1:0] m01b = tok_set_b[SET_M01_LSB+:M10_W];
  wire [M20_W-1:0] m20b = tok_set_b[SET_M20_LSB+:M20_W];
  wire [M20_W-1:0] m11b = tok_set_b[SET_M11_LSB+:M20_W];
  wire [M20_W-1:0] m02b = tok_set_b[SET_M02_LSB+:M20_W];

  // MULTIPLIER OPERANDS
  wire ms_mu20a = age[T_MUL+MS_MU20A];
  wire ms_mu02a = age[T_MUL+MS_MU02A];
  wire ms_mu20b = age[T_MUL+MS_MU20B];
  wire ms_mu02b = age[T_MUL+MS_MU02B];
  wire ms_nn = age[T_MUL+MS_NN];
  wire ms_mu11a = age[T_MUL+MS_MU11A];
  wire ms_mu11b = age[T_MUL+MS_MU11B];
  wire ms_nx = age[T_MUL+MS_NX];
  wire ms_offx = age[T_MUL+MS_OFFX];
  wire ms_offy = age[T_MUL+MS_OFFY];
  wire ms_dcx = age[T_MUL+MS_DCX];
  wire ms_dcy = age[T_MUL+MS_DCY];

  wire mul_valid = ms_mu20a | ms_mu02a | ms_mu20b | ms_mu02b | ms_nn | ms_mu11a | ms_mu11b
                 | ms_nx | ms_offx | ms_offy | ms_dcx | ms_dcy;

  wire [M20_W-1:0] na_b0 = {{(M20_W - M00_W) {1'b0}}, na};
  wire [M20_W-1:0] nb_b0 = {{(M20_W - M00_W) {1'b0}}, nb};
  wire [M20_W-1:0] m10a_b0 = {{(M20_W - M10_W) {1'b0}}, m10a};
  wire [M20_W-1:0] m01a_b0 = {{(M20_W - M10_W) {1'b0}}, m01a};
  wire [M20_W-1:0] m10b_b0 = {{(M20_W - M10_W) {1'b0}}, m10b};
  wire [M20_W-1:0] m01b_b0 = {{(M20_W - M10_W) {1'b0}}, m01b};
  wire [M10_W-1:0] na_x1 = {{(M10_W - M00_W) {1'b0}}, na};
  wire [M10_W-1:0] nb_x1 = {{(M10_W - M00_W) {1'b0}}, nb};
  wire [M10_W-1:0] prev_n_x1 = {{(M10_W - M00_W) {1'b0}}, prev_n};

  wire mul0_a_na = ms_mu20a | ms_mu02a | ms_nn | ms_mu11a | ms_nx | ms_offx | ms_offy;
  wire [M00_W-1:0] mul0_a = ({M00_W{mul0_a_na}} & na)
                          | ({M00_W{ms_mu20b | ms_mu02b | ms_mu11b}} & nb)
                          | ({M00_W{ms_dcx | ms_dcy}} & prev_n);

  wire [M20_W-1:0] mul0_b = ({M20_W{ms_mu20a}} & m20a)
                          | ({M20_W{ms_mu02a}} & m02a)
                          | ({M20_W{ms_mu20b}} & m20b)
                          | ({M20_W{ms_mu02b}} & m02b)
                          | ({M20_W{ms_nn}} & na_b0)
                          | ({M20_W{ms_mu11a}} & m11a)
                          | ({M20_W{ms_mu11b}} & m11b)
                          | ({M20_W{ms_nx}} & nb_b0)
                          | ({M20_W{ms_offx}} & m10b_b0)
                          | ({M20_W{ms_offy}} & m01b_b0)
                          | ({M20_W{ms_dcx}} & m10a_b0)
                          | ({M20_W{ms_dcy}} & m01a_b0);

  wire [M10_W-1:0] mul1_a = ({M10_W{ms_mu20a | ms_mu11a}} & m10a)
                          | ({M10_W{ms_mu02a}} & m01a)
                          | ({M10_W{ms_mu20b | ms_mu11b}} & m10b)
                          | ({M10_W{ms_mu02b}} & m01b)
                          | ({M10_W{ms_nn | ms_offx | ms_offy}} & nb_x1)
                          | ({M10_W{ms_nx | ms_dcx | ms_dcy}} & na_x1);

  wire [M10_W-1:0] mul1_b = ({M10_W{ms_mu20a | ms_offx}} & m10a)
                          | ({M10_W{ms_mu02a | ms_mu11a | ms_offy}} & m01a)
                          | ({M10_W{ms_mu20b}} & m10b)
                          | ({M10_W{ms_mu02b | ms_mu11b}} & m01b)
                          | ({M10_W{ms_nn}} & nb_x1)
                          | ({M10_W{ms_nx}} & prev_n_x1)
                          | ({M10_W{ms_dcx}} & prev_m10)
                          | ({M10_W{ms_dcy}} & prev_m01);

  // MULTIPLIERS
  wire [MU_W-1:0] mul0_p;
  wire [MU_W-1:0] mul1_p;
  /* verilator lint_off UNUSEDSIGNAL */
  wire mul0_out_valid;  // the schedule knows when products arrive, the checker compares
  wire mul1_out_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  hbd_mul_wide #(
      .A_W(M00_W),
      .B_W(M20_W)
  ) u_mul0 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (mul_valid),
      .in_a     (mul0_a),
      .in_b     (mul0_b),
      .out_valid(mul0_out_valid),
      .out_p    (mul0_p)
  );

  hbd_mul_wide #(
      .A_W(M10_W),
      .B_W(M10_W)
  ) u_mul1 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (mul_valid),
      .in_a     (mul1_a),
      .in_b     (mul1_b),
      .out_valid(mul1_out_valid),
      .out_p    (mul1_p)
  );

  // DIVISOR PRODUCTS
  reg [N2_W-1:0] den_aa_q;  // NA NA
  reg [N2_W-1:0] den_bb_q;  // NB NB
  reg [N2_W-1:0] den_ab_q;  // NA NB
  reg [N2_W-1:0] den_ap_q;  // NA Np

  always @(posedge clk) begin
    if (age[T_SUB+MS_NN]) begin
      den_aa_q <= mul0_p[N2_W-1:0];
      den_bb_q <= mul1_p[N2_W-1:0];
    end
    if (age[T_SUB+MS_NX]) begin
      den_ab_q <= mul0_p[N2_W-1:0];
      den_ap_q <= mul1_p[N2_W-1:0];
    end
  end

  // WIDE ADDER OPERANDS
  // Ten steps take mul0 - mul1 straight from the multiplier outputs, so no
  // product is registered on its way to a subtraction.
  wire as_prod = age[T_SUB+MS_MU20A] | age[T_SUB+MS_MU02A] | age[T_SUB+MS_MU20B]
               | age[T_SUB+MS_MU02B] | age[T_SUB+MS_MU11A] | age[T_SUB+MS_MU11B]
               | age[T_SUB+MS_OFFX] | age[T_SUB+MS_OFFY] | age[T_SUB+MS_DCX] | age[T_SUB+MS_DCY];
  wire as_eln_a = age[T_SUB+AS_ELN_A];
  wire as_eln_b = age[T_SUB+AS_ELN_B];
  wire as_eld_a = age[T_SUB+AS_ELD_A];
  wire as_eld_b = age[T_SUB+AS_ELD_B];

  reg [MU_W-1:0] mu20a_q;
  reg [MU_W-1:0] mu02a_q;
  reg [MU_W-1:0] mu20b_q;
  reg [MU_W-1:0] mu02b_q;
  reg [WIDE_W-1:0] elna_q;
  reg [WIDE_W-1:0] elnb_q;
  wire [WIDE_W-1:0] wide_sum;

  wire [WIDE_W-1:0] mul0_w = {{(WIDE_W - MU_W) {1'b0}}, mul0_p};
  wire [WIDE_W-1:0] mul1_w = {{(WIDE_W - MU_W) {1'b0}}, mul1_p};
  wire [WIDE_W-1:0] mu20a_w = {{(WIDE_W - MU_W) {1'b0}}, mu20a_q};
  wire [WIDE_W-1:0] mu02a_w = {{(WIDE_W - MU_W) {1'b0}}, mu02a_q};
  wire [WIDE_W-1:0] mu20b_w = {{(WIDE_W - MU_W) {1'b0}}, mu20b_q};
  wire [WIDE_W-1:0] mu02b_w = {{(WIDE_W - MU_W) {1'b0}}, mu02b_q};

  wire [WIDE_W-1:0] wide_a = ({WIDE_W{as_prod}} & mul0_w)
                           | ({WIDE_W{as_eln_a | as_eld_a}} & mu20a_w)
                           | ({WIDE_W{as_eln_b | as_eld_b}} & mu20b_w);

  wire [WIDE_W-1:0] wide_b = ({WIDE_W{as_prod}} & ~mul1_w)
                           | ({WIDE_W{as_eln_a | as_eln_b}} & ~wide_sum)
                           | ({WIDE_W{as_eld_a}} & mu02a_w)
                           | ({WIDE_W{as_eld_b}} & mu02b_w);

  wire wide_valid = as_prod | as_eln_a | as_eln_b | as_eld_a | as_eld_b;
  wire wide_cin = as_prod | as_eln_a | as_eln_b;

  hbd_features_adder #(
      .W  (WIDE_W),
      .LAT(ADD_LAT)
  ) u_wide_adder (
      .clk     (clk),
      .in_valid(wide_valid),
      .in_a    (wide_a),
      .in_b    (wide_b),
      .in_cin  (wide_cin),
      .out_sum (wide_sum)
  );

  // CENTRAL MOMENTS
  // mu20 and mu02 are never negative, so MU_W bits hold them.
  always @(posedge clk) begin
    if (age[T_SUB+MS_MU20A+ADD_LAT]) mu20a_q <= wide_sum[MU_W-1:0];
    if (age[T_SUB+MS_MU02A+ADD_LAT]) mu02a_q <= wide_sum[MU_W-1:0];
    if (age[T_SUB+MS_MU20B+ADD_LAT]) mu20b_q <= wide_sum[MU_W-1:0];
    if (age[T_SUB+MS_MU02B+ADD_LAT]) mu02b_q <= wide_sum[MU_W-1:0];
    if (age[T_SUB+AS_ELN_A+ADD_LAT]) elna_q <= wide_sum;
    if (age[T_SUB+AS_ELN_B+ADD_LAT]) elnb_q <= wide_sum;
  end

  // DIVISION CONTEXT
  // The token copy ends at offset 16, before the last divisions, so the
  // shift and the empty-set decisions are taken over here.
  reg [TLOG2_W-1:0] div_tlog2_q;
  reg div_a_empty_q;
  reg div_b_empty_q;
  reg div_dc_skip_q;

  always @(posedge clk) begin
    if (age[T_DIV-1]) begin
      div_tlog2_q   <= tok_tlog2;
      div_a_empty_q <= tok_a_empty;
      div_b_empty_q <= tok_b_empty;
      div_dc_skip_q <= tok_a_empty || hist_none || prev_empty;
    end
  end

  wire [DIV_SH_W-1:0] sh_pos = SH_CENT - {{(DIV_SH_W - TLOG2_W) {1'b0}}, div_tlog2_q};
  wire [DIV_SH_W-1:0] sh_var = SH_MOM2 - {{(DIV_SH_W - TLOG2_W - 1) {1'b0}}, div_tlog2_q, 1'b0};

  // DIVIDER OPERANDS
  wire [ DIV_OPS-1:0] dv;

  genvar step;
  generate
    for (step = 0; step < DIV_OPS; step = step + 1) begin : g_div_step
      assign dv[step] = age[T_DIV+step];
    end
  endgenerate

  wire dv_sum_num = dv[DV_COV_A] | dv[DV_COV_B] | dv[DV_OFFX] | dv[DV_OFFY]
                  | dv[DV_DCX] | dv[DV_DCY];

  wire [WIDE_W-1:0] m10a_n = {{(WIDE_W - M10_W) {1'b0}}, m10a};
  wire [WIDE_W-1:0] m01a_n = {{(WIDE_W - M10_W) {1'b0}}, m01a};
  wire [WIDE_W-1:0] m10b_n = {{(WIDE_W - M10_W) {1'b0}}, m10b};
  wire [WIDE_W-1:0] m01b_n = {{(WIDE_W - M10_W) {1'b0}}, m01b};

  wire [DIV_NUM_W-1:0] div_num = ({WIDE_W{dv[DV_CX_A]}} & m10a_n)
                               | ({WIDE_W{dv[DV_CY_A]}} & m01a_n)
                               | ({WIDE_W{dv[DV_CX_B]}} & m10b_n)
                               | ({WIDE_W{dv[DV_CY_B]}} & m01b_n)
                               | ({WIDE_W{dv[DV_VARX_A]}} & mu20a_w)
                               | ({WIDE_W{dv[DV_VARY_A]}} & mu02a_w)
                               | ({WIDE_W{dv[DV_VARX_B]}} & mu20b_w)
                               | ({WIDE_W{dv[DV_VARY_B]}} & mu02b_w)
                               | ({WIDE_W{dv_sum_num}} & wide_sum)
                               | ({WIDE_W{dv[DV_ELONG_A]}} & elna_q)
                               | ({WIDE_W{dv[DV_ELONG_B]}} & elnb_q);

  wire [DIV_DEN_W-1:0] na_d = {{(DIV_DEN_W - M00_W) {1'b0}}, na};
  wire [DIV_DEN_W-1:0] nb_d = {{(DIV_DEN_W - M00_W) {1'b0}}, nb};
  wire [DIV_DEN_W-1:0] den_aa_d = {{(DIV_DEN_W - N2_W) {1'b0}}, den_aa_q};
  wire [DIV_DEN_W-1:0] den_bb_d = {{(DIV_DEN_W - N2_W) {1'b0}}, den_bb_q};
  wire [DIV_DEN_W-1:0] den_ab_d = {{(DIV_DEN_W - N2_W) {1'b0}}, den_ab_q};
  wire [DIV_DEN_W-1:0] den_ap_d = {{(DIV_DEN_W - N2_W) {1'b0}}, den_ap_q};
  wire [DIV_DEN_W-1:0] elong_den = wide_sum[DIV_DEN_W-1:0];

  wire dv_den_aa = dv[DV_VARX_A] | dv[DV_VARY_A] | dv[DV_COV_A];
  wire dv_den_bb = dv[DV_VARX_B] | dv[DV_VARY_B] | dv[DV_COV_B];

  wire [DIV_DEN_W-1:0] div_den = ({DIV_DEN_W{dv[DV_CX_A] | dv[DV_CY_A]}} & na_d)
                               | ({DIV_DEN_W{dv[DV_CX_B] | dv[DV_CY_B]}} & nb_d)
                               | ({DIV_DEN_W{dv_den_aa}} & den_aa_d)
                               | ({DIV_DEN_W{dv_den_bb}} & den_bb_d)
                               | ({DIV_DEN_W{dv[DV_ELONG_A] | dv[DV_ELONG_B]}} & elong_den)
                               | ({DIV_DEN_W{dv[DV_OFFX] | dv[DV_OFFY]}} & den_ab_d)
                               | ({DIV_DEN_W{dv[DV_DCX] | dv[DV_DCY]}} & den_ap_d);

  wire dv_pos = dv[DV_CX_A] | dv[DV_CY_A] | dv[DV_CX_B] | dv[DV_CY_B]
              | dv[DV_OFFX] | dv[DV_OFFY] | dv[DV_DCX] | dv[DV_DCY];
  wire dv_var = dv[DV_VARX_A] | dv[DV_VARY_A] | dv[DV_VARX_B] | dv[DV_VARY_B]
              | dv[DV_COV_A] | dv[DV_COV_B];

  wire [DIV_SH_W-1:0] div_shift = ({DIV_SH_W{dv_pos}} & sh_pos)
                                | ({DIV_SH_W{dv_var}} & sh_var)
                                | ({DIV_SH_W{dv[DV_ELONG_A] | dv[DV_ELONG_B]}} & SH_ELONG);

  // EMPTY OPERANDS
  // A skipped division keeps its step, so the quotient slot of the tile
  // simply stays idle and the latency does not move.
  wire elong_den_zero = ~|elong_den;
  wire div_skip = ((dv[DV_CX_A] | dv[DV_CY_A] | dv[DV_VARX_A] | dv[DV_VARY_A] | dv[DV_COV_A])
                   & div_a_empty_q)
                | ((dv[DV_CX_B] | dv[DV_CY_B] | dv[DV_VARX_B] | dv[DV_VARY_B] | dv[DV_COV_B])
                   & div_b_empty_q)
                | (dv[DV_ELONG_A] & (div_a_empty_q | elong_den_zero))
                | (dv[DV_ELONG_B] & (div_b_empty_q | elong_den_zero))
                | ((dv[DV_OFFX] | dv[DV_OFFY]) & (div_a_empty_q | div_b_empty_q))
                | ((dv[DV_DCX] | dv[DV_DCY]) & div_dc_skip_q);
  wire div_in_valid = (|dv) & ~div_skip;

  // DIVIDER
  wire div_out_valid;
  wire [FEAT_W-1:0] div_out_q;
  /* verilator lint_off UNUSEDSIGNAL */
  wire div_out_sat;  // the quotient is already clamped to the feature range
  /* verilator lint_on UNUSEDSIGNAL */

  hbd_div #(
      .NUM_W(DIV_NUM_W),
      .DEN_W(DIV_DEN_W),
      .SH_W (DIV_SH_W),
      .Q_W  (FEAT_W)
  ) u_div (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (div_in_valid),
      .in_num   (div_num),
      .in_den   (div_den),
      .in_shift (div_shift),
      .out_valid(div_out_valid),
      .out_q    (div_out_q),
      .out_sat  (div_out_sat)
  );

  // QUOTIENTS
  // A quotient slot that carries no result takes the feature's default.
  // Only this tile can use the divider output in its result window.
  reg [FEAT_W-1:0] res_q[0:DIV_OPS-2];
  reg [DIV_OPS-2:0] res_dflt_q;
  integer r;

  always @(posedge clk) begin
    for (r = 0; r < DIV_OPS - 1; r = r + 1) begin
      if (age[T_DIVOUT+r]) begin
        res_q[r] <= div_out_valid ? div_out_q : (r <= DV_CY_B) ? FEAT_HALF : {FEAT_W{1'b0}};
        res_dflt_q[r] <= ~div_out_valid;
      end
    end
  end

  genvar res;
  generate
    for (res = 0; res < DIV_OPS - 1; res = res + 1) begin : g_result
      assign out_vec[div_slot(res)*FEAT_W+:FEAT_W] = res_q[res];
      assign out_flags[div_slot(res)] = res_dflt_q[res];
    end
  endgenerate

  assign out_vec[div_slot(DV_ELONG_B)*FEAT_W+:FEAT_W] = div_out_valid ? div_out_q : {FEAT_W{1'b0}};
  assign out_flags[div_slot(DV_ELONG_B)] = ~div_out_valid;

  // Slots filled elsewhere read zero here.
  generate
    genvar slot;
    for (slot = 0; slot < FEATURES; slot = slot + 1) begin : g_other
      if (!(slot == F_CX_A || slot == F_CY_A || slot == F_VARX_A || slot == F_VARY_A ||
            slot == F_COV_A || slot == F_ELONG_A || slot == F_CX_B || slot == F_CY_B ||
            slot == F_VARX_B || slot == F_VARY_B || slot == F_COV_B || slot == F_ELONG_B ||
            slot == F_OFFX_B || slot == F_OFFY_B || slot == F_DCX || slot == F_DCY)) begin : g_zero
        assign out_vec[slot*FEAT_W+:FEAT_W] = {FEAT_W{1'b0}};
        assign out_flags[slot] = 1'b0;
      end
    end
  endgenerate

endmodule
