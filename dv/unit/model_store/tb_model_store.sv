module tb_model_store;

  parameter int PIXEL_W = 16;
  parameter int TILE_MAX = 512;
  parameter int LANES = 16;
  parameter int TREES = 256;
  parameter int DEPTH = 6;
  parameter bit QUICK = 0;  // load, swap, ECC fault and a short scrub only

  `include "hbd_params.vh"

  // TESTBENCH CONSTANTS
  localparam int N_IMAGES = 15;
  localparam int LMEM_WORDS = (2 * SLOTS) << DEPTH;  // leaf level memory
  localparam int BANK_WORDS = TREES * ((2 << DEPTH) - 1);
  localparam int ISSUE_DLY = 2;  // a taken request reaches the lane memories no sooner
  localparam int RSP_LAT = 3;  // maintenance read latency after the access
  localparam int PORT_DEPTH = 3;  // requests the scorer holds
  localparam int IMG_SPACING = ((IMG_BYTES >> 12) + 2) << 12;
  localparam logic [31:0] IMG_REGION = 32'h1000_0000;
  localparam logic [31:0] C1_REGION = 32'h4000_0000;
  localparam int C1_REGION_BEATS = 4096;
  localparam int LOAD_TIMEOUT = 40 * IMG_BEATS + 20000;

  // Hsiao (39,32) H matrix columns of the data bits, bit 0 first, as listed in
  // the encoder wrapper's documentation
  localparam logic [6:0] H_COLUMNS[32] = '{
      7'h0d,
      7'h0e,
      7'h13,
      7'h15,
      7'h16,
      7'h19,
      7'h1a,
      7'h1c,
      7'h23,
      7'h25,
      7'h26,
      7'h29,
      7'h2a,
      7'h2c,
      7'h31,
      7'h32,
      7'h34,
      7'h38,
      7'h43,
      7'h45,
      7'h46,
      7'h49,
      7'h4a,
      7'h4c,
      7'h51,
      7'h52,
      7'h54,
      7'h58,
      7'h61,
      7'h62,
      7'h64,
      7'h68
  };

  // SIGNALS
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  logic reg_load_cmd = 1'b0;
  logic [31:0] reg_model_addr = '0;
  logic [31:0] reg_model_len = '0;
  logic reg_swap_pend = 1'b0;
  logic [23:0] reg_scrub_interval = '0;
  logic reg_ecc_inj_arm = 1'b0;
  logic reg_ecc_inj_double = 1'b0;
  logic [5:0] reg_ecc_inj_bit_a = '0;
  logic [5:0] reg_ecc_inj_bit_b = '0;
  logic [23:0] reg_ecc_inj_word = '0;
  logic ms_ecc_inj_done;

  logic sof_req = 1'b0;
  logic ms_sof_valid;
  logic ms_sof_bank;
  logic ms_sof_bank_valid;
  logic [31:0] ms_sof_model_id;
  logic [CLASSES*BASE_W-1:0] ms_sof_base;
  logic [CLASS_W-1:0] ms_sof_classes;
  logic ms_swap_taken;

  logic mom_release_valid = 1'b0;
  logic mom_release_bank = 1'b0;
  logic mom_release_bank_valid = 1'b0;
  logic sr_eof_valid = 1'b0;
  logic sr_eof_bank = 1'b0;
  logic sr_eof_bank_valid = 1'b0;
  logic sc_derr_valid = 1'b0;
  logic sc_derr_bank = 1'b0;

  logic mnt_req_valid;
  logic mnt_req_ready;
  logic mnt_req_done;
  logic mnt_req_write;
  logic [LEVEL_W-1:0] mnt_req_level;
  logic [GROUP_W-1:0] mnt_req_group;
  logic [3:0] mnt_req_mask;
  logic [MEM_AW-1:0] mnt_req_addr;
  logic [4*CODE_W-1:0] mnt_req_wdata;
  logic mnt_rsp_valid;
  logic [CODE_W-1:0] mnt_rsp_rdata;

  logic ld_req_valid;
  logic ld_req_ready;
  logic [31:0] ld_req_addr;
  logic [RD_BEATS_W-1:0] ld_req_beats;
  logic ld_abort;
  logic ld_rsp_valid;
  logic ld_rsp_ready;
  logic [127:0] ld_rsp_data;
  logic ld_rsp_err;
  logic ld_rsp_last;

  logic c1_req_valid = 1'b0;
  logic c1_req_ready;
  logic [31:0] c1_req_addr = '0;
  logic [RD_BEATS_W-1:0] c1_req_beats = '0;
  logic c1_abort = 1'b0;
  logic c1_rsp_valid;
  logic c1_rsp_ready = 1'b0;
  logic [127:0] c1_rsp_data;
  logic c1_rsp_err;
  logic c1_rsp_last;

  logic m_axi_arvalid;
  logic m_axi_arready;
  logic [31:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic [3:0] m_axi_arid;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  logic m_axi_rvalid;
  logic m_axi_rready;
  logic [127:0] m_axi_rdata;
  logic [1:0] m_axi_rresp;
  logic m_axi_rlast;

  logic [2:0] ms_bank0_state;
  logic [2:0] ms_bank1_state;
  logic [1:0] ms_bank_corrupt;
  logic [31:0] ms_model_id0;
  logic [31:0] ms_model_id1;
  logic ms_load_busy;
  logic [3:0] ms_load_err_code;
  logic ms_load_bank;
  logic ev_load_ok;
  logic ev_load_err;
  logic ev_swap;
  logic ev_ecc_corr_scrub;
  logic ev_ecc_uncorr_scrub;
  logic ev_bank_lost;

  always #5 clk = !clk;

  // DESIGN UNDER TEST
  hbd_model_store #(
      .PIXEL_W (PIXEL_W),
      .TILE_MAX(TILE_MAX),
      .LANES   (LANES),
      .TREES   (TREES),
      .DEPTH   (DEPTH)
  ) u_model_store (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .reg_load_cmd          (reg_load_cmd),
      .reg_model_addr        (reg_model_addr),
      .reg_model_len         (reg_model_len),
      .reg_swap_pend         (reg_swap_pend),
      .reg_scrub_interval    (reg_scrub_interval),
      .reg_ecc_inj_arm       (reg_ecc_inj_arm),
      .reg_ecc_inj_double    (reg_ecc_inj_double),
      .reg_ecc_inj_bit_a     (reg_ecc_inj_bit_a),
      .reg_ecc_inj_bit_b     (reg_ecc_inj_bit_b),
      .reg_ecc_inj_word      (reg_ecc_inj_word),
      .ms_ecc_inj_done       (ms_ecc_inj_done),
      .sof_req               (sof_req),
      .ms_sof_valid          (ms_sof_valid),
      .ms_sof_bank           (ms_sof_bank),
      .ms_sof_bank_valid     (ms_sof_bank_valid),
      .ms_sof_model_id       (ms_sof_model_id),
      .ms_sof_base           (ms_sof_base),
      .ms_sof_classes        (ms_sof_classes),
      .ms_swap_taken         (ms_swap_taken),
      .mom_release_valid     (mom_release_valid),
      .mom_release_bank      (mom_release_bank),
      .mom_release_bank_valid(mom_release_bank_valid),
      .sr_eof_valid          (sr_eof_valid),
      .sr_eof_bank           (sr_eof_bank),
      .sr_eof_bank_valid     (sr_eof_bank_valid),
      .sc_derr_valid         (sc_derr_valid),
      .sc_derr_bank          (sc_derr_bank),
      .mnt_req_valid         (mnt_req_valid),
      .mnt_req_ready         (mnt_req_ready),
      .mnt_req_write         (mnt_req_write),
      .mnt_req_level         (mnt_req_level),
      .mnt_req_group         (mnt_req_group),
      .mnt_req_mask          (mnt_req_mask),
      .mnt_req_addr          (mnt_req_addr),
      .mnt_req_wdata         (mnt_req_wdata),
      .mnt_req_done          (mnt_req_done),
      .mnt_rsp_valid         (mnt_rsp_valid),
      .mnt_rsp_rdata         (mnt_rsp_rdata),
      .rd_req_valid          (ld_req_valid),
      .rd_req_ready          (ld_req_ready),
      .rd_req_addr           (ld_req_addr),
      .rd_req_beats          (ld_req_beats),
      .rd_abort              (ld_abort),
      .rd_rsp_valid          (ld_rsp_valid),
      .rd_rsp_ready          (ld_rsp_ready),
      .rd_rsp_data           (ld_rsp_data),
      .rd_rsp_err            (ld_rsp_err),
      .rd_rsp_last           (ld_rsp_last),
      .ms_bank0_state        (ms_bank0_state),
      .ms_bank1_state        (ms_bank1_state),
      .ms_bank_corrupt       (ms_bank_corrupt),
      .ms_model_id0          (ms_model_id0),
      .ms_model_id1          (ms_model_id1),
      .ms_load_busy          (ms_load_busy),
      .ms_load_err_code      (ms_load_err_code),
      .ms_load_bank          (ms_load_bank),
      .ev_load_ok            (ev_load_ok),
      .ev_load_err           (ev_load_err),
      .ev_swap               (ev_swap),
      .ev_ecc_corr_scrub     (ev_ecc_corr_scrub),
      .ev_ecc_uncorr_scrub   (ev_ecc_uncorr_scrub),
      .ev_bank_lost          (ev_bank_lost)
  );

  hbd_axi_rd u_axi_rd (
      .clk          (clk),
      .rst_n        (rst_n),
      .c0_req_valid (ld_req_valid),
      .c0_req_ready (ld_req_ready),
      .c0_req_addr  (ld_req_addr),
      .c0_req_beats (ld_req_beats),
      .c0_abort     (ld_abort),
      .c0_rsp_valid (ld_rsp_valid),
      .c0_rsp_ready (ld_rsp_ready),
      .c0_rsp_data  (ld_rsp_data),
      .c0_rsp_err   (ld_rsp_err),
      .c0_rsp_last  (ld_rsp_last),
      .c1_req_valid (c1_req_valid),
      .c1_req_ready (c1_req_ready),
      .c1_req_addr  (c1_req_addr),
      .c1_req_beats (c1_req_beats),
      .c1_abort     (c1_abort),
      .c1_rsp_valid (c1_rsp_valid),
      .c1_rsp_ready (c1_rsp_ready),
      .c1_rsp_data  (c1_rsp_data),
      .c1_rsp_err   (c1_rsp_err),
      .c1_rsp_last  (c1_rsp_last),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arid   (m_axi_arid),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rid    (4'd0)
  );

  // CHECK COUNTING
  int passed = 0;
  int failed = 0;
  longint cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL [%0d] %s", cycle, what);
    end
  endfunction

  // REFERENCE SECDED
  function automatic logic [6:0] ref_check_bits(logic [31:0] data);
    /*verilator no_inline_task*/
    logic [6:0] bits = '0;
    for (int i = 0; i < 32; i++) if (data[i]) bits ^= H_COLUMNS[i];
    return bits;
  endfunction

  function automatic logic [38:0] ref_encode(logic [31:0] data);
    return {ref_check_bits(data), data};
  endfunction

  // 0 clean, 1 correctable, 2 uncorrectable; fixed holds the corrected word
  function automatic int ref_decode(logic [38:0] code, output logic [38:0] fixed);
    /*verilator no_inline_task*/
    logic [6:0] syndrome = ref_check_bits(code[31:0]) ^ code[38:32];
    fixed = code;
    if (syndrome == 0) return 0;
    for (int i = 0; i < 32; i++) begin
      if (syndrome == H_COLUMNS[i]) begin
        fixed[i] = !fixed[i];
        return 1;
      end
    end
    for (int i = 0; i < 7; i++) begin
      if (syndrome == (7'd1 << i)) begin
        fixed[32+i] = !fixed[32+i];
        return 1;
      end
    end
    return 2;
  endfunction

  // MODEL IMAGES
  typedef struct {
    string name;
    logic [31:0] model_id;
    int classes;
    logic [31:0] base[4];
    int cause;
    logic [31:0] addr;
  } image_t;

  image_t images[N_IMAGES];
  logic [127:0] img_store[N_IMAGES][IMG_BEATS];
  logic [127:0] img_tmp[IMG_BEATS];

  function automatic int image_index(string name);
    for (int i = 0; i < N_IMAGES; i++) if (images[i].name == name) return i;
    $display("FAIL no image named %s", name);
    $fatal(1);
    return 0;
  endfunction

  task automatic read_images();
    string dir;
    int fd;
    int got;
    if (!$value$plusargs("images=%s", dir)) begin
      $display("FAIL +images=<folder> missing");
      $fatal(1);
    end
    fd = $fopen({dir, "/images.txt"}, "r");
    if (fd == 0) begin
      $display("FAIL cannot open %s/images.txt", dir);
      $fatal(1);
    end
    for (int i = 0; i < N_IMAGES; i++) begin
      got = $fscanf(
          fd,
          "%s %h %d %h %h %h %h %d",
          images[i].name,
          images[i].model_id,
          images[i].classes,
          images[i].base[0],
          images[i].base[1],
          images[i].base[2],
          images[i].base[3],
          images[i].cause
      );
      if (got != 8) begin
        $display("FAIL images.txt line %0d", i + 1);
        $fatal(1);
      end
      // Odd offsets below a 4 KB boundary make the first bursts short
      images[i].addr = IMG_REGION + i * IMG_SPACING + 32'h0F40 - 32'h10 * i;
      for (int b = 0; b < IMG_BEATS; b++) img_tmp[b] = 'x;
      $readmemh({dir, "/", images[i].name, ".hex"}, img_tmp);
      for (int b = 0; b < IMG_BEATS; b++) begin
        if ($isunknown(img_tmp[b])) begin
          $display("FAIL image %s is short at beat %0d", images[i].name, b);
          $fatal(1);
        end
        img_store[i][b] = img_tmp[b];
      end
    end
    $fclose(fd);
  endtask

  // Body word w of an image, counted from the first tree word
  function automatic logic [31:0] body_word(int img, int w);
    logic [127:0] beat = img_store[img][IMG_HDR_BEATS+w/4];
    return beat[32*(w%4)+:32];
  endfunction

  // Image order: level, node, tree. Tree i sits in lane i mod LANES, slot i / LANES.
  function automatic int body_index(int level, int node, int lane, int slot);
    return TREES * ((1 << level) - 1) + node * TREES + slot * LANES + lane;
  endfunction

  function automatic int word_addr(int bank, int slot, int node, int level);
    return ((bank * SLOTS + slot) << level) + node;
  endfunction

  // AXI MEMORY MODEL
  logic [127:0] rdata_q;
  logic [1:0] rresp_q;
  logic rlast_q;
  logic rvalid_q = 1'b0;
  logic arready_q = 1'b0;
  bit read_error[longint];  // beat addresses answered with SLVERR
  int ar_ready_pct = 70;
  int r_valid_pct = 75;
  int r_latency_max = 24;

  typedef struct {
    longint beat_addr;
    int beats;
    longint ready_at;
    bit loader;
  } burst_t;

  burst_t bursts[$];
  int beat_in_burst = 0;
  int max_outstanding = 0;
  int bursts_total = 0;
  int bursts_bad = 0;
  int loader_beats_asked = 0;
  int owner_switches = 0;
  bit last_owner = 1'b0;

  assign m_axi_arready = arready_q;
  assign m_axi_rvalid  = rvalid_q;
  assign m_axi_rdata   = rdata_q;
  assign m_axi_rresp   = rresp_q;
  assign m_axi_rlast   = rlast_q;

  function automatic logic [127:0] pattern(longint beat_addr);
    /*verilator no_inline_task*/
    logic [63:0] a = 64'(beat_addr) * 64'h9E37_79B9_7F4A_7C15;
    return {a, ~a ^ 64'(beat_addr)};
  endfunction

  function automatic logic [127:0] mem_read(longint beat_addr);
    for (int i = 0; i < N_IMAGES; i++) begin
      longint first = longint'(images[i].addr) >> 4;
      if (beat_addr >= first && beat_addr < first + longint'(IMG_BEATS)) begin
        return img_store[i][int'(beat_addr-first)];
      end
    end
    return pattern(beat_addr);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      bursts.delete();
      beat_in_burst = 0;
      rvalid_q  <= 1'b0;
      arready_q <= 1'b0;
    end else begin
      // Data channel
      if (rvalid_q && m_axi_rready) begin
        beat_in_burst++;
        if (beat_in_burst == bursts[0].beats) begin
          void'(bursts.pop_front());
          beat_in_burst = 0;
        end
      end
      if (!rvalid_q || m_axi_rready) begin
        if (bursts.size() != 0 && bursts[0].ready_at <= cycle && $urandom_range(
                99
            ) < r_valid_pct) begin
          longint a;
          a = bursts[0].beat_addr + longint'(beat_in_burst);
          rvalid_q <= 1'b1;
          rdata_q  <= mem_read(a);
          rresp_q  <= read_error.exists(a) ? 2'b10 : 2'b00;
          rlast_q  <= (beat_in_burst == bursts[0].beats - 1);
        end else begin
          rvalid_q <= 1'b0;
          rdata_q  <= 'x;
          rresp_q  <= 'x;
          rlast_q  <= 'x;
        end
      end

      // Address channel
      if (m_axi_arvalid && arready_q) begin
        burst_t burst;
        longint previous;
        previous = (bursts.size() != 0) ? bursts[$].ready_at : 0;
        burst.beat_addr = longint'(m_axi_araddr) >> 4;
        burst.beats = int'(m_axi_arlen) + 1;
        burst.ready_at = cycle + 2 + longint'($urandom_range(r_latency_max));
        if (burst.ready_at < previous) burst.ready_at = previous;
        burst.loader = (m_axi_araddr < C1_REGION);
        bursts.push_back(burst);
        bursts_total++;
        if (m_axi_arlen > 15 || m_axi_araddr[3:0] != 0
            || (int'(m_axi_araddr[11:0]) + (int'(m_axi_arlen) + 1) * 16) > 4096) begin
          bursts_bad++;
          $display("FAIL [%0d] bad burst %08h len %0d", cycle, m_axi_araddr, m_axi_arlen);
        end
        if (burst.loader) loader_beats_asked += burst.beats;
        if (bursts_total > 1 && burst.loader != last_owner && c1_busy && ms_load_busy) begin
          owner_switches++;
        end
        last_owner = burst.loader;
        if (bursts.size() > max_outstanding) max_outstanding = bursts.size();
      end
      arready_q <= ($urandom_range(99) < ar_ready_pct);
    end
  end

  // LANE MEMORY MODEL
  logic [CODE_W-1:0] lmem[LEVELS][LANES][LMEM_WORDS];
  logic [CODE_W-1:0] snap[LEVELS][LANES][LMEM_WORDS];
  bit visited[LEVELS][LANES][LMEM_WORDS];
  int visited_words[2] = '{0, 0};
  logic [LEVELS-1:0] lane_busy = '0;
  bit port_hold = 0;  // the scorer's queue is held full
  logic [LEVELS-1:0] level_hold = '0;  // lane reads hold these levels
  int busy_pct = 12;
  logic [RSP_LAT-1:0] rsp_pipe_valid = '0;
  logic [CODE_W-1:0] rsp_pipe_data[RSP_LAT];

  // Scorer queue: a taken request is made in order, no sooner than ISSUE_DLY
  // cycles after it was taken and only in a cycle in which its level has no
  // lane read. Ready is a register, low while the queue is full.
  typedef struct {
    int level;
    bit read;
    bit loader;
    bit rewrite;
    int bank;
    logic [CODE_W-1:0] data;
    int age;
  } port_entry_t;

  port_entry_t port_q[$];
  int queued_at_end = 0;
  logic [2:0] prev_state[2] = '{BANK_EMPTY, BANK_EMPTY};
  int loader_writes_held = 0;  // loader writes made later than the earliest cycle
  int rewrites_made_unscrubbed = 0;  // scrub rewrites made in a bank no longer scrubbed
  logic port_full_q = 1'b0;
  logic port_done_q = 1'b0;

  assign mnt_req_ready = !port_full_q && !port_hold;
  assign mnt_req_done  = port_done_q;
  assign mnt_rsp_valid = rsp_pipe_valid[RSP_LAT-1];
  assign mnt_rsp_rdata = rsp_pipe_data[RSP_LAT-1];

  int loader_writes = 0;
  int loader_writes_bank[2] = '{0, 0};
  int scrub_reads = 0;
  int scrub_writes = 0;
  int scrub_bad_writes = 0;
  int exp_corr = 0;
  int exp_uncorr = 0;
  int held_writes = 0;
  int bad_requests = 0;
  int scrub_blocked_bank = -1;  // a scrub write to this bank is a failure

  // Expected write-backs of the scrub reads in flight, by word key
  logic [CODE_W-1:0] scrub_fix[int];
  int scrub_last_level;
  int scrub_last_lane;
  int scrub_last_addr;

  // SCRUB RATE
  // Read spacing and the time from a word's read to its next read. A
  // rewrite is taken REWRITE_DLY cycles after its read on a free port.
  localparam int REWRITE_DLY = ISSUE_DLY + RSP_LAT + 2;
  bit rate_on = 0;
  int rate_interval = 0;
  longint rate_last_read = -1;
  int rate_gaps_exact = 0;
  int rate_gaps_long = 0;
  int rate_gaps_bad = 0;
  int rate_first_key = -1;
  longint rate_first_at = 0;
  longint rate_pass = -1;
  int rate_rewrites = 0;
  int rate_rewrite_late = 0;
  longint rate_read_at[int];

  // FRAMES
  typedef struct {
    bit bank;
    bit valid;
    bit open;
    bit sched;
  } frame_t;

  frame_t frames[$];
  int open_frames[2] = '{0, 0};
  bit sof_sched = 0;
  bit load_sched = 0;
  bit derr_sched = 0;
  bit derr_bank_sched = 0;
  int eof_queue[$];
  int release_queue[$];
  bit swap_set = 0;

  // Event counts
  int n_load_ok = 0;
  int n_load_err = 0;
  int n_swap = 0;
  int n_swap_taken = 0;
  int n_corr = 0;
  int n_uncorr = 0;
  int n_inj_done = 0;
  int n_lost = 0;

  // Input driver, on the falling edge so that it never races the monitors
  always @(negedge clk) begin
    sof_req = sof_sched;
    sof_sched = 0;
    reg_load_cmd = load_sched;
    load_sched = 0;
    sc_derr_valid = derr_sched;
    sc_derr_bank = derr_bank_sched;
    derr_sched = 0;
    if (eof_queue.size() != 0) begin
      int id;
      id = eof_queue.pop_front();
      sr_eof_valid = 1'b1;
      sr_eof_bank = frames[id].bank;
      sr_eof_bank_valid = frames[id].valid;
    end else begin
      sr_eof_valid = 1'b0;
      sr_eof_bank = 1'bx;
      sr_eof_bank_valid = 1'bx;
    end
    if (release_queue.size() != 0) begin
      int id;
      id = release_queue.pop_front();
      mom_release_valid = 1'b1;
      mom_release_bank = frames[id].bank;
      mom_release_bank_valid = frames[id].valid;
    end else begin
      mom_release_valid = 1'b0;
      mom_release_bank = 1'bx;
      mom_release_bank_valid = 1'bx;
    end
    if (swap_set) begin
      reg_swap_pend = 1'b1;
      swap_set = 0;
    end
  end

  // Monitor: frame starts first, then lane writes, then releases
  always @(posedge clk) begin
    if (rst_n) begin
      // Register side effects of the model store's pulses
      if (ms_swap_taken) reg_swap_pend <= 1'b0;
      if (ms_ecc_inj_done) reg_ecc_inj_arm <= 1'b0;
      n_load_ok += int'(ev_load_ok);
      n_load_err += int'(ev_load_err);
      n_swap += int'(ev_swap);
      n_swap_taken += int'(ms_swap_taken);
      n_corr += int'(ev_ecc_corr_scrub);
      n_uncorr += int'(ev_ecc_uncorr_scrub);
      n_inj_done += int'(ms_ecc_inj_done);
      n_lost += int'(ev_bank_lost);

      if (ms_sof_valid) begin
        frame_t frame;
        frame.bank  = ms_sof_bank;
        frame.valid = ms_sof_bank_valid;
        frame.open  = 1;
        frame.sched = 0;
        frames.push_back(frame);
        if (ms_sof_bank_valid) open_frames[ms_sof_bank]++;
      end

      // A load ends only once its writes have reached the lane memories
      if ((prev_state[0] == BANK_LOADING && ms_bank0_state != BANK_LOADING)
          || (prev_state[1] == BANK_LOADING && ms_bank1_state != BANK_LOADING)) begin
        foreach (port_q[i]) begin
          if (port_q[i].loader) begin
            queued_at_end++;
            $display("FAIL [%0d] load ended with a write still queued", cycle);
            break;
          end
        end
      end

      prev_state[0] = ms_bank0_state;
      prev_state[1] = ms_bank1_state;

      // Lane memory access made in this cycle
      rsp_pipe_valid <= {rsp_pipe_valid[RSP_LAT-2:0], 1'b0};
      for (int i = RSP_LAT - 1; i > 0; i--) rsp_pipe_data[i] <= rsp_pipe_data[i-1];
      if (port_done_q) begin
        port_entry_t made;
        made = port_q.pop_front();
        if (made.loader && made.age > ISSUE_DLY) loader_writes_held++;
        if (made.rewrite && !(bank_state(made.bank) inside {BANK_READY, BANK_LIVE, BANK_RETIRING}))
          rewrites_made_unscrubbed++;
        if (made.read) begin
          rsp_pipe_valid[0] <= 1'b1;
          rsp_pipe_data[0]  <= made.data;
        end
      end

      // Request taken in this cycle. Memory contents follow the requests in
      // the order they were taken, which is the order they are made.
      if (mnt_req_valid && mnt_req_ready) begin
        port_entry_t entry;
        entry.level = int'(mnt_req_level);
        entry.read = !mnt_req_write;
        entry.loader = mnt_req_write && mnt_req_mask == 4'hF;
        entry.rewrite = mnt_req_write && mnt_req_mask != 4'hF;
        entry.bank = int'(mnt_req_addr) / (SLOTS << int'(mnt_req_level));
        entry.data = '0;
        entry.age = 0;
        if (port_q.size() >= PORT_DEPTH) begin
          bad_requests++;
          $display("FAIL [%0d] maintenance request taken with the queue full", cycle);
        end
        if (entry.read && int'(mnt_req_level) < LEVELS && mnt_req_mask != 4'h0
            && int'(mnt_req_addr) < LMEM_WORDS) begin
          entry.data = lmem[int'(mnt_req_level)][4*int'(mnt_req_group)+$clog2(mnt_req_mask)]
              [int'(mnt_req_addr)];
        end
        port_q.push_back(entry);
      end
      if (mnt_req_valid && mnt_req_ready) begin
        int level;
        int addr;
        int words;
        int bank;
        int lane;
        level = int'(mnt_req_level);
        addr = int'(mnt_req_addr);
        words = (2 * SLOTS) << level;
        bank = addr / (SLOTS << level);
        lane = 4 * int'(mnt_req_group) + $clog2(mnt_req_mask);
        if (level >= LEVELS || addr >= words) begin
          bad_requests++;
          $display("FAIL [%0d] maintenance request level %0d address %0d", cycle, level, addr);
        end else if (mnt_req_write && mnt_req_mask == 4'hF) begin
          loader_writes++;
          loader_writes_bank[bank]++;
          if (open_frames[bank] != 0) begin
            held_writes++;
            $display("FAIL [%0d] loader write to bank %0d held by %0d frames", cycle, bank,
                     open_frames[bank]);
          end
          for (int k = 0; k < 4; k++) begin
            lmem[level][4*int'(mnt_req_group)+k][addr] = mnt_req_wdata[CODE_W*k+:CODE_W];
          end
        end else if (mnt_req_write) begin
          int key;
          key = word_key(level, lane, addr);
          scrub_writes++;
          if (!$onehot(mnt_req_mask) || !scrub_fix.exists(key) || bank == scrub_blocked_bank) begin
            scrub_bad_writes++;
            $display("FAIL [%0d] scrub write level %0d lane %0d address %0d", cycle, level, lane,
                     addr);
          end else if (mnt_req_wdata[CODE_W*$clog2(mnt_req_mask)+:CODE_W] != scrub_fix[key]) begin
            scrub_bad_writes++;
            $display("FAIL [%0d] scrub write level %0d lane %0d address %0d: wrong code word",
                     cycle, level, lane, addr);
          end
          if (scrub_fix.exists(key)) scrub_fix.delete(key);
          lmem[level][lane][addr] = mnt_req_wdata[CODE_W*$clog2(mnt_req_mask)+:CODE_W];
          rate_rewrites++;
          if (rate_read_at.exists(key)) begin
            if (cycle - rate_read_at[key] != longint'(REWRITE_DLY)) rate_rewrite_late++;
          end
        end else begin
          if (!$onehot(mnt_req_mask)) begin
            bad_requests++;
            $display("FAIL [%0d] maintenance read mask %b", cycle, mnt_req_mask);
          end
          scrub_reads++;
          scrub_last_level = level;
          scrub_last_lane = lane;
          scrub_last_addr = addr;
          if (!visited[level][lane][addr]) begin
            visited[level][lane][addr] = 1;
            visited_words[bank]++;
          end
          begin
            int key;
            int fix_class;
            logic [CODE_W-1:0] fixed_word;
            key = word_key(level, lane, addr);
            fix_class = ref_decode(lmem[level][lane][addr], fixed_word);
            if (fix_class == 1) begin
              exp_corr++;
              scrub_fix[key] = fixed_word;
            end else if (scrub_fix.exists(key)) begin
              scrub_fix.delete(key);
            end
            if (fix_class == 2) exp_uncorr++;
            if (rate_on) begin
              rate_read_at[key] = cycle;
              if (rate_last_read >= 0) begin
                if (cycle - rate_last_read == longint'(rate_interval)) begin
                  rate_gaps_exact++;
                end else if (cycle - rate_last_read == longint'(rate_interval) + 1) begin
                  rate_gaps_long++;
                end else begin
                  rate_gaps_bad++;
                  if (rate_gaps_bad <= 5) begin
                    $display("FAIL [%0d] scrub read %0d cycles after the previous one, interval %0d",
                             cycle, cycle - rate_last_read, rate_interval);
                  end
                end
              end
              rate_last_read = cycle;
              if (rate_first_key < 0) begin
                rate_first_key = key;
                rate_first_at  = cycle;
              end else if (key == rate_first_key && rate_pass < 0) begin
                rate_pass = cycle - rate_first_at;
              end
            end
          end
        end
      end

      // Queue state for the next cycle
      begin
        logic [LEVELS-1:0] busy_next;
        busy_next = '0;
        for (int d = 0; d < LEVELS; d++) begin
          if ($urandom_range(99) < busy_pct || level_hold[d]) busy_next[d] = 1'b1;
        end
        lane_busy <= busy_next;
        foreach (port_q[i]) port_q[i].age++;
        port_full_q <= (port_q.size() >= PORT_DEPTH);
        port_done_q <= port_q.size() != 0 && port_q[0].age >= ISSUE_DLY
            && port_q[0].level < LEVELS && !busy_next[port_q[0].level];
      end

      if (sr_eof_valid && sr_eof_bank_valid) open_frames[sr_eof_bank]--;
      if (mom_release_valid && mom_release_bank_valid) open_frames[mom_release_bank]--;
    end
  end

  // CLIENT 1 TRAFFIC
  // Random transfers in their own region, with random aborts. Data is the
  // memory model's address pattern.
  typedef struct {
    longint beat_addr;
    bit last;
  } c1_beat_t;

  c1_beat_t c1_expect[$];
  bit c1_on = 0;
  bit c1_busy = 0;
  int c1_transfers = 0;
  int c1_aborts = 0;
  int c1_beats = 0;
  int c1_bad_beats = 0;

  initial begin
    forever begin
      @(negedge clk);
      c1_rsp_ready = ($urandom_range(99) < 70);
    end
  end

  initial begin
    forever begin
      int beats;
      longint first;
      @(negedge clk);
      if (!c1_on || !rst_n) begin
        c1_busy = 0;
        continue;
      end
      c1_busy = 1;
      beats = 1 + $urandom_range(90);
      first = (longint'(C1_REGION) >> 4) + longint'($urandom_range(C1_REGION_BEATS - 100));
      c1_req_valid = 1'b1;
      c1_req_addr = 32'(first << 4);
      c1_req_beats = RD_BEATS_W'(beats);
      @(posedge clk);
      while (!c1_req_ready) @(posedge clk);
      for (int k = 0; k < beats; k++) begin
        c1_beat_t beat;
        beat.beat_addr = first + longint'(k);
        beat.last = (k == beats - 1);
        c1_expect.push_back(beat);
      end
      c1_transfers++;
      @(negedge clk);
      c1_req_valid = 1'b0;
      if ($urandom_range(99) < 25) begin
        repeat ($urandom_range(40)) @(negedge clk);
        c1_abort = 1'b1;
        c1_aborts++;
        @(negedge clk);
        c1_abort = 1'b0;
      end else if ($urandom_range(99) < 50) begin
        while (c1_expect.size() != 0) @(negedge clk);
        repeat ($urandom_range(30)) @(negedge clk);
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (c1_rsp_valid && c1_rsp_ready) begin
        c1_beats++;
        if (c1_expect.size() == 0) begin
          c1_bad_beats++;
          $display("FAIL [%0d] client 1 beat with nothing expected", cycle);
        end else begin
          c1_beat_t beat;
          beat = c1_expect.pop_front();
          if (c1_rsp_data != pattern(
                  beat.beat_addr
              ) || c1_rsp_last != beat.last || c1_rsp_err != read_error.exists(
                  beat.beat_addr
              )) begin
            c1_bad_beats++;
            $display("FAIL [%0d] client 1 beat at %0h", cycle, beat.beat_addr << 4);
          end
        end
      end
      if (c1_abort) c1_expect.delete();
    end
  end

  // BACKGROUND FRAMES
  // Frames on whatever bank is LIVE, released late and by either path.
  bit frames_on = 0;

  initial begin
    forever begin
      @(posedge clk);
      if (!frames_on) continue;
      if ($urandom_range(199) == 0) sof_sched = 1;
      for (int id = 0; id < frames.size(); id++) begin
        if (frames[id].open && !frames[id].sched && $urandom_range(299) == 0) begin
          release_frame(id, $urandom_range(1) == 1);
          break;
        end
      end
    end
  end

  // TEST HELPERS
  task automatic cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic release_frame(int id, bit by_eof);
    frames[id].sched = 1;
    frames[id].open  = 0;
    if (by_eof) eof_queue.push_back(id);
    else release_queue.push_back(id);
  endtask

  task automatic release_all();
    for (int id = 0; id < frames.size(); id++) begin
      if (frames[id].open && !frames[id].sched) release_frame(id, 1);
    end
    while (eof_queue.size() != 0 || release_queue.size() != 0) @(posedge clk);
    cycles(2);
  endtask

  // Start a frame and return its id once ms_sof_valid has been seen
  task automatic start_frame(output int id);
    int first_new = frames.size();
    @(posedge clk);
    sof_sched = 1;
    while (frames.size() == first_new) @(posedge clk);
    id = first_new;
  endtask

  function automatic logic [2:0] bank_state(int bank);
    return (bank != 0) ? ms_bank1_state : ms_bank0_state;
  endfunction

  task automatic set_load(int img, int len = IMG_BYTES);
    @(negedge clk);
    reg_model_addr = images[img].addr;
    reg_model_len  = len;
  endtask

  // Issue a load and wait for its result
  task automatic load(int img, string tag, int len = IMG_BYTES);
    int ok_before = n_load_ok;
    int err_before = n_load_err;
    longint timeout = cycle + longint'(LOAD_TIMEOUT);
    set_load(img, len);
    @(posedge clk);
    load_sched = 1;
    while (n_load_ok == ok_before && n_load_err == err_before && cycle < timeout) @(posedge clk);
    check(cycle < timeout, {tag, ": load finished"});
    cycles(2);
  endtask

  task automatic wait_idle(string tag);
    longint timeout = cycle + longint'(LOAD_TIMEOUT);
    while (ms_load_busy && cycle < timeout) @(posedge clk);
    check(!ms_load_busy, {tag, ": loader idle"});
    cycles(2);
  endtask

  // Compare every stored word of a bank with the image, except overrides
  logic [CODE_W-1:0] overrides[int];

  function automatic int word_key(int level, int lane, int addr);
    return (level * LANES + lane) * LMEM_WORDS + addr;
  endfunction

  task automatic check_bank_body(int bank, int img, string tag);
    int bad = 0;
    for (int d = 0; d < LEVELS; d++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        for (int slot = 0; slot < SLOTS; slot++) begin
          for (int node = 0; node < (1 << d); node++) begin
            int addr = word_addr(bank, slot, node, d);
            logic [CODE_W-1:0] expected = ref_encode(
                body_word(img, body_index(d, node, lane, slot))
            );
            if (overrides.exists(word_key(d, lane, addr)))
              expected = overrides[word_key(d, lane, addr)];
            if (lmem[d][lane][addr] !== expected) begin
              if (bad < 4) begin
                $display("  %s: bank %0d level %0d lane %0d slot %0d node %0d: %h, expected %h",
                         tag, bank, d, lane, slot, node, lmem[d][lane][addr], expected);
              end
              bad++;
            end
          end
        end
      end
    end
    check(bad == 0, $sformatf(
          "%s: bank %0d holds image %s (%0d words differ)", tag, bank, images[img].name, bad));
  endtask

  task automatic take_snapshot_body();
    for (int d = 0; d < LEVELS; d++)
      for (int lane = 0; lane < LANES; lane++)
        for (int a = 0; a < LMEM_WORDS; a++) snap[d][lane][a] = lmem[d][lane][a];
  endtask

  task automatic check_unchanged_body(int bank, string tag);
    int bad = 0;
    for (int d = 0; d < LEVELS; d++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        for (int a = 0; a < (SLOTS << d); a++) begin
          int addr = bank * (SLOTS << d) + a;
          if (lmem[d][lane][addr] !== snap[d][lane][addr]) bad++;
        end
      end
    end
    check(bad == 0, $sformatf("%s: bank %0d untouched (%0d words changed)", tag, bank, bad));
  endtask


  // MEMORY SWEEPS
  // The sweeps run in one process, so their loops are compiled once
  // however often the tests ask for them.
  typedef enum int {
    SWEEP_NONE,
    SWEEP_CHECK_BANK,
    SWEEP_SNAPSHOT,
    SWEEP_UNCHANGED,
    SWEEP_CLEAR_VISITED
  } sweep_t;

  sweep_t sweep_op = SWEEP_NONE;
  int sweep_bank;
  int sweep_img;
  string sweep_tag;

  initial begin
    forever begin
      wait (sweep_op != SWEEP_NONE);
      case (sweep_op)
        SWEEP_CHECK_BANK: check_bank_body(sweep_bank, sweep_img, sweep_tag);
        SWEEP_SNAPSHOT: take_snapshot_body();
        SWEEP_UNCHANGED: check_unchanged_body(sweep_bank, sweep_tag);
        SWEEP_CLEAR_VISITED: clear_visited_body();
        default: ;
      endcase
      sweep_op = SWEEP_NONE;
    end
  end

  task automatic sweep(sweep_t op, int bank = 0, int img = 0, string tag = "");
    sweep_bank = bank;
    sweep_img = img;
    sweep_tag = tag;
    sweep_op = op;
    wait (sweep_op == SWEEP_NONE);
  endtask

  task automatic check_bank(int bank, int img, string tag);
    sweep(SWEEP_CHECK_BANK, bank, img, tag);
  endtask

  task automatic take_snapshot();
    sweep(SWEEP_SNAPSHOT);
  endtask

  task automatic check_unchanged(int bank, string tag);
    sweep(SWEEP_UNCHANGED, bank, 0, tag);
  endtask

  task automatic clear_visited();
    sweep(SWEEP_CLEAR_VISITED);
  endtask

  // Record the model fields presented with the next frame start
  logic [31:0] sof_model_id_seen;
  logic [CLASSES*BASE_W-1:0] sof_base_seen;
  logic [CLASS_W-1:0] sof_classes_seen;
  logic [2:0] sof_state_seen[2];

  always @(posedge clk) begin
    if (ms_sof_valid) begin
      sof_model_id_seen <= ms_sof_model_id;
      sof_base_seen <= ms_sof_base;
      sof_classes_seen <= ms_sof_classes;
      sof_state_seen[0] <= ms_bank0_state;
      sof_state_seen[1] <= ms_bank1_state;
    end
  end

  function automatic bit sof_fields_match(int img);
    logic [CLASSES*BASE_W-1:0] base;
    for (int c = 0; c < CLASSES; c++) base[BASE_W*c+:BASE_W] = images[img].base[c][BASE_W-1:0];
    return sof_model_id_seen == images[img].model_id && sof_base_seen == base
        && int'(sof_classes_seen) == images[img].classes - 1;
  endfunction

  task automatic request_swap();
    @(posedge clk);
    swap_set = 1;
    @(posedge clk);
  endtask

  // Flip one stored bit in the lane model
  task automatic poison(int level, int lane, int addr, int bit_a, int bit_b = -1);
    lmem[level][lane][addr][bit_a] = !lmem[level][lane][addr][bit_a];
    if (bit_b >= 0) lmem[level][lane][addr][bit_b] = !lmem[level][lane][addr][bit_b];
  endtask

  task automatic clear_visited_body();
    for (int d = 0; d < LEVELS; d++)
      for (int lane = 0; lane < LANES; lane++)
        for (int a = 0; a < LMEM_WORDS; a++) visited[d][lane][a] = 0;
    visited_words = '{0, 0};
  endtask

  task automatic scrub_stop();
    @(negedge clk);
    reg_scrub_interval = 0;
    // Let a read-modify-write in flight finish
    cycles(RSP_LAT + 40);
  endtask

  // TESTS
  int g0, g1, g2, g3;

  // Phase A: no LIVE bank, first loads, the first swap, a dropped scrub write
  task automatic phase_first_loads();
    int id;
    int writes_before;
    int ar_before;
    longint seen_at;
    bit write_seen;

    // A frame with no model, and a swap request that finds no READY bank
    request_swap();
    start_frame(id);
    check(!frames[id].valid, "no model: frame has no bank");
    cycles(3);
    check(n_swap_taken == 0 && reg_swap_pend, "no READY bank: swap stays pending");
    check(ms_bank0_state == BANK_EMPTY && ms_bank1_state == BANK_EMPTY, "reset: both EMPTY");
    release_frame(id, 0);
    cycles(4);

    // Length error, no read issued
    ar_before = loader_beats_asked;
    load(g0, "length", IMG_BYTES - 16);
    check(ms_load_err_code == LERR_LENGTH && ms_bank0_state == BANK_EMPTY && ms_load_bank == 1'b0,
          "length: LERR_LENGTH, target EMPTY");
    check(loader_beats_asked == ar_before && loader_writes == 0, "length: nothing read or written");

    // First load into bank 0
    take_snapshot();
    load(g0, "first load");
    check(
        ms_load_err_code == LERR_NONE && ms_bank0_state == BANK_READY
          && ms_bank1_state == BANK_EMPTY && ms_model_id0 == images[g0].model_id,
        "first load: bank 0 READY with its model ID");
    check(n_load_ok == 1 && n_load_err == 1, "first load: one ok and one error event");
    check(loader_writes_bank[0] == IMG_BODY_BEATS, "first load: one lane write per body beat");
    check_bank(0, g0, "first load");
    check_unchanged(1, "first load");

    // A scrub write-back held on the port is dropped when a load starts into
    // its bank. Only bank 0 is scrubbed, and the walk starts at its first word.
    poison(0, 0, word_addr(0, 0, 0, 0), 5);
    @(negedge clk);
    reg_scrub_interval = 1;
    while (!(scrub_reads != 0 && scrub_last_level == 0 && scrub_last_lane == 0
             && scrub_last_addr == 0))
      @(posedge clk);
    @(negedge clk);
    port_hold = 1;
    write_seen = 0;
    seen_at = cycle + 200;
    while (!write_seen && cycle < seen_at) begin
      @(posedge clk);
      write_seen = mnt_req_valid && mnt_req_write && mnt_req_mask != 4'hF;
    end
    check(write_seen, "scrub drop: write-back waits on the held port");
    writes_before = scrub_writes;
    set_load(g1);
    @(posedge clk);
    load_sched = 1;
    @(negedge clk);
    @(negedge clk);
    reg_scrub_interval = 0;
    scrub_blocked_bank = 0;
    cycles(20);
    @(negedge clk);
    port_hold = 0;
    wait_idle("scrub drop");
    scrub_blocked_bank = -1;
    check(scrub_writes == writes_before, "scrub drop: write-back never issued");
    check(n_corr == 0 && exp_corr == 1,
          "scrub drop: the correctable word is not counted, because its write-back was dropped");
    check(ms_bank0_state == BANK_READY && ms_bank1_state == BANK_EMPTY,
          "no LIVE bank: the READY bank is the target");
    check_bank(0, g1, "overwrite READY");
    check(ms_bank_corrupt == 2'b00, "scrub drop: no corrupt bit");

    phase_same_cycle_drop();
    phase_queued_drop();
    phase_made_meets_load();
    phase_lost_drop();
    phase_ready_lost();
    phase_find_meets_load();

    // The pending swap is taken at the next frame start
    start_frame(id);
    cycles(2);
    check(frames[id].valid && frames[id].bank == 1'b0, "first swap: frame on bank 0");
    check(sof_fields_match(g1), "first swap: frame carries the model fields");
    check(n_swap_taken == 1 && n_swap == 1 && !reg_swap_pend, "first swap: taken once");
    check(ms_bank0_state == BANK_LIVE, "first swap: bank 0 LIVE");
    release_frame(id, 1);
    cycles(4);
  endtask

  // Next word the scrubber reads in bank 0, with the walk stopped. Bank 1 is
  // EMPTY here, so a walk that stands in bank 1 skips to the first word.
  task automatic next_scrub_word(output int level, output int lane, output int addr);
    if (u_model_store.u_scrubber.walk_bank_q == 1'b0) begin
      level = int'(u_model_store.u_scrubber.walk_level_q);
      lane = int'(u_model_store.u_scrubber.walk_lane_q);
      addr = word_addr(0, int'(u_model_store.u_scrubber.walk_slot_q),
                       int'(u_model_store.u_scrubber.walk_node_q), level);
    end else begin
      level = 0;
      lane = 0;
      addr = word_addr(0, 0, 0, 0);
    end
  endtask

  // Cycles in which two requests meet, seen before the edge
  bit write_meets_load = 0;
  bit find_meets_swap = 0;
  bit check_meets_load = 0;
  bit made_meets_load = 0;

  always @(posedge clk) begin
    if (rst_n && u_model_store.u_scrubber.rw_held[u_model_store.u_scrubber.rw_head_q]
        && u_model_store.load_start[0] && mnt_req_ready) begin
      write_meets_load <= 1'b1;
    end
    if (rst_n && ev_ecc_uncorr_scrub && sof_req && reg_swap_pend && ms_bank0_state == BANK_READY)
      find_meets_swap <= 1'b1;
    if (rst_n && u_model_store.u_scrubber.ck_valid_q && u_model_store.load_start[0])
      check_meets_load <= 1'b1;
    if (rst_n && port_done_q && port_q.size() != 0 && port_q[0].rewrite && port_q[0].bank == 0
        && u_model_store.load_start[0])
      made_meets_load <= 1'b1;
  end

  // A scrub write-back on a free port in the cycle a load starts into its
  // bank is dropped and not counted
  task automatic phase_same_cycle_drop();
    int level;
    int lane;
    int addr;
    int writes_before;
    int corr_before;
    int saved_busy = busy_pct;
    longint seen_at;
    bit write_seen;

    busy_pct = 0;
    next_scrub_word(level, lane, addr);
    poison(level, lane, addr, 9);
    scrub_last_level = -1;
    @(negedge clk);
    reg_scrub_interval = 1;
    seen_at = cycle + 200;
    while (!(scrub_last_level == level && scrub_last_lane == lane && scrub_last_addr == addr)
           && cycle < seen_at)
      @(posedge clk);
    @(negedge clk);
    port_hold = 1;
    write_seen = 0;
    while (!write_seen && cycle < seen_at) begin
      @(posedge clk);
      write_seen = mnt_req_valid && mnt_req_write && mnt_req_mask != 4'hF;
    end
    check(write_seen, "same-cycle drop: write-back waits on the held port");
    @(negedge clk);
    reg_scrub_interval = 0;
    writes_before = scrub_writes;
    corr_before = n_corr;
    scrub_blocked_bank = 0;
    write_meets_load = 0;
    set_load(g0);
    @(posedge clk);
    load_sched = 1;
    @(negedge clk);
    port_hold = 0;
    cycles(4);
    wait_idle("same-cycle drop");
    scrub_blocked_bank = -1;
    busy_pct = saved_busy;
    check(write_meets_load, "same-cycle drop: write-back valid on a free port as the load started");
    check(scrub_writes == writes_before && n_corr == corr_before,
          "same-cycle drop: write-back dropped and not counted");
    check(ms_bank0_state == BANK_READY && ms_load_err_code == LERR_NONE,
          "same-cycle drop: load completes");
    check_bank(0, g0, "same-cycle drop");
  endtask

  // A scrub rewrite that the port took before a load starts into its bank,
  // and that lane reads keep from its memory until the load runs, is not
  // counted. It reaches the memory ahead of the loader's writes, so the
  // loaded image is whole.
  task automatic phase_queued_drop();
    int level;
    int lane;
    int addr;
    int corr_before;
    int made_before;
    int saved_busy = busy_pct;
    longint seen_at;
    bit write_seen;

    check(ms_bank0_state == BANK_READY && ms_bank1_state == BANK_EMPTY,
          "queued drop: bank 0 READY, bank 1 EMPTY");
    busy_pct = 0;
    next_scrub_word(level, lane, addr);
    poison(level, lane, addr, 13);
    scrub_last_level = -1;
    @(negedge clk);
    reg_scrub_interval = 1;
    seen_at = cycle + 200;
    while (!(scrub_last_level == level && scrub_last_lane == lane && scrub_last_addr == addr)
           && cycle < seen_at)
      @(posedge clk);
    @(negedge clk);
    reg_scrub_interval = 0;

    // Hold the level once the port takes the rewrite
    write_seen = 0;
    while (!write_seen && cycle < seen_at) begin
      @(posedge clk);
      write_seen = mnt_req_valid && mnt_req_ready && mnt_req_write && mnt_req_mask != 4'hF;
    end
    @(negedge clk);
    level_hold[level] = 1'b1;
    check(write_seen, "queued drop: the port takes the rewrite");
    corr_before = n_corr;
    made_before = rewrites_made_unscrubbed;

    // The load starts while the rewrite waits in the port
    set_load(g1);
    @(posedge clk);
    load_sched = 1;
    @(negedge clk);
    @(negedge clk);
    scrub_blocked_bank = 0;
    check(ms_bank0_state == BANK_LOADING, "queued drop: bank 0 loading with the rewrite queued");
    cycles(20);
    @(negedge clk);
    level_hold = '0;
    wait_idle("queued drop");
    scrub_blocked_bank = -1;
    busy_pct = saved_busy;
    check(rewrites_made_unscrubbed == made_before + 1,
          "queued drop: the rewrite reached the memory after its bank started loading");
    check(n_corr == corr_before,
          "queued drop: a rewrite made after its bank started loading is not counted");
    check(ms_bank0_state == BANK_READY && ms_load_err_code == LERR_NONE,
          "queued drop: load completes");
    check_bank(0, g1, "queued drop");
  endtask

  // A scrub rewrite held in the port reaches the memory in the cycle a load
  // starts into its bank, and is not counted
  task automatic phase_made_meets_load();
    int level;
    int lane;
    int addr;
    int corr_before;
    int saved_busy = busy_pct;
    longint seen_at;
    bit write_seen;

    check(ms_bank0_state == BANK_READY && ms_bank1_state == BANK_EMPTY,
          "made and load: bank 0 READY, bank 1 EMPTY");
    busy_pct = 0;
    next_scrub_word(level, lane, addr);
    poison(level, lane, addr, 17);
    scrub_last_level = -1;
    @(negedge clk);
    reg_scrub_interval = 1;
    seen_at = cycle + 200;
    while (!(scrub_last_level == level && scrub_last_lane == lane && scrub_last_addr == addr)
           && cycle < seen_at)
      @(posedge clk);
    @(negedge clk);
    reg_scrub_interval = 0;
    write_seen = 0;
    while (!write_seen && cycle < seen_at) begin
      @(posedge clk);
      write_seen = mnt_req_valid && mnt_req_ready && mnt_req_write && mnt_req_mask != 4'hF;
    end
    @(negedge clk);
    level_hold[level] = 1'b1;
    check(write_seen, "made and load: the port takes the rewrite");
    corr_before = n_corr;
    made_meets_load = 0;
    set_load(g0);
    cycles(10);

    // The level frees for the cycle in which the load command arrives
    @(negedge clk);
    level_hold = '0;
    @(posedge clk);
    load_sched = 1;
    cycles(4);
    wait_idle("made and load");
    busy_pct = saved_busy;
    check(made_meets_load, "made and load: the rewrite was made in the cycle the load started");
    check(n_corr == corr_before,
          "made and load: a rewrite made in the cycle its bank starts loading is not counted");
    check(ms_bank0_state == BANK_READY && ms_load_err_code == LERR_NONE,
          "made and load: load completes");
    check_bank(0, g0, "made and load");
  endtask

  // A correctable word and, next in the walk, an uncorrectable one in the
  // READY bank. The second find empties the bank after the port has taken the
  // first word's rewrite and before the write is made, so the correction is
  // not counted.
  task automatic phase_lost_drop();
    int level;
    int lane;
    int addr;
    int corr_before = n_corr;
    int uncorr_before = n_uncorr;
    int lost_before = n_lost;
    int made_before = rewrites_made_unscrubbed;
    int saved_busy = busy_pct;
    longint timeout;

    check(ms_bank0_state == BANK_READY && ms_bank1_state == BANK_EMPTY,
          "lost drop: bank 0 READY, bank 1 EMPTY");
    busy_pct = 0;
    next_scrub_word(level, lane, addr);
    check(lane < LANES - 1, "lost drop: the next word's neighbour is in the same row");
    exp_uncorr = 0;
    poison(level, lane, addr, 6);
    poison(level, lane + 1, addr, 3, 21);
    @(negedge clk);
    reg_scrub_interval = 1;
    timeout = cycle + 2000;
    while (ms_bank0_state != BANK_EMPTY && cycle < timeout) @(posedge clk);
    scrub_stop();
    busy_pct = saved_busy;
    check(ms_bank0_state == BANK_EMPTY && ms_bank_corrupt == 2'b01 && n_lost == lost_before + 1
          && n_uncorr == uncorr_before + 1, "lost drop: bank 0 lost to the uncorrectable word");
    check(rewrites_made_unscrubbed == made_before + 1,
          "lost drop: the rewrite reached the memory after its bank was emptied");
    check(n_corr == corr_before, "lost drop: a rewrite made after its bank emptied is not counted");
    load(g1, "reload after lost drop");
    check(ms_bank0_state == BANK_READY && ms_bank_corrupt == 2'b00,
          "lost drop: reload makes bank 0 READY and clean");
  endtask

  // An uncorrectable word of the READY bank checked in the cycle a load
  // starts into that bank is not reported: no count, no corrupt bit and no
  // lost bank. The word is the first read after the walk restarts, so the
  // first response belongs to it.
  task automatic phase_find_meets_load();
    int level;
    int lane;
    int addr;
    int lost_before = n_lost;
    int uncorr_before = n_uncorr;
    longint timeout;

    check(ms_bank0_state == BANK_READY && ms_bank1_state == BANK_EMPTY,
          "find and load: bank 0 READY, bank 1 EMPTY");
    exp_uncorr = 0;
    check_meets_load = 0;
    next_scrub_word(level, lane, addr);
    poison(level, lane, addr, 4, 31);
    set_load(g1);
    reg_scrub_interval = 1;
    timeout = cycle + 2000;
    while (!mnt_rsp_valid && cycle < timeout) @(negedge clk);
    @(posedge clk);
    load_sched = 1;
    cycles(4);
    wait_idle("find and load");
    scrub_stop();
    check(check_meets_load, "find and load: the word was checked in the cycle the load started");
    check(exp_uncorr == 1 && n_uncorr == uncorr_before,
          "find and load: the uncorrectable word was read and not counted");
    check(n_lost == lost_before && ms_bank_corrupt == 2'b00 && ms_bank0_state == BANK_READY,
          "find and load: no lost bank, no corrupt bit, the load completes");
    check_bank(0, g1, "find and load");
  endtask

  // An uncorrectable word in the READY bank empties it, with a swap pending,
  // first before a frame start and then in the frame start's own cycle
  task automatic phase_ready_lost();
    int level;
    int lane;
    int addr;
    int id;
    int first_new;
    int lost_before;
    int uncorr_before;
    longint timeout;

    check(reg_swap_pend && ms_bank0_state == BANK_READY && ms_bank1_state == BANK_EMPTY,
          "ready lost: swap pending, bank 0 READY, bank 1 EMPTY");
    lost_before = n_lost;
    uncorr_before = n_uncorr;
    exp_uncorr = 0;
    next_scrub_word(level, lane, addr);
    poison(level, lane, addr, 2, 30);
    @(negedge clk);
    reg_scrub_interval = 1;
    timeout = cycle + 2000;
    while (ms_bank0_state != BANK_EMPTY && cycle < timeout) @(posedge clk);
    scrub_stop();
    check(ms_bank0_state == BANK_EMPTY && ms_bank_corrupt == 2'b01 && n_lost == lost_before + 1,
          "ready lost: bank 0 EMPTY and corrupt, one lost-bank event");
    check(n_uncorr == uncorr_before + 1 && exp_uncorr == 1 && ms_model_id0 == 32'd0,
          "ready lost: one uncorrectable count, MODEL_ID0 reads 0");
    start_frame(id);
    cycles(3);
    check(!frames[id].valid && n_swap_taken == 0 && reg_swap_pend,
          "ready lost, then frame start: no swap, swap pending, frame has no bank");
    release_frame(id, 0);
    cycles(4);

    load(g1, "reload after loss");
    check(ms_bank0_state == BANK_READY && ms_bank_corrupt == 2'b00,
          "reload after loss: READY, corrupt bit cleared");

    // Same cycle: the scrubber's find and the frame start
    lost_before = n_lost;
    find_meets_swap = 0;
    next_scrub_word(level, lane, addr);
    poison(level, lane, addr, 0, 38);
    @(negedge clk);
    reg_scrub_interval = 1;
    timeout = cycle + 2000;
    while (!u_model_store.u_scrubber.ck_bad && cycle < timeout) @(negedge clk);
    @(posedge clk);
    first_new = frames.size();
    sof_sched = 1;
    while (frames.size() == first_new && cycle < timeout) @(posedge clk);
    id = first_new;
    scrub_stop();
    check(find_meets_swap, "same-cycle loss: the find and the frame start met in one cycle");
    check(!frames[id].valid && n_swap_taken == 0 && reg_swap_pend,
          "same-cycle loss: swap not taken, frame has no bank, swap pending");
    check(ms_bank0_state == BANK_EMPTY && ms_bank_corrupt == 2'b01 && n_lost == lost_before + 1,
          "same-cycle loss: bank 0 EMPTY and corrupt");
    release_frame(id, 0);
    cycles(4);
    load(g1, "reload after same-cycle loss");
    check(ms_bank0_state == BANK_READY && ms_bank_corrupt == 2'b00,
          "reload after same-cycle loss: READY and clean");
  endtask

  // Phase B: loads beside a LIVE bank, swaps and frame counts
  task automatic phase_swaps();
    int f, h, j, k;
    int writes_bank0_before;
    int ok_before;
    int err_before;
    longint timeout;

    // Load bank 1 with frames and client 1 traffic running, and a refused command
    frames_on = 1;
    c1_on = 1;
    take_snapshot();
    err_before = n_load_err;
    ok_before  = n_load_ok;
    set_load(g2);
    @(posedge clk);
    load_sched = 1;
    cycles(IMG_BEATS / 2);
    check(ms_load_busy && ms_load_bank == 1'b1, "busy: load into bank 1 running");
    check(ms_model_id1 == 32'd0, "busy: MODEL_ID1 reads 0 while LOADING");
    @(posedge clk);
    load_sched = 1;
    cycles(4);
    check(n_load_err == err_before + 1 && ms_load_err_code == LERR_BUSY,
          "busy: second command refused with LERR_BUSY");
    check(ms_bank1_state == BANK_LOADING && ms_load_bank == 1'b1, "busy: first load undisturbed");
    timeout = cycle + longint'(LOAD_TIMEOUT);
    while (n_load_ok == ok_before && cycle < timeout) @(posedge clk);
    cycles(2);
    check(
        ms_load_err_code == LERR_NONE && ms_bank1_state == BANK_READY
          && ms_model_id1 == images[g2].model_id,
        "busy: first load completes");
    check_bank(1, g2, "load beside LIVE");
    check_unchanged(0, "load beside LIVE");
    frames_on = 0;
    release_all();

    // Load command in the same cycle as a frame start with a swap pending
    writes_bank0_before = loader_writes_bank[0];
    take_snapshot();
    start_frame(f);
    check(frames[f].bank == 1'b0 && frames[f].valid, "same cycle: frame f on bank 0");
    request_swap();
    set_load(g3);
    @(posedge clk);
    sof_sched  = 1;
    load_sched = 1;
    cycles(4);
    h = frames.size() - 1;
    check(frames[h].valid && frames[h].bank == 1'b1, "same cycle: the new frame takes bank 1");
    check(ms_bank1_state == BANK_LIVE && ms_bank0_state == BANK_RETIRING,
          "same cycle: bank 1 LIVE, bank 0 RETIRING");
    check(ms_load_busy && ms_load_bank == 1'b0, "same cycle: load targets bank 0 after the swap");
    cycles(2000);
    check(ms_bank0_state == BANK_RETIRING && loader_writes_bank[0] == writes_bank0_before,
          "same cycle: no write while frame f holds bank 0");
    check_unchanged(0, "same cycle, before release");
    release_frame(f, 1);
    wait_idle("same cycle");
    check(ms_bank0_state == BANK_READY && ms_load_err_code == LERR_NONE,
          "same cycle: bank 0 READY after frame f ends");
    check_bank(0, g3, "same cycle");
    check_unchanged(1, "same cycle");
    release_frame(h, 0);
    cycles(4);

    // Swap with a long idle time after it, then a second load
    request_swap();
    start_frame(j);
    cycles(1);
    check(sof_state_seen[1] == BANK_EMPTY && sof_state_seen[0] == BANK_LIVE,
          "long idle: unheld old bank EMPTY at once");
    release_frame(j, 1);
    cycles(5000);
    take_snapshot();
    load(g0, "long idle");
    check(ms_bank1_state == BANK_READY && ms_load_err_code == LERR_NONE,
          "long idle: second load completes");
    check_bank(1, g0, "long idle");
    check_unchanged(0, "long idle");

    // Release of the old bank's last frame in the swap cycle, load in the same cycle
    start_frame(f);
    request_swap();
    take_snapshot();
    set_load(g1);
    @(posedge clk);
    sof_sched  = 1;
    load_sched = 1;
    release_frame(f, 1);
    cycles(3);
    check(sof_state_seen[1] == BANK_LIVE && sof_state_seen[0] != BANK_RETIRING,
          "release in swap cycle: old bank never RETIRING");
    wait_idle("release in swap cycle");
    check(ms_bank0_state == BANK_READY && ms_load_bank == 1'b0,
          "release in swap cycle: load into bank 0 completes");
    check_bank(0, g1, "release in swap cycle");
    check_unchanged(1, "release in swap cycle");
    release_frame(frames.size() - 1, 0);
    cycles(4);

    // Frame released after the next frame start, with a swap and a load at that start
    start_frame(j);
    check(frames[j].bank == 1'b1, "late release: frame j on bank 1");
    request_swap();
    take_snapshot();
    set_load(g2);
    @(posedge clk);
    sof_sched  = 1;
    load_sched = 1;
    cycles(3);
    k = frames.size() - 1;
    check(frames[k].bank == 1'b0 && ms_bank1_state == BANK_RETIRING,
          "late release: frame k on bank 0, bank 1 RETIRING");
    cycles(300);
    check_unchanged(1, "late release, before release");
    release_frame(j, 0);
    wait_idle("late release");
    check(ms_bank1_state == BANK_READY && ms_load_bank == 1'b1, "late release: bank 1 READY");
    check_bank(1, g2, "late release");
    check_unchanged(0, "late release");

    // A swap request in the cycle after frame k's release waits for a frame start
    release_frame(k, 1);
    while (!sr_eof_valid) @(posedge clk);
    swap_set = 1;
    cycles(300);
    check(
        reg_swap_pend && n_swap_taken == 5 && ms_bank0_state == BANK_LIVE
          && ms_bank1_state == BANK_READY,
        "swap after release: not taken without a frame start");
    start_frame(f);
    cycles(2);
    check(
        frames[f].bank == 1'b1 && ms_bank1_state == BANK_LIVE && ms_bank0_state == BANK_EMPTY
          && n_swap_taken == 6,
        "swap after release: taken at the next frame start");
    check(sof_fields_match(g2), "swap after release: frame carries the new model fields");
    release_frame(f, 1);
    cycles(4);
    check(open_frames[0] == 0 && open_frames[1] == 0, "frames: all released");
  endtask

  // Phase C: failed loads beside a LIVE bank
  task automatic phase_errors();
    string bad_names[] = '{
        "bad_magic",
        "bad_format",
        "bad_trees",
        "bad_depth",
        "bad_classes0",
        "bad_classes5",
        "bad_base1",
        "bad_base3"
    };
    string crc_top_names[] = '{"bad_crc_low", "bad_crc_high"};
    int err_before;
    int asked_before;
    int writes_before;
    longint beat;

    frames_on = 1;
    c1_on = 1;
    take_snapshot();
    foreach (bad_names[n]) begin
      int img = image_index(bad_names[n]);
      err_before = n_load_err;
      asked_before = loader_beats_asked;
      writes_before = loader_writes;
      load(img, bad_names[n]);
      check(
          n_load_err == err_before + 1 && int'(ms_load_err_code) == images[img].cause
            && ms_bank0_state == BANK_EMPTY && ms_load_bank == 1'b0,
          $sformatf("%s: cause %0d, bank 0 EMPTY", bad_names[n], images[img].cause));
      check(loader_writes == writes_before, {bad_names[n], ": no lane write"});
      check(loader_beats_asked - asked_before < 100, $sformatf(
            "%s: read stopped early (%0d beats)", bad_names[n], loader_beats_asked - asked_before));
    end

    // CRC mismatch after a full read
    err_before = n_load_err;
    writes_before = loader_writes;
    load(image_index("bad_crc"), "crc");
    check(
        ms_load_err_code == LERR_CRC && ms_bank0_state == BANK_EMPTY
          && n_load_err == err_before + 1,
        "crc: LERR_CRC, bank 0 EMPTY");
    check(loader_writes - writes_before == IMG_BODY_BEATS, "crc: whole body written");

    // A correct CRC with a bit set above bit 31 of the last beat
    foreach (crc_top_names[n]) begin
      err_before = n_load_err;
      load(image_index(crc_top_names[n]), crc_top_names[n]);
      check(
          ms_load_err_code == LERR_CRC && ms_bank0_state == BANK_EMPTY
            && n_load_err == err_before + 1 && ms_model_id0 == 32'd0,
          {crc_top_names[n], ": upper part of the CRC beat not zero, LERR_CRC, bank 0 EMPTY"});
    end

    // Read errors in a body beat and in a header beat
    beat = (longint'(images[g3].addr) >> 4) + longint'(IMG_HDR_BEATS) + 64'd37;
    read_error[beat] = 1;
    asked_before = loader_beats_asked;
    load(g3, "rresp body");
    check(ms_load_err_code == LERR_RRESP && ms_bank0_state == BANK_EMPTY,
          "rresp body: LERR_RRESP, bank 0 EMPTY");
    check(loader_beats_asked - asked_before < 160, "rresp body: read stopped early");
    read_error.delete(beat);
    beat = (longint'(images[g3].addr) >> 4) + 1;
    read_error[beat] = 1;
    load(g3, "rresp header");
    check(ms_load_err_code == LERR_RRESP && ms_bank0_state == BANK_EMPTY,
          "rresp header: LERR_RRESP, bank 0 EMPTY");
    read_error.delete(beat);

    // A failed load into a READY bank leaves it EMPTY
    load(g3, "ready target");
    check(ms_bank0_state == BANK_READY && ms_load_err_code == LERR_NONE, "ready target: loaded");
    load(image_index("bad_crc"), "ready target");
    check(ms_bank0_state == BANK_EMPTY && ms_load_err_code == LERR_CRC,
          "ready target: failed load leaves it EMPTY");
    check(ms_model_id0 == 32'd0, "ready target: MODEL_ID0 reads 0 once EMPTY");
    check_unchanged(1, "failed loads");
    frames_on = 0;
    release_all();
    phase_throughput(g3);
    check(ms_bank0_state == BANK_READY, "restore: bank 0 READY");
    check_bank(0, g3, "restore");
  endtask

  // Phase D: ECC test faults and scrubbing
  task automatic phase_scrub();
    int w;
    int bit_a;
    int bit_b;
    int level;
    int lane;
    int slot;
    int node;
    int corr_before;
    int uncorr_before;
    int reads_before;
    int lost_before;
    int id;
    longint timeout;
    logic [CODE_W-1:0] fixed;

    c1_on = 0;
    overrides.delete();

    // Single-bit test fault written by the loader into bank 0
    w = $urandom_range(BANK_WORDS - 1);
    bit_a = $urandom_range(CODE_W - 1);
    @(negedge clk);
    reg_ecc_inj_word = 24'(w);
    reg_ecc_inj_bit_a = 6'(bit_a);
    reg_ecc_inj_double = 1'b0;
    reg_ecc_inj_arm = 1'b1;
    load(g0, "ecc single");
    check(n_inj_done == 1 && !reg_ecc_inj_arm, "ecc single: fault written once");
    find_word(w, level, node, lane, slot);
    overrides[word_key(level, lane, word_addr(0, slot, node, level))] =
        ref_encode(body_word(g0, w)) ^ (39'd1 << bit_a);
    check_bank(0, g0, "ecc single");
    overrides.delete();

    // An uncorrectable word reported by a lane read marks the LIVE bank it
    // read, which stays LIVE
    lost_before = n_lost;
    @(posedge clk);
    derr_sched = 1;
    derr_bank_sched = 1;
    cycles(3);
    check(ms_bank_corrupt == 2'b10 && ms_bank1_state == BANK_LIVE && n_lost == lost_before,
          "lane error: bank 1 corrupt and still LIVE");

    // Random single and double errors in both banks, then one full sweep
    for (int n = 0; n < 24; n++) begin
      int bank = n % 2;
      level = $urandom_range(DEPTH);
      lane  = $urandom_range(LANES - 1);
      slot  = $urandom_range(SLOTS - 1);
      node  = $urandom_range((1 << level) - 1);
      if (ref_decode(lmem[level][lane][word_addr(bank, slot, node, level)], fixed) == 0) begin
        poison(level, lane, word_addr(bank, slot, node, level), $urandom_range(CODE_W - 1));
      end
    end
    // Uncorrectable words go into the LIVE bank 1, because one in the READY
    // bank would empty it before the sweep ends.
    check(ms_bank0_state == BANK_READY && ms_bank1_state == BANK_LIVE,
          "scrub: bank 0 READY and bank 1 LIVE before the sweep");
    for (int n = 0; n < 3; n++) begin
      level = $urandom_range(DEPTH);
      lane  = $urandom_range(LANES - 1);
      slot  = $urandom_range(SLOTS - 1);
      node  = $urandom_range((1 << level) - 1);
      if (ref_decode(lmem[level][lane][word_addr(1, slot, node, level)], fixed) == 0) begin
        bit_a = $urandom_range(CODE_W - 1);
        bit_b = (bit_a + 1 + $urandom_range(CODE_W - 2)) % CODE_W;
        poison(level, lane, word_addr(1, slot, node, level), bit_a, bit_b);
        overrides[word_key(level, lane, word_addr(1, slot, node, level))] =
            lmem[level][lane][word_addr(1, slot, node, level)];
      end
    end
    corr_before = n_corr;
    uncorr_before = n_uncorr;
    exp_corr = 0;
    exp_uncorr = 0;
    clear_visited();
    @(negedge clk);
    reg_scrub_interval = 1;
    timeout = cycle + 40 * BANK_WORDS;
    while ((visited_words[0] < BANK_WORDS || visited_words[1] < BANK_WORDS) && cycle < timeout) begin
      @(posedge clk);
    end
    scrub_stop();
    check(visited_words[0] == BANK_WORDS && visited_words[1] == BANK_WORDS, $sformatf(
          "scrub: every word of both banks read (%0d, %0d of %0d)",
          visited_words[0],
          visited_words[1],
          BANK_WORDS
          ));
    check(exp_corr > 0 && exp_uncorr > 0, "scrub: errors present when read");
    check(n_corr - corr_before == exp_corr, $sformatf(
          "scrub: %0d corrections counted, %0d expected", n_corr - corr_before, exp_corr));
    check(n_uncorr - uncorr_before == exp_uncorr, $sformatf(
          "scrub: %0d uncorrectable counted, %0d expected", n_uncorr - uncorr_before, exp_uncorr));
    check(scrub_bad_writes == 0, "scrub: every write-back is the corrected word in place");
    check_bank(0, g0, "scrub");
    check_bank(1, g2, "scrub");
    check(ms_bank_corrupt == 2'b10 && ms_bank0_state == BANK_READY,
          "scrub: bank 1 corrupt and still LIVE, bank 0 clean");

    overrides.delete();
    load(g1, "corrupt");
    check(ms_bank_corrupt == 2'b10 && ms_bank0_state == BANK_READY, "corrupt: bank 0 reloaded");

    // Word interval
    reads_before = scrub_reads;
    @(negedge clk);
    reg_scrub_interval = 50;
    cycles(5000);
    scrub_stop();
    check(scrub_reads - reads_before <= 101 && scrub_reads - reads_before >= 90, $sformatf(
          "interval 50: %0d reads in 5000 cycles", scrub_reads - reads_before));
    reads_before = scrub_reads;
    cycles(2000);
    check(scrub_reads == reads_before, "interval 0: no reads");

    // Double-bit test fault, found by the scrubber and never rewritten
    w = $urandom_range(BANK_WORDS - 1);
    bit_a = $urandom_range(CODE_W - 1);
    bit_b = (bit_a + 1 + $urandom_range(CODE_W - 2)) % CODE_W;
    @(negedge clk);
    reg_ecc_inj_word = 24'(w);
    reg_ecc_inj_bit_a = 6'(bit_a);
    reg_ecc_inj_bit_b = 6'(bit_b);
    reg_ecc_inj_double = 1'b1;
    reg_ecc_inj_arm = 1'b1;
    load(g2, "ecc double");
    check(n_inj_done == 2 && ms_bank_corrupt == 2'b10 && ms_bank0_state == BANK_READY,
          "ecc double: fault written, bank 0 loaded clean");
    find_word(w, level, node, lane, slot);
    overrides[word_key(level, lane, word_addr(0, slot, node, level))] =
        ref_encode(body_word(g2, w)) ^ (39'd1 << bit_a) ^ (39'd1 << bit_b);
    check_bank(0, g2, "ecc double");
    uncorr_before = n_uncorr;
    lost_before = n_lost;
    exp_uncorr = 0;
    clear_visited();
    @(negedge clk);
    reg_scrub_interval = 1;
    timeout = cycle + 40 * BANK_WORDS;
    while (visited_words[0] < BANK_WORDS && ms_bank0_state != BANK_EMPTY && cycle < timeout) begin
      @(posedge clk);
    end
    scrub_stop();
    check(exp_uncorr >= 1 && n_uncorr - uncorr_before == exp_uncorr && ms_bank_corrupt[0],
          "ecc double: found by the scrubber, bank 0 corrupt");
    check(ms_bank0_state == BANK_EMPTY && n_lost == lost_before + 1 && ms_model_id0 == 32'd0,
          "ecc double: the READY bank is EMPTY, one lost-bank event, MODEL_ID0 reads 0");
    check_bank(0, g2, "ecc double after scrub");
    overrides.delete();

    // A swap requested after the loss finds no READY bank and waits for the
    // next good load
    request_swap();
    start_frame(id);
    cycles(3);
    check(frames[id].valid && frames[id].bank == 1'b1 && reg_swap_pend && ms_bank1_state == BANK_LIVE,
          "lost bank, then swap: frame stays on bank 1, swap pending");
    release_frame(id, 1);
    cycles(4);

    // Only a successful load clears the corrupt bit
    load(image_index("bad_crc"), "failed reload after loss");
    check(ms_bank0_state == BANK_EMPTY && ms_bank_corrupt == 2'b11,
          "failed reload after loss: the corrupt bit stays");
    load(g3, "reload after loss");
    check(ms_bank0_state == BANK_READY && ms_bank_corrupt == 2'b10,
          "reload after loss: bank 0 READY and clean");
    start_frame(id);
    cycles(3);
    check(frames[id].valid && frames[id].bank == 1'b0 && !reg_swap_pend && sof_fields_match(g3),
          "reload after loss: the pending swap takes the new model");
    release_frame(id, 1);
    cycles(4);
  endtask

  // Scrub read spacing and pass time at intervals 1, 2 and 8 with both banks
  // scrubbed and a free port. A pass over both banks takes 2 * W * interval
  // cycles, one more at interval 1 when it holds a rewrite. full measures
  // whole passes, otherwise only the spacing of the first reads.
  task automatic rate_start(int interval);
    @(negedge clk);
    rate_interval = interval;
    rate_last_read = -1;
    rate_gaps_exact = 0;
    rate_gaps_long = 0;
    rate_gaps_bad = 0;
    rate_first_key = -1;
    rate_pass = -1;
    rate_rewrites = 0;
    rate_rewrite_late = 0;
    rate_read_at.delete();
    rate_on = 1;
    reg_scrub_interval = 24'(interval);
  endtask

  task automatic phase_scrub_rate(bit full);
    int intervals[3] = '{1, 2, 8};
    int saved_busy = busy_pct;
    bit saved_c1 = c1_on;
    int corr_before;
    int level;
    int node;
    int lane;
    int slot;
    int w;
    longint poisoned_at;
    longint corr_at;
    longint timeout;
    longint expected;
    c1_on = 0;
    busy_pct = 0;
    scrub_stop();
    if (ms_bank1_state != BANK_READY && ms_bank1_state != BANK_LIVE) load(g2, "rate load");
    check(ms_bank0_state == BANK_LIVE && ms_bank1_state == BANK_READY,
          "scrub rate: bank 0 LIVE and bank 1 READY");

    foreach (intervals[i]) begin
      expected = 2 * longint'(BANK_WORDS) * intervals[i];
      rate_start(intervals[i]);
      if (full) begin
        timeout = cycle + expected + 1000;
        while (rate_pass < 0 && cycle < timeout) @(posedge clk);
      end else begin
        while (rate_gaps_exact + rate_gaps_long + rate_gaps_bad < 4000) @(posedge clk);
      end
      rate_on = 0;
      scrub_stop();
      $display("scrub: interval %0d, %0d reads %0d cycles apart, %0d one more, %0d wrong, pass %0d cycles",
               intervals[i], rate_gaps_exact, intervals[i], rate_gaps_long, rate_gaps_bad,
               rate_pass);
      check(rate_gaps_bad == 0 && rate_gaps_long == 0 && rate_gaps_exact > 0, $sformatf(
            "scrub rate %0d: every read exactly %0d cycles after the previous one",
            intervals[i], intervals[i]));
      if (full) begin
        check(rate_pass == expected, $sformatf(
              "scrub rate %0d: pass over both banks in %0d cycles, expected %0d", intervals[i],
              rate_pass, expected));
      end
    end

    // One correctable word of bank 1 found within one pass, and its rewrite
    // made REWRITE_DLY cycles after its read
    if (full) foreach (intervals[i]) begin
      w = 661 % BANK_WORDS;
      find_word(w, level, node, lane, slot);
      expected = 2 * longint'(BANK_WORDS) * intervals[i];
      corr_before = n_corr;
      exp_corr = 0;
      @(negedge clk);
      poison(level, lane, word_addr(1, slot, node, level), 30 % CODE_W);
      poisoned_at = cycle;
      rate_start(intervals[i]);
      timeout = cycle + expected + 1000;
      corr_at = -1;
      while (rate_pass < 0 && cycle < timeout) begin
        @(posedge clk);
        if (corr_at < 0 && n_corr != corr_before) corr_at = cycle;
      end
      rate_on = 0;
      scrub_stop();
      check(n_corr - corr_before == 1 && exp_corr == 1 && rate_rewrites == 1 &&
            rate_rewrite_late == 0, $sformatf(
            "scrub rate %0d with a fault: %0d corrected, rewrite %0d cycles after its read",
            intervals[i], n_corr - corr_before, REWRITE_DLY));
      check(rate_gaps_bad == 0 && rate_gaps_long <= ((intervals[i] == 1) ? 1 : 0), $sformatf(
            "scrub rate %0d with a fault: %0d reads delayed by the rewrite", intervals[i],
            rate_gaps_long));
      check(rate_pass == expected + ((intervals[i] == 1) ? 1 : 0), $sformatf(
            "scrub rate %0d with a fault: pass in %0d cycles, expected %0d", intervals[i],
            rate_pass, expected + ((intervals[i] == 1) ? 1 : 0)));
      check(corr_at - poisoned_at <= expected + 200, $sformatf(
            "scrub rate %0d with a fault: corrected %0d cycles after the fault, bound %0d",
            intervals[i], corr_at - poisoned_at, expected + 200));
    end
    busy_pct = saved_busy;
    c1_on = saved_c1;
  endtask

  // Word w of the body in image order: level, node, tree
  task automatic find_word(int w, output int level, output int node, output int lane,
                           output int slot);
    /*verilator no_inline_task*/
    int rest = w;
    level = 0;
    while (rest >= (TREES << level)) begin
      rest -= TREES << level;
      level++;
    end
    node = rest / TREES;
    lane = (rest % TREES) % LANES;
    slot = (rest % TREES) / LANES;
  endtask

  // Loader throughput with an ideal memory, then with lanes busy one cycle in eight
  task automatic phase_throughput(int img);
    longint started;
    int ideal;
    int busy;
    int saved_ar = ar_ready_pct;
    int saved_r = r_valid_pct;
    int saved_latency = r_latency_max;
    int saved_busy = busy_pct;
    bit saved_c1 = c1_on;
    c1_on = 0;
    cycles(500);
    ar_ready_pct = 100;
    r_valid_pct = 100;
    r_latency_max = 0;
    busy_pct = 0;
    started = cycle;
    load(img, "throughput ideal");
    ideal = int'(cycle - started);
    busy_pct = 12;
    started = cycle;
    load(img, "throughput busy");
    busy = int'(cycle - started);
    $display("loader: %0d beats in %0d cycles with an ideal memory, %0d with lanes busy 12%%",
             IMG_BEATS, ideal, busy);
    check(ideal <= IMG_BEATS + 64, $sformatf("throughput: one beat a cycle (%0d cycles)", ideal));
    check(busy <= IMG_BEATS + IMG_BEATS / 5 + 64, $sformatf(
          "throughput: lanes busy 12%% cost under 20%% (%0d cycles)", busy));
    check(ms_load_err_code == LERR_NONE, "throughput: loads succeed");
    ar_ready_pct = saved_ar;
    r_valid_pct = saved_r;
    r_latency_max = saved_latency;
    busy_pct = saved_busy;
    c1_on = saved_c1;
  endtask

  // Quick run for the large build
  task automatic phase_quick();
    int id;
    int w;
    int bit_a;
    int level;
    int node;
    int lane;
    int slot;
    int corr_before;

    c1_on = 1;
    take_snapshot();
    load(g0, "quick load");
    check(ms_bank0_state == BANK_READY && ms_load_err_code == LERR_NONE, "quick load: READY");
    check_bank(0, g0, "quick load");
    check_unchanged(1, "quick load");
    request_swap();
    start_frame(id);
    cycles(2);
    check(frames[id].valid && frames[id].bank == 1'b0 && sof_fields_match(g0),
          "quick swap: frame on bank 0 with its fields");
    w = $urandom_range(BANK_WORDS - 1);
    bit_a = $urandom_range(CODE_W - 1);
    @(negedge clk);
    reg_ecc_inj_word = 24'(w);
    reg_ecc_inj_bit_a = 6'(bit_a);
    reg_ecc_inj_double = 1'b0;
    reg_ecc_inj_arm = 1'b1;
    take_snapshot();
    load(g1, "quick ecc");
    check(n_inj_done == 1 && ms_bank1_state == BANK_READY, "quick ecc: fault written");
    find_word(w, level, node, lane, slot);
    overrides[word_key(level, lane, word_addr(1, slot, node, level))] =
        ref_encode(body_word(g1, w)) ^ (39'd1 << bit_a);
    check_bank(1, g1, "quick ecc");
    check_unchanged(0, "quick ecc");
    overrides.delete();
    c1_on = 0;
    corr_before = n_corr;
    exp_corr = 0;
    poison(0, 1, word_addr(0, 0, 0, 0), 3);
    poison(0, 2, word_addr(1, 0, 0, 0), 30);
    @(negedge clk);
    reg_scrub_interval = 1;
    cycles(20000);
    scrub_stop();
    check(exp_corr >= 1 && n_corr - corr_before == exp_corr && scrub_bad_writes == 0,
          "quick scrub: corrections counted and written back");
    release_frame(id, 1);
    cycles(4);
    phase_throughput(g2);
    check_bank(1, g2, "quick throughput");
  endtask

  // RUN
  initial begin
    read_images();
    g0 = image_index("good0");
    g1 = image_index("good1");
    g2 = image_index("good2");
    g3 = image_index("good3");
    for (int d = 0; d < LEVELS; d++)
    for (int lane = 0; lane < LANES; lane++)
    for (int a = 0; a < LMEM_WORDS; a++) lmem[d][lane][a] = CODE_W'({$urandom, $urandom});

    // A falling edge is needed for the asynchronous reset to act
    #1 rst_n = 1'b0;
    cycles(5);
    @(negedge clk);
    rst_n = 1'b1;
    cycles(5);

    if (QUICK) begin
      phase_quick();
      phase_scrub_rate(1'b0);
    end else begin
      phase_first_loads();
      phase_swaps();
      phase_errors();
      phase_scrub();
      phase_scrub_rate(1'b1);
    end

    // AXI and client summary
    c1_on = 0;
    cycles(200);
    c1_expect.delete();
    check(bursts_bad == 0, $sformatf(
          "axi: %0d bursts, none longer than 16 beats or across 4 KB", bursts_total));
    check(max_outstanding <= 4 && max_outstanding >= 2, $sformatf(
          "axi: at most 4 bursts outstanding (%0d seen)", max_outstanding));
    check(c1_bad_beats == 0 && c1_beats > 0, $sformatf(
          "axi: client 1 got %0d beats of %0d transfers in order", c1_beats, c1_transfers));
    if (!QUICK) begin
      check(c1_aborts > 0 && owner_switches > 0, $sformatf(
            "axi: %0d client 1 aborts, %0d owner switches during loads", c1_aborts, owner_switches
            ));
    end
    check(bad_requests == 0 && held_writes == 0,
          "lanes: every request in range, no held bank written");
    check(scrub_bad_writes == 0, "lanes: no wrong scrub write");
    check(queued_at_end == 0 && loader_writes_held > 0, $sformatf(
          "lanes: no load ended with a write queued (%0d loader writes held in the queue)",
          loader_writes_held));

    // Assertion and $error reports are not in this count. run.sh adds the
    // %Error lines that the log holds ahead of this line.
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  end

  // Cycle watchdog
  initial begin
    longint limit;
    limit = QUICK ? 64'd4000000 : 64'd6000000;
    wait (cycle > limit);
    $display("FAIL watchdog at cycle %0d", cycle);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1);
  end

endmodule
