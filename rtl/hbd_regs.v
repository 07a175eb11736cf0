// APB4 register block with the shadowed frame set, frame context, counters and interrupts.
module hbd_regs #(
    parameter PIXEL_W  = 16,
    parameter TILE_MAX = 512,
    parameter LANES    = 16,
    parameter TREES    = 256,
    parameter DEPTH    = 6
) (
    clk,
    rst_n,
    apb_psel,
    apb_penable,
    apb_pwrite,
    apb_paddr,
    apb_pwdata,
    apb_pstrb,
    apb_pprot,
    apb_prdata,
    apb_pready,
    apb_pslverr,
    irq_o,
    cfg_frame_w,
    cfg_frame_h,
    cfg_tile_log2,
    cfg_grid_x0,
    cfg_grid_y0,
    cfg_tiles_x,
    cfg_tiles_y,
    cfg_pedestal,
    cfg_sat_level,
    cfg_bright_thr,
    sof_req,
    sof_injected,
    ms_sof_valid,
    ms_sof_bank,
    ms_sof_bank_valid,
    ms_sof_model_id,
    ms_sof_base,
    ms_sof_classes,
    reg_ctx_valid,
    reg_ctx,
    reg_apply_geom,
    reg_hist_clr,
    reg_swap_pend,
    ms_swap_taken,
    reg_load_cmd,
    reg_model_addr,
    reg_model_len,
    reg_scrub_interval,
    reg_ecc_inj_arm,
    reg_ecc_inj_double,
    reg_ecc_inj_bit_a,
    reg_ecc_inj_bit_b,
    reg_ecc_inj_word,
    ms_ecc_inj_done,
    reg_inj_cmd,
    reg_inj_addr,
    reg_inj_frames,
    reg_inj_tiles,
    reg_ring_base,
    reg_ring_size,
    reg_ring_rd,
    reg_ring_cfg_wr,
    rec_ring_wr,
    rec_inflight,
    rec_busy,
    ing_in_frame,
    ing_hist_pend,
    inj_active,
    inj_frames_done,
    inj_error,
    ms_bank0_state,
    ms_bank1_state,
    ms_bank_corrupt,
    ms_model_id0,
    ms_model_id1,
    ms_load_busy,
    ms_load_err_code,
    ms_load_bank,
    sc_ecc_corr_cnt,
    sc_ecc_uncorr_cnt,
    ev_accept,
    ev_short,
    ev_long,
    ev_missing,
    ev_stray,
    ev_inj_drop,
    ev_trigger,
    ev_decision,
    ev_rec_made,
    ev_rec_written,
    ev_rec_overflow,
    ev_rec_failed,
    ev_load_ok,
    ev_load_err,
    ev_swap,
    ev_ecc_corr_scrub,
    ev_ecc_uncorr_scrub,
    ev_inj_frame,
    ev_inj_done,
    ev_inj_err
);

  /* verilator lint_off UNUSEDPARAM */  // shared includes, each unit uses a subset
  `include "hbd_params.vh"
  `include "hbd_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input clk;
  input rst_n;

  // APB
  input apb_psel;
  input apb_penable;
  input apb_pwrite;
  /* verilator lint_off UNUSEDSIGNAL */
  input [11:0] apb_paddr;  // bits 1:0 are ignored
  /* verilator lint_on UNUSEDSIGNAL */
  input [31:0] apb_pwdata;
  input [3:0] apb_pstrb;
  /* verilator lint_off UNUSEDSIGNAL */
  input [2:0] apb_pprot;  // protection is not checked
  /* verilator lint_on UNUSEDSIGNAL */
  output [31:0] apb_prdata;
  output apb_pready;
  output apb_pslverr;
  output irq_o;

  // LIVE CONFIGURATION
  output [DIM_W-1:0] cfg_frame_w;
  output [DIM_W-1:0] cfg_frame_h;
  output [TLOG2_W-1:0] cfg_tile_log2;
  output [DIM_W-1:0] cfg_grid_x0;
  output [DIM_W-1:0] cfg_grid_y0;
  output [TILES_X_W-1:0] cfg_tiles_x;
  output [TILES_Y_W-1:0] cfg_tiles_y;
  output [15:0] cfg_pedestal;
  output [15:0] cfg_sat_level;
  output [15:0] cfg_bright_thr;

  // START OF FRAME
  input sof_req;
  input sof_injected;
  input ms_sof_valid;
  input ms_sof_bank;
  input ms_sof_bank_valid;
  input [31:0] ms_sof_model_id;
  input [CLASSES*BASE_W-1:0] ms_sof_base;
  input [CLASS_W-1:0] ms_sof_classes;
  output reg_ctx_valid;
  output [CTX_W-1:0] reg_ctx;

  // COMMANDS AND IMMEDIATE REGISTERS
  output reg_apply_geom;
  output reg_hist_clr;
  output reg_swap_pend;
  input ms_swap_taken;
  output reg_load_cmd;
  output [31:0] reg_model_addr;
  output [31:0] reg_model_len;
  output [23:0] reg_scrub_interval;
  output reg_ecc_inj_arm;
  output reg_ecc_inj_double;
  output [5:0] reg_ecc_inj_bit_a;
  output [5:0] reg_ecc_inj_bit_b;
  output [23:0] reg_ecc_inj_word;
  input ms_ecc_inj_done;
  output reg_inj_cmd;
  output [31:0] reg_inj_addr;
  output [15:0] reg_inj_frames;
  output [TCOUNT_W-1:0] reg_inj_tiles;
  output [31:0] reg_ring_base;
  output [15:0] reg_ring_size;
  output [15:0] reg_ring_rd;
  output reg_ring_cfg_wr;

  // STATUS INPUTS
  input [15:0] rec_ring_wr;
  input [4:0] rec_inflight;
  input rec_busy;
  input ing_in_frame;
  input ing_hist_pend;
  input inj_active;
  input [15:0] inj_frames_done;
  input inj_error;
  input [2:0] ms_bank0_state;
  input [2:0] ms_bank1_state;
  input [1:0] ms_bank_corrupt;
  input [31:0] ms_model_id0;
  input [31:0] ms_model_id1;
  input ms_load_busy;
  input [3:0] ms_load_err_code;
  input ms_load_bank;
  input [LANE_W:0] sc_ecc_corr_cnt;
  input [LANE_W:0] sc_ecc_uncorr_cnt;

  // EVENTS
  input ev_accept;
  input ev_short;
  input ev_long;
  input ev_missing;
  input ev_stray;
  input ev_inj_drop;
  input ev_trigger;
  input ev_decision;
  input ev_rec_made;
  input ev_rec_written;
  input ev_rec_overflow;
  input ev_rec_failed;
  input ev_load_ok;
  input ev_load_err;
  input ev_swap;
  input ev_ecc_corr_scrub;
  input ev_ecc_uncorr_scrub;
  input ev_inj_frame;
  input ev_inj_done;
  input ev_inj_err;

  // CONSTANTS
  localparam integer THR_ALL_W = CLASSES * THR_W;
  localparam integer CNT_INC_W = LANE_W + 2;
  localparam integer CNT_IDX_W = 5;
  localparam integer TS_W = 64;
  localparam integer PIXEL_I = PIXEL_W;
  localparam integer LANES_I = LANES;
  localparam integer TREES_I = TREES;
  localparam integer DEPTH_I = DEPTH;
  localparam [7:0] B0_PIXEL = PIXEL_I[7:0];
  localparam [7:0] B0_TILE = TILE_LOG2_MAX[7:0];
  localparam [7:0] B0_LANES = LANES_I[7:0];
  localparam [7:0] B0_DEPTH = DEPTH_I[7:0];
  localparam [15:0] B1_TREES = TREES_I[15:0];
  localparam [15:0] B1_LATENCY = LATENCY[15:0];
  localparam [31:0] BUILD0_VALUE = {B0_DEPTH, B0_LANES, B0_TILE, B0_PIXEL};
  localparam [31:0] BUILD1_VALUE = {B1_LATENCY, B1_TREES};

  // Counter slots follow the register offsets
  function integer cnt_slot;
    input [11:0] offset;
    /* verilator lint_off UNUSEDSIGNAL */
    reg [11:0] delta;  // word offsets, the byte bits are zero
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      delta    = offset - REG_CNT_ACCEPTED;
      cnt_slot = {22'd0, delta[11:2]};
    end
  endfunction

  localparam integer CI_ACCEPTED = cnt_slot(REG_CNT_ACCEPTED);
  localparam integer CI_SHORT = cnt_slot(REG_CNT_SHORT);
  localparam integer CI_LONG = cnt_slot(REG_CNT_LONG);
  localparam integer CI_MISSING = cnt_slot(REG_CNT_MISSING);
  localparam integer CI_STRAY = cnt_slot(REG_CNT_STRAY);
  localparam integer CI_INJ_DROP = cnt_slot(REG_CNT_INJ_DROP);
  localparam integer CI_APPLY_REF = cnt_slot(REG_CNT_APPLY_REF);
  localparam integer CI_TRIGGERS = cnt_slot(REG_CNT_TRIGGERS);
  localparam integer CI_REC_MADE = cnt_slot(REG_CNT_REC_MADE);
  localparam integer CI_REC_WRITTEN = cnt_slot(REG_CNT_REC_WRITTEN);
  localparam integer CI_REC_OVERFLOW = cnt_slot(REG_CNT_REC_OVERFLOW);
  localparam integer CI_REC_FAILED = cnt_slot(REG_CNT_REC_FAILED);
  localparam integer CI_ECC_CORR = cnt_slot(REG_CNT_ECC_CORR);
  localparam integer CI_ECC_UNCORR = cnt_slot(REG_CNT_ECC_UNCORR);
  localparam integer CI_LOADS_OK = cnt_slot(REG_CNT_LOADS_OK);
  localparam integer CI_LOADS_ERR = cnt_slot(REG_CNT_LOADS_ERR);
  localparam integer CI_INJECTED = cnt_slot(REG_CNT_INJECTED);
  localparam integer CI_DECIDED = cnt_slot(REG_CNT_DECIDED);
  localparam integer CNT_COUNT = CI_DECIDED + 1;

  // APB ACCESS
  // Read data and the error flag are registered in the setup phase, so the
  // access phase returns the state of the setup cycle. Writes act at the
  // access edge.
  wire apb_setup = apb_psel & ~apb_penable;
  wire apb_access = apb_psel & apb_penable;
  wire [11:0] apb_addr = {apb_paddr[11:2], 2'b00};
  wire [31:0] apb_bytes = {
    {8{apb_pstrb[3]}}, {8{apb_pstrb[2]}}, {8{apb_pstrb[1]}}, {8{apb_pstrb[0]}}
  };
  wire [31:0] apb_wbits = apb_pwdata & apb_bytes;

  reg [31:0] dec_rdata;
  reg dec_mapped;
  reg dec_writable;

  wire apb_wr = apb_access & apb_pwrite & dec_writable;
  wire [31:0] apb_wvalue = (dec_rdata & ~apb_bytes) | apb_wbits;
  wire apb_wr_ctrl = apb_wr & (apb_addr == REG_CTRL);
  wire [31:0] ctrl_bits = apb_wr_ctrl ? apb_wbits : 32'd0;
  wire apb_wr_shadow = apb_wr & (apb_addr >= REG_FRAME_W) & (apb_addr <= REG_TRIG_WIDTH);
  wire apb_rd_ts_lo = apb_setup & ~apb_pwrite & (apb_addr == REG_TS_LO);

  reg [31:0] apb_rdata_q;
  reg apb_err_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_err_q <= 1'b0;
    end else begin
      apb_err_q <= apb_setup & (~dec_mapped | (apb_pwrite & ~dec_writable));
    end
  end

  always @(posedge clk) begin
    if (apb_setup) begin
      apb_rdata_q <= dec_rdata;
    end
  end

  assign apb_prdata  = apb_rdata_q;
  assign apb_pready  = 1'b1;
  assign apb_pslverr = apb_err_q & apb_access;

  // SHADOWED SET
  reg [DIM_W-1:0] sh_frame_w_q;
  reg [DIM_W-1:0] sh_frame_h_q;
  reg [TLOG2_W-1:0] sh_tile_log2_q;
  reg [DIM_W-1:0] sh_grid_x0_q;
  reg [DIM_W-1:0] sh_grid_y0_q;
  reg [TILES_X_W-1:0] sh_tiles_x_q;
  reg [TILES_Y_W-1:0] sh_tiles_y_q;
  reg [15:0] sh_pedestal_q;
  reg [15:0] sh_sat_level_q;
  reg [15:0] sh_bright_thr_q;
  reg [THR_ALL_W-1:0] sh_class_thr_q;
  reg [4:0] sh_persist_k_q;
  reg [4:0] sh_persist_n_q;
  reg [1:0] sh_record_mode_q;
  reg [7:0] sh_trig_width_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sh_frame_w_q     <= RST_FRAME_W[DIM_W-1:0];
      sh_frame_h_q     <= RST_FRAME_H[DIM_W-1:0];
      sh_tile_log2_q   <= RST_TILE_LOG2[TLOG2_W-1:0];
      sh_grid_x0_q     <= RST_GRID_X0[DIM_W-1:0];
      sh_grid_y0_q     <= RST_GRID_Y0[DIM_W-1:0];
      sh_tiles_x_q     <= RST_TILES_X[TILES_X_W-1:0];
      sh_tiles_y_q     <= RST_TILES_Y[TILES_Y_W-1:0];
      sh_pedestal_q    <= RST_PEDESTAL[15:0];
      sh_sat_level_q   <= RST_SAT_LEVEL[15:0];
      sh_bright_thr_q  <= RST_BRIGHT_THR[15:0];
      sh_class_thr_q   <= {CLASSES{RST_CLASS_THR}};
      sh_persist_k_q   <= RST_PERSIST[PERSIST_K_LSB+:5];
      sh_persist_n_q   <= RST_PERSIST[PERSIST_N_LSB+:5];
      sh_record_mode_q <= RST_RECORD_MODE[1:0];
      sh_trig_width_q  <= RST_TRIG_WIDTH[7:0];
    end else if (apb_wr) begin
      case (apb_addr)
        REG_FRAME_W: sh_frame_w_q <= apb_wvalue[DIM_W-1:0];
        REG_FRAME_H: sh_frame_h_q <= apb_wvalue[DIM_W-1:0];
        REG_TILE_LOG2: sh_tile_log2_q <= apb_wvalue[TLOG2_W-1:0];
        REG_GRID_X0: sh_grid_x0_q <= apb_wvalue[DIM_W-1:0];
        REG_GRID_Y0: sh_grid_y0_q <= apb_wvalue[DIM_W-1:0];
        REG_TILES_X: sh_tiles_x_q <= apb_wvalue[TILES_X_W-1:0];
        REG_TILES_Y: sh_tiles_y_q <= apb_wvalue[TILES_Y_W-1:0];
        REG_PEDESTAL: sh_pedestal_q <= apb_wvalue[15:0];
        REG_SAT_LEVEL: sh_sat_level_q <= apb_wvalue[15:0];
        REG_BRIGHT_THR: sh_bright_thr_q <= apb_wvalue[15:0];
        REG_CLASS_THR0: sh_class_thr_q[0*THR_W+:THR_W] <= apb_wvalue;
        REG_CLASS_THR1: sh_class_thr_q[1*THR_W+:THR_W] <= apb_wvalue;
        REG_CLASS_THR2: sh_class_thr_q[2*THR_W+:THR_W] <= apb_wvalue;
        REG_CLASS_THR3: sh_class_thr_q[3*THR_W+:THR_W] <= apb_wvalue;
        REG_PERSIST: begin
          sh_persist_k_q <= apb_wvalue[PERSIST_K_LSB+:5];
          sh_persist_n_q <= apb_wvalue[PERSIST_N_LSB+:5];
        end
        REG_RECORD_MODE: sh_record_mode_q <= apb_wvalue[1:0];
        REG_TRIG_WIDTH: sh_trig_width_q <= apb_wvalue[7:0];
        default: ;
      endcase
    end
  end

  // SET CHECK
  wire chk_ok_q;
  wire [TCOUNT_W-1:0] chk_tcount_q;

  hbd_regs_check #(
      .PIXEL_W (PIXEL_W),
      .TILE_MAX(TILE_MAX),
      .LANES   (LANES),
      .TREES   (TREES),
      .DEPTH   (DEPTH)
  ) u_check (
      .clk            (clk),
      .rst_n          (rst_n),
      .chk_frame_w    (sh_frame_w_q),
      .chk_frame_h    (sh_frame_h_q),
      .chk_tile_log2  (sh_tile_log2_q),
      .chk_grid_x0    (sh_grid_x0_q),
      .chk_grid_y0    (sh_grid_y0_q),
      .chk_tiles_x    (sh_tiles_x_q),
      .chk_tiles_y    (sh_tiles_y_q),
      .chk_persist_k  (sh_persist_k_q),
      .chk_persist_n  (sh_persist_n_q),
      .chk_record_mode(sh_record_mode_q),
      .chk_trig_width (sh_trig_width_q),
      .chk_ok_q       (chk_ok_q),
      .chk_tcount_q   (chk_tcount_q)
  );

  // APPLY
  // The registered check lags the shadows by one cycle. When a shadow was
  // written at the edge just before the start of frame, the apply is taken
  // one cycle later. APB never completes writes on two consecutive edges,
  // so the shadows still hold the set of the start-of-frame cycle then.
  reg  apply_pend_q;
  reg  apply_dirty_q;
  reg  apply_late_q;

  wire apply_take = sof_req & apply_pend_q;
  wire apply_now = apply_take & ~apply_dirty_q;
  wire apply_commit = apply_now | apply_late_q;
  wire apply_ok = apply_commit & chk_ok_q;
  wire apply_bad = apply_commit & ~chk_ok_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apply_pend_q  <= 1'b0;
      apply_dirty_q <= 1'b0;
      apply_late_q  <= 1'b0;
    end else begin
      apply_dirty_q <= apb_wr_shadow;
      apply_late_q  <= apply_take & apply_dirty_q;
      if (ctrl_bits[CTRL_APPLY]) begin
        apply_pend_q <= 1'b1;
      end else if (apply_take) begin
        apply_pend_q <= 1'b0;
      end
    end
  end

  // LIVE SET
  reg [DIM_W-1:0] live_frame_w_q;
  reg [DIM_W-1:0] live_frame_h_q;
  reg [TLOG2_W-1:0] live_tile_log2_q;
  reg [DIM_W-1:0] live_grid_x0_q;
  reg [DIM_W-1:0] live_grid_y0_q;
  reg [TILES_X_W-1:0] live_tiles_x_q;
  reg [TILES_Y_W-1:0] live_tiles_y_q;
  reg [TCOUNT_W-1:0] live_tcount_q;
  reg [15:0] live_pedestal_q;
  reg [15:0] live_sat_level_q;
  reg [15:0] live_bright_thr_q;
  reg [THR_ALL_W-1:0] live_class_thr_q;
  reg [4:0] live_persist_k_q;
  reg [4:0] live_persist_n_q;
  reg [1:0] live_record_mode_q;
  reg [7:0] live_trig_width_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_frame_w_q     <= RST_FRAME_W[DIM_W-1:0];
      live_frame_h_q     <= RST_FRAME_H[DIM_W-1:0];
      live_tile_log2_q   <= RST_TILE_LOG2[TLOG2_W-1:0];
      live_grid_x0_q     <= RST_GRID_X0[DIM_W-1:0];
      live_grid_y0_q     <= RST_GRID_Y0[DIM_W-1:0];
      live_tiles_x_q     <= RST_TILES_X[TILES_X_W-1:0];
      live_tiles_y_q     <= RST_TILES_Y[TILES_Y_W-1:0];
      live_tcount_q      <= RST_TILES_X[TCOUNT_W-1:0] * RST_TILES_Y[TCOUNT_W-1:0];
      live_pedestal_q    <= RST_PEDESTAL[15:0];
      live_sat_level_q   <= RST_SAT_LEVEL[15:0];
      live_bright_thr_q  <= RST_BRIGHT_THR[15:0];
      live_class_thr_q   <= {CLASSES{RST_CLASS_THR}};
      live_persist_k_q   <= RST_PERSIST[PERSIST_K_LSB+:5];
      live_persist_n_q   <= RST_PERSIST[PERSIST_N_LSB+:5];
      live_record_mode_q <= RST_RECORD_MODE[1:0];
      live_trig_width_q  <= RST_TRIG_WIDTH[7:0];
    end else if (apply_ok) begin
      live_frame_w_q     <= sh_frame_w_q;
      live_frame_h_q     <= sh_frame_h_q;
      live_tile_log2_q   <= sh_tile_log2_q;
      live_grid_x0_q     <= sh_grid_x0_q;
      live_grid_y0_q     <= sh_grid_y0_q;
      live_tiles_x_q     <= sh_tiles_x_q;
      live_tiles_y_q     <= sh_tiles_y_q;
      live_tcount_q      <= chk_tcount_q;
      live_pedestal_q    <= sh_pedestal_q;
      live_sat_level_q   <= sh_sat_level_q;
      live_bright_thr_q  <= sh_bright_thr_q;
      live_class_thr_q   <= sh_class_thr_q;
      live_persist_k_q   <= sh_persist_k_q;
      live_persist_n_q   <= sh_persist_n_q;
      live_record_mode_q <= sh_record_mode_q;
      live_trig_width_q  <= sh_trig_width_q;
    end
  end

  assign cfg_frame_w = live_frame_w_q;
  assign cfg_frame_h = live_frame_h_q;
  assign cfg_tile_log2 = live_tile_log2_q;
  assign cfg_grid_x0 = live_grid_x0_q;
  assign cfg_grid_y0 = live_grid_y0_q;
  assign cfg_tiles_x = live_tiles_x_q;
  assign cfg_tiles_y = live_tiles_y_q;
  assign cfg_pedestal = live_pedestal_q;
  assign cfg_sat_level = live_sat_level_q;
  assign cfg_bright_thr = live_bright_thr_q;

  wire geom_diff = (sh_tile_log2_q != live_tile_log2_q) | (sh_grid_x0_q != live_grid_x0_q) |
      (sh_grid_y0_q != live_grid_y0_q) | (sh_tiles_x_q != live_tiles_x_q) |
      (sh_tiles_y_q != live_tiles_y_q);

  // TIMESTAMP AND FRAME NUMBER
  reg [31:0] ts_load_lo_q;
  reg [31:0] ts_load_hi_q;
  reg [TS_W-1:0] ts_q;
  reg [31:0] ts_hi_q;
  reg [31:0] frame_num_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ts_q <= {TS_W{1'b0}};
    end else if (ctrl_bits[CTRL_TS_LOAD]) begin
      ts_q <= {ts_load_hi_q, ts_load_lo_q};
    end else begin
      ts_q <= ts_q + 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ts_hi_q <= 32'd0;
    end else if (apb_rd_ts_lo) begin
      ts_hi_q <= ts_q[63:32];
    end
  end

  // A dropped pixel frame and an injected frame can start in one cycle.
  // Both are counted and the frame that asks for a context takes the
  // second number.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_num_q <= 32'd0;
    end else begin
      frame_num_q <= frame_num_q + {31'd0, sof_req} + {31'd0, ev_inj_drop};
    end
  end

  // IMMEDIATE REGISTERS
  reg [IRQ_W-1:0] irq_enable_q;
  reg [31:4] model_addr_q;
  reg [31:0] model_len_q;
  reg [23:0] scrub_int_q;
  reg [5:0] ecc_bit_a_q;
  reg [5:0] ecc_bit_b_q;
  reg ecc_double_q;
  reg [23:0] ecc_word_q;
  reg [31:8] ring_base_q;
  reg [15:0] ring_size_q;
  reg [31:4] inj_addr_q;
  reg [15:0] inj_frames_q;
  reg [TCOUNT_W-1:0] inj_tiles_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_enable_q <= {IRQ_W{1'b0}};
      model_addr_q <= 28'd0;
      model_len_q  <= 32'd0;
      scrub_int_q  <= 24'd0;
      ecc_bit_a_q  <= 6'd0;
      ecc_bit_b_q  <= 6'd0;
      ecc_double_q <= 1'b0;
      ecc_word_q   <= 24'd0;
      ring_base_q  <= 24'd0;
      ring_size_q  <= 16'd0;
      inj_addr_q   <= 28'd0;
      inj_frames_q <= 16'd0;
      inj_tiles_q  <= {TCOUNT_W{1'b0}};
      ts_load_lo_q <= 32'd0;
      ts_load_hi_q <= 32'd0;
    end else if (apb_wr) begin
      case (apb_addr)
        REG_IRQ_ENABLE: irq_enable_q <= apb_wvalue[IRQ_W-1:0];
        REG_MODEL_ADDR: model_addr_q <= apb_wvalue[31:4];
        REG_MODEL_LEN: model_len_q <= apb_wvalue;
        REG_SCRUB_INT: scrub_int_q <= apb_wvalue[23:0];
        REG_ECC_INJ: begin
          ecc_bit_a_q  <= apb_wvalue[ECC_INJ_A_LSB+:6];
          ecc_bit_b_q  <= apb_wvalue[ECC_INJ_B_LSB+:6];
          ecc_double_q <= apb_wvalue[ECC_INJ_DOUBLE];
        end
        REG_ECC_INJ_WORD: ecc_word_q <= apb_wvalue[23:0];
        REG_RING_BASE: ring_base_q <= apb_wvalue[31:8];
        REG_RING_SIZE: ring_size_q <= apb_wvalue[15:0];
        REG_INJ_ADDR: inj_addr_q <= apb_wvalue[31:4];
        REG_INJ_FRAMES: inj_frames_q <= apb_wvalue[15:0];
        REG_INJ_TILES: inj_tiles_q <= apb_wvalue[TCOUNT_W-1:0];
        REG_TS_LOAD_LO: ts_load_lo_q <= apb_wvalue;
        REG_TS_LOAD_HI: ts_load_hi_q <= apb_wvalue;
        default: ;
      endcase
    end
  end

  // FRAME CONTEXT
  reg sof_s1;
  reg sof_inj_s1;
  reg [TS_W-1:0] sof_ts_s1;
  reg sof_geom_s1;
  reg ctx_valid_s2;
  reg ctx_geom_s2;
  reg [CTX_W-1:0] ctx_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sof_s1       <= 1'b0;
      sof_geom_s1  <= 1'b0;
      ctx_valid_s2 <= 1'b0;
      ctx_geom_s2  <= 1'b0;
    end else begin
      sof_s1       <= sof_req;
      sof_geom_s1  <= apply_now & apply_ok & geom_diff;
      ctx_valid_s2 <= sof_s1;
      ctx_geom_s2  <= sof_geom_s1 | (apply_late_q & apply_ok & geom_diff);
    end
  end

  always @(posedge clk) begin
    if (sof_req) begin
      sof_inj_s1 <= sof_injected;
      sof_ts_s1  <= ts_q;
    end
  end

  // A late apply is copied to the live set at the same edge that builds the
  // context, so the context takes the shadows directly in that case.
  wire ctx_from_shadow = apply_late_q & chk_ok_q;
  reg [CTX_W-1:0] ctx_next;

  always @(*) begin
    ctx_next = {CTX_W{1'b0}};
    ctx_next[CTX_FRAME_LSB+:32] = frame_num_q;
    ctx_next[CTX_TS_LSB+:TS_W] = sof_ts_s1;
    ctx_next[CTX_MODEL_ID_LSB+:32] = ms_sof_model_id;
    ctx_next[CTX_BASE_LSB+:CLASSES*BASE_W] = ms_sof_base;
    ctx_next[CTX_BANK] = ms_sof_bank;
    ctx_next[CTX_BANK_VALID] = ms_sof_valid & ms_sof_bank_valid;
    ctx_next[CTX_CLASSES_LSB+:CLASS_W] = ms_sof_classes;
    if (ctx_from_shadow) begin
      ctx_next[CTX_THR_LSB+:THR_ALL_W] = sh_class_thr_q;
      ctx_next[CTX_TLOG2_LSB+:TLOG2_W] = sh_tile_log2_q;
      ctx_next[CTX_TILES_X_LSB+:TILES_X_W] = sh_tiles_x_q;
      ctx_next[CTX_TCOUNT_LSB+:TCOUNT_W] = chk_tcount_q;
      ctx_next[CTX_K_LSB+:5] = sh_persist_k_q;
      ctx_next[CTX_N_LSB+:5] = sh_persist_n_q;
      ctx_next[CTX_RMODE_LSB+:2] = sh_record_mode_q;
      ctx_next[CTX_TWIDTH_LSB+:8] = sh_trig_width_q;
    end else begin
      ctx_next[CTX_THR_LSB+:THR_ALL_W] = live_class_thr_q;
      ctx_next[CTX_TLOG2_LSB+:TLOG2_W] = live_tile_log2_q;
      ctx_next[CTX_TILES_X_LSB+:TILES_X_W] = live_tiles_x_q;
      ctx_next[CTX_TCOUNT_LSB+:TCOUNT_W] = live_tcount_q;
      ctx_next[CTX_K_LSB+:5] = live_persist_k_q;
      ctx_next[CTX_N_LSB+:5] = live_persist_n_q;
      ctx_next[CTX_RMODE_LSB+:2] = live_record_mode_q;
      ctx_next[CTX_TWIDTH_LSB+:8] = live_trig_width_q;
    end
    if (sof_inj_s1) begin
      ctx_next[CTX_TCOUNT_LSB+:TCOUNT_W] = inj_tiles_q;
    end
  end

  always @(posedge clk) begin
    if (sof_s1) begin
      ctx_s2 <= ctx_next;
    end
  end

  assign reg_ctx_valid  = ctx_valid_s2;
  assign reg_ctx        = ctx_s2;
  assign reg_apply_geom = ctx_geom_s2;

  // COMMANDS
  reg load_cmd_q;
  reg inj_cmd_q;
  reg hist_clr_q;
  reg ring_cfg_wr_q;
  reg swap_pend_q;
  reg ecc_arm_q;
  reg [15:0] ring_rd_q;

  wire apb_wr_ring_cfg = apb_wr & ((apb_addr == REG_RING_BASE) | (apb_addr == REG_RING_SIZE));
  wire apb_wr_ecc_inj = apb_wr & (apb_addr == REG_ECC_INJ);
  wire apb_wr_ring_rd = apb_wr & (apb_addr == REG_RING_RD);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_cmd_q    <= 1'b0;
      inj_cmd_q     <= 1'b0;
      hist_clr_q    <= 1'b0;
      ring_cfg_wr_q <= 1'b0;
    end else begin
      load_cmd_q    <= ctrl_bits[CTRL_LOAD];
      inj_cmd_q     <= ctrl_bits[CTRL_INJECT];
      hist_clr_q    <= ctrl_bits[CTRL_HIST_CLR];
      ring_cfg_wr_q <= apb_wr_ring_cfg;
    end
  end

  // A new request written at the edge that also ends its clear stays set.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      swap_pend_q <= 1'b0;
    end else if (ctrl_bits[CTRL_SWAP]) begin
      swap_pend_q <= 1'b1;
    end else if (ms_swap_taken) begin
      swap_pend_q <= 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecc_arm_q <= 1'b0;
    end else if (apb_wr_ecc_inj) begin
      ecc_arm_q <= apb_wvalue[ECC_INJ_ARM];
    end else if (ms_ecc_inj_done) begin
      ecc_arm_q <= 1'b0;
    end
  end

  // The read pointer clears at the write edge and the recorder's write
  // pointer one cycle later, with the configuration pulse.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_rd_q <= 16'd0;
    end else if (apb_wr_ring_cfg) begin
      ring_rd_q <= 16'd0;
    end else if (apb_wr_ring_rd) begin
      ring_rd_q <= apb_wvalue[15:0];
    end
  end

  assign reg_hist_clr       = hist_clr_q;
  assign reg_swap_pend      = swap_pend_q;
  assign reg_load_cmd       = load_cmd_q;
  assign reg_model_addr     = {model_addr_q, 4'd0};
  assign reg_model_len      = model_len_q;
  assign reg_scrub_interval = scrub_int_q;
  assign reg_ecc_inj_arm    = ecc_arm_q;
  assign reg_ecc_inj_double = ecc_double_q;
  assign reg_ecc_inj_bit_a  = ecc_bit_a_q;
  assign reg_ecc_inj_bit_b  = ecc_bit_b_q;
  assign reg_ecc_inj_word   = ecc_word_q;
  assign reg_inj_cmd        = inj_cmd_q;
  assign reg_inj_addr       = {inj_addr_q, 4'd0};
  assign reg_inj_frames     = inj_frames_q;
  assign reg_inj_tiles      = inj_tiles_q;
  assign reg_ring_base      = {ring_base_q, 8'd0};
  assign reg_ring_size      = ring_size_q;
  assign reg_ring_rd        = ring_rd_q;
  assign reg_ring_cfg_wr    = ring_cfg_wr_q;

  // INTERRUPTS
  // A source that fires at the edge of a W1C write keeps its bit. irq_o is
  // registered from the next-state values, so it follows IRQ_STATUS and
  // IRQ_ENABLE in the same cycle.
  reg [IRQ_W-1:0] irq_status_q;
  reg irq_q;
  reg [IRQ_W-1:0] irq_set;

  wire ecc_corr_seen = (sc_ecc_corr_cnt != {(LANE_W + 1) {1'b0}}) | ev_ecc_corr_scrub;
  wire ecc_uncorr_seen = (sc_ecc_uncorr_cnt != {(LANE_W + 1) {1'b0}}) | ev_ecc_uncorr_scrub;
  wire apb_wr_irq_status = apb_wr & (apb_addr == REG_IRQ_STATUS);
  wire apb_wr_irq_enable = apb_wr & (apb_addr == REG_IRQ_ENABLE);
  wire [IRQ_W-1:0] irq_clear = apb_wr_irq_status ? apb_wbits[IRQ_W-1:0] : {IRQ_W{1'b0}};
  wire [IRQ_W-1:0] irq_status_next = (irq_status_q & ~irq_clear) | irq_set;
  wire [IRQ_W-1:0] irq_enable_next = apb_wr_irq_enable ? apb_wvalue[IRQ_W-1:0] : irq_enable_q;

  always @(*) begin
    irq_set                 = {IRQ_W{1'b0}};
    irq_set[IRQ_TRIGGER]    = ev_trigger;
    irq_set[IRQ_DECISION]   = ev_decision;
    irq_set[IRQ_REC_DONE]   = ev_rec_written;
    irq_set[IRQ_REC_OVF]    = ev_rec_overflow;
    irq_set[IRQ_REC_ERR]    = ev_rec_failed;
    irq_set[IRQ_LOAD_DONE]  = ev_load_ok;
    irq_set[IRQ_LOAD_ERR]   = ev_load_err;
    irq_set[IRQ_ECC_CORR]   = ecc_corr_seen;
    irq_set[IRQ_ECC_UNCORR] = ecc_uncorr_seen;
    irq_set[IRQ_APPLY_ERR]  = apply_bad;
    irq_set[IRQ_DISCARD]    = ev_short | ev_long | ev_missing;
    irq_set[IRQ_INJ_DONE]   = ev_inj_done;
    irq_set[IRQ_INJ_ERR]    = ev_inj_err;
    irq_set[IRQ_SWAP]       = ev_swap;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= {IRQ_W{1'b0}};
      irq_q        <= 1'b0;
    end else begin
      irq_status_q <= irq_status_next;
      irq_q        <= |(irq_status_next & irq_enable_next);
    end
  end

  assign irq_o = irq_q;

  // COUNTERS
  reg [CNT_COUNT*CNT_INC_W-1:0] cnt_inc;
  wire [CNT_COUNT*32-1:0] cnt_value;
  wire [CNT_INC_W-1:0] ecc_corr_inc = {1'b0, sc_ecc_corr_cnt} + {{(CNT_INC_W - 1) {1'b0}},
                                                                    ev_ecc_corr_scrub};
  wire [CNT_INC_W-1:0] ecc_uncorr_inc = {1'b0, sc_ecc_uncorr_cnt} + {{(CNT_INC_W - 1) {1'b0}},
                                                                        ev_ecc_uncorr_scrub};

  always @(*) begin
    cnt_inc = {(CNT_COUNT * CNT_INC_W) {1'b0}};
    cnt_inc[CI_ACCEPTED*CNT_INC_W] = ev_accept;
    cnt_inc[CI_SHORT*CNT_INC_W] = ev_short;
    cnt_inc[CI_LONG*CNT_INC_W] = ev_long;
    cnt_inc[CI_MISSING*CNT_INC_W] = ev_missing;
    cnt_inc[CI_STRAY*CNT_INC_W] = ev_stray;
    cnt_inc[CI_INJ_DROP*CNT_INC_W] = ev_inj_drop;
    cnt_inc[CI_APPLY_REF*CNT_INC_W] = apply_bad;
    cnt_inc[CI_TRIGGERS*CNT_INC_W] = ev_trigger;
    cnt_inc[CI_REC_MADE*CNT_INC_W] = ev_rec_made;
    cnt_inc[CI_REC_WRITTEN*CNT_INC_W] = ev_rec_written;
    cnt_inc[CI_REC_OVERFLOW*CNT_INC_W] = ev_rec_overflow;
    cnt_inc[CI_REC_FAILED*CNT_INC_W] = ev_rec_failed;
    cnt_inc[CI_ECC_CORR*CNT_INC_W+:CNT_INC_W] = ecc_corr_inc;
    cnt_inc[CI_ECC_UNCORR*CNT_INC_W+:CNT_INC_W] = ecc_uncorr_inc;
    cnt_inc[CI_LOADS_OK*CNT_INC_W] = ev_load_ok;
    cnt_inc[CI_LOADS_ERR*CNT_INC_W] = ev_load_err;
    cnt_inc[CI_INJECTED*CNT_INC_W] = ev_inj_frame;
    cnt_inc[CI_DECIDED*CNT_INC_W] = ev_decision;
  end

  // The clear loads CNT_REC_MADE with the records still in flight.
  hbd_regs_counters #(
      .COUNTERS  (CNT_COUNT),
      .INC_W     (CNT_INC_W),
      .LOAD_INDEX(CI_REC_MADE)
  ) u_counters (
      .clk           (clk),
      .rst_n         (rst_n),
      .cnt_clear     (ctrl_bits[CTRL_CNT_CLR]),
      .cnt_load_value({27'd0, rec_inflight}),
      .cnt_inc       (cnt_inc),
      .cnt_value     (cnt_value)
  );

  // READ DECODE
  wire [CNT_IDX_W-1:0] cnt_index = apb_addr[CNT_IDX_W+1:2];
  wire cnt_hit = (apb_addr >= REG_CNT_ACCEPTED) & (apb_addr <= REG_CNT_DECIDED);
  wire [31:0] status_value = {
    14'd0,
    ms_bank_corrupt,
    1'b0,
    ms_bank1_state,
    1'b0,
    ms_bank0_state,
    1'b0,
    rec_busy,
    ing_in_frame,
    inj_active,
    ms_load_busy,
    ing_hist_pend,
    swap_pend_q,
    apply_pend_q
  };

  always @(*) begin
    dec_rdata    = 32'd0;
    dec_mapped   = 1'b1;
    dec_writable = 1'b0;
    case (apb_addr)
      REG_ID: dec_rdata = HBD_ID_VALUE;
      REG_BUILD0: dec_rdata = BUILD0_VALUE;
      REG_BUILD1: dec_rdata = BUILD1_VALUE;
      REG_CTRL: dec_writable = 1'b1;
      REG_STATUS: dec_rdata = status_value;
      REG_IRQ_STATUS: begin
        dec_rdata[IRQ_W-1:0] = irq_status_q;
        dec_writable = 1'b1;
      end
      REG_IRQ_ENABLE: begin
        dec_rdata[IRQ_W-1:0] = irq_enable_q;
        dec_writable = 1'b1;
      end
      REG_LOAD_STATUS: begin
        dec_rdata[LOAD_ERR_LSB+:4] = ms_load_err_code;
        dec_rdata[LOAD_BANK_BIT]   = ms_load_bank;
      end
      REG_INJ_STATUS: begin
        dec_rdata[INJ_DONE_LSB+:16] = inj_frames_done;
        dec_rdata[INJ_ERR_BIT] = inj_error;
      end
      REG_FRAME_NUM: dec_rdata = frame_num_q;
      REG_MODEL_ID0: dec_rdata = ms_model_id0;
      REG_MODEL_ID1: dec_rdata = ms_model_id1;

      // shadowed set, read back as written
      REG_FRAME_W: begin
        dec_rdata[DIM_W-1:0] = sh_frame_w_q;
        dec_writable = 1'b1;
      end
      REG_FRAME_H: begin
        dec_rdata[DIM_W-1:0] = sh_frame_h_q;
        dec_writable = 1'b1;
      end
      REG_TILE_LOG2: begin
        dec_rdata[TLOG2_W-1:0] = sh_tile_log2_q;
        dec_writable = 1'b1;
      end
      REG_GRID_X0: begin
        dec_rdata[DIM_W-1:0] = sh_grid_x0_q;
        dec_writable = 1'b1;
      end
      REG_GRID_Y0: begin
        dec_rdata[DIM_W-1:0] = sh_grid_y0_q;
        dec_writable = 1'b1;
      end
      REG_TILES_X: begin
        dec_rdata[TILES_X_W-1:0] = sh_tiles_x_q;
        dec_writable = 1'b1;
      end
      REG_TILES_Y: begin
        dec_rdata[TILES_Y_W-1:0] = sh_tiles_y_q;
        dec_writable = 1'b1;
      end
      REG_PEDESTAL: begin
        dec_rdata[15:0] = sh_pedestal_q;
        dec_writable = 1'b1;
      end
      REG_SAT_LEVEL: begin
        dec_rdata[15:0] = sh_sat_level_q;
        dec_writable = 1'b1;
      end
      REG_BRIGHT_THR: begin
        dec_rdata[15:0] = sh_bright_thr_q;
        dec_writable = 1'b1;
      end
      REG_CLASS_THR0: begin
        dec_rdata = sh_class_thr_q[0*THR_W+:THR_W];
        dec_writable = 1'b1;
      end
      REG_CLASS_THR1: begin
        dec_rdata = sh_class_thr_q[1*THR_W+:THR_W];
        dec_writable = 1'b1;
      end
      REG_CLASS_THR2: begin
        dec_rdata = sh_class_thr_q[2*THR_W+:THR_W];
        dec_writable = 1'b1;
      end
      REG_CLASS_THR3: begin
        dec_rdata = sh_class_thr_q[3*THR_W+:THR_W];
        dec_writable = 1'b1;
      end
      REG_PERSIST: begin
        dec_rdata[PERSIST_K_LSB+:5] = sh_persist_k_q;
        dec_rdata[PERSIST_N_LSB+:5] = sh_persist_n_q;
        dec_writable = 1'b1;
      end
      REG_RECORD_MODE: begin
        dec_rdata[1:0] = sh_record_mode_q;
        dec_writable   = 1'b1;
      end
      REG_TRIG_WIDTH: begin
        dec_rdata[7:0] = sh_trig_width_q;
        dec_writable   = 1'b1;
      end

      // live copies, read only
      REG_FRAME_W + REG_LIVE_OFS: dec_rdata[DIM_W-1:0] = live_frame_w_q;
      REG_FRAME_H + REG_LIVE_OFS: dec_rdata[DIM_W-1:0] = live_frame_h_q;
      REG_TILE_LOG2 + REG_LIVE_OFS: dec_rdata[TLOG2_W-1:0] = live_tile_log2_q;
      REG_GRID_X0 + REG_LIVE_OFS: dec_rdata[DIM_W-1:0] = live_grid_x0_q;
      REG_GRID_Y0 + REG_LIVE_OFS: dec_rdata[DIM_W-1:0] = live_grid_y0_q;
      REG_TILES_X + REG_LIVE_OFS: dec_rdata[TILES_X_W-1:0] = live_tiles_x_q;
      REG_TILES_Y + REG_LIVE_OFS: dec_rdata[TILES_Y_W-1:0] = live_tiles_y_q;
      REG_PEDESTAL + REG_LIVE_OFS: dec_rdata[15:0] = live_pedestal_q;
      REG_SAT_LEVEL + REG_LIVE_OFS: dec_rdata[15:0] = live_sat_level_q;
      REG_BRIGHT_THR + REG_LIVE_OFS: dec_rdata[15:0] = live_bright_thr_q;
      REG_CLASS_THR0 + REG_LIVE_OFS: dec_rdata = live_class_thr_q[0*THR_W+:THR_W];
      REG_CLASS_THR1 + REG_LIVE_OFS: dec_rdata = live_class_thr_q[1*THR_W+:THR_W];
      REG_CLASS_THR2 + REG_LIVE_OFS: dec_rdata = live_class_thr_q[2*THR_W+:THR_W];
      REG_CLASS_THR3 + REG_LIVE_OFS: dec_rdata = live_class_thr_q[3*THR_W+:THR_W];
      REG_PERSIST + REG_LIVE_OFS: begin
        dec_rdata[PERSIST_K_LSB+:5] = live_persist_k_q;
        dec_rdata[PERSIST_N_LSB+:5] = live_persist_n_q;
      end
      REG_RECORD_MODE + REG_LIVE_OFS: dec_rdata[1:0] = live_record_mode_q;
      REG_TRIG_WIDTH + REG_LIVE_OFS: dec_rdata[7:0] = live_trig_width_q;

      // immediate registers
      REG_MODEL_ADDR: begin
        dec_rdata[31:4] = model_addr_q;
        dec_writable = 1'b1;
      end
      REG_MODEL_LEN: begin
        dec_rdata = model_len_q;
        dec_writable = 1'b1;
      end
      REG_SCRUB_INT: begin
        dec_rdata[23:0] = scrub_int_q;
        dec_writable = 1'b1;
      end
      REG_ECC_INJ: begin
        dec_rdata[ECC_INJ_A_LSB+:6] = ecc_bit_a_q;
        dec_rdata[ECC_INJ_B_LSB+:6] = ecc_bit_b_q;
        dec_rdata[ECC_INJ_ARM] = ecc_arm_q;
        dec_rdata[ECC_INJ_DOUBLE] = ecc_double_q;
        dec_writable = 1'b1;
      end
      REG_ECC_INJ_WORD: begin
        dec_rdata[23:0] = ecc_word_q;
        dec_writable = 1'b1;
      end
      REG_RING_BASE: begin
        dec_rdata[31:8] = ring_base_q;
        dec_writable = 1'b1;
      end
      REG_RING_SIZE: begin
        dec_rdata[15:0] = ring_size_q;
        dec_writable = 1'b1;
      end
      REG_RING_WR: dec_rdata[15:0] = rec_ring_wr;
      REG_RING_RD: begin
        dec_rdata[15:0] = ring_rd_q;
        dec_writable = 1'b1;
      end
      REG_INJ_ADDR: begin
        dec_rdata[31:4] = inj_addr_q;
        dec_writable = 1'b1;
      end
      REG_INJ_FRAMES: begin
        dec_rdata[15:0] = inj_frames_q;
        dec_writable = 1'b1;
      end
      REG_INJ_TILES: begin
        dec_rdata[TCOUNT_W-1:0] = inj_tiles_q;
        dec_writable = 1'b1;
      end
      REG_TS_LOAD_LO: begin
        dec_rdata = ts_load_lo_q;
        dec_writable = 1'b1;
      end
      REG_TS_LOAD_HI: begin
        dec_rdata = ts_load_hi_q;
        dec_writable = 1'b1;
      end
      REG_TS_LO: dec_rdata = ts_q[31:0];
      REG_TS_HI: dec_rdata = ts_hi_q;
      REG_REC_INFLIGHT: dec_rdata[4:0] = rec_inflight;
      default: begin
        if (cnt_hit) begin
          dec_rdata = cnt_value[cnt_index*32+:32];
        end else begin
          dec_mapped = 1'b0;
        end
      end
    endcase
  end

endmodule
