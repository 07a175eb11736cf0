// Record assembly, record buffer, ring pointers and AXI4 write master.
module hbd_recorder #(
    parameter PIXEL_W  = 16,
    parameter TILE_MAX = 512,
    parameter LANES    = 16,
    parameter TREES    = 256,
    parameter DEPTH    = 6
) (
    clk,
    rst_n,
    er_valid,
    er_kind,
    er_data,
    reg_ring_base,
    reg_ring_size,
    reg_ring_rd,
    reg_ring_cfg_wr,
    rec_ring_wr,
    rec_free,
    rec_inflight,
    rec_busy,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_awid,
    m_axi_awcache,
    m_axi_awprot,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_bvalid,
    m_axi_bready,
    m_axi_bresp,
    m_axi_bid,
    ev_rec_made,
    ev_rec_written,
    ev_rec_overflow,
    ev_rec_failed
);

  /* verilator lint_off UNUSEDPARAM */  // shared include, each unit uses a subset
  `include "hbd_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  input clk;
  input rst_n;

  // RESULTS
  input er_valid;
  input er_kind;
  input [ER_W-1:0] er_data;

  // RING
  /* verilator lint_off UNUSEDSIGNAL */
  input [31:0] reg_ring_base;  // 256-byte aligned, bits 7:0 read as zero
  /* verilator lint_on UNUSEDSIGNAL */
  input [15:0] reg_ring_size;
  input [15:0] reg_ring_rd;
  input reg_ring_cfg_wr;
  output [15:0] rec_ring_wr;
  output [4:0] rec_free;
  output [4:0] rec_inflight;
  output rec_busy;

  // AXI WRITE MASTER
  output m_axi_awvalid;
  input m_axi_awready;
  output [AXI_AW-1:0] m_axi_awaddr;
  output [7:0] m_axi_awlen;
  output [2:0] m_axi_awsize;
  output [1:0] m_axi_awburst;
  output [AXI_IDW-1:0] m_axi_awid;
  output [3:0] m_axi_awcache;
  output [2:0] m_axi_awprot;
  output m_axi_wvalid;
  input m_axi_wready;
  output [AXI_DW-1:0] m_axi_wdata;
  output [AXI_DW/8-1:0] m_axi_wstrb;
  output m_axi_wlast;
  input m_axi_bvalid;
  output m_axi_bready;
  input [1:0] m_axi_bresp;
  /* verilator lint_off UNUSEDSIGNAL */
  input [AXI_IDW-1:0] m_axi_bid;  // one ID, so the response ID is not checked
  /* verilator lint_on UNUSEDSIGNAL */

  // EVENTS
  output ev_rec_made;
  output ev_rec_written;
  output ev_rec_overflow;
  output ev_rec_failed;

  // BUFFER GEOMETRY
  // Beats 12 to 15 of a record are always zero and are not stored. The
  // stored beats alternate between two memories, so a record is written in
  // six cycles and the writer keeps up with a frame result that follows a
  // tile result in the next cycle.
  localparam integer STORED_BEATS = 12;
  localparam integer BANK_WORDS = STORED_BEATS / 2;
  localparam integer BUF_WORDS = REC_BUF * BANK_WORDS;
  localparam integer BUF_AW = $clog2(BUF_WORDS);
  localparam integer BUF_SLOT_W = $clog2(REC_BUF);
  localparam integer OCC_W = 5;
  localparam integer STG_W = ER_RMODE_LSB;  // every result field below the record mode
  localparam integer REC_BEAT_W = AXI_DW;
  localparam integer WORD_K_W = 3;
  localparam integer BEAT_IDX_W = 4;

  localparam integer SLOT_LAST_I = REC_BUF - 1;
  localparam integer WORD_K_LAST_I = BANK_WORDS - 1;
  localparam integer BEAT_LAST_I = REC_BEATS - 1;
  localparam integer PREFETCH_END_I = STORED_BEATS - 2;

  localparam [BUF_SLOT_W-1:0] SLOT_LAST = SLOT_LAST_I[BUF_SLOT_W-1:0];
  localparam [OCC_W-1:0] OCC_FULL = REC_BUF[OCC_W-1:0];
  localparam [WORD_K_W-1:0] WORD_K_LAST = WORD_K_LAST_I[WORD_K_W-1:0];
  localparam [BEAT_IDX_W-1:0] BEAT_LAST = BEAT_LAST_I[BEAT_IDX_W-1:0];
  localparam [BEAT_IDX_W-1:0] BEAT_STORED = STORED_BEATS[BEAT_IDX_W-1:0];
  localparam [BEAT_IDX_W-1:0] BEAT_PREFETCH_END = PREFETCH_END_I[BEAT_IDX_W-1:0];
  localparam [7:0] AXI_LEN = BEAT_LAST_I[7:0];
  localparam [7:0] TYPE_TILE = 8'd1;
  localparam [7:0] TYPE_FRAME = 8'd2;
  localparam [1:0] RESP_OKAY = 2'b00;

  // AXI states
  localparam [1:0] AX_IDLE = 2'd0;
  localparam [1:0] AX_BURST = 2'd1;
  localparam [1:0] AX_RESP = 2'd2;

  // RECORD SELECTION
  wire [1:0] er_rmode = er_data[ER_RMODE_LSB+:2];
  wire [7:0] er_flags = er_data[ER_FLAGS_LSB+:8];
  wire [1:0] er_mode = (er_flags[RF_INJECTED] && (er_rmode == RMODE_TRIG)) ? RMODE_FRAME : er_rmode;
  wire er_wants = er_valid & ((er_kind == ER_TILE) ? (er_mode == RMODE_TILE) :
      ((er_mode != RMODE_TRIG) | er_flags[RF_TRIGGER]));

  // ROOM
  // The ring holds RING_SIZE - 1 records. ring_space counts the slots
  // between the write pointer and the read pointer, and every buffered
  // record already has one of them.
  reg [15:0] ring_wr_q;
  reg [OCC_W-1:0] occ_q;
  reg [1:0] stg_valid_q;
  reg stg_head_q;
  reg stg_tail_q;
  reg [WORD_K_W-1:0] wr_k_q;

  // The register block clears RING_RD at the write edge of RING_BASE or
  // RING_SIZE and pulses reg_ring_cfg_wr in the next cycle, so the write
  // pointer reads as 0 during the pulse too.
  wire [15:0] ring_wr_now = reg_ring_cfg_wr ? 16'd0 : ring_wr_q;
  wire [16:0] ring_gap = {1'b0, reg_ring_rd} + {1'b0, ~ring_wr_now};  // rd - wr - 1 + 2^16
  wire [15:0] ring_space = ring_gap[16] ? ring_gap[15:0] : (ring_gap[15:0] + reg_ring_size);
  wire ring_room = (reg_ring_size != 16'd0) & (ring_space > {{(16 - OCC_W) {1'b0}}, occ_q});
  wire buf_room = (occ_q != OCC_FULL);
  wire wr_busy = stg_valid_q[stg_head_q];
  wire wr_last = wr_busy & (wr_k_q == WORD_K_LAST);
  wire stg_room = ~stg_valid_q[stg_tail_q] | (wr_last & (stg_head_q == stg_tail_q));
  wire er_accept = er_wants & ring_room & buf_room & stg_room;

  // MADE AND DROPPED
  // Events are registered, and the in-flight count moves at the edge that
  // ends each event cycle, so the counters and REC_INFLIGHT agree in every
  // cycle.
  reg mk_q;
  reg mk_drop_q;
  reg b_ok_q;
  reg b_fail_q;
  reg [OCC_W-1:0] used_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mk_q      <= 1'b0;
      mk_drop_q <= 1'b0;
    end else begin
      mk_q      <= er_wants;
      mk_drop_q <= er_wants & ~er_accept;
    end
  end

  wire mk_keep = mk_q & ~mk_drop_q;
  wire b_done_q = b_ok_q | b_fail_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_q <= {OCC_W{1'b0}};
    end else if (mk_keep && !b_done_q) begin
      used_q <= used_q + 1'b1;
    end else if (b_done_q && !mk_keep) begin
      used_q <= used_q - 1'b1;
    end
  end

  assign ev_rec_made     = mk_q;
  assign ev_rec_overflow = mk_q & mk_drop_q;
  assign ev_rec_written  = b_ok_q;
  assign ev_rec_failed   = b_fail_q;
  assign rec_inflight    = used_q;

  // STAGING
  reg [STG_W-1:0] stg_data_q[0:1];
  reg [1:0] stg_kind_q;
  reg [BUF_SLOT_W-1:0] stg_slot_q[0:1];
  reg [BUF_SLOT_W-1:0] buf_tail_q;

  always @(posedge clk) begin
    if (er_accept) begin
      stg_data_q[stg_tail_q] <= er_data[STG_W-1:0];
      stg_kind_q[stg_tail_q] <= er_kind;
      stg_slot_q[stg_tail_q] <= buf_tail_q;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stg_valid_q <= 2'b00;
      stg_head_q  <= 1'b0;
      stg_tail_q  <= 1'b0;
      buf_tail_q  <= {BUF_SLOT_W{1'b0}};
      wr_k_q      <= {WORD_K_W{1'b0}};
    end else begin
      if (wr_busy) begin
        if (wr_last) begin
          stg_valid_q[stg_head_q] <= 1'b0;
          stg_head_q <= ~stg_head_q;
          wr_k_q <= {WORD_K_W{1'b0}};
        end else begin
          wr_k_q <= wr_k_q + 1'b1;
        end
      end
      if (er_accept) begin
        stg_valid_q[stg_tail_q] <= 1'b1;
        stg_tail_q <= ~stg_tail_q;
        buf_tail_q <= (buf_tail_q == SLOT_LAST) ? {BUF_SLOT_W{1'b0}} : buf_tail_q + 1'b1;
      end
    end
  end

  // RECORD LAYOUT
  wire [STG_W-1:0] fmt_data = stg_data_q[stg_head_q];
  wire fmt_frame = (stg_kind_q[stg_head_q] == ER_FRAME);
  reg [STORED_BEATS*REC_BEAT_W-1:0] fmt_beats;
  reg [31:0] fmt_word0;
  reg [31:0] fmt_word5;
  reg [31:0] fmt_word7;
  integer c;
  integer f;

  always @(*) begin
    fmt_word0 = 32'd0;
    fmt_word0[7:0] = fmt_frame ? TYPE_FRAME : TYPE_TILE;
    fmt_word0[15:8] = fmt_data[ER_FLAGS_LSB+:8];
    fmt_word0[21:16] = fmt_data[ER_TILE_LSB+:TILE_IDX_W];
    fmt_word0[25:24] = fmt_data[ER_CLASS_LSB+:CLASS_W];

    fmt_word5 = 32'd0;
    fmt_word5[6:0] = fmt_data[ER_TCOUNT_LSB+:TCOUNT_W];
    fmt_word5[8] = fmt_data[ER_BANK];

    fmt_word7 = 32'd0;
    if (fmt_frame) begin
      fmt_word7[PERSIST_W-1:0] = fmt_data[ER_PHIST_LSB+:PERSIST_W];
    end

    fmt_beats = {(STORED_BEATS * REC_BEAT_W) {1'b0}};
    fmt_beats[0*32+:32] = fmt_word0;
    fmt_beats[1*32+:32] = fmt_data[ER_FRAME_LSB+:32];
    fmt_beats[2*32+:64] = fmt_data[ER_TS_LSB+:64];
    fmt_beats[4*32+:32] = fmt_data[ER_MODEL_LSB+:32];
    fmt_beats[5*32+:32] = fmt_word5;
    fmt_beats[6*32+:32] = fmt_data[ER_FFLAGS_LSB+:FEATURES];
    fmt_beats[7*32+:32] = fmt_word7;
    for (c = 0; c < CLASSES; c = c + 1) begin
      fmt_beats[(8+c)*32+:32] = {
        {(32 - SCORE_W) {fmt_data[ER_SCORE_LSB+c*SCORE_W+SCORE_W-1]}},
        fmt_data[ER_SCORE_LSB+c*SCORE_W+:SCORE_W]
      };
    end
    for (f = 0; f < FEATURES; f = f + 1) begin
      fmt_beats[(16+f)*32+:32] = {
        {(32 - FEAT_W) {fmt_data[ER_VEC_LSB+f*FEAT_W+FEAT_W-1]}},
        fmt_data[ER_VEC_LSB+f*FEAT_W+:FEAT_W]
      };
    end
  end

  // BUFFER WRITE
  wire [BUF_SLOT_W-1:0] wr_slot = stg_slot_q[stg_head_q];
  wire [BUF_AW-1:0] wr_base = {wr_slot, 2'b00} + {1'b0, wr_slot, 1'b0};
  wire [BUF_AW-1:0] wr_addr = wr_base + {{(BUF_AW - WORD_K_W) {1'b0}}, wr_k_q};
  wire [REC_BEAT_W-1:0] wr_even = fmt_beats[{wr_k_q, 1'b0}*REC_BEAT_W+:REC_BEAT_W];
  wire [REC_BEAT_W-1:0] wr_odd = fmt_beats[{wr_k_q, 1'b1}*REC_BEAT_W+:REC_BEAT_W];

  // DRAIN
  reg [1:0] ax_state_q;
  reg [BUF_SLOT_W-1:0] buf_head_q;
  reg [OCC_W-1:0] ready_q;
  reg aw_pend_q;
  reg w_pend_q;
  reg [BEAT_IDX_W-1:0] w_beat_q;
  reg [BUF_AW-1:0] rd_base_q;
  reg [AXI_AW-1:0] awaddr_q;

  wire ax_start = (ax_state_q == AX_IDLE) & (ready_q != {OCC_W{1'b0}});
  wire aw_hs = aw_pend_q & m_axi_awready;
  wire w_hs = w_pend_q & m_axi_wready;
  wire w_last = (w_beat_q == BEAT_LAST);
  wire b_hs = (ax_state_q == AX_RESP) & m_axi_bvalid;
  wire b_okay = (m_axi_bresp == RESP_OKAY);
  wire aw_pend_next = aw_pend_q & ~aw_hs;
  wire w_pend_next = w_pend_q & ~(w_hs & w_last);
  wire [BUF_AW-1:0] head_base = {buf_head_q, 2'b00} + {1'b0, buf_head_q, 1'b0};
  wire [15:0] ring_wr_inc = ring_wr_q + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ax_state_q <= AX_IDLE;
      buf_head_q <= {BUF_SLOT_W{1'b0}};
      aw_pend_q  <= 1'b0;
      w_pend_q   <= 1'b0;
      w_beat_q   <= {BEAT_IDX_W{1'b0}};
      b_ok_q     <= 1'b0;
      b_fail_q   <= 1'b0;
    end else begin
      b_ok_q   <= b_hs & b_okay;
      b_fail_q <= b_hs & ~b_okay;
      case (ax_state_q)
        AX_IDLE: begin
          if (ax_start) begin
            ax_state_q <= AX_BURST;
            aw_pend_q  <= 1'b1;
            w_pend_q   <= 1'b1;
            w_beat_q   <= {BEAT_IDX_W{1'b0}};
          end
        end
        AX_BURST: begin
          aw_pend_q <= aw_pend_next;
          w_pend_q  <= w_pend_next;
          if (w_hs) begin
            w_beat_q <= w_beat_q + 1'b1;
          end
          if (!aw_pend_next && !w_pend_next) begin
            ax_state_q <= AX_RESP;
          end
        end
        AX_RESP: begin
          if (b_hs) begin
            ax_state_q <= AX_IDLE;
            buf_head_q <= (buf_head_q == SLOT_LAST) ? {BUF_SLOT_W{1'b0}} : buf_head_q + 1'b1;
          end
        end
        default: ax_state_q <= AX_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (ax_start) begin
      rd_base_q <= head_base;
      awaddr_q  <= {reg_ring_base[31:8] + {8'd0, ring_wr_now}, 8'd0};
    end
  end

  // Records fully in the buffer and not yet started
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= {OCC_W{1'b0}};
    end else if (wr_last && !ax_start) begin
      ready_q <= ready_q + 1'b1;
    end else if (ax_start && !wr_last) begin
      ready_q <= ready_q - 1'b1;
    end
  end

  // Buffered or being written, counted from acceptance
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occ_q <= {OCC_W{1'b0}};
    end else if (er_accept && !b_hs) begin
      occ_q <= occ_q + 1'b1;
    end else if (b_hs && !er_accept) begin
      occ_q <= occ_q - 1'b1;
    end
  end

  // A failed write leaves the pointer, so the next record reuses the slot.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_wr_q <= 16'd0;
    end else if (reg_ring_cfg_wr) begin
      ring_wr_q <= 16'd0;
    end else if (b_hs && b_okay) begin
      ring_wr_q <= (ring_wr_inc >= reg_ring_size) ? 16'd0 : ring_wr_inc;
    end
  end

  assign rec_ring_wr = ring_wr_now;
  assign rec_free    = OCC_FULL - occ_q;
  assign rec_busy    = (occ_q != {OCC_W{1'b0}}) | (used_q != {OCC_W{1'b0}});

  // BUFFER READ
  // Each memory holds its read data until its next read, so a beat waiting
  // for wready stays on the bus while the other memory fetches ahead.
  wire rd_ahead = w_hs & (w_beat_q < BEAT_PREFETCH_END);
  wire rd_even = ax_start | (rd_ahead & ~w_beat_q[0]);
  wire rd_odd = ax_start | (rd_ahead & w_beat_q[0]);
  wire [BUF_AW-1:0] rd_addr = ax_start ? head_base :
      (rd_base_q + {{(BUF_AW - BEAT_IDX_W + 1) {1'b0}}, w_beat_q[BEAT_IDX_W-1:1]} + 1'b1);
  wire [REC_BEAT_W-1:0] rd_even_data;
  wire [REC_BEAT_W-1:0] rd_odd_data;

  hbd_ram_1r1w #(
      .WORDS(BUF_WORDS),
      .WIDTH(REC_BEAT_W),
      .AW   (BUF_AW)
  ) u_buf_even (
      .clk  (clk),
      .we   (wr_busy),
      .waddr(wr_addr),
      .wdata(wr_even),
      .re   (rd_even),
      .raddr(rd_addr),
      .rdata(rd_even_data)
  );

  hbd_ram_1r1w #(
      .WORDS(BUF_WORDS),
      .WIDTH(REC_BEAT_W),
      .AW   (BUF_AW)
  ) u_buf_odd (
      .clk  (clk),
      .we   (wr_busy),
      .waddr(wr_addr),
      .wdata(wr_odd),
      .re   (rd_odd),
      .raddr(rd_addr),
      .rdata(rd_odd_data)
  );

  // AXI OUTPUTS
  wire [REC_BEAT_W-1:0] w_stored = w_beat_q[0] ? rd_odd_data : rd_even_data;

  assign m_axi_awvalid = aw_pend_q;
  assign m_axi_awaddr  = awaddr_q;
  assign m_axi_awlen   = AXI_LEN;
  assign m_axi_awsize  = 3'd4;
  assign m_axi_awburst = 2'b01;
  assign m_axi_awid    = {AXI_IDW{1'b0}};
  assign m_axi_awcache = 4'b0011;
  assign m_axi_awprot  = 3'b000;
  assign m_axi_wvalid  = w_pend_q;
  assign m_axi_wdata   = (w_beat_q < BEAT_STORED) ? w_stored : {REC_BEAT_W{1'b0}};
  assign m_axi_wstrb   = {(AXI_DW / 8) {1'b1}};
  assign m_axi_wlast   = w_pend_q & w_last;
  assign m_axi_bready  = (ax_state_q == AX_RESP);

endmodule
