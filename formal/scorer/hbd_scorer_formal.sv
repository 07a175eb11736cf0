// Formal harness of hbd_scorer: context FIFO room and the tile each level group compares.
module hbd_scorer_formal #(
    parameter PIXEL_W  = 12,
    parameter TILE_MAX = 64,
    parameter LANES    = 4,
    parameter TREES    = 64,
    parameter DEPTH    = 4,
    parameter CTX_PEAK = 1,
    parameter ROOM     = 0,
    parameter REACH    = 0
) (
    clk,
    rst_n,
    fv_go,
    fv_end_frame,
    fv_pick_inj,
    fv_data
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hbd_params.vh"
  `include "hbd_score.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer STAGES = 3 * LEVELS;
  localparam integer TILE_GAP = 16;
  localparam integer GAP_W = 6;
  localparam [GAP_W-1:0] TILE_GAP_C = TILE_GAP[GAP_W-1:0];
  localparam [GAP_W-1:0] GAP_TOP = {GAP_W{1'b1}};

  input clk;
  input rst_n;
  input fv_go;  // offer the next token of the stream this cycle
  input fv_end_frame;  // end the frame instead of sending a tile
  input fv_pick_inj;  // a new frame comes from the injector
  input [FTOK_W-1:0] fv_data;  // free token payload

  // STREAM GENERATOR
  // Frames of SOF, tiles and EOF, each frame whole from one of the two
  // streams. The tile index is a running count, and a tile's vector carries
  // the same count in its low bits, so the lanes' vector registers can be
  // told apart from their neighbours.
  reg fv_in_frame_q;
  reg fv_has_tile_q;
  reg fv_drain_q;  // a frame without tiles has ended
  reg fv_src_inj_q;  // stream of the current or last frame
  reg [TILE_IDX_W-1:0] fv_seq_q;
  reg [GAP_W-1:0] fv_since_tile_q;  // cycles since the last tile entered the queue

  wire fv_empty = (u_dut.q_count == 0) && (u_dut.sc_valid_s == {STAGES{1'b0}});
  wire fv_inj = fv_in_frame_q ? fv_src_inj_q : fv_pick_inj;
  wire [1:0] fv_kind = !fv_in_frame_q ? TOK_SOF : (fv_end_frame ? TOK_EOF : TOK_TILE);
  wire fv_offer = fv_go;

  reg [FTOK_W-1:0] fv_payload;

  always @* begin
    fv_payload = fv_data;
    if (fv_kind == TOK_TILE) fv_payload[TILE_IDX_W-1:0] = fv_seq_q;
  end

  wire ft_valid = fv_offer && !fv_inj;
  wire inj_valid = fv_offer && fv_inj;
  wire inj_ready;
  wire fv_push = ft_valid || (inj_valid && inj_ready);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_in_frame_q   <= 1'b0;
      fv_has_tile_q   <= 1'b0;
      fv_drain_q      <= 1'b0;
      fv_src_inj_q    <= 1'b0;
      fv_seq_q        <= {TILE_IDX_W{1'b0}};
      fv_since_tile_q <= GAP_TOP;
    end else begin
      if (fv_push && fv_kind == TOK_SOF) begin
        fv_in_frame_q <= 1'b1;
        fv_has_tile_q <= 1'b0;
        fv_src_inj_q  <= fv_inj;
      end else if (fv_push && fv_kind == TOK_EOF) begin
        fv_in_frame_q <= 1'b0;
      end

      if (fv_push && fv_kind == TOK_EOF && !fv_has_tile_q) begin
        fv_drain_q <= 1'b1;
      end else if (fv_empty) begin
        fv_drain_q <= 1'b0;
      end

      if (fv_push && fv_kind == TOK_TILE) begin
        fv_has_tile_q   <= 1'b1;
        fv_seq_q        <= fv_seq_q + 1'b1;
        fv_since_tile_q <= {{(GAP_W - 1) {1'b0}}, 1'b1};
      end else if (fv_since_tile_q != GAP_TOP) begin
        fv_since_tile_q <= fv_since_tile_q + 1'b1;
      end
    end
  end

  // DUT
  // The maintenance port stays idle. It reaches only the lane memories and
  // never the issue, tag or vector registers.
  /* verilator lint_off UNUSEDSIGNAL */
  wire              mnt_req_ready;
  wire              mnt_req_done;
  wire              mnt_rsp_valid;
  wire [CODE_W-1:0] mnt_rsp_rdata;
  wire              sr_valid;
  wire [  SR_W-1:0] sr_data;
  wire              sr_eof_valid;
  wire              sr_eof_bank;
  wire              sr_eof_bank_valid;
  wire [  LANE_W:0] sc_ecc_corr_cnt;
  wire [  LANE_W:0] sc_ecc_uncorr_cnt;
  wire              sc_derr_valid;
  wire              sc_derr_bank;
  /* verilator lint_on UNUSEDSIGNAL */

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
      .ft_kind          (fv_kind),
      .ft_tile          (fv_seq_q),
      .ft_data          (fv_payload),
      .inj_valid        (inj_valid),
      .inj_ready        (inj_ready),
      .inj_kind         (fv_kind),
      .inj_tile         (fv_seq_q),
      .inj_data         (fv_payload),
      .mnt_req_valid    (1'b0),
      .mnt_req_ready    (mnt_req_ready),
      .mnt_req_write    (1'b0),
      .mnt_req_level    ({LEVEL_W{1'b0}}),
      .mnt_req_group    ({GROUP_W{1'b0}}),
      .mnt_req_mask     (4'd0),
      .mnt_req_addr     ({MEM_AW{1'b0}}),
      .mnt_req_wdata    ({(4 * CODE_W) {1'b0}}),
      .mnt_req_done     (mnt_req_done),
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

  // RESET AT START
  /* verilator lint_off PROCASSINIT */  // proof-only register starts from its initial value
  reg fv_first_q = 1'b1;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk) fv_first_q <= 1'b0;

  // FEATURE STREAM RULES
  localparam integer RULE_GAP_W = 7;
  localparam integer CTRL_GAP = 79;  // the feature engine's latency, as in formal/features

  wire rules_ok;
  wire rules_consistent;
  wire [RULE_GAP_W-1:0] rules_since_tile;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [RULE_GAP_W-1:0] rules_since_ctrl;
  wire [RULE_GAP_W-1:0] rules_since_ctrl2;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [1:0] rules_ctrls;

  hbd_stream_rules_formal #(
      .TILE_GAP(TILE_GAP),
      .CTRL_GAP(CTRL_GAP)
  ) u_rules (
      .clk        (clk),
      .rst_n      (rst_n),
      .valid      (ft_valid),
      .tile       (fv_kind == TOK_TILE),
      .ok         (rules_ok),
      .consistent (rules_consistent),
      .since_tile (rules_since_tile),
      .since_ctrl (rules_since_ctrl),
      .since_ctrl2(rules_since_ctrl2),
      .ctrls      (rules_ctrls)
  );

  // ENVIRONMENT RULES
  reg fv_held_q;  // an injected token was offered and not taken
  reg [1:0] fv_held_kind_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_held_q <= 1'b0;
    end else begin
      fv_held_q <= inj_valid && !inj_ready;
    end
  end

  always @(posedge clk) fv_held_kind_q <= fv_kind;

  always @* begin
    if (fv_first_q) assume (!rst_n);
    if (rst_n) begin
      // Tiles: a tile is at least 64 pixels wide (Geometry, TILE_LOG2 at
      // least 6), so the feature engine sends at most one tile every 16
      // cycles. The injector keeps to the same spacing.
      if (fv_offer && fv_kind == TOK_TILE) assume (fv_since_tile_q >= TILE_GAP_C);

      // Stream hand-over: injection starts only once every pixel frame has
      // left the pipeline, and pixel frames resume only once the last
      // injected frame has left the ensemble (Feature injection). A frame
      // without tiles is an injected frame aborted before its first vector,
      // and no frame follows it until its end has left (Read errors).
      // Leaving the scorer is asked for here, which is less.
      if (fv_offer && fv_kind == TOK_SOF) begin
        assume (fv_empty || (!fv_drain_q && fv_pick_inj == fv_src_inj_q));
      end

      // The injector holds a token until it is taken.
      if (fv_held_q) assume (inj_valid && fv_kind == fv_held_kind_q);

      // The feature stream has no flow control. With ROOM the stream keeps
      // the rules that formal/features proves at the feature engine's output,
      // and the room is asserted below. Otherwise the room is assumed.
      if (ft_valid && ROOM == 0) assume (u_dut.q_in_ready);
      if (ft_valid && ROOM != 0) assume (rules_ok);
    end
  end

  // PROPERTIES
  // Each tile issues TREES / LANES slots, at least 4 by the build rules
  // (Build parameters). Group d compares in stage 3d + 2, one cycle after it
  // loads the vector on the tile's first slot, and must then hold the
  // vector of the slot's own tile.
  wire ctx_room = !u_dut.sc_issue_sof || u_dut.ctx_in_ready;
  wire ctx_present = !u_dut.sc_out_sof || u_dut.ctx_out_valid;

  reg fv_vec_match;
  integer fv_level;

  always @* begin
    fv_vec_match = 1'b1;
    for (fv_level = 0; fv_level < LEVELS; fv_level = fv_level + 1) begin
      if (u_dut.sc_job_s[3*fv_level+2] &&
          (u_dut.sc_vec_chain[fv_level*FTOK_TILE_W+:TILE_IDX_W] !=
           u_dut.sc_tag_s[3*fv_level+2][u_dut.TAG_TILE_LSB+:TILE_IDX_W])) begin
        fv_vec_match = 1'b0;
      end
    end
  end

  always @* begin
    if (rst_n && REACH == 0 && ROOM != 0) begin
      a_ft_room : assert (!ft_valid || u_dut.q_in_ready);
    end
  end

  always @* begin
    if (rst_n && REACH == 0) begin
      a_ctx_room : assert (ctx_room);
      a_ctx_present : assert (ctx_present);
      a_ctx_level : assert (u_dut.ctx_count <= CTX_PEAK);
      a_vec_tile : assert (fv_vec_match);
    end
  end

  // REFERENCE QUEUE
  // Kind and tile count of every token in the feature queue, entry 0 the
  // head, and of the token that left the queue last.
  localparam integer QD = TILES_X_MAX + 2;
  localparam integer QCW = $clog2(QD + 1);
  localparam integer QPW = $clog2(QD);
  localparam integer ID_W = TILE_IDX_W;
  localparam integer RAM_WORDS = QD - 2;
  localparam integer RAW = $clog2(RAM_WORDS);
  localparam integer QTOK_W = 2 + TILE_IDX_W + FTOK_W;

  reg [1:0] fv_ref_kind_q[0:QD-1];
  reg [ID_W-1:0] fv_ref_id_q[0:QD-1];
  reg [QCW-1:0] fv_ref_count_q;
  reg [1:0] fv_pop_kind_q;
  reg [ID_W-1:0] fv_pop_id_q;

  wire fv_pop = u_dut.q_pop;
  wire [QCW-1:0] fv_push_at = fv_ref_count_q - {{(QCW - 1) {1'b0}}, fv_pop};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_ref_count_q <= {QCW{1'b0}};
      fv_pop_kind_q  <= TOK_EOF;
      fv_pop_id_q    <= {ID_W{1'b0}};
    end else begin
      fv_ref_count_q <= fv_push_at + {{(QCW - 1) {1'b0}}, fv_push};
      if (fv_pop) begin
        fv_pop_kind_q <= fv_ref_kind_q[0];
        fv_pop_id_q   <= fv_ref_id_q[0];
      end
    end
  end

  genvar entry;
  generate
    for (entry = 0; entry < QD; entry = entry + 1) begin : g_ref
      localparam [QCW-1:0] AT = entry;

      always @(posedge clk) begin
        if (fv_push && fv_push_at == AT) begin
          fv_ref_kind_q[entry] <= fv_kind;
          fv_ref_id_q[entry]   <= fv_seq_q;
        end else if (fv_pop && entry + 1 < QD) begin
          fv_ref_kind_q[entry] <= fv_ref_kind_q[(entry+1)%QD];
          fv_ref_id_q[entry]   <= fv_ref_id_q[(entry+1)%QD];
        end
      end
    end
  endgenerate

  // A queue word against an entry: kind and tile always, the vector count
  // for a tile
  function automatic bit word_is(input [QTOK_W-1:0] word, input [1:0] kind, input [ID_W-1:0] id);
    word_is = (word[1:0] == kind) && (word[2+:ID_W] == id)
        && (kind != TOK_TILE || word[2+TILE_IDX_W+:ID_W] == id);
  endfunction

  // Token b may follow token a: the tile count steps after each tile, a
  // frame holds tiles between its SOF and EOF, and EOF comes before SOF.
  function automatic bit follows(input [1:0] kind_a, input [ID_W-1:0] id_a, input [1:0] kind_b,
                                 input [ID_W-1:0] id_b);
    follows = (id_b == id_a + {{(ID_W - 1) {1'b0}}, kind_a == TOK_TILE})
        && ((kind_a == TOK_EOF) == (kind_b == TOK_SOF)) && (kind_b != 2'd3);
  endfunction

  // TAG FIELDS PER STAGE
  localparam integer SLOT_LAST_INT = SLOTS - 1;
  localparam [SLOT_W-1:0] SLOT_LAST = SLOT_LAST_INT[SLOT_W-1:0];

  reg [STAGES-1:0] fv_sof_at;
  reg [STAGES-1:0] fv_first_at;
  reg [ID_W-1:0] fv_tag_id[0:STAGES-1];
  reg [SLOT_W-1:0] fv_tag_slot[0:STAGES-1];

  integer fv_tag_stage;

  always @* begin
    for (fv_tag_stage = 0; fv_tag_stage < STAGES; fv_tag_stage = fv_tag_stage + 1) begin
      fv_sof_at[fv_tag_stage] = u_dut.sc_valid_s[fv_tag_stage]
          && u_dut.sc_tag_s[fv_tag_stage][1:0] == TOK_SOF;
      fv_first_at[fv_tag_stage] = u_dut.sc_tag_s[fv_tag_stage][u_dut.TAG_FIRST];
      fv_tag_id[fv_tag_stage] = u_dut.sc_tag_s[fv_tag_stage][u_dut.TAG_TILE_LSB+:ID_W];
      fv_tag_slot[fv_tag_stage] = u_dut.sc_tag_s[fv_tag_stage][u_dut.TAG_SLOT_LSB+:SLOT_W];
    end
  end

  // INDUCTION INVARIANTS
  // The queue words, the issue shadow and the generator agree with the
  // reference queue. The context FIFO holds one entry per SOF in the tag
  // pipeline, and group d holds the tile of the youngest job past its
  // compare stage.
  wire [1:0] fv_bc = u_dut.u_queue.g_ram.buf_count_q;
  wire fv_sv = u_dut.u_queue.g_ram.stage_valid_q;
  wire [QCW-1:0] fv_rc = u_dut.u_queue.g_ram.ram_count_q;
  wire [QCW-1:0] fv_ahead = {{(QCW - 2) {1'b0}}, fv_bc} + {{(QCW - 1) {1'b0}}, fv_sv};
  wire [RAW-1:0] fv_ram_rd = u_dut.u_queue.g_ram.rd_ptr_q;
  wire [QPW-1:0] fv_flag_rd = u_dut.sc_flag_rd_q;

  reg fv_queue_ok;
  reg fv_shadow_ok;
  reg fv_order_ok;
  reg fv_drain_ok;
  reg fv_vec_ok;
  reg fv_queue_sof;  // a SOF waits in the queue
  reg [1:0] fv_before_new;  // kind of the token before the newest
  reg [3:0] fv_pipe_sofs;
  reg fv_found;
  reg [1:0] fv_new_kind;
  reg [ID_W-1:0] fv_new_id;
  reg [RAW-1:0] fv_ram_off;
  reg [QPW:0] fv_flag_off;
  integer fv_index;
  integer fv_stage;
  integer fv_word;

  always @* begin
    fv_queue_ok = (u_dut.q_count == fv_ref_count_q) && (fv_ref_count_q <= QD)
        && (u_dut.u_queue.count_q == fv_ahead + fv_rc) && (fv_bc <= 2'd2) && (fv_rc <= RAM_WORDS)
        && (fv_rc == 0 || fv_ahead >= 2) && (fv_bc != 2'd0 || (!fv_sv && fv_rc == 0))
        && (u_dut.u_queue.g_ram.wr_ptr_q == fv_ram_rd + fv_rc[RAW-1:0]);
    if (fv_bc >= 2'd1 && !word_is(u_dut.u_queue.g_ram.buf0_q, fv_ref_kind_q[0], fv_ref_id_q[0]))
      fv_queue_ok = 1'b0;
    if (fv_bc == 2'd2 && !word_is(u_dut.u_queue.g_ram.buf1_q, fv_ref_kind_q[1], fv_ref_id_q[1]))
      fv_queue_ok = 1'b0;
    for (fv_index = 0; fv_index < 3; fv_index = fv_index + 1) begin
      if (fv_sv && fv_bc == fv_index && !word_is(
              u_dut.u_queue.g_ram.u_ram.g_flop.rdata_q,
              fv_ref_kind_q[fv_index],
              fv_ref_id_q[fv_index]
          ))
        fv_queue_ok = 1'b0;
    end
    for (fv_word = 0; fv_word < RAM_WORDS; fv_word = fv_word + 1) begin
      fv_ram_off = fv_word[RAW-1:0] - fv_ram_rd;
      for (fv_index = 0; fv_index < QD; fv_index = fv_index + 1) begin
        if (fv_ram_off < fv_rc && fv_ahead + fv_ram_off == fv_index && !word_is(
                u_dut.u_queue.g_ram.u_ram.g_flop.mem[fv_word],
                fv_ref_kind_q[fv_index],
                fv_ref_id_q[fv_index]
            ))
          fv_queue_ok = 1'b0;
      end
    end

    fv_shadow_ok = (u_dut.sc_issue_slot_q == (fv_ref_count_q != 0 && fv_ref_kind_q[0] == TOK_TILE))
        && (u_dut.sc_issue_slot_q || u_dut.sc_slot_q == {SLOT_W{1'b0}})
        && (u_dut.sc_flag_rd_q < QD) && (u_dut.sc_flag_wr_q < QD);
    fv_flag_off = {1'b0, fv_flag_rd} + fv_ref_count_q;
    if (fv_flag_off >= QD) fv_flag_off = fv_flag_off - QD;
    if (u_dut.sc_flag_wr_q != fv_flag_off[QPW-1:0]) fv_shadow_ok = 1'b0;
    for (fv_word = 0; fv_word < QD; fv_word = fv_word + 1) begin
      fv_flag_off = (fv_word >= fv_flag_rd) ? fv_word - fv_flag_rd : fv_word + QD - fv_flag_rd;
      for (fv_index = 0; fv_index < QD; fv_index = fv_index + 1) begin
        if (fv_flag_off == fv_index && fv_index < fv_ref_count_q
            && u_dut.sc_tile_flag_q[fv_word] != (fv_ref_kind_q[fv_index] == TOK_TILE))
          fv_shadow_ok = 1'b0;
      end
    end

    // Order through the last token out, the queue and the generator
    fv_order_ok = (fv_pop_kind_q != 2'd3) &&
        ((fv_ref_count_q == 0) ||
         follows(fv_pop_kind_q, fv_pop_id_q, fv_ref_kind_q[0], fv_ref_id_q[0]));
    fv_drain_ok = !(fv_drain_q && fv_in_frame_q);
    fv_queue_sof = 1'b0;
    fv_before_new = fv_pop_kind_q;
    if (fv_ref_count_q != 0 && fv_pop_kind_q == TOK_SOF && fv_ref_kind_q[0] == TOK_EOF) begin
      fv_drain_ok = fv_drain_ok && fv_drain_q && (fv_ref_count_q == 1);
    end
    fv_new_kind = fv_pop_kind_q;
    fv_new_id   = fv_pop_id_q;
    for (fv_index = 0; fv_index < QD; fv_index = fv_index + 1) begin
      if (fv_index + 1 < QD && fv_index + 1 < fv_ref_count_q) begin
        if (!follows(
                fv_ref_kind_q[fv_index],
                fv_ref_id_q[fv_index],
                fv_ref_kind_q[(fv_index+1)%QD],
                fv_ref_id_q[(fv_index+1)%QD]
            ))
          fv_order_ok = 1'b0;
        if (fv_ref_kind_q[fv_index] == TOK_SOF && fv_ref_kind_q[(fv_index+1)%QD] == TOK_EOF
            && !(fv_drain_q && fv_ref_count_q == fv_index + 2))
          fv_drain_ok = 1'b0;
      end
      if (fv_index + 1 == fv_ref_count_q) begin
        fv_new_kind = fv_ref_kind_q[fv_index];
        fv_new_id   = fv_ref_id_q[fv_index];
      end
    end
    for (fv_index = 0; fv_index < QD; fv_index = fv_index + 1) begin
      if (fv_index + 2 == fv_ref_count_q) fv_before_new = fv_ref_kind_q[fv_index];
      if (fv_index < fv_ref_count_q && fv_ref_kind_q[fv_index] == TOK_SOF) fv_queue_sof = 1'b1;
    end
    if (fv_drain_q && fv_ref_count_q != 0 && !(fv_new_kind == TOK_EOF && fv_before_new == TOK_SOF))
      fv_drain_ok = 1'b0;
    if (fv_in_frame_q != (fv_new_kind != TOK_EOF)) fv_order_ok = 1'b0;
    if (fv_seq_q != fv_new_id + {{(ID_W - 1) {1'b0}}, fv_new_kind == TOK_TILE}) fv_order_ok = 1'b0;
    if (fv_new_kind == TOK_TILE && !fv_has_tile_q) fv_order_ok = 1'b0;
    if (fv_new_kind == TOK_SOF && fv_has_tile_q) fv_order_ok = 1'b0;

    fv_pipe_sofs = 4'd0;
    for (fv_stage = 0; fv_stage < STAGES; fv_stage = fv_stage + 1) begin
      if (u_dut.sc_valid_s[fv_stage] && u_dut.sc_tag_s[fv_stage][1:0] == TOK_SOF) begin
        fv_pipe_sofs = fv_pipe_sofs + 4'd1;
      end
    end

    fv_vec_ok = 1'b1;
    for (fv_level = 0; fv_level < LEVELS; fv_level = fv_level + 1) begin
      fv_found = 1'b0;
      for (fv_stage = 3 * fv_level + 2; fv_stage < STAGES; fv_stage = fv_stage + 1) begin
        if (!fv_found && u_dut.sc_job_s[fv_stage]) begin
          fv_found = 1'b1;
          if (u_dut.sc_vec_chain[fv_level*FTOK_TILE_W+:ID_W] != fv_tag_id[fv_stage]) begin
            fv_vec_ok = 1'b0;
          end
        end
      end
    end
  end

  // ISSUE HISTORY
  // Cycles since the last SOF issue, and whether a whole tile and an EOF
  // have issued since. A SOF issues SLOTS + 2 cycles after the previous one
  // at the earliest, or once a frame without tiles has left the lanes, so
  // SOF tags are SPACING stages apart and the context FIFO never holds more
  // than CTX_PEAK.
  localparam integer SPACING = (SLOTS + 2 < STAGES + 1) ? SLOTS + 2 : STAGES + 1;
  localparam integer SINCE_W = $clog2(SLOTS + STAGES + 4) + 1;
  localparam [SINCE_W-1:0] SINCE_TOP = {SINCE_W{1'b1}};

  reg [SINCE_W-1:0] fv_since_sof_q;
  reg fv_tile_done_q;
  reg fv_eof_done_q;

  wire fv_eof_issue = u_dut.q_out_valid && u_dut.sc_head_kind == TOK_EOF;
  wire fv_last_issue = u_dut.sc_issue_slot_q && u_dut.sc_slot_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_since_sof_q <= SINCE_TOP;
      fv_tile_done_q <= 1'b0;
      fv_eof_done_q  <= 1'b1;
    end else begin
      if (u_dut.sc_issue_sof) begin
        fv_since_sof_q <= {{(SINCE_W - 1) {1'b0}}, 1'b1};
        fv_tile_done_q <= 1'b0;
        fv_eof_done_q  <= 1'b0;
      end else begin
        if (fv_since_sof_q != SINCE_TOP) fv_since_sof_q <= fv_since_sof_q + 1'b1;
        if (fv_last_issue) fv_tile_done_q <= 1'b1;
        if (fv_eof_issue) fv_eof_done_q <= 1'b1;
      end
    end
  end

  reg fv_issue_ok;
  reg fv_pipe_ok;
  reg fv_jobs_ok;
  integer fv_older;

  always @* begin
    // The last SOF issue is the youngest SOF tag, and SOF tags keep their
    // spacing.
    fv_jobs_ok = !(u_dut.sc_issue_slot_q && u_dut.sc_slot_q != {SLOT_W{1'b0}})
        || (u_dut.sc_job_s[0] && fv_tag_id[0] == fv_ref_id_q[0]
            && fv_tag_slot[0] + 1'b1 == u_dut.sc_slot_q);
    fv_pipe_ok = (fv_since_sof_q != 0) && ((fv_since_sof_q > STAGES) || fv_sof_at[fv_since_sof_q-1]);
    for (fv_stage = 0; fv_stage < STAGES; fv_stage = fv_stage + 1) begin
      if (fv_sof_at[fv_stage] && fv_stage + 1 < fv_since_sof_q) fv_pipe_ok = 1'b0;
      for (fv_older = fv_stage + 1; fv_older < STAGES; fv_older = fv_older + 1) begin
        if (fv_sof_at[fv_stage] && fv_sof_at[fv_older] && fv_older - fv_stage < SPACING)
          fv_pipe_ok = 1'b0;
      end

      // A tile's slots are on consecutive stages, counting up from its first
      if (u_dut.sc_job_s[fv_stage] != (u_dut.sc_valid_s[fv_stage]
          && u_dut.sc_tag_s[fv_stage][1:0] == TOK_TILE))
        fv_jobs_ok = 1'b0;
      if (u_dut.sc_job_s[fv_stage]) begin
        if (fv_first_at[fv_stage] != (fv_tag_slot[fv_stage] == {SLOT_W{1'b0}})) fv_jobs_ok = 1'b0;
        if (fv_stage + 1 < STAGES && !fv_first_at[fv_stage]
            && !(u_dut.sc_job_s[fv_stage+1] && fv_tag_id[fv_stage+1] == fv_tag_id[fv_stage]
                 && fv_tag_slot[fv_stage+1] + 1'b1 == fv_tag_slot[fv_stage]))
          fv_jobs_ok = 1'b0;
        if (fv_stage > 0 && fv_tag_slot[fv_stage] != SLOT_LAST
            && !(u_dut.sc_job_s[fv_stage-1] && fv_tag_id[fv_stage-1] == fv_tag_id[fv_stage]
                 && fv_tag_slot[fv_stage-1] == fv_tag_slot[fv_stage] + 1'b1))
          fv_jobs_ok = 1'b0;
        if (fv_stage == 0 && fv_tag_slot[0] != SLOT_LAST
            && !(u_dut.sc_issue_slot_q && fv_ref_id_q[0] == fv_tag_id[0]
                 && u_dut.sc_slot_q == fv_tag_slot[0] + 1'b1))
          fv_jobs_ok = 1'b0;
      end
    end

    // A SOF issues only after a whole tile and an EOF, or once the
    // pipeline has drained behind a frame without tiles.
    fv_issue_ok = 1'b1;
    case (fv_pop_kind_q)
      TOK_SOF:  if (fv_tile_done_q || fv_eof_done_q) fv_issue_ok = 1'b0;
      TOK_TILE: if (!fv_tile_done_q || fv_eof_done_q) fv_issue_ok = 1'b0;
      TOK_EOF:  if (!fv_eof_done_q) fv_issue_ok = 1'b0;
      default:  fv_issue_ok = 1'b0;
    endcase
    if (!fv_tile_done_q && u_dut.sc_issue_slot_q && fv_since_sof_q <= u_dut.sc_slot_q)
      fv_issue_ok = 1'b0;
    if (fv_tile_done_q && fv_since_sof_q < SLOTS + 1) fv_issue_ok = 1'b0;
    if (fv_tile_done_q && fv_eof_done_q && fv_since_sof_q < SLOTS + 2) fv_issue_ok = 1'b0;
    if (fv_eof_done_q && !fv_tile_done_q && fv_since_sof_q <= STAGES
        && (!fv_drain_q || fv_queue_sof))
      fv_issue_ok = 1'b0;
  end

  always @* begin
    if (rst_n && REACH == 0) begin
      h_queue : assert (fv_queue_ok);
      h_shadow : assert (fv_shadow_ok);
      h_order : assert (fv_order_ok);
      h_drain : assert (fv_drain_ok);
      h_ctx_count : assert (u_dut.ctx_count == fv_pipe_sofs);
      h_sof_tags : assert (fv_pipe_ok);
      h_issue : assert (fv_issue_ok);
      h_vec : assert (fv_vec_ok);
      h_jobs : assert (fv_jobs_ok);
    end
  end

  // QUEUE WORK
  // Issue cycles left in the queue: SLOTS for each tile, less the slots of
  // the head already issued, and one for each control token. One is done in
  // every cycle in which the queue holds a token. While the feature stream
  // feeds the queue, a tile arrives with at most one cycle left, the last
  // slot of the tile before it. This needs SLOTS no larger than TILE_GAP.
  localparam integer WORK_W = $clog2(QD * SLOTS + 1) + 1;
  localparam [WORK_W-1:0] SLOTS_C = SLOTS[WORK_W-1:0];
  localparam [WORK_W-1:0] TILE_GAP_WORK = TILE_GAP[WORK_W-1:0];

  reg [WORK_W-1:0] fv_work;
  reg [WORK_W-1:0] fv_work_top;
  reg [WORK_W-1:0] fv_wait;  // cycles until the next tile may arrive
  integer fv_entry;

  always @* begin
    fv_work = {WORK_W{1'b0}};
    for (fv_entry = 0; fv_entry < QD; fv_entry = fv_entry + 1) begin
      if (fv_entry < fv_ref_count_q) begin
        fv_work = fv_work + ((fv_ref_kind_q[fv_entry] == TOK_TILE) ? SLOTS_C :
            {{(WORK_W - 1) {1'b0}}, 1'b1});
      end
    end
    if (u_dut.sc_issue_slot_q) fv_work = fv_work - {{(WORK_W - SLOT_W) {1'b0}}, u_dut.sc_slot_q};

    fv_wait = TILE_GAP_WORK + {{(WORK_W - 2) {1'b0}}, rules_ctrls};
    if ({{(WORK_W - RULE_GAP_W) {1'b0}}, rules_since_tile} >= fv_wait) fv_wait = {WORK_W{1'b0}};
    else fv_wait = fv_wait - {{(WORK_W - RULE_GAP_W) {1'b0}}, rules_since_tile};
    fv_work_top = fv_wait + {{(WORK_W - 1) {1'b0}}, 1'b1};
  end

  always @* begin
    if (rst_n && REACH == 0 && ROOM != 0) begin
      h_rules : assert (rules_consistent);
      h_work : assert (fv_src_inj_q || fv_work <= fv_work_top);
    end
  end

  // REACHABILITY
  // The context FIFO reaches its fullest level, two tiles pass the leaf
  // group back to back, and a tile from the feature stream arrives after an
  // EOF and a SOF in the cycle in which the tile before it issues its last
  // slot.
  reg fv_reached;

  always @* begin
    case (REACH)
      1: fv_reached = (u_dut.ctx_count == CTX_PEAK);
      2:
      fv_reached = u_dut.sc_job_s[STAGES-2] && fv_first_at[STAGES-2] && u_dut.sc_job_s[STAGES-1]
          && (fv_tag_id[STAGES-1] != fv_tag_id[STAGES-2]);
      3:
      fv_reached = ft_valid && fv_kind == TOK_TILE && rules_ctrls == 2'd2
          && fv_work == {{(WORK_W - 1) {1'b0}}, 1'b1};
      default: fv_reached = 1'b0;
    endcase
  end

  always @* begin
    if (rst_n && REACH != 0) begin
      r_not_reached : assert (!fv_reached);
    end
  end

endmodule
