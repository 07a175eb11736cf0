// Formal harness of hbd_ensemble: k-of-n persistence and its clear.
module hbd_ensemble_formal #(
    parameter PIXEL_W  = 12,
    parameter TILE_MAX = 64,
    parameter LANES    = 4,
    parameter TREES    = 64,
    parameter DEPTH    = 4,
    parameter REACH    = 0
) (
    clk,
    rst_n,
    fv_go,
    fv_end_frame,
    fv_content,
    ms_bank_corrupt
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hbd_params.vh"
  `include "hbd_score.vh"
  /* verilator lint_on UNUSEDPARAM */

  input clk;
  input rst_n;
  input fv_go;  // emit the next token of the stream this cycle
  input fv_end_frame;  // between tiles, end the frame instead of starting a tile
  input [SR_W-1:0] fv_content;  // free token fields
  input [1:0] ms_bank_corrupt;

  localparam integer SLOT_LAST_INT = SLOTS - 1;
  localparam [SLOT_W-1:0] SLOT_LAST = SLOT_LAST_INT[SLOT_W-1:0];

  // STREAM GENERATOR
  // Frames of one or more tiles of SLOTS slots each, with stalls anywhere.
  // Every SOF, slot and EOF field that the stream format leaves open is free.
  reg fv_in_frame_q;
  reg fv_in_tile_q;
  reg fv_has_tile_q;
  reg [SLOT_W-1:0] fv_slot_q;

  wire fv_sof = fv_go && !fv_in_frame_q;
  wire fv_eof = fv_go && fv_in_frame_q && !fv_in_tile_q && fv_has_tile_q && fv_end_frame;
  wire fv_slot = fv_go && fv_in_frame_q && !fv_eof;
  wire fv_first = fv_slot && !fv_in_tile_q;
  wire fv_last = fv_slot && (fv_slot_q == SLOT_LAST);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_in_frame_q <= 1'b0;
      fv_in_tile_q  <= 1'b0;
      fv_has_tile_q <= 1'b0;
      fv_slot_q     <= {SLOT_W{1'b0}};
    end else begin
      if (fv_sof) begin
        fv_in_frame_q <= 1'b1;
        fv_has_tile_q <= 1'b0;
      end else if (fv_eof) begin
        fv_in_frame_q <= 1'b0;
      end

      if (fv_slot) begin
        fv_in_tile_q <= !fv_last;
        fv_slot_q    <= fv_last ? {SLOT_W{1'b0}} : fv_slot_q + 1'b1;
        if (fv_last) fv_has_tile_q <= 1'b1;
      end
    end
  end

  reg  [SR_W-1:0] sr_data;
  wire            sr_valid = fv_sof || fv_eof || fv_slot;

  always @* begin
    sr_data = fv_content;
    sr_data[SR_KIND_LSB+:2] = fv_sof ? TOK_SOF : (fv_eof ? TOK_EOF : TOK_TILE);
    sr_data[SR_FIRST] = fv_first;
    sr_data[SR_LAST] = fv_last;
  end

  wire [     4:0] fv_k = fv_content[SR_PAY_LSB+CTX_K_LSB+:5];
  wire [     4:0] fv_n = fv_content[SR_PAY_LSB+CTX_N_LSB+:5];
  wire            fv_clear = fv_content[SR_PAY_LSB+CTX_CLR_PERSIST];
  wire            fv_accepted = fv_content[SR_PAY_LSB+EOF_ACCEPTED];

  // DUT
  // Only the flags and the history of a frame record are checked here.
  /* verilator lint_off UNUSEDSIGNAL */
  wire            er_valid;
  wire            er_kind;
  wire [ER_W-1:0] er_data;
  wire            dec_valid;
  wire            dec_trigger;
  wire            dec_injected;
  wire [     7:0] dec_trig_width;
  wire            ens_eof_valid;
  wire            ens_eof_injected;
  wire            ev_decision;
  /* verilator lint_on UNUSEDSIGNAL */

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

  // RESET AT START
  /* verilator lint_off PROCASSINIT */  // proof-only register starts from its initial value
  reg fv_first_q = 1'b1;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk) fv_first_q <= 1'b0;

  // ENVIRONMENT RULES
  // The frame set holds 1 <= k <= n <= 16.
  always @* begin
    if (fv_first_q) assume (!rst_n);
    if (rst_n && fv_sof) begin
      assume (fv_k >= 5'd1 && fv_k <= fv_n && fv_n <= 5'd16);
    end
  end

  // FRAME QUEUE
  // The harness keeps its own record of the frames in the stream, from the
  // SOF it sends until the frame's EOF reaches the decision stage. Entry 0 is
  // the oldest frame.
  localparam integer Q_K_LSB = 0;
  localparam integer Q_N_LSB = 5;
  localparam integer Q_CLEAR = 10;
  localparam integer Q_INJECTED = 11;
  localparam integer Q_WIDTH_LSB = 12;
  localparam integer Q_ACCEPTED = 20;
  localparam integer Q_ENDED = 21;
  localparam integer Q_STARTED = 22;  // SOF has reached the decision stage
  localparam integer Q_W = 23;

  reg  [Q_W-1:0] fv_q_q              [0:1];
  reg  [    1:0] fv_q_count_q;

  wire [Q_W-1:0] fv_q_new;
  wire [Q_W-1:0] fv_head = fv_q_q[0];

  assign fv_q_new[Q_K_LSB+:5]     = fv_k;
  assign fv_q_new[Q_N_LSB+:5]     = fv_n;
  assign fv_q_new[Q_CLEAR]        = fv_clear;
  assign fv_q_new[Q_INJECTED]     = fv_content[SR_PAY_LSB+CTX_INJECTED];
  assign fv_q_new[Q_WIDTH_LSB+:8] = fv_content[SR_PAY_LSB+CTX_TWIDTH_LSB+:8];
  assign fv_q_new[Q_ACCEPTED]     = 1'b0;
  assign fv_q_new[Q_ENDED]        = 1'b0;
  assign fv_q_new[Q_STARTED]      = 1'b0;

  // A token takes effect when it reaches the decision stage, in stream order.
  wire fv_sof_at_decision = u_dut.ens_sof_s5;
  wire fv_eof_at_decision = u_dut.ens_eof_s5;
  wire fv_pop = fv_eof_at_decision;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_q_count_q <= 2'd0;
    end else begin
      fv_q_count_q <= fv_q_count_q + {1'b0, fv_sof} - {1'b0, fv_pop};
    end
  end

  // The frame being sent is the newest entry. A pop never meets its SOF or
  // EOF, because a frame spans at least SLOTS + 2 tokens.
  wire fv_newest = (fv_q_count_q == 2'd2);
  wire fv_push_at = (fv_q_count_q != 2'd0) && !fv_pop;

  always @(posedge clk) begin
    if (fv_pop) fv_q_q[0] <= fv_q_q[1];
    if (fv_sof) fv_q_q[fv_push_at] <= fv_q_new;
    if (fv_eof) begin
      fv_q_q[fv_newest][Q_ACCEPTED] <= fv_accepted;
      fv_q_q[fv_newest][Q_ENDED] <= 1'b1;
    end
    if (fv_sof_at_decision) fv_q_q[fv_newest][Q_STARTED] <= 1'b1;
  end

  // PERSISTENCE MODEL
  // Hit-and-valid bits of the frames decided since the last clear, bit 0
  // the latest, and the set of the frame whose decision is due.
  reg     [PERSIST_W-2:0] fv_hist_q;
  reg                     fv_due_q;
  reg     [      Q_W-1:0] fv_due_frame_q;

  wire    [          7:0] fv_flags = er_data[ER_FLAGS_LSB+:8];
  wire                    fv_hit_valid = fv_flags[RF_HIT] && !fv_flags[RF_INVALID];
  wire    [PERSIST_W-1:0] fv_phist = er_data[ER_PHIST_LSB+:PERSIST_W];
  wire    [          4:0] fv_due_k = fv_due_frame_q[Q_K_LSB+:5];
  wire    [          4:0] fv_due_n = fv_due_frame_q[Q_N_LSB+:5];

  reg     [PERSIST_W-1:0] fv_expected;
  reg     [          4:0] fv_expected_hits;
  integer                 fv_bit;

  always @* begin
    fv_expected_hits = 5'd0;
    for (fv_bit = 0; fv_bit < PERSIST_W; fv_bit = fv_bit + 1) begin
      if (fv_bit == 0) begin
        fv_expected[fv_bit] = fv_hit_valid;
      end else begin
        fv_expected[fv_bit] = fv_hist_q[fv_bit-1] && (fv_bit < fv_due_n);
      end
      fv_expected_hits = fv_expected_hits + {4'd0, fv_expected[fv_bit]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_hist_q <= {(PERSIST_W - 1) {1'b0}};
      fv_due_q  <= 1'b0;
    end else begin
      fv_due_q <= fv_eof_at_decision && fv_head[Q_ACCEPTED];
      if (fv_sof_at_decision && fv_head[Q_CLEAR]) begin
        fv_hist_q <= {(PERSIST_W - 1) {1'b0}};
      end else if (dec_valid) begin
        fv_hist_q <= {fv_hist_q[PERSIST_W-3:0], fv_hit_valid};
      end
    end
  end

  always @(posedge clk) begin
    if (fv_eof_at_decision) fv_due_frame_q <= fv_head;
  end

  // PROPERTIES
  always @* begin
    if (rst_n && REACH == 0) begin
      a_queue_room : assert (!(fv_sof && !fv_pop && fv_q_count_q == 2'd2));
      a_eof_in_order : assert (!fv_eof_at_decision || (fv_q_count_q != 2'd0 && fv_head[Q_ENDED]));
      a_sof_in_order : assert (!fv_sof_at_decision || (fv_q_count_q != 2'd0 && !fv_head[Q_ENDED]));
      a_decided_once : assert (dec_valid == fv_due_q);
      a_frame_record : assert (!dec_valid || (er_valid && er_kind == ER_FRAME));
      a_history : assert (!dec_valid || (fv_phist == fv_expected));
      a_clear_start :
      assert (!dec_valid || !fv_due_frame_q[Q_CLEAR]
          || (fv_phist[PERSIST_W-1:1] == {(PERSIST_W - 1) {1'b0}}));
      a_trigger :
      assert (!dec_valid || (dec_trigger == (fv_hit_valid && (fv_expected_hits >= fv_due_k))));
      a_fields :
      assert (!dec_valid || ((dec_injected == fv_due_frame_q[Q_INJECTED])
          && (dec_trig_width == fv_due_frame_q[Q_WIDTH_LSB+:8])));
    end
  end

  // INDUCTION INVARIANTS
  // These tie the frame FIFO, the tag pipeline and the history register to
  // the harness model, so that k-induction closes at a small depth.
  wire    [1:0] fv_second_ptr = u_dut.u_frame_fifo.g_flop.rd_ptr_q + 1'b1;
  reg           fv_eof_in_pipe;
  reg           fv_sof_in_pipe;
  reg           fv_accept_match;
  integer       fv_stage;

  always @* begin
    fv_eof_in_pipe  = 1'b0;
    fv_sof_in_pipe  = 1'b0;
    fv_accept_match = 1'b1;
    for (fv_stage = 1; fv_stage <= 5; fv_stage = fv_stage + 1) begin
      if (u_dut.ens_valid_s[fv_stage] && u_dut.ens_tag_s[fv_stage][1:0] == TOK_SOF) begin
        fv_sof_in_pipe = 1'b1;
      end
      if (u_dut.ens_valid_s[fv_stage] && u_dut.ens_tag_s[fv_stage][1:0] == TOK_EOF) begin
        fv_eof_in_pipe = 1'b1;
        if (u_dut.ens_tag_s[fv_stage][u_dut.TAG_EOF_LSB+EOF_ACCEPTED] != fv_head[Q_ACCEPTED]) begin
          fv_accept_match = 1'b0;
        end
      end
    end
  end

  // Frame-set fields of a FIFO word against a queue entry
  function automatic bit same_set(input [4:0] k, input [4:0] n, input clear, input injected,
                                  input [7:0] width, input [Q_W-1:0] entry);
    same_set = (k == entry[Q_K_LSB+:5]) && (n == entry[Q_N_LSB+:5]) && (clear == entry[Q_CLEAR])
        && (injected == entry[Q_INJECTED]) && (width == entry[Q_WIDTH_LSB+:8]);
  endfunction

  wire fv_head_same = same_set(
      u_dut.ens_frame[u_dut.FR_K_LSB+:5],
      u_dut.ens_frame[u_dut.FR_N_LSB+:5],
      u_dut.ens_frame[u_dut.FR_CLR_PERSIST],
      u_dut.ens_frame[u_dut.FR_INJECTED],
      u_dut.ens_frame[u_dut.FR_TWIDTH_LSB+:8],
      fv_head
  );
  wire fv_second_same = same_set(
      u_dut.u_frame_fifo.g_flop.mem[fv_second_ptr][u_dut.FR_K_LSB+:5],
      u_dut.u_frame_fifo.g_flop.mem[fv_second_ptr][u_dut.FR_N_LSB+:5],
      u_dut.u_frame_fifo.g_flop.mem[fv_second_ptr][u_dut.FR_CLR_PERSIST],
      u_dut.u_frame_fifo.g_flop.mem[fv_second_ptr][u_dut.FR_INJECTED],
      u_dut.u_frame_fifo.g_flop.mem[fv_second_ptr][u_dut.FR_TWIDTH_LSB+:8],
      fv_q_q[1]
  );

  function automatic bit legal_set(input [4:0] k, input [4:0] n);
    legal_set = (k >= 5'd1) && (k <= n) && (n <= 5'd16);
  endfunction

  wire [PERSIST_W-2:0] fv_hist_now = dec_valid ? {fv_hist_q[PERSIST_W-3:0], fv_hit_valid} : fv_hist_q;

  always @* begin
    if (rst_n && REACH == 0) begin
      h_hist : assert (u_dut.ens_hist_q == fv_hist_now);
      h_count : assert (u_dut.u_frame_fifo.count_q == {1'b0, fv_q_count_q});
      h_pointers :
      assert (u_dut.u_frame_fifo.g_flop.wr_ptr_q
          == u_dut.u_frame_fifo.g_flop.rd_ptr_q + fv_q_count_q);
      h_head : assert ((fv_q_count_q == 2'd0) || fv_head_same);
      h_second : assert ((fv_q_count_q != 2'd2) || fv_second_same);
      h_frames : assert (fv_q_count_q == {1'b0, fv_in_frame_q} + {1'b0, fv_eof_in_pipe});
      h_ended : assert ((fv_q_count_q == 2'd0) || (fv_head[Q_ENDED] == fv_eof_in_pipe));
      h_open : assert ((fv_q_count_q != 2'd2) || !fv_q_q[1][Q_ENDED]);
      h_accepted : assert (fv_accept_match);
      h_started :
      assert ((fv_q_count_q == 2'd0) || fv_head[Q_STARTED] == (fv_q_count_q == 2'd2
          || !fv_sof_in_pipe));
      h_started_second : assert ((fv_q_count_q != 2'd2) || fv_q_q[1][Q_STARTED] == !fv_sof_in_pipe);
      h_sof_owner : assert (!fv_sof_in_pipe || (fv_q_count_q != 2'd0));
      h_cleared :
      assert ((fv_q_count_q == 2'd0) || !fv_head[Q_STARTED] || !fv_head[Q_CLEAR]
          || (fv_hist_q == {(PERSIST_W - 1) {1'b0}}));
      h_due_cleared :
      assert (!fv_due_q || !fv_due_frame_q[Q_CLEAR] || (fv_hist_q == {(PERSIST_W - 1) {1'b0}}));
      h_legal_head :
      assert ((fv_q_count_q == 2'd0) || legal_set(fv_head[Q_K_LSB+:5], fv_head[Q_N_LSB+:5]));
      h_legal_second :
      assert ((fv_q_count_q != 2'd2) || legal_set(fv_q_q[1][Q_K_LSB+:5], fv_q_q[1][Q_N_LSB+:5]));
      h_legal_due : assert (!fv_due_q || legal_set(fv_due_k, fv_due_n));
      h_tile : assert (!fv_in_tile_q || fv_in_frame_q);
      h_slot : assert (fv_in_tile_q || (fv_slot_q == {SLOT_W{1'b0}}));
    end
  end

  // REACHABILITY
  // As in the trigger harness, each witness is an assertion that its events
  // never all happen, run by a task that expects it to fail.
  reg fv_hit_seen_q;  // a decision with hit and valid
  reg fv_drop_clear_q;  // then a discarded frame that carried the clear
  reg fv_reached;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_hit_seen_q   <= 1'b0;
      fv_drop_clear_q <= 1'b0;
    end else begin
      if (dec_valid && fv_hit_valid) fv_hit_seen_q <= 1'b1;
      if (fv_hit_seen_q && fv_eof && !fv_accepted && fv_head[Q_CLEAR]) fv_drop_clear_q <= 1'b1;
    end
  end

  always @* begin
    case (REACH)
      1: fv_reached = dec_valid && dec_trigger && (fv_due_k == 5'd2);
      2: fv_reached = dec_valid && fv_hit_seen_q && fv_due_frame_q[Q_CLEAR];
      3: fv_reached = dec_valid && fv_drop_clear_q && !fv_due_frame_q[Q_CLEAR] && (fv_due_n > 5'd1);
      default: fv_reached = 1'b0;
    endcase
  end

  always @* begin
    if (rst_n && REACH != 0) begin
      r_not_reached : assert (!fv_reached);
    end
  end

endmodule
