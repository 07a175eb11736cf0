// Formal harness of hbd_features: the control-token FIFO never meets a token it has no room for.
module hbd_features_formal #(
    parameter PIXEL_W  = 12,
    parameter TILE_MAX = 64,
    parameter LANES    = 4,
    parameter TREES    = 64,
    parameter DEPTH    = 4,
    parameter CTRL_GAP = 79,
    parameter RULES    = 0,
    parameter REACH    = 0
) (
    clk,
    rst_n,
    fv_go,
    fv_ctrl,
    mom_kind_free,
    mom_tile,
    mom_data
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hbd_params.vh"
  `include "hbd_arith.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer TILE_GAP = 16;
  localparam integer GAP_W = 7;
  localparam [GAP_W-1:0] TILE_GAP_C = TILE_GAP[GAP_W-1:0];
  localparam [GAP_W-1:0] CTRL_GAP_C = CTRL_GAP[GAP_W-1:0];
  localparam [GAP_W-1:0] GAP_TOP = {GAP_W{1'b1}};

  input clk;
  input rst_n;
  input fv_go;  // send a token this cycle
  input fv_ctrl;  // the token is a control token rather than a tile
  input mom_kind_free;  // picks SOF or EOF for a control token
  input [TILE_IDX_W-1:0] mom_tile;
  input [MTOK_W-1:0] mom_data;

  // MOMENT STREAM
  // Kinds only. The ctrl FIFO sees nothing of a token but its kind, and the
  // order of SOF and EOF is left free.
  wire mom_valid = fv_go;
  wire [1:0] mom_kind = !fv_ctrl ? TOK_TILE : (mom_kind_free ? TOK_EOF : TOK_SOF);
  wire fv_tile = mom_valid && !fv_ctrl;
  wire fv_ctrl_tok = mom_valid && fv_ctrl;

  // DUT
  /* verilator lint_off UNUSEDSIGNAL */
  wire ft_valid;
  wire [1:0] ft_kind;
  wire [TILE_IDX_W-1:0] ft_tile;
  wire [FTOK_W-1:0] ft_data;
  /* verilator lint_on UNUSEDSIGNAL */

  hbd_features #(
      .PIXEL_W (PIXEL_W),
      .TILE_MAX(TILE_MAX),
      .LANES   (LANES),
      .TREES   (TREES),
      .DEPTH   (DEPTH)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .mom_valid(mom_valid),
      .mom_kind (mom_kind),
      .mom_tile (mom_tile),
      .mom_data (mom_data),
      .ft_valid (ft_valid),
      .ft_kind  (ft_kind),
      .ft_tile  (ft_tile),
      .ft_data  (ft_data)
  );

  // RESET AT START
  /* verilator lint_off PROCASSINIT */  // proof-only register starts from its initial value
  reg fv_first_q = 1'b1;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk) fv_first_q <= 1'b0;

  // SPACING COUNTERS
  // Cycles since the last tile token, and since the last two control tokens.
  // Each saturates, and all start saturated, as after a long idle time.
  reg [GAP_W-1:0] fv_since_tile_q;
  reg [GAP_W-1:0] fv_since_ctrl_q;
  reg [GAP_W-1:0] fv_since_ctrl2_q;  // since the control token before the last

  function automatic [GAP_W-1:0] step(input [GAP_W-1:0] value);
    step = (value == GAP_TOP) ? value : value + 1'b1;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_since_tile_q  <= GAP_TOP;
      fv_since_ctrl_q  <= GAP_TOP;
      fv_since_ctrl2_q <= GAP_TOP;
    end else begin
      fv_since_tile_q <= fv_tile ? {{(GAP_W - 1) {1'b0}}, 1'b1} : step(fv_since_tile_q);
      if (fv_ctrl_tok) begin
        fv_since_ctrl_q  <= {{(GAP_W - 1) {1'b0}}, 1'b1};
        fv_since_ctrl2_q <= step(fv_since_ctrl_q);
      end else begin
        fv_since_ctrl_q  <= step(fv_since_ctrl_q);
        fv_since_ctrl2_q <= step(fv_since_ctrl2_q);
      end
    end
  end

  // ENVIRONMENT RULES
  // Tiles: a tile is at least 64 pixels wide (Geometry, TILE_LOG2 at least
  // 6), so each of its line segments is at least 16 beats and the moments
  // unit closes a tile at most once every 16 cycles.
  // Control tokens: a frame carries one start and one end token and spans at
  // least T lines of W/4 beats, so its start token follows the previous
  // frame's end token by about 1,024 cycles (Geometry, T and W at least 64).
  // The rule below asks far less, only that any three consecutive control
  // tokens span at least CTRL_GAP cycles.
  always @* begin
    if (fv_first_q) assume (!rst_n);
    if (rst_n && fv_tile) assume (fv_since_tile_q >= TILE_GAP_C);
    if (rst_n && fv_ctrl_tok) assume (fv_since_ctrl2_q >= CTRL_GAP_C);
  end

  // PROPERTIES
  wire ctrl_room = !u_dut.ctrl_in || u_dut.ctrl_fifo_in_ready;
  wire ctrl_present = !u_dut.ctrl_pop || u_dut.ctrl_fifo_out_valid;

  always @* begin
    if (rst_n && REACH == 0) begin
      a_ctrl_room : assert (ctrl_room);
      a_ctrl_pop : assert (ctrl_present);
    end
  end

  // INDUCTION INVARIANTS
  // The FIFO holds exactly the control tokens of the age line, and those are
  // the last two that the harness counted. T_OUT repeats the engine's
  // schedule (multiply, three-cycle subtract, divide, one window).
  localparam integer T_OUT = 1 + MUL_LAT + 2 + DIV_LAT + 15;
  localparam [GAP_W-1:0] T_OUT_C = T_OUT[GAP_W-1:0];

  reg [GAP_W-1:0] fv_line_count;
  integer fv_age;

  always @* begin
    fv_line_count = {GAP_W{1'b0}};
    for (fv_age = 1; fv_age <= T_OUT; fv_age = fv_age + 1) begin
      fv_line_count = fv_line_count + {{(GAP_W - 1) {1'b0}}, u_dut.ctrl_age_q[fv_age]};
    end
  end

  always @* begin
    if (rst_n && REACH == 0) begin
      h_count : assert (u_dut.ctrl_fifo_count == fv_line_count[1:0]);
      h_line :
      assert (fv_line_count == {{(GAP_W - 1) {1'b0}}, fv_since_ctrl_q <= T_OUT_C}
          + {{(GAP_W - 1) {1'b0}}, fv_since_ctrl2_q <= T_OUT_C});
      h_last : assert (fv_since_ctrl_q > T_OUT_C || u_dut.ctrl_age_q[fv_since_ctrl_q]);
      h_second : assert (fv_since_ctrl2_q > T_OUT_C || u_dut.ctrl_age_q[fv_since_ctrl2_q]);
      h_order : assert (fv_since_ctrl2_q > fv_since_ctrl_q || fv_since_ctrl2_q == GAP_TOP);
    end
  end

  // REACHABILITY
  // The FIFO fills. With a spacing one cycle shorter than the rule, a third
  // token arrives in the cycle in which the first leaves, and the room check
  // fails because a full FIFO takes no push even in a cycle that pops.
  reg fv_reached;

  always @* begin
    case (REACH)
      1: fv_reached = (u_dut.ctrl_fifo_count == 2'd2);
      2: fv_reached = !ctrl_room;
      default: fv_reached = 1'b0;
    endcase
  end

  always @* begin
    if (rst_n && REACH != 0) begin
      r_not_reached : assert (!fv_reached);
    end
  end

  // OUTPUT STREAM RULES
  // The scorer proof assumes the rules of hbd_stream_rules_formal on the
  // feature stream, and with RULES they are proved here from the same rules
  // on the moment stream. Those add one rule to the two above: a tile that
  // follows control tokens comes one cycle later for each of them. The
  // moments unit sends a frame's SOF just before its first tile and its EOF
  // after its last, and the first tile closes at least T - 1 lines of W / 4
  // beats after the frame starts (Geometry), so such a tile comes over 1,000
  // cycles after the tile before it.
  // The stage line keeps the input counters of the last FEAT_LAT cycles, so
  // the induction can tie the output counters to those of the token that
  // leaves.
  localparam integer FEAT_LAT = T_OUT + 1;
  localparam integer RULE_W = 3 * GAP_W + 2;
  localparam integer CF_W = 2 + TILE_IDX_W + CTX_W;  // control FIFO word, kind on top

  wire rules_in_ok;
  wire rules_out_ok;
  /* verilator lint_off UNUSEDSIGNAL */
  wire rules_in_consistent;
  wire rules_out_consistent;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [GAP_W-1:0] in_since_tile;
  wire [GAP_W-1:0] in_since_ctrl;
  wire [GAP_W-1:0] in_since_ctrl2;
  wire [1:0] in_ctrls;
  wire [GAP_W-1:0] out_since_tile;
  wire [GAP_W-1:0] out_since_ctrl;
  wire [GAP_W-1:0] out_since_ctrl2;
  wire [1:0] out_ctrls;
  wire ft_tile_out = ft_valid && ft_kind == TOK_TILE;
  wire ft_ctrl_out = ft_valid && ft_kind != TOK_TILE;

  hbd_stream_rules_formal #(
      .TILE_GAP(TILE_GAP),
      .CTRL_GAP(CTRL_GAP)
  ) u_rules_in (
      .clk        (clk),
      .rst_n      (rst_n),
      .valid      (mom_valid),
      .tile       (!fv_ctrl),
      .ok         (rules_in_ok),
      .consistent (rules_in_consistent),
      .since_tile (in_since_tile),
      .since_ctrl (in_since_ctrl),
      .since_ctrl2(in_since_ctrl2),
      .ctrls      (in_ctrls)
  );

  hbd_stream_rules_formal #(
      .TILE_GAP(TILE_GAP),
      .CTRL_GAP(CTRL_GAP)
  ) u_rules_out (
      .clk        (clk),
      .rst_n      (rst_n),
      .valid      (ft_valid),
      .tile       (ft_kind == TOK_TILE),
      .ok         (rules_out_ok),
      .consistent (rules_out_consistent),
      .since_tile (out_since_tile),
      .since_ctrl (out_since_ctrl),
      .since_ctrl2(out_since_ctrl2),
      .ctrls      (out_ctrls)
  );

  always @* begin
    if (rst_n && RULES != 0) assume (rules_in_ok);
  end

  // Counter step and rule check of hbd_stream_rules_formal, on a packed
  // {since_tile, since_ctrl, since_ctrl2, ctrls}
  function automatic [RULE_W-1:0] rule_step(input [RULE_W-1:0] state, input tile, input ctrl);
    reg [GAP_W-1:0] since_tile;
    reg [GAP_W-1:0] since_ctrl;
    reg [GAP_W-1:0] since_ctrl2;
    reg [1:0] ctrls;
    begin
      {since_tile, since_ctrl, since_ctrl2, ctrls} = state;
      if (ctrl) begin
        since_ctrl2 = step(since_ctrl);
        since_ctrl  = {{(GAP_W - 1) {1'b0}}, 1'b1};
      end else begin
        since_ctrl  = step(since_ctrl);
        since_ctrl2 = step(since_ctrl2);
      end
      since_tile = tile ? {{(GAP_W - 1) {1'b0}}, 1'b1} : step(since_tile);
      if (tile) ctrls = 2'd0;
      else if (ctrl && ctrls != 2'd3) ctrls = ctrls + 2'd1;
      rule_step = {since_tile, since_ctrl, since_ctrl2, ctrls};
    end
  endfunction

  function automatic bit rule_ok(input [RULE_W-1:0] state, input tile, input ctrl);
    reg [GAP_W-1:0] since_tile;
    reg [GAP_W-1:0] since_ctrl;
    reg [GAP_W-1:0] since_ctrl2;
    reg [1:0] ctrls;
    begin
      {since_tile, since_ctrl, since_ctrl2, ctrls} = state;
      rule_ok = !(tile && since_tile < TILE_GAP_C + {{(GAP_W - 2) {1'b0}}, ctrls})
          && !(ctrl && since_ctrl2 < CTRL_GAP_C);
    end
  endfunction

  localparam [RULE_W-1:0] RULE_RESET = {GAP_TOP, GAP_TOP, GAP_TOP, 2'd0};

  wire [RULE_W-1:0] rule_now = {in_since_tile, in_since_ctrl, in_since_ctrl2, in_ctrls};
  wire [RULE_W-1:0] rule_out = {out_since_tile, out_since_ctrl, out_since_ctrl2, out_ctrls};

  reg [RULE_W-1:0] fv_stage_q[1:FEAT_LAT];  // input counters k cycles ago

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_stage_q[1] <= RULE_RESET;
    end else begin
      fv_stage_q[1] <= rule_now;
    end
  end

  genvar stage;
  generate
    for (stage = 2; stage <= FEAT_LAT; stage = stage + 1) begin : g_stage
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fv_stage_q[stage] <= RULE_RESET;
        end else begin
          fv_stage_q[stage] <= fv_stage_q[stage-1];
        end
      end
    end
  endgenerate

  // Token that entered k cycles ago, from the age lines and, for the one
  // that leaves, from the output register
  reg fv_stage_tile[1:FEAT_LAT];
  reg fv_stage_ctrl[1:FEAT_LAT];
  reg fv_rules_ok;
  reg fv_kinds_ok;
  integer fv_at;

  always @* begin
    for (fv_at = 1; fv_at <= T_OUT; fv_at = fv_at + 1) begin
      fv_stage_tile[fv_at] = u_dut.tile_age_q[fv_at];
      fv_stage_ctrl[fv_at] = u_dut.ctrl_age_q[fv_at];
    end
    fv_stage_tile[FEAT_LAT] = ft_tile_out;
    fv_stage_ctrl[FEAT_LAT] = ft_ctrl_out;

    fv_rules_ok = (rule_out == fv_stage_q[FEAT_LAT])
        && (rule_now == rule_step(fv_stage_q[1], fv_stage_tile[1], fv_stage_ctrl[1]));
    fv_kinds_ok = 1'b1;
    for (fv_at = 1; fv_at <= FEAT_LAT; fv_at = fv_at + 1) begin
      if (!rule_ok(fv_stage_q[fv_at], fv_stage_tile[fv_at], fv_stage_ctrl[fv_at]))
        fv_rules_ok = 1'b0;
      if (fv_stage_tile[fv_at] && fv_stage_ctrl[fv_at]) fv_kinds_ok = 1'b0;
      if (fv_at > 1 && fv_stage_q[fv_at-1] != rule_step(
              fv_stage_q[fv_at], fv_stage_tile[fv_at], fv_stage_ctrl[fv_at]
          ))
        fv_rules_ok = 1'b0;
    end

    // Control tokens waiting in the FIFO are SOF or EOF
    if (u_dut.u_ctrl_fifo.g_flop.wr_ptr_q
        != (u_dut.u_ctrl_fifo.g_flop.rd_ptr_q ^ (u_dut.ctrl_fifo_count == 1)))
      fv_kinds_ok = 1'b0;
    if (u_dut.ctrl_fifo_count != 0
        && u_dut.u_ctrl_fifo.g_flop.mem[u_dut.u_ctrl_fifo.g_flop.rd_ptr_q][CF_W-1-:2] == TOK_TILE)
      fv_kinds_ok = 1'b0;
    if (u_dut.ctrl_fifo_count == 2
        && u_dut.u_ctrl_fifo.g_flop.mem[!u_dut.u_ctrl_fifo.g_flop.rd_ptr_q][CF_W-1-:2] == TOK_TILE)
      fv_kinds_ok = 1'b0;
  end

  always @* begin
    if (rst_n && RULES != 0 && REACH == 0) begin
      a_ft_rules : assert (rules_out_ok);
      h_rules : assert (fv_rules_ok);
      h_kinds : assert (fv_kinds_ok);
    end
  end

  // The rules are tight at the output: a tile leaves exactly TILE_GAP plus
  // one cycle per control token after the tile before it.
  always @* begin
    if (rst_n && RULES != 0 && REACH == 3) begin
      r_tight : assert (!(ft_tile_out && out_ctrls == 2'd2
          && out_since_tile == TILE_GAP_C + 7'd2));
    end
  end

endmodule
