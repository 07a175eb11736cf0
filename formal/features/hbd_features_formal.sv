// Formal harness of hbd_features: the control-token FIFO never meets a token it has no room for.
module hbd_features_formal #(
    parameter PIXEL_W  = 12,
    parameter TILE_MAX = 64,
    parameter LANES    = 4,
    parameter TREES    = 64,
    parameter DEPTH    = 4,
    parameter CTRL_GAP = 79,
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

endmodule
