// Feature injection: replays feature vectors from memory as scorer tokens.
module hbd_injector #(
    parameter PIXEL_W  = 16,
    parameter TILE_MAX = 512,
    parameter LANES    = 16,
    parameter TREES    = 256,
    parameter DEPTH    = 6
) (
    clk,
    rst_n,
    reg_inj_cmd,
    reg_inj_addr,
    reg_inj_frames,
    reg_inj_tiles,
    ing_sof_req,
    ing_in_frame,
    mom_release_valid,
    ens_eof_valid,
    ens_eof_injected,
    inj_sof_req,
    reg_ctx_valid,
    reg_ctx,
    rec_free,
    er_valid,
    er_kind,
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
    inj_valid,
    inj_ready,
    inj_kind,
    inj_tile,
    inj_data,
    inj_accept,
    inj_active,
    inj_exit,
    inj_frames_done,
    inj_error,
    ev_inj_frame,
    ev_inj_done,
    ev_inj_err
);

  /* verilator lint_off UNUSEDPARAM */  // shared include, each unit uses a subset
  `include "hbd_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  input clk;
  input rst_n;

  // COMMAND
  input reg_inj_cmd;
  /* verilator lint_off UNUSEDSIGNAL */
  input [31:0] reg_inj_addr;  // 16-byte aligned, bits 3:0 read as zero
  /* verilator lint_on UNUSEDSIGNAL */
  input [15:0] reg_inj_frames;
  input [TCOUNT_W-1:0] reg_inj_tiles;

  // PIXEL FRAMES IN FLIGHT
  input ing_sof_req;
  input ing_in_frame;
  input mom_release_valid;
  input ens_eof_valid;
  input ens_eof_injected;

  // START OF FRAME
  output inj_sof_req;
  input reg_ctx_valid;
  input [CTX_W-1:0] reg_ctx;

  // RECORD ROOM
  input [4:0] rec_free;
  input er_valid;
  input er_kind;

  // VECTOR READS
  output rd_req_valid;
  input rd_req_ready;
  output [31:0] rd_req_addr;
  output [RD_BEATS_W-1:0] rd_req_beats;
  output rd_abort;
  input rd_rsp_valid;
  output rd_rsp_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  input [127:0] rd_rsp_data;  // bits 31:24 of every word are ignored
  /* verilator lint_on UNUSEDSIGNAL */
  input rd_rsp_err;
  /* verilator lint_off UNUSEDSIGNAL */
  input rd_rsp_last;  // beats are counted here, the checker compares the two
  /* verilator lint_on UNUSEDSIGNAL */

  // TOKENS
  output inj_valid;
  input inj_ready;
  output [1:0] inj_kind;
  output [TILE_IDX_W-1:0] inj_tile;
  output [FTOK_W-1:0] inj_data;

  // STATUS AND EVENTS
  output inj_accept;
  output inj_active;
  output inj_exit;
  output [15:0] inj_frames_done;
  output inj_error;
  output ev_inj_frame;
  output ev_inj_done;
  output ev_inj_err;

  // CONSTANTS
  // Pixel frames in flight. A frame is released or closed about 15 cycles
  // after its end and only one frame is open at a time, so at most 16 frames
  // are ahead of the token stream. Frames that have sent their end token
  // span at least 1,024 cycles and leave the ensemble within L of their end,
  // so with L below 2,048 at most 3 more are counted. The checker holds the
  // count to 24.
  localparam integer PIX_W = 6;
  localparam integer RES_W = 5;  // results awaited, bounded by the record buffer
  localparam integer GAP_W = 4;
  localparam integer VBEAT_W = 3;  // beat within a vector
  localparam integer VBEATS = FEATURES * 32 / AXI_DW;
  localparam integer BEAT_FEATS = AXI_DW / 32;
  localparam integer BEAT_BITS = BEAT_FEATS * FEAT_W;
  localparam integer GAP_I = 15;  // tile tokens at least 16 cycles apart
  localparam integer VBEAT_LAST_I = VBEATS - 1;

  localparam [TCOUNT_W-1:0] TILES_LIMIT = TILES_MAX[TCOUNT_W-1:0];
  localparam [GAP_W-1:0] GAP_RELOAD = GAP_I[GAP_W-1:0];
  localparam [VBEAT_W-1:0] VBEAT_LAST = VBEAT_LAST_I[VBEAT_W-1:0];
  localparam [RES_W+1:0] ROOM_EXTRA = 2;  // this tile and its frame record

  // States
  localparam [2:0] IJ_IDLE = 3'd0;
  localparam [2:0] IJ_WAIT = 3'd1;  // pixel path draining
  localparam [2:0] IJ_SOF = 3'd2;  // start-of-frame request
  localparam [2:0] IJ_CTX = 3'd3;  // waiting for the frame context
  localparam [2:0] IJ_HEAD = 3'd4;  // frame-start token
  localparam [2:0] IJ_TILES = 3'd5;
  localparam [2:0] IJ_TAIL = 3'd6;  // frame-end token
  localparam [2:0] IJ_DRAIN = 3'd7;  // frame ends still in the pipeline

  reg [2:0] ij_state_q;

  // PIXEL FRAMES IN FLIGHT
  reg [PIX_W-1:0] pix_open_q;
  wire pix_eof = ens_eof_valid & ~ens_eof_injected;
  wire [PIX_W-1:0] pix_open_up = pix_open_q + {{(PIX_W - 1) {1'b0}}, ing_sof_req};
  wire [PIX_W-1:0] pix_down = {{(PIX_W - 1) {1'b0}}, mom_release_valid} +
      {{(PIX_W - 1) {1'b0}}, pix_eof};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pix_open_q <= {PIX_W{1'b0}};
    end else begin
      pix_open_q <= pix_open_up - pix_down;
    end
  end

  wire pixel_idle = ~ing_in_frame & ~ing_sof_req & (pix_open_q == {PIX_W{1'b0}});

  // COMMAND
  reg [31:4] frame_addr_q;
  reg [15:0] frames_left_q;
  reg [TCOUNT_W-1:0] tiles_q;
  reg first_q;
  reg error_q;
  reg exit_q;
  reg err_ev_q;

  wire cmd_bad = (ij_state_q != IJ_IDLE) | (reg_inj_frames == 16'd0) |
      (reg_inj_tiles == {TCOUNT_W{1'b0}}) | (reg_inj_tiles > TILES_LIMIT);
  wire cmd_start = reg_inj_cmd & ~cmd_bad;
  wire cmd_refuse = reg_inj_cmd & cmd_bad;

  // TOKEN REGISTER
  reg tok_valid_q;
  reg [1:0] tok_kind_q;
  reg [TILE_IDX_W-1:0] tok_tile_q;
  reg [FTOK_W-1:0] tok_data_q;
  reg eof_bank_q;
  reg eof_bank_valid_q;

  wire tok_hs = tok_valid_q & inj_ready;
  wire tok_tile_hs = tok_hs & (tok_kind_q == TOK_TILE);
  wire tok_eof_hs = tok_hs & (tok_kind_q == TOK_EOF);
  wire tok_eof_accepted = tok_eof_hs & tok_data_q[EOF_ACCEPTED];

  // VECTOR ASSEMBLY
  reg [FVEC_W-1:0] asm_vec_q;
  reg [VBEAT_W-1:0] asm_beat_q;
  reg asm_full_q;
  reg abort_q;
  reg abort_pulse_q;

  wire rsp_hs = rd_rsp_valid & rd_rsp_ready;
  wire rsp_fault = rsp_hs & rd_rsp_err & ~abort_q;
  wire rsp_keep = rsp_hs & ~rd_rsp_err & ~abort_q;

  // RESULTS AWAITED
  // Tiles sent whose results have not come back, and accepted frames whose
  // frame results have not. A tile is sent only when the record buffer has
  // room for all of them, for this tile and for this frame's record. Results
  // are counted only after the pixel path has drained and until the exit,
  // because every result in that window belongs to an injected frame.
  reg [RES_W-1:0] res_tiles_q;
  reg [RES_W-1:0] res_frames_q;
  reg [RES_W-1:0] eof_open_q;
  reg frame_ev_q;

  wire inj_results = (ij_state_q != IJ_IDLE) & (ij_state_q != IJ_WAIT);
  wire er_tile = er_valid & (er_kind == ER_TILE) & inj_results;
  wire er_frame = er_valid & (er_kind == ER_FRAME) & inj_results;
  wire eof_out = ens_eof_valid & ens_eof_injected;
  wire [RES_W+1:0] room_need = {2'b00, res_tiles_q} + {2'b00, res_frames_q} + ROOM_EXTRA;
  wire room_ok = ({{(RES_W - 3) {1'b0}}, rec_free} >= room_need);

  // TILE PACING
  reg [GAP_W-1:0] gap_q;
  reg [TILE_IDX_W:0] tile_idx_q;

  wire tiles_all = (tile_idx_q == tiles_q);
  wire tile_load = (ij_state_q == IJ_TILES) & ~tok_valid_q & ~abort_q & ~tiles_all & asm_full_q &
      (gap_q == {GAP_W{1'b0}}) & room_ok;
  wire head_load = (ij_state_q == IJ_CTX) & reg_ctx_valid;
  wire tail_load = (ij_state_q == IJ_TILES) & ~tok_valid_q & (tiles_all | abort_q);

  // READ REQUEST
  reg req_pend_q;
  wire req_hs = req_pend_q & rd_req_ready;

  // The exit waits only for the frame ends, because every one of them leaves
  // the ensemble. A lost result then shows in the checker, not as a hang.
  wire drained = (eof_open_q == {RES_W{1'b0}});

  // STATE MACHINE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ij_state_q <= IJ_IDLE;
    end else begin
      case (ij_state_q)
        IJ_IDLE:  if (cmd_start) ij_state_q <= IJ_WAIT;
        IJ_WAIT:  if (pixel_idle) ij_state_q <= IJ_SOF;
        IJ_SOF:   ij_state_q <= IJ_CTX;
        IJ_CTX:   if (reg_ctx_valid) ij_state_q <= IJ_HEAD;
        IJ_HEAD:  if (tok_hs) ij_state_q <= IJ_TILES;
        IJ_TILES: if (tail_load) ij_state_q <= IJ_TAIL;
        IJ_TAIL: begin
          if (tok_eof_hs) begin
            ij_state_q <= (abort_q || (frames_left_q == 16'd1)) ? IJ_DRAIN : IJ_SOF;
          end
        end
        IJ_DRAIN: if (drained) ij_state_q <= IJ_IDLE;
        default:  ij_state_q <= IJ_IDLE;
      endcase
    end
  end

  // COMMAND AND STATUS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frames_left_q <= 16'd0;
      tiles_q       <= {TCOUNT_W{1'b0}};
      first_q       <= 1'b0;
      error_q       <= 1'b0;
      exit_q        <= 1'b0;
      err_ev_q      <= 1'b0;
    end else begin
      exit_q   <= (ij_state_q == IJ_DRAIN) & drained;
      err_ev_q <= cmd_refuse | rsp_fault;
      if (cmd_start) begin
        frames_left_q <= reg_inj_frames;
        tiles_q       <= reg_inj_tiles;
        first_q       <= 1'b1;
        error_q       <= 1'b0;
      end else begin
        if (rsp_fault) begin
          error_q <= 1'b1;
        end
        if (head_load) begin
          first_q <= 1'b0;
        end
        if (tok_eof_hs) begin
          frames_left_q <= frames_left_q - 1'b1;
        end
      end
    end
  end

  // READ REQUEST PER FRAME
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_pend_q <= 1'b0;
    end else if (ij_state_q == IJ_SOF) begin
      req_pend_q <= 1'b1;
    end else if (req_hs) begin
      req_pend_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (cmd_start) begin
      frame_addr_q <= reg_inj_addr[31:4];
    end else if (req_hs) begin
      frame_addr_q <= frame_addr_q + {{(28 - TCOUNT_W - 3) {1'b0}}, tiles_q, 3'b000};
    end
  end

  assign rd_req_valid = req_pend_q;
  assign rd_req_addr  = {frame_addr_q, 4'd0};
  assign rd_req_beats = {{(RD_BEATS_W - TCOUNT_W - VBEAT_W) {1'b0}}, tiles_q, {VBEAT_W{1'b0}}};

  // VECTOR ASSEMBLY AND ABORT
  // After a read error every later beat is accepted and dropped, so the
  // read master can drain the bursts it has issued.
  reg [BEAT_BITS-1:0] rsp_features;
  integer k;

  always @(*) begin
    for (k = 0; k < BEAT_FEATS; k = k + 1) begin
      rsp_features[k*FEAT_W+:FEAT_W] = rd_rsp_data[k*32+:FEAT_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      asm_beat_q    <= {VBEAT_W{1'b0}};
      asm_full_q    <= 1'b0;
      abort_q       <= 1'b0;
      abort_pulse_q <= 1'b0;
    end else begin
      abort_pulse_q <= rsp_fault;
      if (cmd_start) begin
        asm_beat_q <= {VBEAT_W{1'b0}};
        asm_full_q <= 1'b0;
        abort_q    <= 1'b0;
      end else begin
        if (rsp_fault) begin
          abort_q <= 1'b1;
        end
        if (rsp_keep) begin
          asm_beat_q <= asm_beat_q + 1'b1;
          if (asm_beat_q == VBEAT_LAST) begin
            asm_full_q <= 1'b1;
          end
        end else if (tile_load) begin
          asm_full_q <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rsp_keep) begin
      asm_vec_q[asm_beat_q*BEAT_BITS+:BEAT_BITS] <= rsp_features;
    end
  end

  assign rd_rsp_ready = ~asm_full_q | abort_q;
  assign rd_abort = abort_pulse_q;

  // TOKENS
  reg [CTX_W-1:0] head_ctx;

  always @(*) begin
    head_ctx = reg_ctx;
    head_ctx[CTX_INJECTED] = 1'b1;
    head_ctx[CTX_HIST_RESET] = 1'b0;
    head_ctx[CTX_CLR_PERSIST] = first_q;
    head_ctx[CTX_TCOUNT_LSB+:TCOUNT_W] = tiles_q;
  end

  wire [EOF_W-1:0] tail_bits = {1'b1, eof_bank_valid_q, eof_bank_q, ~abort_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tok_valid_q <= 1'b0;
      tile_idx_q  <= {(TILE_IDX_W + 1) {1'b0}};
      gap_q       <= {GAP_W{1'b0}};
    end else begin
      if (head_load || tile_load || tail_load) begin
        tok_valid_q <= 1'b1;
      end else if (tok_hs) begin
        tok_valid_q <= 1'b0;
      end
      if (head_load) begin
        tile_idx_q <= {(TILE_IDX_W + 1) {1'b0}};
      end else if (tile_load) begin
        tile_idx_q <= tile_idx_q + 1'b1;
      end
      if (tok_tile_hs) begin
        gap_q <= GAP_RELOAD;
      end else if (gap_q != {GAP_W{1'b0}}) begin
        gap_q <= gap_q - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (head_load) begin
      tok_kind_q       <= TOK_SOF;
      tok_tile_q       <= {TILE_IDX_W{1'b0}};
      tok_data_q       <= {{(FTOK_W - CTX_W) {1'b0}}, head_ctx};
      eof_bank_q       <= reg_ctx[CTX_BANK];
      eof_bank_valid_q <= reg_ctx[CTX_BANK_VALID];
    end else if (tile_load) begin
      tok_kind_q <= TOK_TILE;
      tok_tile_q <= tile_idx_q[TILE_IDX_W-1:0];
      tok_data_q <= {{(FTOK_W - FVEC_W) {1'b0}}, asm_vec_q};
    end else if (tail_load) begin
      tok_kind_q <= TOK_EOF;
      tok_tile_q <= {TILE_IDX_W{1'b0}};
      tok_data_q <= {{(FTOK_W - EOF_W) {1'b0}}, tail_bits};
    end
  end

  assign inj_valid = tok_valid_q;
  assign inj_kind  = tok_kind_q;
  assign inj_tile  = tok_tile_q;
  assign inj_data  = tok_data_q;

  // RESULTS AND FRAME COUNT
  reg [15:0] frames_done_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_tiles_q   <= {RES_W{1'b0}};
      res_frames_q  <= {RES_W{1'b0}};
      eof_open_q    <= {RES_W{1'b0}};
      frame_ev_q    <= 1'b0;
      frames_done_q <= 16'd0;
    end else begin
      frame_ev_q <= er_frame;
      eof_open_q <= eof_open_q + {{(RES_W - 1) {1'b0}}, tok_eof_hs} -
          {{(RES_W - 1) {1'b0}}, eof_out};
      if (cmd_start) begin
        res_tiles_q   <= {RES_W{1'b0}};
        res_frames_q  <= {RES_W{1'b0}};
        frames_done_q <= 16'd0;
      end else begin
        res_tiles_q <= res_tiles_q + {{(RES_W - 1) {1'b0}}, tok_tile_hs} -
            {{(RES_W - 1) {1'b0}}, er_tile};
        res_frames_q <= res_frames_q + {{(RES_W - 1) {1'b0}}, tok_eof_accepted} -
            {{(RES_W - 1) {1'b0}}, er_frame};
        if (frame_ev_q) begin
          frames_done_q <= frames_done_q + 1'b1;
        end
      end
    end
  end

  assign inj_sof_req     = (ij_state_q == IJ_SOF);
  assign inj_accept      = cmd_start;
  assign inj_active      = (ij_state_q != IJ_IDLE);
  assign inj_exit        = exit_q;
  assign inj_frames_done = frames_done_q;
  assign inj_error       = error_q;
  assign ev_inj_frame    = frame_ev_q;
  assign ev_inj_done     = exit_q;
  assign ev_inj_err      = err_ev_q;

endmodule
