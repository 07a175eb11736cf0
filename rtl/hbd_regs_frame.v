// Shadowed frame set, its check and apply, timestamp, frame number and frame context.
module hbd_regs_frame #(
    parameter PIXEL_W  = 16,
    parameter TILE_MAX = 512,
    parameter LANES    = 16,
    parameter TREES    = 256,
    parameter DEPTH    = 6
) (
    clk,
    rst_n,
    apb_addr,
    apb_wr,
    apb_wvalue,
    apb_rd_setup,
    ctrl_bits,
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
    ev_inj_drop,
    inj_tiles,
    reg_ctx_valid,
    reg_ctx,
    reg_apply_geom,
    apply_pend,
    apply_bad,
    frame_rdata,
    frame_mapped,
    frame_writable
);

  /* verilator lint_off UNUSEDPARAM */  // shared includes, each unit uses a subset
  `include "hbd_params.vh"
  `include "hbd_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input clk;
  input rst_n;

  // REGISTER ACCESS
  input [11:0] apb_addr;
  input apb_wr;
  input [31:0] apb_wvalue;
  input apb_rd_setup;
  /* verilator lint_off UNUSEDSIGNAL */
  input [31:0] ctrl_bits;  // APPLY and TS_LOAD are used here
  /* verilator lint_on UNUSEDSIGNAL */
  output reg [31:0] frame_rdata;
  output reg frame_mapped;
  output reg frame_writable;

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
  input ev_inj_drop;
  input [TCOUNT_W-1:0] inj_tiles;  // tile count of an injected frame

  // APPLY RESULTS
  output reg_apply_geom;
  output apply_pend;
  output apply_bad;

  localparam integer THR_ALL_W = CLASSES * THR_W;
  localparam integer TS_W = 64;

  wire apb_wr_shadow = apb_wr & (apb_addr >= REG_FRAME_W) & (apb_addr <= REG_TRIG_WIDTH);
  wire apb_rd_ts_lo = apb_rd_setup & (apb_addr == REG_TS_LO);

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
  wire apply_late_bad = apply_late_q & ~chk_ok_q;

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
      ts_load_lo_q <= 32'd0;
      ts_load_hi_q <= 32'd0;
    end else if (apb_wr && apb_addr == REG_TS_LOAD_LO) begin
      ts_load_lo_q <= apb_wvalue;
    end else if (apb_wr && apb_addr == REG_TS_LOAD_HI) begin
      ts_load_hi_q <= apb_wvalue;
    end
  end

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
      ctx_next[CTX_TCOUNT_LSB+:TCOUNT_W] = inj_tiles;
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

  assign apply_pend     = apply_pend_q;

  // APPLY REFUSAL
  // A refusal is held one cycle so that it reaches the counter and
  // IRQ_STATUS at the same edge as the other events of the tuser beat. A late
  // apply is already one cycle behind and goes straight through.
  reg apply_now_bad_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apply_now_bad_q <= 1'b0;
    end else begin
      apply_now_bad_q <= apply_now & ~chk_ok_q;
    end
  end

  assign apply_bad = apply_now_bad_q | apply_late_bad;

  // READ DECODE
  always @(*) begin
    frame_rdata    = 32'd0;
    frame_mapped   = 1'b1;
    frame_writable = 1'b0;
    case (apb_addr)
      REG_FRAME_NUM: frame_rdata = frame_num_q;

      // shadowed set, read back as written
      REG_FRAME_W: begin
        frame_rdata[DIM_W-1:0] = sh_frame_w_q;
        frame_writable = 1'b1;
      end
      REG_FRAME_H: begin
        frame_rdata[DIM_W-1:0] = sh_frame_h_q;
        frame_writable = 1'b1;
      end
      REG_TILE_LOG2: begin
        frame_rdata[TLOG2_W-1:0] = sh_tile_log2_q;
        frame_writable = 1'b1;
      end
      REG_GRID_X0: begin
        frame_rdata[DIM_W-1:0] = sh_grid_x0_q;
        frame_writable = 1'b1;
      end
      REG_GRID_Y0: begin
        frame_rdata[DIM_W-1:0] = sh_grid_y0_q;
        frame_writable = 1'b1;
      end
      REG_TILES_X: begin
        frame_rdata[TILES_X_W-1:0] = sh_tiles_x_q;
        frame_writable = 1'b1;
      end
      REG_TILES_Y: begin
        frame_rdata[TILES_Y_W-1:0] = sh_tiles_y_q;
        frame_writable = 1'b1;
      end
      REG_PEDESTAL: begin
        frame_rdata[15:0] = sh_pedestal_q;
        frame_writable = 1'b1;
      end
      REG_SAT_LEVEL: begin
        frame_rdata[15:0] = sh_sat_level_q;
        frame_writable = 1'b1;
      end
      REG_BRIGHT_THR: begin
        frame_rdata[15:0] = sh_bright_thr_q;
        frame_writable = 1'b1;
      end
      REG_CLASS_THR0: begin
        frame_rdata = sh_class_thr_q[0*THR_W+:THR_W];
        frame_writable = 1'b1;
      end
      REG_CLASS_THR1: begin
        frame_rdata = sh_class_thr_q[1*THR_W+:THR_W];
        frame_writable = 1'b1;
      end
      REG_CLASS_THR2: begin
        frame_rdata = sh_class_thr_q[2*THR_W+:THR_W];
        frame_writable = 1'b1;
      end
      REG_CLASS_THR3: begin
        frame_rdata = sh_class_thr_q[3*THR_W+:THR_W];
        frame_writable = 1'b1;
      end
      REG_PERSIST: begin
        frame_rdata[PERSIST_K_LSB+:5] = sh_persist_k_q;
        frame_rdata[PERSIST_N_LSB+:5] = sh_persist_n_q;
        frame_writable = 1'b1;
      end
      REG_RECORD_MODE: begin
        frame_rdata[1:0] = sh_record_mode_q;
        frame_writable   = 1'b1;
      end
      REG_TRIG_WIDTH: begin
        frame_rdata[7:0] = sh_trig_width_q;
        frame_writable   = 1'b1;
      end

      // live copies, read only
      REG_FRAME_W + REG_LIVE_OFS: frame_rdata[DIM_W-1:0] = live_frame_w_q;
      REG_FRAME_H + REG_LIVE_OFS: frame_rdata[DIM_W-1:0] = live_frame_h_q;
      REG_TILE_LOG2 + REG_LIVE_OFS: frame_rdata[TLOG2_W-1:0] = live_tile_log2_q;
      REG_GRID_X0 + REG_LIVE_OFS: frame_rdata[DIM_W-1:0] = live_grid_x0_q;
      REG_GRID_Y0 + REG_LIVE_OFS: frame_rdata[DIM_W-1:0] = live_grid_y0_q;
      REG_TILES_X + REG_LIVE_OFS: frame_rdata[TILES_X_W-1:0] = live_tiles_x_q;
      REG_TILES_Y + REG_LIVE_OFS: frame_rdata[TILES_Y_W-1:0] = live_tiles_y_q;
      REG_PEDESTAL + REG_LIVE_OFS: frame_rdata[15:0] = live_pedestal_q;
      REG_SAT_LEVEL + REG_LIVE_OFS: frame_rdata[15:0] = live_sat_level_q;
      REG_BRIGHT_THR + REG_LIVE_OFS: frame_rdata[15:0] = live_bright_thr_q;
      REG_CLASS_THR0 + REG_LIVE_OFS: frame_rdata = live_class_thr_q[0*THR_W+:THR_W];
      REG_CLASS_THR1 + REG_LIVE_OFS: frame_rdata = live_class_thr_q[1*THR_W+:THR_W];
      REG_CLASS_THR2 + REG_LIVE_OFS: frame_rdata = live_class_thr_q[2*THR_W+:THR_W];
      REG_CLASS_THR3 + REG_LIVE_OFS: frame_rdata = live_class_thr_q[3*THR_W+:THR_W];
      REG_PERSIST + REG_LIVE_OFS: begin
        frame_rdata[PERSIST_K_LSB+:5] = live_persist_k_q;
        frame_rdata[PERSIST_N_LSB+:5] = live_persist_n_q;
      end
      REG_RECORD_MODE + REG_LIVE_OFS: frame_rdata[1:0] = live_record_mode_q;
      REG_TRIG_WIDTH + REG_LIVE_OFS: frame_rdata[7:0] = live_trig_width_q;

      // timestamp
      REG_TS_LOAD_LO: begin
        frame_rdata = ts_load_lo_q;
        frame_writable = 1'b1;
      end
      REG_TS_LOAD_HI: begin
        frame_rdata = ts_load_hi_q;
        frame_writable = 1'b1;
      end
      REG_TS_LO: frame_rdata = ts_q[31:0];
      REG_TS_HI: frame_rdata = ts_hi_q;
      default:   frame_mapped = 1'b0;
    endcase
  end

endmodule
