// Model store: bank states and frame counts, swap, loader, scrubber.
module hbd_model_store #(
    parameter PIXEL_W  = 16,
    parameter TILE_MAX = 512,
    parameter LANES    = 16,
    parameter TREES    = 256,
    parameter DEPTH    = 6
) (
    clk,
    rst_n,
    reg_load_cmd,
    reg_model_addr,
    reg_model_len,
    reg_swap_pend,
    reg_scrub_interval,
    reg_ecc_inj_arm,
    reg_ecc_inj_double,
    reg_ecc_inj_bit_a,
    reg_ecc_inj_bit_b,
    reg_ecc_inj_word,
    ms_ecc_inj_done,
    sof_req,
    ms_sof_valid,
    ms_sof_bank,
    ms_sof_bank_valid,
    ms_sof_model_id,
    ms_sof_base,
    ms_sof_classes,
    ms_swap_taken,
    mom_release_valid,
    mom_release_bank,
    mom_release_bank_valid,
    sr_eof_valid,
    sr_eof_bank,
    sr_eof_bank_valid,
    sc_derr_valid,
    sc_derr_bank,
    mnt_req_valid,
    mnt_req_ready,
    mnt_req_write,
    mnt_req_level,
    mnt_req_group,
    mnt_req_mask,
    mnt_req_addr,
    mnt_req_wdata,
    mnt_req_done,
    mnt_rsp_valid,
    mnt_rsp_rdata,
    rd_req_valid,
    rd_req_ready,
    rd_req_addr,
    rd_req_beats,
    rd_abort,
    rd_rsp_valid,
    rd_rsp_ready,
    rd_rsp_data,
    rd_rsp_err,
    rd_rsp_last,
    ms_bank0_state,
    ms_bank1_state,
    ms_bank_corrupt,
    ms_model_id0,
    ms_model_id1,
    ms_load_busy,
    ms_load_err_code,
    ms_load_bank,
    ev_load_ok,
    ev_load_err,
    ev_swap,
    ev_ecc_corr_scrub,
    ev_ecc_uncorr_scrub,
    ev_bank_lost
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hbd_params.vh"  // shared build definitions, most unused here
  /* verilator lint_on UNUSEDPARAM */

  input clk;
  input rst_n;

  // COMMANDS
  input reg_load_cmd;
  /* verilator lint_off UNUSEDSIGNAL */
  input [31:0] reg_model_addr;  // bits 3:0 read as zero
  /* verilator lint_on UNUSEDSIGNAL */
  input [31:0] reg_model_len;
  input reg_swap_pend;
  input [23:0] reg_scrub_interval;
  input reg_ecc_inj_arm;
  input reg_ecc_inj_double;
  input [5:0] reg_ecc_inj_bit_a;
  input [5:0] reg_ecc_inj_bit_b;
  input [23:0] reg_ecc_inj_word;
  output ms_ecc_inj_done;

  // START OF FRAME
  input sof_req;
  output ms_sof_valid;
  output ms_sof_bank;
  output ms_sof_bank_valid;
  output [31:0] ms_sof_model_id;
  output [CLASSES*BASE_W-1:0] ms_sof_base;
  output [CLASS_W-1:0] ms_sof_classes;
  output ms_swap_taken;

  // FRAME RELEASES AND LANE ERRORS
  input mom_release_valid;
  input mom_release_bank;
  input mom_release_bank_valid;
  input sr_eof_valid;
  input sr_eof_bank;
  input sr_eof_bank_valid;
  input sc_derr_valid;
  input sc_derr_bank;

  // MAINTENANCE PORT
  output mnt_req_valid;
  input mnt_req_ready;
  output mnt_req_write;
  output [LEVEL_W-1:0] mnt_req_level;
  output [GROUP_W-1:0] mnt_req_group;
  output [3:0] mnt_req_mask;
  output [MEM_AW-1:0] mnt_req_addr;
  output [4*CODE_W-1:0] mnt_req_wdata;
  input mnt_req_done;  // a taken request reached the memories
  input mnt_rsp_valid;
  input [CODE_W-1:0] mnt_rsp_rdata;

  // READ CLIENT
  output rd_req_valid;
  input rd_req_ready;
  output [31:0] rd_req_addr;
  output [RD_BEATS_W-1:0] rd_req_beats;
  output rd_abort;
  input rd_rsp_valid;
  output rd_rsp_ready;
  input [127:0] rd_rsp_data;
  input rd_rsp_err;
  input rd_rsp_last;

  // STATUS AND EVENTS
  output [2:0] ms_bank0_state;
  output [2:0] ms_bank1_state;
  output [1:0] ms_bank_corrupt;
  output [31:0] ms_model_id0;
  output [31:0] ms_model_id1;
  output ms_load_busy;
  output [3:0] ms_load_err_code;
  output ms_load_bank;
  output ev_load_ok;
  output ev_load_err;
  output ev_swap;
  output ev_ecc_corr_scrub;
  output ev_ecc_uncorr_scrub;
  output ev_bank_lost;

  localparam integer BANKS = 2;
  localparam integer FRAMES_W = 6;  // frames holding one bank, checked for overflow
  localparam [FRAMES_W-1:0] FRAMES_ZERO = {FRAMES_W{1'b0}};

  // BANK REGISTERS
  reg [2:0] state_q[0:BANKS-1];
  reg [FRAMES_W-1:0] frames_q[0:BANKS-1];
  reg [BANKS-1:0] corrupt_q;
  reg [31:0] model_id_q[0:BANKS-1];
  reg [CLASSES*BASE_W-1:0] base_q[0:BANKS-1];
  reg [CLASS_W-1:0] classes_q[0:BANKS-1];

  // LOAD COMMAND REGISTERS
  reg load_wait_q;  // target is RETIRING, load starts once it is EMPTY
  reg load_go_q;  // loader start pulse
  reg load_bank_q;
  reg [31:4] load_addr_q;
  reg [31:0] load_len_q;
  reg [3:0] load_code_q;
  reg swap_taken_q;

  // Loader results
  wire ld_done;
  wire [3:0] ld_code;
  wire [31:0] ld_model_id;
  wire [CLASSES*BASE_W-1:0] ld_base;
  wire [CLASS_W-1:0] ld_classes;
  wire ld_ok = ld_done && (ld_code == LERR_NONE);

  // Scrubber requests and results
  wire scrub_req_valid;
  wire scrub_req_ready;
  wire scrub_req_write;
  wire [LEVEL_W-1:0] scrub_req_level;
  wire [GROUP_W-1:0] scrub_req_group;
  wire [3:0] scrub_req_mask;
  wire [MEM_AW-1:0] scrub_req_addr;
  wire [4*CODE_W-1:0] scrub_req_wdata;
  wire scrub_uncorr_bank;

  // NEXT STATE
  // Within a cycle an uncorrectable word found in a READY bank empties it
  // first, so that the swap never makes it LIVE. The swap goes next, then
  // the loader's result, then a load start, then the retire check on the
  // updated frame count.
  wire [BANKS-1:0] corrupt_set;
  wire [BANKS-1:0] ready_lost;
  wire [2:0] state_kept[0:BANKS-1];
  wire ready_any = (state_kept[0] == BANK_READY) || (state_kept[1] == BANK_READY);
  wire swap_take = sof_req && reg_swap_pend && ready_any;

  wire [2:0] state_swap[0:BANKS-1];
  wire [2:0] state_done[0:BANKS-1];
  wire [2:0] state_next[0:BANKS-1];
  wire [FRAMES_W-1:0] frames_next[0:BANKS-1];
  wire [BANKS-1:0] live_swap;
  wire [BANKS-1:0] live_done;
  wire [BANKS-1:0] load_start;

  genvar b;
  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_swap
      assign corrupt_set[b] = (sc_derr_valid && sc_derr_bank == b)
          || (ev_ecc_uncorr_scrub && scrub_uncorr_bank == b);
      assign ready_lost[b] = corrupt_set[b] && (state_q[b] == BANK_READY);
      assign state_kept[b] = ready_lost[b] ? BANK_EMPTY : state_q[b];
      assign state_swap[b] = !swap_take ? state_kept[b] :
          (state_kept[b] == BANK_READY) ? BANK_LIVE :
          (state_kept[b] == BANK_LIVE) ? BANK_RETIRING : state_kept[b];
      assign state_done[b] = (ld_done && load_bank_q == b) ?
          (ld_ok ? BANK_READY : BANK_EMPTY) : state_swap[b];
      assign live_swap[b] = (state_swap[b] == BANK_LIVE);
      assign live_done[b] = (state_done[b] == BANK_LIVE);
    end
  endgenerate

  // LOAD TARGET
  // The target is the bank that is not LIVE. With no LIVE bank a READY bank
  // is overwritten, so at most one bank is ever READY.
  wire       loading_any = (state_q[0] == BANK_LOADING) || (state_q[1] == BANK_LOADING);
  wire       busy = load_wait_q || (loading_any && !ld_done);
  wire       cmd_accept = reg_load_cmd && !busy;
  wire       refuse = reg_load_cmd && busy;
  wire       target = live_done[0] ? 1'b1 : live_done[1] ? 1'b0 : (state_done[1] == BANK_READY);
  wire [2:0] target_state = target ? state_done[1] : state_done[0];
  wire       start_now = cmd_accept && (target_state == BANK_EMPTY || target_state == BANK_READY);
  wire       start_wait = cmd_accept && (target_state == BANK_RETIRING);
  wire       wait_done = load_wait_q && (load_bank_q ? state_q[1] : state_q[0]) == BANK_EMPTY;

  // FRAME COUNTS
  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_bank
      wire inc = sof_req && live_swap[b];
      wire dec_eof = sr_eof_valid && sr_eof_bank_valid && (sr_eof_bank == b);
      wire dec_release = mom_release_valid && mom_release_bank_valid && (mom_release_bank == b);
      wire [2:0] state_load;

      assign frames_next[b] = frames_q[b] + {{(FRAMES_W - 1) {1'b0}}, inc}
          - {{(FRAMES_W - 1) {1'b0}}, dec_eof} - {{(FRAMES_W - 1) {1'b0}}, dec_release};
      assign load_start[b] = (start_now && target == b) || (wait_done && load_bank_q == b);
      assign state_load = load_start[b] ? BANK_LOADING : state_done[b];
      assign state_next[b] = (state_load == BANK_RETIRING && frames_next[b] == FRAMES_ZERO) ?
          BANK_EMPTY : state_load;

      wire corrupt_clear = ld_ok && (load_bank_q == b);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          state_q[b]    <= BANK_EMPTY;
          frames_q[b]   <= FRAMES_ZERO;
          corrupt_q[b]  <= 1'b0;
          model_id_q[b] <= 32'd0;
        end else begin
          state_q[b]  <= state_next[b];
          frames_q[b] <= frames_next[b];
          if (corrupt_set[b]) begin
            corrupt_q[b] <= 1'b1;
          end else if (corrupt_clear) begin
            corrupt_q[b] <= 1'b0;
          end
          if (corrupt_clear) begin
            model_id_q[b] <= ld_model_id;
          end
        end
      end

      always @(posedge clk) begin
        if (corrupt_clear) begin
          base_q[b]    <= ld_base;
          classes_q[b] <= ld_classes;
        end
      end
    end
  endgenerate

  // LOAD COMMAND
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_wait_q <= 1'b0;
      load_go_q   <= 1'b0;
      load_bank_q <= 1'b0;
      load_code_q <= LERR_NONE;
    end else begin
      load_go_q <= start_now || wait_done;
      if (start_wait) begin
        load_wait_q <= 1'b1;
      end else if (wait_done) begin
        load_wait_q <= 1'b0;
      end
      if (cmd_accept) begin
        load_bank_q <= target;
      end
      if (ld_done) begin
        load_code_q <= ld_code;
      end else if (refuse) begin
        load_code_q <= LERR_BUSY;
      end
    end
  end

  always @(posedge clk) begin
    if (cmd_accept) begin
      load_addr_q <= reg_model_addr[31:4];
      load_len_q  <= reg_model_len;
    end
  end

  // START OF FRAME SERVICE
  reg                       sof_valid_q;
  reg                       sof_bank_q;
  reg                       sof_bank_valid_q;
  reg  [              31:0] sof_model_id_q;
  reg  [CLASSES*BASE_W-1:0] sof_base_q;
  reg  [       CLASS_W-1:0] sof_classes_q;
  wire                      frame_bank_valid = |live_swap;
  wire                      frame_bank = live_swap[1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sof_valid_q      <= 1'b0;
      sof_bank_q       <= 1'b0;
      sof_bank_valid_q <= 1'b0;
      swap_taken_q     <= 1'b0;
    end else begin
      sof_valid_q  <= sof_req;
      swap_taken_q <= swap_take;
      if (sof_req) begin
        sof_bank_q       <= frame_bank;
        sof_bank_valid_q <= frame_bank_valid;
      end
    end
  end

  always @(posedge clk) begin
    if (sof_req) begin
      sof_model_id_q <= frame_bank_valid ? model_id_q[frame_bank] : 32'd0;
      sof_base_q     <= frame_bank_valid ? base_q[frame_bank] : {CLASSES * BASE_W{1'b0}};
      sof_classes_q  <= frame_bank_valid ? classes_q[frame_bank] : {CLASS_W{1'b0}};
    end
  end

  // EVENTS
  reg ev_load_ok_q;
  reg ev_load_err_q;
  reg ev_bank_lost_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_load_ok_q   <= 1'b0;
      ev_load_err_q  <= 1'b0;
      ev_bank_lost_q <= 1'b0;
    end else begin
      ev_load_ok_q   <= ld_ok;
      ev_load_err_q  <= (ld_done && !ld_ok) || refuse;
      ev_bank_lost_q <= |ready_lost;
    end
  end

  // LOADER
  wire                ld_wr_valid;
  wire                ld_wr_ready;
  wire                ld_wr_idle;
  wire [ LEVEL_W-1:0] ld_wr_level;
  wire [ GROUP_W-1:0] ld_wr_group;
  wire [  MEM_AW-1:0] ld_wr_addr;
  wire [4*CODE_W-1:0] ld_wr_data;

  hbd_loader #(
      .PIXEL_W (PIXEL_W),
      .TILE_MAX(TILE_MAX),
      .LANES   (LANES),
      .TREES   (TREES),
      .DEPTH   (DEPTH)
  ) u_loader (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (load_go_q),
      .start_bank  (load_bank_q),
      .start_addr  (load_addr_q),
      .start_len   (load_len_q),
      .done        (ld_done),
      .done_code   (ld_code),
      .hdr_model_id(ld_model_id),
      .hdr_base    (ld_base),
      .hdr_classes (ld_classes),
      .inj_arm     (reg_ecc_inj_arm),
      .inj_double  (reg_ecc_inj_double),
      .inj_bit_a   (reg_ecc_inj_bit_a),
      .inj_bit_b   (reg_ecc_inj_bit_b),
      .inj_word    (reg_ecc_inj_word),
      .inj_done    (ms_ecc_inj_done),
      .rd_req_valid(rd_req_valid),
      .rd_req_ready(rd_req_ready),
      .rd_req_addr (rd_req_addr),
      .rd_req_beats(rd_req_beats),
      .rd_abort    (rd_abort),
      .rd_rsp_valid(rd_rsp_valid),
      .rd_rsp_ready(rd_rsp_ready),
      .rd_rsp_data (rd_rsp_data),
      .rd_rsp_err  (rd_rsp_err),
      .rd_rsp_last (rd_rsp_last),
      .wr_valid    (ld_wr_valid),
      .wr_ready    (ld_wr_ready),
      .wr_idle     (ld_wr_idle),
      .wr_level    (ld_wr_level),
      .wr_group    (ld_wr_group),
      .wr_addr     (ld_wr_addr),
      .wr_data     (ld_wr_data)
  );

  // SCRUBBER
  hbd_scrubber #(
      .PIXEL_W (PIXEL_W),
      .TILE_MAX(TILE_MAX),
      .LANES   (LANES),
      .TREES   (TREES),
      .DEPTH   (DEPTH)
  ) u_scrubber (
      .clk        (clk),
      .rst_n      (rst_n),
      .interval   (reg_scrub_interval),
      .bank0_state(state_q[0]),
      .bank1_state(state_q[1]),
      .load_cmd   (reg_load_cmd),
      .load_start (load_start),
      .req_valid  (scrub_req_valid),
      .req_ready  (scrub_req_ready),
      .req_write  (scrub_req_write),
      .req_level  (scrub_req_level),
      .req_group  (scrub_req_group),
      .req_mask   (scrub_req_mask),
      .req_addr   (scrub_req_addr),
      .req_wdata  (scrub_req_wdata),
      .port_take  (mnt_req_valid && mnt_req_ready),
      .port_done  (mnt_req_done),
      .rsp_valid  (mnt_rsp_valid),
      .rsp_rdata  (mnt_rsp_rdata),
      .ev_corr    (ev_ecc_corr_scrub),
      .ev_uncorr  (ev_ecc_uncorr_scrub),
      .uncorr_bank(scrub_uncorr_bank)
  );

  // MAINTENANCE PORT ARBITER
  // The loader goes first. A request is good for one cycle only, so a
  // scrubber request that is not taken can give way to the loader.
  assign mnt_req_valid   = ld_wr_valid || scrub_req_valid;
  assign mnt_req_write   = ld_wr_valid || scrub_req_write;
  assign mnt_req_level   = ld_wr_valid ? ld_wr_level : scrub_req_level;
  assign mnt_req_group   = ld_wr_valid ? ld_wr_group : scrub_req_group;
  assign mnt_req_mask    = ld_wr_valid ? 4'b1111 : scrub_req_mask;
  assign mnt_req_addr    = ld_wr_valid ? ld_wr_addr : scrub_req_addr;
  assign mnt_req_wdata   = ld_wr_valid ? ld_wr_data : scrub_req_wdata;
  assign ld_wr_ready     = mnt_req_ready;
  assign scrub_req_ready = mnt_req_ready && !ld_wr_valid;

  // PORT QUEUE
  // The scorer holds up to three taken requests until their levels are free
  // of tree evaluations. A load ends only once its last write has left that
  // queue, because a swap can follow at once and the next frame then reads
  // the new bank.
  localparam integer PORT_W = 2;

  reg  [PORT_W-1:0] port_count_q;  // requests queued in the scorer
  reg  [PORT_W-1:0] ld_pend_q;  // queued requests up to the loader's latest write
  wire              port_take = mnt_req_valid && mnt_req_ready;
  wire              ld_take = ld_wr_valid && ld_wr_ready;
  wire [PORT_W-1:0] port_left = port_count_q - {{(PORT_W - 1) {1'b0}}, mnt_req_done};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_count_q <= {PORT_W{1'b0}};
      ld_pend_q    <= {PORT_W{1'b0}};
    end else begin
      port_count_q <= port_left + {{(PORT_W - 1) {1'b0}}, port_take};
      if (ld_take) begin
        ld_pend_q <= port_left + 1'b1;
      end else if (mnt_req_done && ld_pend_q != {PORT_W{1'b0}}) begin
        ld_pend_q <= ld_pend_q - 1'b1;
      end
    end
  end

  assign ld_wr_idle = (ld_pend_q == {PORT_W{1'b0}});

  // A bank without a model reads model ID 0
  wire [31:0] model_id_shown[0:BANKS-1];

  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_model_id
      assign model_id_shown[b] = (state_q[b] == BANK_EMPTY || state_q[b] == BANK_LOADING) ?
          32'd0 : model_id_q[b];
    end
  endgenerate

  // OUTPUTS
  assign ms_sof_valid      = sof_valid_q;
  assign ms_sof_bank       = sof_bank_q;
  assign ms_sof_bank_valid = sof_bank_valid_q;
  assign ms_sof_model_id   = sof_model_id_q;
  assign ms_sof_base       = sof_base_q;
  assign ms_sof_classes    = sof_classes_q;
  assign ms_swap_taken     = swap_taken_q;
  assign ev_swap           = swap_taken_q;

  assign ms_bank0_state    = state_q[0];
  assign ms_bank1_state    = state_q[1];
  assign ms_bank_corrupt   = corrupt_q;
  assign ms_model_id0      = model_id_shown[0];
  assign ms_model_id1      = model_id_shown[1];
  assign ms_load_busy      = load_wait_q || loading_any;
  assign ms_load_err_code  = load_code_q;
  assign ms_load_bank      = load_bank_q;
  assign ev_load_ok        = ev_load_ok_q;
  assign ev_load_err       = ev_load_err_q;
  assign ev_bank_lost      = ev_bank_lost_q;

endmodule
