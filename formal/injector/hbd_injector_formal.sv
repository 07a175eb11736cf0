// Formal harness of hbd_injector: its frame and result counts match the true counts and never wrap.
module hbd_injector_formal #(
    parameter PIXEL_W   = 12,
    parameter TILE_MAX  = 64,
    parameter LANES     = 4,
    parameter TREES     = 64,
    parameter DEPTH     = 4,
    parameter PIX_BOUND = 24,
    parameter REACH     = 0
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
    reg_ctx,
    rec_free,
    er_valid,
    er_kind,
    rd_req_ready,
    rd_rsp_valid,
    rd_rsp_data,
    rd_rsp_err,
    rd_rsp_last,
    inj_ready
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hbd_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [2:0] IJ_IDLE = 3'd0;
  localparam [2:0] IJ_WAIT = 3'd1;
  localparam [2:0] IJ_HEAD = 3'd4;
  localparam [2:0] IJ_TILES = 3'd5;
  localparam [2:0] IJ_TAIL = 3'd6;
  localparam [2:0] IJ_DRAIN = 3'd7;
  localparam [7:0] PIX_LIMIT = PIX_BOUND[7:0];

  input clk;
  input rst_n;
  input reg_inj_cmd;
  input [31:0] reg_inj_addr;
  input [15:0] reg_inj_frames;
  input [TCOUNT_W-1:0] reg_inj_tiles;
  input ing_sof_req;
  input ing_in_frame;
  input mom_release_valid;
  input ens_eof_valid;
  input ens_eof_injected;
  input [CTX_W-1:0] reg_ctx;
  input [4:0] rec_free;
  input er_valid;
  input er_kind;
  input rd_req_ready;
  input rd_rsp_valid;
  input [127:0] rd_rsp_data;
  input rd_rsp_err;
  input rd_rsp_last;
  input inj_ready;

  wire inj_sof_req;
  wire reg_ctx_valid;
  wire rd_req_valid;
  wire [31:0] rd_req_addr;
  wire [RD_BEATS_W-1:0] rd_req_beats;
  wire rd_abort;
  wire rd_rsp_ready;
  wire inj_valid;
  wire [1:0] inj_kind;
  wire [TILE_IDX_W-1:0] inj_tile;
  wire [FTOK_W-1:0] inj_data;
  wire inj_accept;
  wire inj_active;
  wire inj_exit;
  wire [15:0] inj_frames_done;
  wire inj_error;
  wire ev_inj_frame;
  wire ev_inj_done;
  wire ev_inj_err;

  hbd_injector #(
      .PIXEL_W (PIXEL_W),
      .TILE_MAX(TILE_MAX),
      .LANES   (LANES),
      .TREES   (TREES),
      .DEPTH   (DEPTH)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .reg_inj_cmd      (reg_inj_cmd),
      .reg_inj_addr     (reg_inj_addr),
      .reg_inj_frames   (reg_inj_frames),
      .reg_inj_tiles    (reg_inj_tiles),
      .ing_sof_req      (ing_sof_req),
      .ing_in_frame     (ing_in_frame),
      .mom_release_valid(mom_release_valid),
      .ens_eof_valid    (ens_eof_valid),
      .ens_eof_injected (ens_eof_injected),
      .inj_sof_req      (inj_sof_req),
      .reg_ctx_valid    (reg_ctx_valid),
      .reg_ctx          (reg_ctx),
      .rec_free         (rec_free),
      .er_valid         (er_valid),
      .er_kind          (er_kind),
      .rd_req_valid     (rd_req_valid),
      .rd_req_ready     (rd_req_ready),
      .rd_req_addr      (rd_req_addr),
      .rd_req_beats     (rd_req_beats),
      .rd_abort         (rd_abort),
      .rd_rsp_valid     (rd_rsp_valid),
      .rd_rsp_ready     (rd_rsp_ready),
      .rd_rsp_data      (rd_rsp_data),
      .rd_rsp_err       (rd_rsp_err),
      .rd_rsp_last      (rd_rsp_last),
      .inj_valid        (inj_valid),
      .inj_ready        (inj_ready),
      .inj_kind         (inj_kind),
      .inj_tile         (inj_tile),
      .inj_data         (inj_data),
      .inj_accept       (inj_accept),
      .inj_active       (inj_active),
      .inj_exit         (inj_exit),
      .inj_frames_done  (inj_frames_done),
      .inj_error        (inj_error),
      .ev_inj_frame     (ev_inj_frame),
      .ev_inj_done      (ev_inj_done),
      .ev_inj_err       (ev_inj_err)
  );

  // RESET AT START
  /* verilator lint_off PROCASSINIT */  // proof-only register starts from its initial value
  reg fv_first_q = 1'b1;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk) fv_first_q <= 1'b0;

  always @* begin
    if (fv_first_q) assume (!rst_n);
  end

  // FRAME CONTEXT, two cycles after every start request
  reg [1:0] fv_sof_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_sof_q <= 2'b00;
    end else begin
      fv_sof_q <= {fv_sof_q[0], ing_sof_req | inj_sof_req};
    end
  end

  assign reg_ctx_valid = fv_sof_q[1];

  // TRUE COUNTS
  // Pixel frames started and not yet left, injected tiles without a result,
  // accepted injected frames without a frame result and injected frame ends
  // that have not left the ensemble. They are wider than the counters.
  wire tok_hs = inj_valid & inj_ready;
  wire tok_tile = tok_hs & (inj_kind == TOK_TILE);
  wire tok_eof = tok_hs & (inj_kind == TOK_EOF);
  wire pix_eof = ens_eof_valid & ~ens_eof_injected;
  wire inj_eof = ens_eof_valid & ens_eof_injected;
  wire res_tile = er_valid & (er_kind == ER_TILE);
  wire res_frame = er_valid & (er_kind == ER_FRAME);

  reg [RD_BEATS_W-1:0] fv_beats_q;  // beats the read master still owes the injector
  wire rd_req_hs = rd_req_valid & rd_req_ready;
  wire rd_rsp_hs = rd_rsp_valid & rd_rsp_ready;
  wire [RD_BEATS_W-1:0] fv_beats_asked = rd_req_hs ? rd_req_beats : {RD_BEATS_W{1'b0}};
  reg [7:0] fv_pix_q;
  reg [7:0] fv_tiles_q;
  reg [7:0] fv_frames_q;
  reg [7:0] fv_eofs_q;

  // A result is a pixel frame's while pixel frames are in flight, because
  // the pipeline keeps frame order.
  wire inj_tile_res = res_tile & (fv_pix_q == 8'd0);
  wire inj_frame_res = res_frame & inj_eof;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_beats_q  <= {RD_BEATS_W{1'b0}};
      fv_pix_q    <= 8'd0;
      fv_tiles_q  <= 8'd0;
      fv_frames_q <= 8'd0;
      fv_eofs_q   <= 8'd0;
    end else begin
      if (rd_abort) begin
        fv_beats_q <= {RD_BEATS_W{1'b0}};
      end else begin
        fv_beats_q <= fv_beats_q + fv_beats_asked - {{(RD_BEATS_W - 1) {1'b0}}, rd_rsp_hs};
      end
      fv_pix_q <= fv_pix_q + {7'd0, ing_sof_req} - {7'd0, mom_release_valid} - {7'd0, pix_eof};
      fv_tiles_q <= fv_tiles_q + {7'd0, tok_tile} - {7'd0, inj_tile_res};
      fv_frames_q <= fv_frames_q + {7'd0, tok_eof & inj_data[EOF_ACCEPTED]} - {7'd0, inj_frame_res};
      fv_eofs_q <= fv_eofs_q + {7'd0, tok_eof} - {7'd0, inj_eof};
    end
  end

  // ENVIRONMENT
  // The ingress drops a frame while injection is accepted or active, an
  // open frame has been counted, and every end belongs to a counted frame.
  // At most PIX_BOUND pixel frames are in flight. This stays an assumption.
  // At most 16 of them are ahead of the token stream, which formal/ingress
  // proves on hbd_ingress and hbd_moments. The others have sent their frame
  // end, and frames with tokens end at least 1,024 cycles apart and leave
  // hbd_ensemble within L (below 2,048) of their end, so at most 3 remain.
  // That time rests on the pipeline depths of hbd_features with hbd_history,
  // the scorer's queue and lanes and hbd_ensemble, which are far too large
  // for a proof here. Only the total is checked, in simulation, by the
  // injector checker's a_pixel_count_bound.
  always @* begin
    if (rst_n && !fv_first_q) begin
      assume (!ing_sof_req || (!inj_active && !inj_accept && ing_in_frame));
      assume (!ing_in_frame || ing_sof_req || fv_pix_q != 8'd0);
      assume ({7'd0, mom_release_valid} + {7'd0, pix_eof} <= fv_pix_q);
      assume (fv_pix_q + {7'd0, ing_sof_req} <= PIX_LIMIT);

      // the read master returns the beats of an accepted transfer and none
      // after an abort
      assume (!rd_rsp_valid || (fv_beats_q != {RD_BEATS_W{1'b0}} && !rd_abort));

      // results follow their tokens, and a frame result leaves with its end
      assume (!res_tile || fv_pix_q != 8'd0 || fv_tiles_q != 8'd0);
      assume (!res_frame || pix_eof || (inj_eof && fv_frames_q != 8'd0));
      assume (!inj_eof || fv_eofs_q != 8'd0);

      // frame ends leave in order and only the last can be discarded, so an
      // end carries a frame result exactly while accepted ends are in flight
      assume (!inj_eof || (res_frame == (fv_frames_q != 8'd0)));

      // the last injected frame end leaves after every result
      assume (!(inj_eof && fv_eofs_q == 8'd1) ||
              (fv_tiles_q == 8'd0 && fv_frames_q == {7'd0, res_frame}));
    end
  end

  // PROPERTIES
  wire [2:0] fv_state = u_dut.ij_state_q;
  wire window = (fv_state != IJ_IDLE) && (fv_state != IJ_WAIT);

  // Helpers for the induction. The token register holds the token its state
  // sends. A tile is loaded only when the tiles and frames awaiting results
  // plus two fit in rec_free, which is at most 31, so the sum below stays at
  // most 31 and the frames awaiting results at most 30. A frame end without a
  // frame result is the aborted frame's, sent last.
  wire fv_frame_open = (fv_state == IJ_TILES || fv_state == IJ_TAIL) && (u_dut.tile_idx_q != 0);
  wire fv_tile_loaded = u_dut.tok_valid_q && (u_dut.tok_kind_q == TOK_TILE);
  wire [7:0] fv_room_used = {3'd0, u_dut.res_tiles_q} + {3'd0, u_dut.res_frames_q} +
      {7'd0, fv_tile_loaded} + {7'd0, fv_frame_open};
  wire [7:0] fv_frames_held = {3'd0, u_dut.res_frames_q} + {7'd0, fv_frame_open};
  wire fv_frame_body = (fv_state == IJ_TILES) || (fv_state == IJ_TAIL);
  wire fv_tail_accepted = fv_state == IJ_TAIL && u_dut.tok_data_q[EOF_ACCEPTED];
  wire fv_tail_discarded = fv_state == IJ_TAIL && !u_dut.tok_data_q[EOF_ACCEPTED];
  wire fv_ends_ok = (fv_eofs_q == fv_frames_q) ||
      (fv_eofs_q == fv_frames_q + 8'd1 && u_dut.abort_q && fv_state == IJ_DRAIN);

  wire fv_token_ok = u_dut.tok_valid_q ?
      ((fv_state == IJ_HEAD && u_dut.tok_kind_q == TOK_SOF) ||
       (fv_state == IJ_TILES && u_dut.tok_kind_q == TOK_TILE) ||
       (fv_state == IJ_TAIL && u_dut.tok_kind_q == TOK_EOF)) :
      (fv_state != IJ_HEAD && fv_state != IJ_TAIL);

  always @(posedge clk) begin
    if (rst_n && !fv_first_q) begin
      a_pixel_count : assert (u_dut.pix_open_q == fv_pix_q[5:0] && fv_pix_q < 8'd64);
      a_start_pixel_idle : assert (!window || (fv_pix_q == 8'd0 && !ing_in_frame));
      a_tile_count : assert (u_dut.res_tiles_q == fv_tiles_q[4:0] && fv_tiles_q < 8'd32);
      a_frame_count : assert (u_dut.res_frames_q == fv_frames_q[4:0] && fv_frames_q < 8'd32);
      a_end_count : assert (u_dut.eof_open_q == fv_eofs_q[4:0] && fv_eofs_q < 8'd32);
      h_token_state : assert (fv_token_ok);
      h_room_used : assert (fv_room_used <= 8'd31);
      h_frames_held : assert (fv_frames_held <= 8'd30);
      h_ends : assert (fv_ends_ok);
      h_head_index : assert (fv_state != IJ_HEAD || u_dut.tile_idx_q == 0);
      h_tiles : assert (fv_state == IJ_IDLE || u_dut.tiles_q != 0);
      h_tile_index : assert (!fv_frame_body || u_dut.tile_idx_q <= {1'b0, u_dut.tiles_q});
      h_tail_accepted : assert (!fv_tail_accepted || u_dut.tile_idx_q == {1'b0, u_dut.tiles_q});
      h_tail_discarded : assert (!fv_tail_discarded || u_dut.abort_q);
      a_idle_empty :
      assert (window || (fv_tiles_q == 8'd0 && fv_frames_q == 8'd0 && fv_eofs_q == 8'd0));
    end
  end

  // WITNESSES
  // Each reach task fails one of these to show the environment lets the
  // injector finish a decided frame, finish an aborted one, and hold 20
  // pixel frames in flight.
  always @(posedge clk) begin
    if (rst_n && !fv_first_q) begin
      if (REACH == 1) r_exit_decided : assert (!(inj_exit && inj_frames_done != 16'd0));
      if (REACH == 2) r_exit_aborted : assert (!(inj_exit && inj_error));
      if (REACH == 3) r_pixels_held : assert (fv_pix_q != 8'd20);
    end
  end

endmodule
