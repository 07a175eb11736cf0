// Unit testbench of hbd_features against its own C reference.
module tb_features #(
    parameter PIXEL_W  = 16,
    parameter TILE_MAX = 512,
    parameter LANES    = 16,
    parameter TREES    = 256,
    parameter DEPTH    = 6
);

  `include "hbd_params.vh"
  `include "hbd_arith.vh"

  localparam int II = 16;
  localparam int CTRL_WINDOW = LAT_FEAT;  // at most two control tokens in this many cycles
  localparam longint WATCHDOG_CYCLES = 3000000;

  // Tile kinds, as in features_tb.c
  localparam int K_RANDOM = 0;
  localparam int K_ZERO = 1;
  localparam int K_DARK = 2;
  localparam int K_SINGLE = 3;
  localparam int K_SINGLE_BG = 4;
  localparam int K_SATURATED = 5;
  localparam int K_LINE = 6;
  localparam int K_EXTREME = 7;
  localparam int K_CORNER = 8;
  localparam int K_SCALED = 9;
  localparam int K_FAINT_B = 10;
  localparam int K_SUM = 11;
  localparam int K_PAIR = 12;
  localparam int KINDS = 13;

  // Tie groups, as in features_tb.c
  localparam int G_LOG = 0;
  localparam int G_FRAC = 1;
  localparam int G_DLOG = 2;

  import "DPI-C" function void feat_init(
    input int pw,
    input int tmax,
    input int seed
  );
  import "DPI-C" function void feat_reset();
  import "DPI-C" function void feat_frame(
    input int tlog2,
    input int flagged
  );
  import "DPI-C" function void feat_tile(
    input int tile,
    input int kind,
    input int level
  );
  import "DPI-C" function longint feat_mom(input int i);
  import "DPI-C" function void feat_eof(input int accepted);
  import "DPI-C" function int feat_check(
    input int tile,
    input bit [FTOK_TILE_W-1:0] data
  );
  import "DPI-C" function int feat_pending();
  import "DPI-C" function int feat_rand(input int n);
  import "DPI-C" function void feat_log2_format(
    input int mant_f,
    input int seg_w,
    input int sq_w,
    input int sum_f,
    input int c1_f,
    input int c2_f,
    input int frac_w
  );
  import "DPI-C" function void feat_log2_table(
    input int index,
    input longint unsigned c0,
    input longint unsigned c1,
    input longint unsigned c2
  );
  import "DPI-C" function void feat_tie_search();
  import "DPI-C" function int feat_tie_count(input int group);
  import "DPI-C" function longint feat_tie_level(
    input int group,
    input int i,
    input int second
  );
  import "DPI-C" function void tb_fail(input string what);
  import "DPI-C" function void tb_pass();
  import "DPI-C" function void tb_finish(
    input int latency,
    input int checker_failures,
    input int checker_reported
  );

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  longint cycle = 0;

  logic mom_valid = 1'b0;
  logic [1:0] mom_kind = TOK_TILE;
  logic [TILE_IDX_W-1:0] mom_tile = '0;
  logic [MTOK_W-1:0] mom_data = '0;
  logic ft_valid;
  logic [1:0] ft_kind;
  logic [TILE_IDX_W-1:0] ft_tile;
  logic [FTOK_W-1:0] ft_data;

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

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

  // EXPECTED TOKENS
  typedef struct {
    logic [1:0] kind;
    logic [TILE_IDX_W-1:0] tile;
    logic [CTX_W-1:0] payload;
    longint in_cycle;
  } token_t;

  token_t expected[$];
  int latency = -1;
  longint last_tile_cycle = -1000;
  longint ctrl_cycles[2] = '{-100000, -100000};

  // MONITOR
  // Inputs are driven at the falling edge, so both streams are sampled here
  // with the values the DUT sees at this edge.
  always @(posedge clk) begin
    if (rst_n) begin
      if (mom_valid) begin
        expected.push_back('{mom_kind, mom_tile, mom_data[CTX_W-1:0], cycle});
      end

      if (ft_valid) begin
        if (expected.size() == 0) begin
          tb_fail($sformatf("ft_valid with no token in flight at cycle %0d", cycle));
        end else begin
          automatic token_t exp_tok = expected.pop_front();
          automatic int lat = int'(cycle - exp_tok.in_cycle);
          if (latency < 0) latency = lat;
          if (lat != latency || lat > LAT_FEAT) begin
            tb_fail($sformatf(
                    "token latency %0d, first token took %0d, budget %0d", lat, latency, LAT_FEAT));
          end
          if (ft_kind != exp_tok.kind) begin
            tb_fail($sformatf(
                    "token kind %0d, expected %0d at cycle %0d", ft_kind, exp_tok.kind, cycle));
          end else if (ft_kind == TOK_TILE) begin
            void'(feat_check(int'(ft_tile), ft_data[FTOK_TILE_W-1:0]));
          end else if (ft_kind == TOK_SOF) begin
            if (ft_data[CTX_W-1:0] == exp_tok.payload) tb_pass();
            else tb_fail("SOF context changed on its way through");
          end else begin
            if (ft_data[EOF_W-1:0] == exp_tok.payload[EOF_W-1:0]) tb_pass();
            else tb_fail("EOF bits changed on its way through");
          end
        end
      end
    end
  end

  // DRIVER
  // Every task starts and ends at a falling edge. A token set at a falling
  // edge is taken at the next rising edge and carries that cycle number.
  task automatic drive(input logic [1:0] kind, input int tile, input logic [MTOK_W-1:0] data);
    mom_valid = 1'b1;
    mom_kind  = kind;
    mom_tile  = TILE_IDX_W'(tile);
    mom_data  = data;
    @(negedge clk);
    mom_valid = 1'b0;
    mom_data  = {MTOK_W{1'bx}};
  endtask

  task automatic wait_until(input longint at);
    while (cycle < at) @(negedge clk);
  endtask

  function automatic logic [MTOK_W-1:0] random_bits();
    logic [MTOK_W-1:0] bits;
    for (int i = 0; i < MTOK_W; i += 16) bits[i+:16] = 16'(feat_rand(65536));
    return bits;
  endfunction

  task automatic send_ctrl(input logic [1:0] kind, input logic [MTOK_W-1:0] data);
    wait_until(ctrl_cycles[0] + longint'(CTRL_WINDOW));
    wait_until(last_tile_cycle + 1);
    drive(kind, 0, data);
    ctrl_cycles[0] = ctrl_cycles[1];
    ctrl_cycles[1] = cycle - 1;
  endtask

  task automatic send_sof(input int tlog2, input bit flagged);
    logic [MTOK_W-1:0] data = random_bits();
    data[CTX_TLOG2_LSB+:TLOG2_W] = TLOG2_W'(tlog2);
    data[CTX_HIST_RESET] = flagged;
    feat_frame(tlog2, int'(flagged));
    send_ctrl(TOK_SOF, data);
  endtask

  task automatic send_eof(input bit accepted);
    logic [MTOK_W-1:0] data = random_bits();
    data[EOF_ACCEPTED] = accepted;
    feat_eof(int'(accepted));
    send_ctrl(TOK_EOF, data);
  endtask

  task automatic send_tile(input int tile, input int kind, input int level, input int gap);
    logic [MTOK_W-1:0] data = random_bits();
    logic [ SET_W-1:0] set_a;
    logic [ SET_W-1:0] set_b;

    feat_tile(tile, kind, level);
    set_a = '0;
    set_b = '0;
    set_a[SET_M00_LSB+:M00_W] = M00_W'(feat_mom(0));
    set_a[SET_M10_LSB+:M10_W] = M10_W'(feat_mom(1));
    set_a[SET_M01_LSB+:M10_W] = M10_W'(feat_mom(2));
    set_a[SET_M20_LSB+:M20_W] = M20_W'(feat_mom(3));
    set_a[SET_M11_LSB+:M20_W] = M20_W'(feat_mom(4));
    set_a[SET_M02_LSB+:M20_W] = M20_W'(feat_mom(5));
    set_b[SET_M00_LSB+:M00_W] = M00_W'(feat_mom(6));
    set_b[SET_M10_LSB+:M10_W] = M10_W'(feat_mom(7));
    set_b[SET_M01_LSB+:M10_W] = M10_W'(feat_mom(8));
    set_b[SET_M20_LSB+:M20_W] = M20_W'(feat_mom(9));
    set_b[SET_M11_LSB+:M20_W] = M20_W'(feat_mom(10));
    set_b[SET_M02_LSB+:M20_W] = M20_W'(feat_mom(11));
    data[MOM_ALL_LSB+:SET_W] = set_a;
    data[MOM_BRIGHT_LSB+:SET_W] = set_b;
    data[MOM_NBRIGHT_LSB+:CNT_W] = CNT_W'(feat_mom(12));
    data[MOM_NSAT_LSB+:CNT_W] = CNT_W'(feat_mom(13));
    data[MOM_PEAK_LSB+:PIXEL_W] = PIXEL_W'(feat_mom(14));

    wait_until(last_tile_cycle + longint'(gap));
    drive(TOK_TILE, tile, data);
    last_tile_cycle = cycle - 1;
  endtask

  function automatic int random_kind();
    int r = feat_rand(100);
    if (r < 55) return K_RANDOM;
    if (r < 62) return K_ZERO;
    if (r < 70) return K_DARK;
    if (r < 75) return K_SINGLE;
    if (r < 80) return K_SINGLE_BG;
    if (r < 84) return K_SATURATED;
    if (r < 89) return K_LINE;
    if (r < 93) return K_EXTREME;
    if (r < 95) return K_FAINT_B;
    return K_CORNER;
  endfunction

  function automatic int random_gap();
    return (feat_rand(3) == 0) ? II : II + feat_rand(25);
  endfunction

  // One frame of random tiles. A discarded flagged frame leaves the reset
  // pending, so the next frame is flagged as well.
  task automatic random_frame(input int tlog2, input int tiles, input bit flagged,
                              input bit accepted, input bit back_to_back);
    send_sof(tlog2, flagged);
    for (int tile = 0; tile < tiles; tile++) begin
      send_tile(tile, random_kind(), 0, back_to_back ? II : random_gap());
    end
    send_eof(accepted);
  endtask

  task automatic random_epoch(input int tlog2, input int tiles, input int frames);
    bit pending = 1'b1;
    for (int f = 0; f < frames; f++) begin
      automatic bit accepted = feat_rand(10) != 0;
      automatic bit flagged = pending || feat_rand(20) == 0;
      random_frame(tlog2, tiles, flagged, accepted, feat_rand(4) == 0);
      pending = flagged && !accepted;
    end
  endtask

  // DIRECTED HISTORY
  // Tile 0 runs flat levels so the previous entry and the 8-frame minimum
  // move in a known way, including an empty entry, a discarded frame, a
  // minimum that ages out and a reset in the middle, and ends with flux
  // changes beyond a factor 256 either way, which saturate DLOGFLUX and
  // DLOGMIN. Tiles 1 to 3 carry the corner cases.
  task automatic directed_history();
    int levels[24] = '{
        900,
        500,
        0,
        700,
        300,
        800,
        800,
        800,
        800,
        800,
        800,
        800,
        600,
        0,
        0,
        400,
        200,
        200,
        1000,
        50,
        4000,
        3,
        3000,
        1
    };
    int corner_kinds[3] = '{K_ZERO, K_SINGLE, K_SATURATED};
    for (int f = 0; f < 24; f++) begin
      automatic bit flagged = (f == 0) || (f == 15);
      automatic bit accepted = (f != 6) && (f != 16);
      send_sof(6, flagged);
      send_tile(0, K_SCALED, levels[f], II);
      for (int tile = 1; tile < 4; tile++) begin
        send_tile(tile, (f % 2 == 0) ? corner_kinds[tile-1] : K_DARK + tile - 1, 0, II);
      end
      send_eof(accepted);
    end
  endtask

  // LOG2 TIES
  // Tiles at T = 64 whose unrounded log2 values are exact ties: LOGFLUX_A at
  // F = 18, FRAC_B at F = 18, and DLOGFLUX with DLOGMIN at F = 20, each pair
  // after a flagged frame so that the previous frame is also the minimum.
  logic [LOG2_SEG_W-1:0] table_index;
  logic [LOG2_ROM_W-1:0] table_word;

  hbd_log2_rom u_table (
      .in_index(table_index),
      .out_word(table_word)
  );

  task automatic load_table();
    feat_log2_format(LOG2_MANT_F, LOG2_SEG_W, LOG2_SQ_W, LOG2_SUM_F, LOG2_C1_F, LOG2_C2_F,
                     LOG_FRAC_W);
    for (int i = 0; i < (1 << LOG2_SEG_W); i++) begin
      table_index = LOG2_SEG_W'(i);
      #1;
      feat_log2_table(i, 64'(table_word[LOG2_C0_LSB+:LOG2_C0_W]),
                      64'(table_word[LOG2_C1_LSB+:LOG2_C1_W]),
                      64'(table_word[LOG2_C2_LSB+:LOG2_C2_W]));
    end
    feat_tie_search();
  endtask

  task automatic directed_ties();
    send_sof(6, 1'b1);
    for (int i = 0; i < feat_tie_count(G_LOG); i++) begin
      send_tile(i, K_SUM, int'(feat_tie_level(G_LOG, i, 0)), II);
    end
    send_eof(1'b1);
    send_sof(6, 1'b1);
    for (int i = 0; i < feat_tie_count(G_FRAC); i++) begin
      send_tile(i, K_PAIR, int'(feat_tie_level(G_FRAC, i, 0)), II);
    end
    send_eof(1'b1);
    for (int i = 0; i < feat_tie_count(G_DLOG); i++) begin
      send_sof(6, 1'b1);
      send_tile(0, K_SUM, int'(feat_tie_level(G_DLOG, i, 0)), II);
      send_eof(1'b1);
      send_sof(6, 1'b0);
      send_tile(0, K_SUM, int'(feat_tie_level(G_DLOG, i, 1)), II);
      send_eof(1'b1);
    end
  endtask

  // Assertion failures of the bound checkers count as failed checks.
  function automatic int unsigned reported(input int unsigned failures);
    return (failures < 10) ? failures : 10;
  endfunction

  task automatic finish();
    int unsigned counts[4] = '{
        u_dut.u_hbd_features_checker.failures,
        u_dut.u_history.u_hbd_history_checker.failures,
        u_dut.u_shape.u_div.u_hbd_div_checker.failures,
        u_dut.u_flux.u_log2.u_hbd_log2_checker.failures
    };
    int unsigned failures = 0;
    int unsigned shown = 0;
    foreach (counts[i]) begin
      failures += counts[i];
      shown += reported(counts[i]);
    end
    tb_finish(latency, int'(failures), int'(shown));
  endtask

  // RESET UNDER TRAFFIC
  task automatic reset_in_flight();
    send_sof(6, 1'b1);
    for (int tile = 0; tile < 5; tile++) send_tile(tile, random_kind(), 0, II);
    repeat (30) @(negedge clk);
    rst_n = 1'b0;
    mom_valid = 1'b0;
    expected.delete();
    feat_reset();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("seed %0d", seed);
    feat_init(PIXEL_W, TILE_MAX, seed);
    #1 rst_n = 1'b0;
    load_table();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    directed_history();
    directed_ties();

    // full bands of 8 tiles, 16 cycles apart
    for (int f = 0; f < 4; f++) random_frame(6, 64, f == 0, 1'b1, 1'b1);

    reset_in_flight();
    random_epoch(6, 64, 14);
    for (int t = 7; t <= TILE_LOG2_MAX; t++) begin
      random_epoch(t, (t <= 7) ? 48 : (t == 8) ? 16 : 6, (t <= 8) ? 12 : 10);
    end
    random_epoch(6, 5, 40);

    // a frame of the largest tiles with a one-pixel bright set of 1
    send_sof(TILE_LOG2_MAX, 1'b1);
    for (int tile = 0; tile < 3; tile++) send_tile(tile, K_FAINT_B, 0, II);
    send_eof(1'b1);

    wait_until(last_tile_cycle + longint'(LAT_FEAT));
    repeat (LAT_FEAT) @(negedge clk);
    if (expected.size() != 0 || feat_pending() != 0) begin
      tb_fail($sformatf("%0d tokens never came out", expected.size()));
    end
    finish();
  end

  // WATCHDOG
  initial begin
    wait (cycle == WATCHDOG_CYCLES);
    tb_fail("watchdog: the test did not finish");
    finish();
  end

endmodule
