// Unit testbench of hbd_ensemble against a C model of the decision rules.
module tb_ensemble #(
    parameter int PIXEL_W  = 16,
    parameter int TILE_MAX = 512,
    parameter int LANES    = 16,
    parameter int TREES    = 256,
    parameter int DEPTH    = 6,
    parameter int FRAMES   = 600,
    parameter int SEED     = 1
);

  `include "hbd_params.vh"
  `include "hbd_score.vh"

  localparam int RESULT_DLY = 6;
  localparam int RESET_FRAME = FRAMES / 2;

  import "DPI-C" function void ens_reset();
  import "DPI-C" function void ens_sof(
    input int seq,
    input int base[CLASSES],
    input int thr[CLASSES],
    input int classes_minus_one,
    input int bank_valid,
    input int injected,
    input int hist_reset,
    input int clr,
    input int k,
    input int n
  );
  import "DPI-C" function void ens_slot(
    input int tile,
    input int first,
    input int last,
    input int derr,
    input int lanes,
    input int leaf[LANES],
    input int cls[LANES],
    input int vec_id
  );
  import "DPI-C" function int ens_eof(
    input int accepted,
    input int corrupt,
    output int trigger
  );
  import "DPI-C" function int ens_results();
  import "DPI-C" function void ens_pop(
    output int kind,
    output int frame,
    output int tile,
    output int cls,
    output int flags,
    output int phist,
    output int vec_id,
    output longint score0,
    output longint score1,
    output longint score2,
    output longint score3
  );

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  longint cycle = 0;

  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // DUT
  logic            sr_valid = 1'b0;
  logic [SR_W-1:0] sr_data = '0;
  logic [     1:0] ms_bank_corrupt = 2'b00;
  logic            er_valid;
  logic            er_kind;
  logic [ER_W-1:0] er_data;
  logic            dec_valid;
  logic            dec_trigger;
  logic            dec_injected;
  logic [     7:0] dec_trig_width;
  logic            ens_eof_valid;
  logic            ens_eof_injected;
  logic            ev_decision;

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

  // CHECKS
  int passed = 0;
  int failed = 0;
  int reported = 0;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      reported++;
      if (reported <= 20) $display("FAIL: cycle %0d: %s", cycle + 1, what);
    end
  endfunction

  logic [63:0] rng_state = 64'h6A09_E667_F3BC_C909 ^ 64'(SEED);

  function automatic logic [63:0] rand64();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state;
  endfunction

  function automatic int urand(input int range);
    return int'(rand64() % 64'(range));
  endfunction

  // FRAMES AND VECTORS SENT
  typedef struct {
    logic [CTX_W-1:0] ctx;
    int               trig_width;
  } frame_t;

  frame_t frames[int];
  logic [FTOK_TILE_W-1:0] vectors[int];

  typedef struct {
    longint due;
    int     kind;
    int     frame;
    int     tile;
    int     cls;
    int     flags;
    int     phist;
    int     vec_id;
    longint score[CLASSES];
  } expect_t;

  expect_t expected[$];

  typedef struct {
    longint due;
    bit     injected;
  } eof_t;

  eof_t eofs[$];

  // Drives one stream token for one cycle
  task automatic drive(input logic [SR_W-1:0] data);
    sr_valid = 1'b1;
    sr_data  = data;
    @(negedge clk);
    sr_valid = 1'b0;
    sr_data  = {SR_W{1'b1}};
  endtask

  task automatic take_results(input longint due);
    expect_t item;
    longint s0, s1, s2, s3;
    while (ens_results() > 0) begin
      ens_pop(item.kind, item.frame, item.tile, item.cls, item.flags, item.phist, item.vec_id, s0,
              s1, s2, s3);
      item.score[0] = s0;
      item.score[1] = s1;
      item.score[2] = s2;
      item.score[3] = s3;
      item.due = due;
      expected.push_back(item);
    end
  endtask

  int next_vec_id = 0;
  longint last_tile_start = -100;
  int persist_n = 4;
  int persist_k = 2;

  task automatic send_frame(input int seq);
    logic [SR_W-1:0] token;
    logic [CTX_W-1:0] ctx;
    int base[CLASSES];
    int thr[CLASSES];
    int leaf[LANES];
    int cls[LANES];
    int classes_minus_one, bank, bank_valid, injected, hist_reset, clr, accepted, corrupt;
    int trigger, tiles, tile, leaf_mode, derr, tcount, spread;
    logic [EOF_W-1:0] eof;
    frame_t frame;

    // Corrupt bits change only while no decision is near
    if (urand(6) == 0) begin
      repeat (RESULT_DLY + 2) @(negedge clk);
      ms_bank_corrupt = 2'(urand(4) == 0 ? urand(4) : 0);
    end

    for (int i = 0; i < CTX_W; i += 32) ctx[i+:32] = rand64();
    leaf_mode = urand(4);
    spread = (leaf_mode == 0) ? (1 << 18) : 64;
    for (int c = 0; c < CLASSES; c++) begin
      base[c] = (urand(3) == 0) ? 32'(signed'(rand64()) >>> 40) : urand(2001) - 1000;
      if (leaf_mode == 3) base[c] = 17;
      thr[c] = base[c] + urand(2 * spread + 1) - spread;
      if (urand(20) == 0) thr[c] = (urand(2) == 0) ? 32'h7FFF_FFFF : 32'h8000_0000;
      if (leaf_mode == 3) thr[c] = 5;
      ctx[CTX_BASE_LSB+c*BASE_W+:BASE_W] = base[c][BASE_W-1:0];
      ctx[CTX_THR_LSB+c*THR_W+:THR_W] = thr[c];
    end
    if (urand(8) == 0) begin
      persist_n = 1 + urand(16);
      persist_k = 1 + urand(persist_n);
    end
    classes_minus_one = urand(4);
    bank = urand(2);
    bank_valid = (urand(10) != 0);
    injected = (urand(4) == 0);
    hist_reset = (urand(8) == 0);
    clr = (urand(12) == 0);
    tcount = 1 + urand(64);
    ctx[CTX_CLASSES_LSB+:CLASS_W] = CLASS_W'(classes_minus_one);
    ctx[CTX_BANK] = bank[0];
    ctx[CTX_BANK_VALID] = bank_valid[0];
    ctx[CTX_INJECTED] = injected[0];
    ctx[CTX_HIST_RESET] = hist_reset[0];
    ctx[CTX_CLR_PERSIST] = clr[0];
    ctx[CTX_TCOUNT_LSB+:TCOUNT_W] = TCOUNT_W'(tcount);
    ctx[CTX_K_LSB+:5] = 5'(persist_k);
    ctx[CTX_N_LSB+:5] = 5'(persist_n);
    ctx[CTX_TWIDTH_LSB+:8] = 8'(1 + urand(255));
    frame.ctx = ctx;
    frame.trig_width = int'(ctx[CTX_TWIDTH_LSB+:8]);
    frames[seq] = frame;

    accepted = (urand(8) != 0);
    tiles = 1 + urand(9);
    if (!accepted && urand(4) == 0) tiles = 0;

    token = '0;
    token[SR_KIND_LSB+:2] = TOK_SOF;
    token[SR_PAY_LSB+:CTX_W] = ctx;
    ens_sof(seq, base, thr, classes_minus_one, bank_valid, injected, hist_reset, clr, persist_k,
            persist_n);
    drive(token);
    repeat (urand(3)) @(negedge clk);

    tile = urand(4);
    for (int t = 0; t < tiles; t++) begin
      vectors[next_vec_id] = {rand64(), rand64(), rand64(), rand64(), rand64(), rand64(), rand64(),
                              rand64(), rand64(), rand64(), rand64(), rand64(), rand64()};
      // Tile tokens reach the scorer at least 16 cycles apart, also across
      // frames, and so do their slot results.
      while (cycle + 1 - last_tile_start < 16) @(negedge clk);
      last_tile_start = cycle + 1;
      for (int slot = 0; slot < SLOTS; slot++) begin
        token = '0;
        token[SR_KIND_LSB+:2] = TOK_TILE;
        token[SR_FIRST] = (slot == 0);
        token[SR_LAST] = (slot == SLOTS - 1);
        derr = (urand(200) == 0);
        token[SR_DERR] = derr[0];
        token[SR_TILE_LSB+:TILE_IDX_W] = TILE_IDX_W'(tile);
        for (int lane = 0; lane < LANES; lane++) begin
          case (leaf_mode)
            0: leaf[lane] = int'(rand64() & 64'hFFFF);
            1: leaf[lane] = urand(5) - 2;
            2: leaf[lane] = (urand(2) == 0) ? 32'h7FFF : 32'hFFFF_8000;
            default: leaf[lane] = 0;
          endcase
          cls[lane] = urand(4);
          token[SR_LEAF_LSB+lane*LEAF_W+:LEAF_W] = leaf[lane][LEAF_W-1:0];
          token[SR_CLASS_LSB+lane*CLASS_W+:CLASS_W] = cls[lane][CLASS_W-1:0];
          leaf[lane] = int'(leaf[lane][LEAF_W-1:0]);
        end
        if (slot == SLOTS - 1) token[SR_PAY_LSB+:FTOK_TILE_W] = vectors[next_vec_id];
        ens_slot(tile, slot == 0, slot == SLOTS - 1, derr, LANES, leaf, cls, next_vec_id);
        if (slot == SLOTS - 1) take_results(cycle + 1 + RESULT_DLY);
        drive(token);
      end
      next_vec_id++;
      tile += 1 + urand(3);
      if (t < tiles - 1 && urand(2) == 0) repeat (urand(12)) @(negedge clk);
    end

    repeat (urand(3)) @(negedge clk);
    eof = '0;
    eof[EOF_ACCEPTED] = accepted[0];
    eof[EOF_BANK] = bank[0];
    eof[EOF_BANK_VALID] = bank_valid[0];
    eof[EOF_INJECTED] = injected[0];
    token = '0;
    token[SR_KIND_LSB+:2] = TOK_EOF;
    token[SR_PAY_LSB+:EOF_W] = eof;
    corrupt = ms_bank_corrupt[bank];
    void'(ens_eof(accepted, corrupt, trigger));
    take_results(cycle + 1 + RESULT_DLY);
    eofs.push_back('{cycle + 1 + RESULT_DLY, injected[0]});
    drive(token);
  endtask

  // RESULT MONITOR
  function automatic void check_result(input expect_t item);
    frame_t frame = frames[item.frame];
    logic [FTOK_TILE_W-1:0] vec = vectors[item.vec_id];
    bit fields_ok;
    bit scores_ok = 1'b1;
    logic [SCORE_W-1:0] score;
    check(er_kind == ((item.kind == 2) ? ER_FRAME : ER_TILE), "result kind");
    fields_ok = er_data[ER_FRAME_LSB+:32] == frame.ctx[CTX_FRAME_LSB+:32] &&
        er_data[ER_TS_LSB+:64] == frame.ctx[CTX_TS_LSB+:64] &&
        er_data[ER_MODEL_LSB+:32] == frame.ctx[CTX_MODEL_ID_LSB+:32] &&
        er_data[ER_TCOUNT_LSB+:TCOUNT_W] == frame.ctx[CTX_TCOUNT_LSB+:TCOUNT_W] &&
        er_data[ER_BANK] == frame.ctx[CTX_BANK] &&
        er_data[ER_RMODE_LSB+:2] == frame.ctx[CTX_RMODE_LSB+:2];
    check(fields_ok, "frame fields");
    check(er_data[ER_TILE_LSB+:TILE_IDX_W] == TILE_IDX_W'(item.tile),
          $sformatf("tile %0d, expected %0d", er_data[ER_TILE_LSB+:TILE_IDX_W], item.tile));
    check(er_data[ER_CLASS_LSB+:CLASS_W] == CLASS_W'(item.cls),
          $sformatf("class %0d, expected %0d", er_data[ER_CLASS_LSB+:CLASS_W], item.cls));
    check(er_data[ER_FLAGS_LSB+:8] == 8'(item.flags),
          $sformatf("kind %0d flags %b, expected %b", item.kind, er_data[ER_FLAGS_LSB+:8],
                    8'(item.flags)));
    check(er_data[ER_PHIST_LSB+:PERSIST_W] == PERSIST_W'(item.phist),
          $sformatf("history %h, expected %h", er_data[ER_PHIST_LSB+:PERSIST_W], item.phist));
    for (int c = 0; c < CLASSES; c++) begin
      score = er_data[ER_SCORE_LSB+c*SCORE_W+:SCORE_W];
      if (longint'(signed'(score)) != item.score[c]) scores_ok = 1'b0;
    end
    check(scores_ok, "scores");
    check(er_data[ER_VEC_LSB+:FVEC_W] == vec[FTOK_VEC_LSB+:FVEC_W] &&
          er_data[ER_FFLAGS_LSB+:FEATURES] == vec[FTOK_FLAGS_LSB+:FEATURES], "vector and flags");
    if (item.kind == 2) begin
      check(dec_valid && dec_trigger == item.flags[RF_TRIGGER] &&
            dec_injected == frame.ctx[CTX_INJECTED] &&
            dec_trig_width == 8'(frame.trig_width), "decision outputs");
    end
  endfunction

  int frame_results = 0;
  int tile_results = 0;
  int triggers = 0;
  int invalid_frames = 0;

  always @(posedge clk) begin
    longint now;
    now = cycle + 1;
    if (!rst_n) begin
      expected.delete();
      eofs.delete();
    end else begin
      if (er_valid) begin
        if (expected.size() == 0 || expected[0].due != now) begin
          check(1'b0, "unexpected result");
        end else begin
          check_result(expected[0]);
          if (expected[0].kind == 2) begin
            frame_results++;
            if (expected[0].flags[RF_TRIGGER]) triggers++;
            if (expected[0].flags[RF_INVALID]) invalid_frames++;
          end else begin
            tile_results++;
          end
          void'(expected.pop_front());
        end
      end else if (expected.size() > 0 && expected[0].due <= now) begin
        check(1'b0, "result missing");
        void'(expected.pop_front());
      end
      if (dec_valid && !(er_valid && er_kind == ER_FRAME)) check(1'b0, "decision without result");
      check(ev_decision == dec_valid, "decision event");
      if (ens_eof_valid) begin
        if (eofs.size() == 0 || eofs[0].due != now) begin
          check(1'b0, "unexpected EOF");
        end else begin
          check(ens_eof_injected == eofs[0].injected, "EOF injected bit");
          void'(eofs.pop_front());
        end
      end else if (eofs.size() > 0 && eofs[0].due <= now) begin
        check(1'b0, "EOF missing");
        void'(eofs.pop_front());
      end
    end
  end

  // SEQUENCE
  initial begin
    ens_reset();
    #1 rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    for (int seq = 0; seq < FRAMES; seq++) begin
      if (seq == RESET_FRAME) begin
        repeat (2 * RESULT_DLY) @(negedge clk);
        rst_n = 1'b0;
        ens_reset();
        repeat (3) @(negedge clk);
        rst_n = 1'b1;
        @(negedge clk);
      end
      send_frame(seq);
      if (urand(3) == 0) repeat (urand(20)) @(negedge clk);
    end
    repeat (4 * RESULT_DLY) @(negedge clk);
    check(expected.size() == 0 && eofs.size() == 0, "results left over");
    check(triggers > 0, "no frame triggered");
    check(invalid_frames > 0, "no invalid frame");
    $display("lanes %0d slots %0d: %0d tile and %0d frame results, %0d triggers", LANES, SLOTS,
             tile_results, frame_results, triggers);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "ensemble unit test failed");
    $finish;
  end

  always @(posedge clk) begin
    if (cycle > 64'd5_000_000) begin
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog: test did not finish");
    end
  end

endmodule
