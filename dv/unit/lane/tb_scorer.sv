// Unit testbench of hbd_scorer and its tree lanes against a C tree evaluator.
module tb_scorer #(
    parameter int PIXEL_W  = 16,
    parameter int TILE_MAX = 512,
    parameter int LANES    = 16,
    parameter int TREES    = 256,
    parameter int DEPTH    = 6,
    parameter int EPOCHS   = 6,
    parameter int FRAMES   = 12,
    parameter int SEED     = 1
);

  `include "hbd_params.vh"
  `include "hbd_score.vh"

  localparam int STAGES = 3 * LEVELS;
  localparam int QUEUE_DEPTH = TILES_X_MAX + 2;
  localparam int RESET_EPOCH = 3;

  import "DPI-C" function void ref_init(
    input int lanes,
    input int trees,
    input int depth,
    input longint seed
  );
  import "DPI-C" function longint ref_rand();
  import "DPI-C" function void ref_gen_model(
    input int bank,
    input int zero_tree_pct
  );
  import "DPI-C" function longint ref_code(
    input int bank,
    input int level,
    input int lane,
    input int slot,
    input int node
  );
  import "DPI-C" function longint ref_corrupt(
    input int bank,
    input int level,
    input int lane,
    input int slot,
    input int node,
    input int bits
  );
  import "DPI-C" function void ref_gen_vector(
    input int id,
    input int bank
  );
  import "DPI-C" function int ref_feature(
    input int id,
    input int index
  );
  import "DPI-C" function int ref_vector_flags(input int id);
  import "DPI-C" function void ref_eval(
    input  int bank,
    input  int lane,
    input  int slot,
    input  int id,
    output int leaf,
    output int cls,
    output int corrected,
    output int uncorrectable
  );
  import "DPI-C" function int ref_equal_count();
  import "DPI-C" function int ref_level_hits(
    input int level,
    input int uncorrectable
  );
  import "DPI-C" function void tb_fail(input string what);

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  bit trace = 1'b0;
  longint cycle = 0;

  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // DUT
  logic                  ft_valid = 1'b0;
  logic [           1:0] ft_kind = '0;
  logic [TILE_IDX_W-1:0] ft_tile = '0;
  logic [    FTOK_W-1:0] ft_data = '0;
  logic                  inj_valid = 1'b0;
  logic                  inj_ready;
  logic [           1:0] inj_kind = '0;
  logic [TILE_IDX_W-1:0] inj_tile = '0;
  logic [    FTOK_W-1:0] inj_data = '0;
  logic                  mnt_req_valid = 1'b0;
  logic                  mnt_req_ready;
  logic                  mnt_req_write = 1'b0;
  logic [   LEVEL_W-1:0] mnt_req_level = '0;
  logic [   GROUP_W-1:0] mnt_req_group = '0;
  logic [           3:0] mnt_req_mask = '0;
  logic [    MEM_AW-1:0] mnt_req_addr = '0;
  logic [  4*CODE_W-1:0] mnt_req_wdata = '0;
  logic                  mnt_rsp_valid;
  logic [    CODE_W-1:0] mnt_rsp_rdata;
  logic                  sr_valid;
  logic [      SR_W-1:0] sr_data;
  logic                  sr_eof_valid;
  logic                  sr_eof_bank;
  logic                  sr_eof_bank_valid;
  logic [      LANE_W:0] sc_ecc_corr_cnt;
  logic [      LANE_W:0] sc_ecc_uncorr_cnt;
  logic                  sc_derr_valid;
  logic                  sc_derr_bank;

  hbd_scorer #(
      .PIXEL_W (PIXEL_W),
      .TILE_MAX(TILE_MAX),
      .LANES   (LANES),
      .TREES   (TREES),
      .DEPTH   (DEPTH)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .ft_valid         (ft_valid),
      .ft_kind          (ft_kind),
      .ft_tile          (ft_tile),
      .ft_data          (ft_data),
      .inj_valid        (inj_valid),
      .inj_ready        (inj_ready),
      .inj_kind         (inj_kind),
      .inj_tile         (inj_tile),
      .inj_data         (inj_data),
      .mnt_req_valid    (mnt_req_valid),
      .mnt_req_ready    (mnt_req_ready),
      .mnt_req_write    (mnt_req_write),
      .mnt_req_level    (mnt_req_level),
      .mnt_req_group    (mnt_req_group),
      .mnt_req_mask     (mnt_req_mask),
      .mnt_req_addr     (mnt_req_addr),
      .mnt_req_wdata    (mnt_req_wdata),
      .mnt_rsp_valid    (mnt_rsp_valid),
      .mnt_rsp_rdata    (mnt_rsp_rdata),
      .sr_valid         (sr_valid),
      .sr_data          (sr_data),
      .sr_eof_valid     (sr_eof_valid),
      .sr_eof_bank      (sr_eof_bank),
      .sr_eof_bank_valid(sr_eof_bank_valid),
      .sc_ecc_corr_cnt  (sc_ecc_corr_cnt),
      .sc_ecc_uncorr_cnt(sc_ecc_uncorr_cnt),
      .sc_derr_valid    (sc_derr_valid),
      .sc_derr_bank     (sc_derr_bank)
  );

  // CHECK COUNTS
  int passed = 0;
  int failed = 0;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      tb_fail($sformatf("cycle %0d: %s", cycle, what));
    end
  endfunction

  function automatic int urand(input int range);
    longint unsigned value = longint'(ref_rand());
    return int'(value % longint'(range));
  endfunction

  // STIMULUS COVERAGE
  int cov_idle_queue = 0;
  int cov_inj_stall = 0;
  int cov_queue_full = 0;
  int cov_mnt_held = 0;
  int cov_corrected = 0;
  int cov_uncorrectable = 0;
  int cov_no_model = 0;
  int cov_queued = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (inj_valid && !inj_ready) cov_inj_stall++;
      if (u_dut.q_count == QUEUE_DEPTH) cov_queue_full++;
      if (mnt_req_valid && !mnt_req_ready) cov_mnt_held++;
    end
  end

  // SENT TOKENS
  typedef struct {
    logic [1:0]            kind;
    logic [TILE_IDX_W-1:0] tile;
    int                    vec_id;
    bit                    bank;
    bit                    bank_valid;
    longint                arrival;
    logic [FTOK_W-1:0]     data;
  } token_t;

  token_t sent[$];

  function automatic int count_sent(input bit tiles);
    int total = 0;
    foreach (sent[i]) begin
      if ((sent[i].kind == TOK_TILE) == tiles) total++;
    end
    return total;
  endfunction

  // Tokens go on the feature stream only while the queue has room for the
  // kind by the stated bound. Tokens still in the lanes count as queued, so
  // the estimate is safe. The injector can fill every entry with tiles, so a
  // feature token that follows an injected frame also waits for a free entry.
  task automatic send_token(input bit use_inj, input token_t token);
    if (!use_inj) begin
      while (((token.kind == TOK_TILE) ? (count_sent(1) >= TILES_X_MAX) : (count_sent(0) >= 2))
             || sent.size() >= TILES_X_MAX + 2) begin
        @(negedge clk);
      end
      #1;
      ft_valid = 1'b1;
      ft_kind = token.kind;
      ft_tile = token.tile;
      ft_data = token.data;
      token.arrival = cycle + 1;
      sent.push_back(token);
      if (trace) $display("%0d: ft kind %0d tile %0d", token.arrival, token.kind, token.tile);
      @(negedge clk);
      ft_valid = 1'b0;
      ft_data  = '0;
    end else begin
      inj_valid = 1'b1;
      inj_kind  = token.kind;
      inj_tile  = token.tile;
      inj_data  = token.data;
      #1;
      while (!inj_ready) begin
        @(negedge clk);
        #1;
      end
      token.arrival = cycle + 1;
      sent.push_back(token);
      if (trace) $display("%0d: inj kind %0d tile %0d", token.arrival, token.kind, token.tile);
      @(negedge clk);
      inj_valid = 1'b0;
      inj_data  = ~inj_data;
    end
  endtask

  function automatic logic [FTOK_W-1:0] tile_payload(input int id);
    logic [FTOK_W-1:0] data = '0;
    logic [31:0] value;
    for (int i = 0; i < FEATURES; i++) begin
      value = ref_feature(id, i);
      data[FTOK_VEC_LSB+i*FEAT_W+:FEAT_W] = value[FEAT_W-1:0];
    end
    data[FTOK_FLAGS_LSB+:FEATURES] = ref_vector_flags(id);
    return data;
  endfunction

  int next_vec_id = 0;

  // One frame: SOF, tiles in bands of up to eight, EOF
  task automatic send_frame(input int bank, input bit bank_valid, input bit use_inj);
    token_t token;
    int tiles = 1 + urand(12);
    int across = 1 + urand(TILES_X_MAX);
    int gap;
    logic [EOF_W-1:0] eof;

    if (!bank_valid) cov_no_model++;
    token.kind = TOK_SOF;
    token.tile = '0;
    token.vec_id = 0;
    token.bank = bank[0];
    token.bank_valid = bank_valid;
    token.data = '0;
    for (int i = 0; i < CTX_W; i += 32) begin
      token.data[i+:32] = 32'(ref_rand());
    end
    token.data[FTOK_W-1:CTX_W] = '0;
    token.data[CTX_BANK] = bank[0];
    token.data[CTX_BANK_VALID] = bank_valid;
    send_token(use_inj, token);

    for (int t = 0; t < tiles; t++) begin
      gap = (urand(3) == 0) ? 16 : 16 + urand(24);
      if (t > 0 && (t % across) == 0) gap += urand(4) * SLOTS;
      repeat (gap - 1) @(negedge clk);
      ref_gen_vector(next_vec_id, bank);
      token.kind   = TOK_TILE;
      token.tile   = TILE_IDX_W'(t);
      token.vec_id = next_vec_id;
      token.data   = tile_payload(next_vec_id);
      next_vec_id++;
      send_token(use_inj, token);
    end

    repeat (urand(3)) @(negedge clk);
    eof = EOF_W'(urand(16));
    eof[EOF_BANK] = bank[0];
    eof[EOF_BANK_VALID] = bank_valid;
    token.kind = TOK_EOF;
    token.tile = '0;
    token.data = '0;
    token.data[EOF_W-1:0] = eof;
    send_token(use_inj, token);
  endtask

  // SLOT RESULT MONITOR
  // A token issues two cycles after it arrives, or in the cycle after the
  // tokens ahead of it have issued, whichever is later. The queue FIFO shows
  // its head whenever it is not empty, so the issue cycle is exact.
  longint prev_end = -1000;
  int out_slot = 0;
  bit overdue_reported = 1'b0;

  function automatic void check_slot(input token_t token, input int slot);
    int leaf, cls, corrected, uncorrectable;
    int corr_count = 0;
    int uncorr_count = 0;
    bit lanes_ok = 1'b1;
    logic [LEAF_W-1:0] got_leaf;
    logic [CLASS_W-1:0] got_class;

    for (int lane = 0; lane < LANES; lane++) begin
      if (token.bank_valid) begin
        ref_eval(token.bank, lane, slot, token.vec_id, leaf, cls, corrected, uncorrectable);
      end else begin
        leaf = 0;
        cls = 0;
        corrected = 0;
        uncorrectable = 0;
      end
      corr_count += corrected;
      uncorr_count += uncorrectable;
      got_leaf  = sr_data[SR_LEAF_LSB+lane*LEAF_W+:LEAF_W];
      got_class = sr_data[SR_CLASS_LSB+lane*CLASS_W+:CLASS_W];
      check(got_leaf == LEAF_W'(leaf) && got_class == CLASS_W'(cls), $sformatf(
            "tile %0d slot %0d lane %0d: leaf %h class %0d, expected %h class %0d",
            token.tile,
            slot,
            lane,
            got_leaf,
            got_class,
            leaf[15:0],
            cls
            ));
    end
    if (corr_count > 0) cov_corrected++;
    if (uncorr_count > 0) cov_uncorrectable++;
    check(
        sr_data[SR_FIRST] == (slot == 0) && sr_data[SR_LAST] == (slot == SLOTS - 1) &&
          sr_data[SR_TILE_LSB+:TILE_IDX_W] == token.tile,
        $sformatf("slot %0d header", slot));
    check(sr_data[SR_DERR] == (uncorr_count > 0), $sformatf("slot %0d derr flag", slot));
    check(
        sc_ecc_corr_cnt == (LANE_W + 1)'(corr_count) &&
          sc_ecc_uncorr_cnt == (LANE_W + 1)'(uncorr_count),
        $sformatf(
        "slot %0d ECC counts %0d %0d, expected %0d %0d",
        slot,
        sc_ecc_corr_cnt,
        sc_ecc_uncorr_cnt,
        corr_count,
        uncorr_count
        ));
    check(sc_derr_valid == (uncorr_count > 0) && (!sc_derr_valid || sc_derr_bank == token.bank),
          "derr report");
    if (slot == SLOTS - 1) begin
      check(sr_data[SR_PAY_LSB+:FTOK_TILE_W] == token.data[FTOK_TILE_W-1:0], $sformatf(
            "tile %0d vector", token.tile));
    end
  endfunction

  always @(posedge clk) begin
    longint now;
    longint stage0;
    longint lower;
    token_t token;

    now = cycle + 1;
    if (!rst_n) begin
      out_slot = 0;
      prev_end = -1000;
    end else if (sr_valid) begin
      if (sent.size() == 0) begin
        check(1'b0, "slot result with nothing sent");
      end else begin
        token  = sent[0];
        stage0 = now - STAGES;
        if (trace) begin
          $display("%0d: sr kind %0d tile %0d first %0d last %0d", now, sr_data[SR_KIND_LSB+:2],
                   sr_data[SR_TILE_LSB+:TILE_IDX_W], sr_data[SR_FIRST], sr_data[SR_LAST]);
        end
        if (out_slot == 0) begin
          lower = (token.arrival + 2 > prev_end + 1) ? token.arrival + 2 : prev_end + 1;
          if (prev_end <= token.arrival + 1) cov_idle_queue++;
          else cov_queued++;
          check(stage0 == lower, $sformatf("token issued at %0d, expected %0d", stage0, lower));
        end else begin
          check(stage0 == prev_end + 1, "slots of a tile are not contiguous");
        end
        prev_end = stage0;
        overdue_reported = 1'b0;
        check(sr_data[SR_KIND_LSB+:2] == token.kind, $sformatf(
              "token kind %0d, expected %0d", sr_data[SR_KIND_LSB+:2], token.kind));
        check(sr_eof_valid == (token.kind == TOK_EOF), "sr_eof_valid");
        if (token.kind == TOK_TILE) begin
          check_slot(token, out_slot);
          if (out_slot == SLOTS - 1) begin
            out_slot = 0;
            void'(sent.pop_front());
          end else begin
            out_slot++;
          end
        end else begin
          if (token.kind == TOK_SOF) begin
            check(sr_data[SR_PAY_LSB+:CTX_W] == token.data[CTX_W-1:0], "SOF context");
          end else begin
            check(
                sr_data[SR_PAY_LSB+:EOF_W] == token.data[EOF_W-1:0] &&
                  sr_eof_bank == token.data[EOF_BANK] &&
                  sr_eof_bank_valid == token.data[EOF_BANK_VALID],
                "EOF bits");
          end
          check(sc_ecc_corr_cnt == 0 && sc_ecc_uncorr_cnt == 0 && !sc_derr_valid,
                "ECC report on a control token");
          void'(sent.pop_front());
        end
      end
    end else begin
      if (sent.size() > 0 && !overdue_reported) begin
        token = sent[0];
        lower = (token.arrival + 2 > prev_end + 1) ? token.arrival + 2 : prev_end + 1;
        if ((out_slot > 0) || (now - STAGES > lower)) begin
          check(1'b0, $sformatf("token of kind %0d overdue", token.kind));
          overdue_reported = 1'b1;
        end
      end
      if (sr_eof_valid || sc_ecc_corr_cnt != 0 || sc_ecc_uncorr_cnt != 0 || sc_derr_valid) begin
        check(1'b0, "report without a slot result");
      end
    end
  end

  // MAINTENANCE PORT
  // A read answers in request order, no sooner than its access can be made
  // and within the worst wait of three queued requests behind lane reads.
  localparam int RSP_MIN = MNT_ISSUE_DLY + MNT_RSP_DLY;
  localparam int RSP_MAX = RSP_MIN + 3 * (14 * SLOTS + STAGES) + 16;

  typedef struct {
    longint            taken;
    logic [CODE_W-1:0] code;
    bit                pair;  // taken behind a queued write of its word
  } response_t;

  response_t responses[$];
  int mnt_writes = 0;
  int mnt_reads = 0;
  bit pair_read = 0;  // the next read follows a write of the same word
  int cov_pair_held = 0;  // such reads taken with that write still queued and held

  function automatic logic [MEM_AW-1:0] mem_addr(input int level, input int bank, input int slot,
                                                 input int node);
    logic [MEM_AW-1:0] addr = '0;
    addr = MEM_AW'(((bank * SLOTS + slot) << level) + node);
    return addr;
  endfunction

  task automatic mnt_access(input bit write, input int level, input int group,
                            input logic [3:0] mask, input logic [MEM_AW-1:0] addr,
                            input logic [4*CODE_W-1:0] wdata, input logic [CODE_W-1:0] expected);
    response_t response;
    mnt_req_valid = 1'b1;
    mnt_req_write = write;
    mnt_req_level = LEVEL_W'(level);
    mnt_req_group = GROUP_W'(group);
    mnt_req_mask  = mask;
    mnt_req_addr  = addr;
    mnt_req_wdata = wdata;
    #1;
    while (!mnt_req_ready) begin
      @(negedge clk);
      #1;
    end
    if (!write) begin
      response.pair = pair_read
          && (u_dut.sc_mnt_head_valid || (u_dut.sc_mnt_valid_s0 && !u_dut.mnt_req_done));
      response.taken = cycle + 1;
      response.code = expected;
      responses.push_back(response);
      mnt_reads++;
    end else begin
      mnt_writes++;
    end
    @(negedge clk);
    mnt_req_valid = 1'b0;
    mnt_req_wdata = (4 * CODE_W)'({5{32'(ref_rand())}});
    if (urand(4) == 0) repeat (urand(3)) @(negedge clk);
  endtask

  always @(posedge clk) begin
    longint now;
    now = cycle + 1;
    if (!rst_n) begin
      responses.delete();
    end else if (mnt_rsp_valid) begin
      if (responses.size() == 0) begin
        check(1'b0, "maintenance response with no read");
      end else begin
        check(now - responses[0].taken >= RSP_MIN && now - responses[0].taken <= RSP_MAX,
              $sformatf("read taken at %0d answered at %0d", responses[0].taken, now));
        check(mnt_rsp_rdata == responses[0].code, $sformatf(
              "read data %h, expected %h", mnt_rsp_rdata, responses[0].code));
        if (responses[0].pair && now - responses[0].taken > RSP_MIN) cov_pair_held++;
        void'(responses.pop_front());
      end
    end else if (responses.size() > 0 && now - responses[0].taken > RSP_MAX) begin
      check(1'b0, "maintenance response missing");
      void'(responses.pop_front());
    end
  end

  // Writes one word of every lane of a level address, with a full mask or
  // lane by lane. Words of lanes left out of the mask carry garbage.
  task automatic write_address(input int bank, input int level, input int slot, input int node);
    logic [4*CODE_W-1:0] wdata;
    logic [3:0] mask;
    int split;
    for (int group = 0; group < GROUPS; group++) begin
      split = urand(4);
      for (int word = 0; word < 4; word++) begin
        wdata[word*CODE_W+:CODE_W] = CODE_W'(ref_code(bank, level, 4 * group + word, slot, node));
      end
      if (split != 0) begin
        mnt_access(1'b1, level, group, 4'hF, mem_addr(level, bank, slot, node), wdata, '0);
      end else begin
        for (int word = 0; word < 4; word++) begin
          mask = 4'b0001 << word;
          mnt_access(1'b1, level, group, mask, mem_addr(level, bank, slot, node),
                     wdata ^ ~({{(3 * CODE_W) {1'b0}}, {CODE_W{1'b1}}} << (word * CODE_W)), '0);
        end
      end
    end
  endtask

  task automatic read_random(input int bank);
    int level = urand(LEVELS);
    int lane = urand(LANES);
    int slot = urand(SLOTS);
    int node = urand(1 << level);
    logic [3:0] mask = 4'b0001 << (lane % 4);
    mnt_access(1'b0, level, lane / 4, mask, mem_addr(level, bank, slot, node), '0, CODE_W'(ref_code(
               bank, level, lane, slot, node)));
  endtask

  // Same data written back over a bank in use, as the scrubber does
  task automatic rewrite_random(input int bank);
    int level = urand(LEVELS);
    int lane = urand(LANES);
    int slot = urand(SLOTS);
    int node = urand(1 << level);
    logic [4*CODE_W-1:0] wdata = '0;
    wdata[(lane%4)*CODE_W+:CODE_W] = CODE_W'(ref_code(bank, level, lane, slot, node));
    mnt_access(1'b1, level, lane / 4, 4'b0001 << (lane % 4), mem_addr(level, bank, slot, node),
               wdata, '0);
  endtask

  // A word is written and read straight back, so that lane reads often hold
  // both in the queue together. The read must return the new word.
  task automatic write_read_pairs(input int bank, input int pairs);
    int level, lane, slot, node;
    logic [4*CODE_W-1:0] wdata;
    logic [MEM_AW-1:0] addr;
    for (int i = 0; i < pairs; i++) begin
      level = urand(LEVELS);
      lane = urand(LANES);
      slot = urand(SLOTS);
      node = urand(1 << level);
      addr = mem_addr(level, bank, slot, node);
      wdata = (4 * CODE_W)'({5{32'(ref_rand())}});
      wdata[(lane%4)*CODE_W+:CODE_W] = CODE_W'(ref_corrupt(bank, level, lane, slot, node, 1));
      mnt_access(1'b1, level, lane / 4, 4'b0001 << (lane % 4), addr, wdata, '0);
      pair_read = 1;
      mnt_access(1'b0, level, lane / 4, 4'b0001 << (lane % 4), addr, '0, CODE_W'(ref_code(
                 bank, level, lane, slot, node)));
      pair_read = 0;
    end
  endtask

  // Loads a new model into a bank, then stores single and double bit errors
  // in every level.
  task automatic load_bank(input int bank, input int busy_bank, input bit traffic);
    int lane, slot, node, bits, errors;
    logic [4*CODE_W-1:0] wdata;
    ref_gen_model(bank, 20);
    for (int level = 0; level < LEVELS; level++) begin
      for (int slot_index = 0; slot_index < SLOTS; slot_index++) begin
        for (int node_index = 0; node_index < (1 << level); node_index++) begin
          write_address(bank, level, slot_index, node_index);
          if (traffic && urand(16) == 0) read_random(busy_bank);
          if (traffic && urand(32) == 0) rewrite_random(busy_bank);
          if (traffic && urand(32) == 0) write_read_pairs(bank, 1);
        end
      end
    end
    for (int level = 0; level < LEVELS; level++) begin
      errors = 1 + ((LANES * SLOTS) << level) / 96;
      for (int i = 0; i < errors; i++) begin
        lane = urand(LANES);
        slot = urand(SLOTS);
        node = urand(1 << level);
        bits = (urand(4) == 0) ? 2 : 1;
        wdata = '0;
        wdata[(lane%4)*CODE_W+:CODE_W] = CODE_W'(ref_corrupt(bank, level, lane, slot, node, bits));
        mnt_access(1'b1, level, lane / 4, 4'b0001 << (lane % 4), mem_addr(level, bank, slot, node),
                   wdata, '0);
      end
    end
  endtask

  task automatic wait_drained();
    while (sent.size() > 0 || responses.size() > 0) @(negedge clk);
    repeat (4) @(negedge clk);
  endtask

  // SEQUENCE
  initial begin
    int live;
    bit use_inj;
    ref_init(LANES, TREES, DEPTH, longint'(SEED));
    trace = $test$plusargs("trace");
    #1 rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    load_bank(0, 1, 1'b0);
    load_bank(1, 0, 1'b0);
    for (int i = 0; i < 64; i++) read_random(urand(2));

    for (int epoch = 0; epoch < EPOCHS; epoch++) begin
      live = epoch % 2;
      if (epoch == RESET_EPOCH) begin
        // Reset with nothing in flight, then a frame is sent and the reset
        // lands while its tiles are in the lanes.
        fork
          send_frame(live, 1'b1, 1'b0);
        join_none
        repeat (16 + SLOTS) @(negedge clk);
        rst_n = 1'b0;
        disable fork;
        ft_valid  = 1'b0;
        inj_valid = 1'b0;
        sent.delete();
        repeat (3) @(negedge clk);
        check(!sr_valid && !mnt_rsp_valid && !sr_eof_valid && sc_ecc_corr_cnt == 0,
              "outputs idle in reset");
        rst_n = 1'b1;
        repeat (2 * STAGES) @(negedge clk);
      end
      fork
        begin
          for (int frame = 0; frame < FRAMES; frame++) begin
            use_inj = (epoch % 3 == 2) || (urand(4) == 0);
            send_frame(live, urand(10) != 0, use_inj);
            if (urand(2) == 0) repeat (urand(64)) @(negedge clk);
          end
        end
        begin
          load_bank(1 - live, live, 1'b1);
          for (int i = 0; i < 32; i++) read_random(1 - live);
        end
      join
      wait_drained();
    end

    check(cov_idle_queue > 0, "no token met an idle queue");
    check(cov_queued > 0, "no token waited in the queue");
    check(cov_inj_stall > 0 || SLOTS < 32, "injector never held off");
    check(cov_queue_full > 0 || SLOTS < 32, "queue never full");
    check(cov_mnt_held > 0, "maintenance never held off by a lane read");
    check(cov_pair_held > 0, "no read held behind a queued write of its word");
    check(cov_corrected > 0, "no corrected evaluation");
    check(cov_uncorrectable > 0, "no uncorrectable evaluation");
    for (int level = 0; level < LEVELS; level++) begin
      check(ref_level_hits(level, 0) > 0 && ref_level_hits(level, 1) > 0,
            $sformatf("level %0d: no evaluation read a corrected and an uncorrectable word", level));
    end
    check(cov_no_model > 0, "no frame without a bank");
    check(ref_equal_count() > 0, "no feature equal to its threshold");
    $display("lanes %0d trees %0d depth %0d: %0d maintenance writes, %0d reads", LANES, TREES,
             DEPTH, mnt_writes, mnt_reads);
    $display("%0d reads held behind a queued write of the same word", cov_pair_held);
    $display("%0d tokens met an idle queue, %0d waited behind others", cov_idle_queue,
             cov_queued);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "scorer unit test failed");
    $finish;
  end

  // CYCLE WATCHDOG
  always @(posedge clk) begin
    if (cycle > 64'd20_000_000) begin
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog: test did not finish");
    end
  end

endmodule
