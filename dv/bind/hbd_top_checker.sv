// Protocol checker and corner-case cover points on the ports of hbd_top, with a few internal taps.
module hbd_top_checker #(
    parameter int PIXEL_W = 16
) (
    input logic         clk,
    input logic         rst_n,
    input logic         s_axis_tvalid,
    input logic         s_axis_tready,
    input logic [ 63:0] s_axis_tdata,
    input logic         s_axis_tuser,
    input logic         s_axis_tlast,
    input logic         apb_psel,
    input logic         apb_penable,
    input logic         apb_pwrite,
    input logic [ 11:0] apb_paddr,
    input logic [ 31:0] apb_pwdata,
    input logic [  3:0] apb_pstrb,
    input logic [  2:0] apb_pprot,
    input logic [ 31:0] apb_prdata,
    input logic         apb_pready,
    input logic         apb_pslverr,
    input logic         m_axi_arvalid,
    input logic         m_axi_arready,
    input logic [ 31:0] m_axi_araddr,
    input logic [  7:0] m_axi_arlen,
    input logic [  2:0] m_axi_arsize,
    input logic [  1:0] m_axi_arburst,
    input logic [  3:0] m_axi_arid,
    input logic [  3:0] m_axi_arcache,
    input logic [  2:0] m_axi_arprot,
    input logic         m_axi_rvalid,
    input logic         m_axi_rready,
    input logic [127:0] m_axi_rdata,
    input logic [  1:0] m_axi_rresp,
    input logic         m_axi_rlast,
    input logic [  3:0] m_axi_rid,
    input logic         m_axi_awvalid,
    input logic         m_axi_awready,
    input logic [ 31:0] m_axi_awaddr,
    input logic [  7:0] m_axi_awlen,
    input logic [  2:0] m_axi_awsize,
    input logic [  1:0] m_axi_awburst,
    input logic [  3:0] m_axi_awid,
    input logic [  3:0] m_axi_awcache,
    input logic [  2:0] m_axi_awprot,
    input logic         m_axi_wvalid,
    input logic         m_axi_wready,
    input logic [127:0] m_axi_wdata,
    input logic [ 15:0] m_axi_wstrb,
    input logic         m_axi_wlast,
    input logic         m_axi_bvalid,
    input logic         m_axi_bready,
    input logic [  1:0] m_axi_bresp,
    input logic [  3:0] m_axi_bid,
    input logic         trigger_o,
    input logic         irq_o,
    input logic         core_rst_n,         // synchronized reset
    input logic         inj_sof_req,
    input logic         ing_last_beat,
    input logic [ 31:0] ing_last_frame,
    input logic         ing_ctx_valid,
    input logic [ 31:0] ing_ctx_frame,
    input logic         dec_valid,
    input logic         dec_trigger,
    input logic         dec_injected,
    input logic [ 31:0] dec_frame,
    input logic         ing_sof_req,
    input logic         mom_release_valid,
    input logic         mom_eof_now,        // frame end decided at F5, a cycle before its token
    input logic [ 11:0] applied_last_line,  // H - 1 taken by the ingress
    input logic [ 15:0] applied_pedestal
);

  localparam int RD_OUTSTANDING = 4;
  localparam int MAX_BEATS = 16;
  localparam int BEAT_BYTES = 16;
  localparam int PAGE_BYTES = 4096;
  localparam int TRIG_WIDTH_MAX = 255;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [2:0] SIZE_16B = 3'd4;
  localparam logic [3:0] CACHE_BUFFERABLE_MODIFIABLE = 4'b0011;

  logic ar_hs;
  logic r_hs;
  logic aw_hs;
  logic w_hs;
  logic b_hs;
  logic apb_access;

  assign ar_hs = m_axi_arvalid && m_axi_arready;
  assign r_hs = m_axi_rvalid && m_axi_rready;
  assign aw_hs = m_axi_awvalid && m_axi_awready;
  assign w_hs = m_axi_wvalid && m_axi_wready;
  assign b_hs = m_axi_bvalid && m_axi_bready;
  assign apb_access = apb_psel && apb_penable;

  // BOOKKEEPING
  logic [3:0] rd_open;  // read bursts accepted and not yet ended by their last beat
  logic [7:0] rd_len[8];  // arlen of each open burst, oldest at rd_head
  logic [2:0] rd_head;
  logic [2:0] rd_tail;
  logic [7:0] r_beat;  // beats of the oldest open burst so far
  logic r_end;
  logic [4:0] w_beat;  // write beats of the current burst so far
  logic [1:0] aw_open;  // write addresses awaiting their response
  logic [1:0] w_done;  // complete write bursts awaiting their response
  logic [8:0] trig_run;  // cycles trigger_o has been high

  // Bursts end by their length, because the block does not count with rlast.
  assign r_end = r_hs && r_beat == rd_len[rd_head];

  always_ff @(posedge clk) if (ar_hs) rd_len[rd_tail] <= m_axi_arlen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_open <= '0;
      rd_head <= '0;
      rd_tail <= '0;
      r_beat  <= '0;
      w_beat  <= '0;
      aw_open <= '0;
      w_done  <= '0;
    end else begin
      rd_open <= rd_open + 4'(ar_hs) - 4'(r_end);
      if (ar_hs) rd_tail <= rd_tail + 3'd1;
      if (r_end) rd_head <= rd_head + 3'd1;
      if (r_hs) r_beat <= r_end ? 8'd0 : r_beat + 8'd1;
      if (w_hs) w_beat <= m_axi_wlast ? 5'd0 : w_beat + 5'd1;
      aw_open <= aw_open + 2'(aw_hs) - 2'(b_hs);
      w_done  <= w_done + 2'(w_hs && m_axi_wlast) - 2'(b_hs);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !trigger_o) trig_run <= '0;
    else if (trig_run != 9'h1FF) trig_run <= trig_run + 9'd1;
  end

  // The port properties are also off while the synchronized reset is low.
  // The simulator takes disable iff only at the clock edge, so a pulse of rst_n
  // between edges would otherwise leave them on across the reset.

  // PIXEL STREAM
  // tready is checked during reset too, where the specification also holds it high.
  a_tready_high :
  assert property (@(posedge clk) s_axis_tready);

  // APB
  a_pready_high :
  assert property (@(posedge clk) disable iff (!rst_n || !core_rst_n) apb_access |-> apb_pready);

  a_penable_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n || !core_rst_n) $rose(
      apb_penable
  ) |-> apb_psel && $past(
      apb_psel && !apb_penable
  ));

  a_apb_request_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !core_rst_n) apb_psel && !apb_penable |=> apb_psel &&
      apb_penable && $stable(
      apb_paddr
  ) && $stable(
      apb_pwrite
  ) && $stable(
      apb_pwdata
  ) && $stable(
      apb_pstrb
  ) && $stable(
      apb_pprot
  ));

  // AXI READ ADDRESS
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !core_rst_n) m_axi_arvalid && !m_axi_arready |=>
      m_axi_arvalid && $stable(
      m_axi_araddr
  ) && $stable(
      m_axi_arlen
  ) && $stable(
      m_axi_arsize
  ) && $stable(
      m_axi_arburst
  ) && $stable(
      m_axi_arid
  ) && $stable(
      m_axi_arcache
  ) && $stable(
      m_axi_arprot
  ));

  a_ar_fields :
  assert property (@(posedge clk) disable iff (!rst_n || !core_rst_n) m_axi_arvalid |-> 32'(m_axi_arlen) < MAX_BEATS &&
      m_axi_arsize == SIZE_16B && m_axi_arburst == BURST_INCR && m_axi_arid == '0 &&
      m_axi_arcache == CACHE_BUFFERABLE_MODIFIABLE && m_axi_arprot == '0 &&
      m_axi_araddr[3:0] == '0);

  a_ar_no_4k_cross :
  assert property (@(posedge clk) disable iff (!rst_n || !core_rst_n) m_axi_arvalid |->
      32'(m_axi_araddr[11:0]) + (32'(m_axi_arlen) + 1) * BEAT_BYTES <= PAGE_BYTES);

  a_rd_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n || !core_rst_n) 32'(rd_open) <= RD_OUTSTANDING);

  a_ar_within_limit :
  assert property (@(posedge clk) disable iff (!rst_n || !core_rst_n) ar_hs |-> 32'(rd_open) < RD_OUTSTANDING ||
      r_end);

  // AXI READ DATA (slave side, checks the testbench memory)
  a_r_needs_request :
  assert property (@(posedge clk) disable iff (!rst_n || !core_rst_n) m_axi_rvalid |-> rd_open != 0);

  a_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !core_rst_n) m_axi_rvalid && !m_axi_rready |=>
      m_axi_rvalid && $stable(
      m_axi_rdata
  ) && $stable(
      m_axi_rresp
  ) && $stable(
      m_axi_rlast
  ) && $stable(
      m_axi_rid
  ));

  // AXI WRITE ADDRESS
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !core_rst_n) m_axi_awvalid && !m_axi_awready |=>
      m_axi_awvalid && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awlen
  ) && $stable(
      m_axi_awsize
  ) && $stable(
      m_axi_awburst
  ) && $stable(
      m_axi_awid
  ) && $stable(
      m_axi_awcache
  ) && $stable(
      m_axi_awprot
  ));

  a_aw_fields :
  assert property (@(posedge clk) disable iff (!rst_n || !core_rst_n) m_axi_awvalid |->
      m_axi_awlen == 8'(MAX_BEATS - 1) && m_axi_awsize == SIZE_16B &&
      m_axi_awburst == BURST_INCR && m_axi_awid == '0 &&
      m_axi_awcache == CACHE_BUFFERABLE_MODIFIABLE && m_axi_awprot == '0 &&
      m_axi_awaddr[7:0] == '0);

  a_aw_no_4k_cross :
  assert property (@(posedge clk) disable iff (!rst_n || !core_rst_n) m_axi_awvalid |->
      32'(m_axi_awaddr[11:0]) + (32'(m_axi_awlen) + 1) * BEAT_BYTES <= PAGE_BYTES);

  a_one_write_address :
  assert property (@(posedge clk) disable iff (!rst_n || !core_rst_n) aw_open <= 2'd1);

  a_aw_waits_for_response :
  assert property (@(posedge clk) disable iff (!rst_n || !core_rst_n) aw_hs |-> aw_open == '0 || b_hs);

  // AXI WRITE DATA
  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !core_rst_n) m_axi_wvalid && !m_axi_wready |=>
      m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wstrb
  ) && $stable(
      m_axi_wlast
  ));

  a_wstrb_full :
  assert property (@(posedge clk) disable iff (!rst_n || !core_rst_n) m_axi_wvalid |-> m_axi_wstrb == '1);

  a_wlast_on_beat_16 :
  assert property (@(posedge clk) disable iff (!rst_n || !core_rst_n) w_hs |->
      m_axi_wlast == (w_beat == 5'(MAX_BEATS - 1)));

  a_one_write_burst :
  assert property (@(posedge clk) disable iff (!rst_n || !core_rst_n) w_done <= 2'd1);

  a_w_waits_for_response :
  assert property (@(posedge clk) disable iff (!rst_n || !core_rst_n) m_axi_wvalid |-> w_done == '0 || b_hs);

  // AXI WRITE RESPONSE
  a_b_needs_request :
  assert property (@(posedge clk) disable iff (!rst_n || !core_rst_n) m_axi_bvalid |-> aw_open != 0 &&
      w_done != 0);

  a_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !core_rst_n) m_axi_bvalid && !m_axi_bready |=>
      m_axi_bvalid && $stable(
      m_axi_bresp
  ) && $stable(
      m_axi_bid
  ));

  a_bready_while_awaited :
  assert property (@(posedge clk) disable iff (!rst_n || !core_rst_n) aw_open != 0 && w_done != 0 |->
      m_axi_bready);

  // OUTPUTS IN RESET
  // Sampled at the falling edge because the first rising edge can still see
  // the random power-up state of two-state simulation.
  a_no_valid_in_reset :
  assert property (@(negedge clk) !rst_n |-> !m_axi_arvalid && !m_axi_awvalid &&
      !m_axi_wvalid && !trigger_o);

  // TRIGGER
  a_trigger_width :
  assert property (@(posedge clk) disable iff (!rst_n || !core_rst_n) 32'(trig_run) <= TRIG_WIDTH_MAX);

  // ACCEPTED FRAME NUMBER
  // Every tuser beat and every injected start takes the next frame number.
  // The reference counts tuser beats into the ingress port register and
  // injected starts on the block's own reset, and an accept always closes
  // the frame of the latest tuser.
  logic        port_start;
  logic [31:0] starts_seen;
  logic [31:0] open_frame;
  logic        open_valid;  // latest tuser frame not yet closed or overtaken

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      port_start  <= 1'b0;
      starts_seen <= '0;
      open_frame  <= '0;
      open_valid  <= 1'b0;
    end else begin
      port_start  <= s_axis_tvalid && s_axis_tready && s_axis_tuser;
      starts_seen <= starts_seen + 32'(port_start) + 32'(inj_sof_req);
      if (port_start) begin
        open_frame <= starts_seen + 32'd1;
        open_valid <= 1'b1;
      end else if (ing_last_beat || inj_sof_req) begin
        open_valid <= 1'b0;
      end
    end
  end

  a_last_beat_frame :
  assert property (@(posedge clk) disable iff (!core_rst_n) ing_last_beat |-> open_valid &&
      ing_last_frame == open_frame);

  // TRIGGERED FRAME NUMBER
  // The pin rises only after a pixel decision with its trigger flag set has
  // carried the number counted above for the latest accepted frame.
  logic [31:0] accepted_frame;
  logic        accepted_claimed;

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      accepted_frame   <= '0;
      accepted_claimed <= 1'b0;
    end else if (ing_last_beat) begin
      accepted_frame   <= open_frame;
      accepted_claimed <= 1'b0;
    end else if (dec_valid && !dec_injected && dec_trigger && dec_frame == accepted_frame) begin
      accepted_claimed <= 1'b1;
    end
  end

  a_trigger_frame :
  assert property (@(posedge clk) disable iff (!core_rst_n) $rose(trigger_o) |-> accepted_claimed);

  // PIXEL FRAMES AHEAD OF THE TOKEN STREAM
  // Frames counted by the injector that the moments unit has neither
  // released nor closed, the part of the injector's count ahead of the token
  // stream. The same bound is proved in formal/ingress.
  localparam int FRAMES_AHEAD_MAX = 16;

  logic       eof_decided;
  logic [7:0] frames_ahead;

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      eof_decided  <= 1'b0;
      frames_ahead <= '0;
    end else begin
      eof_decided  <= mom_eof_now;
      frames_ahead <= frames_ahead + 8'(ing_sof_req) - 8'(mom_release_valid) - 8'(eof_decided);
    end
  end

  a_frames_ahead :
  assert property (@(posedge clk) disable iff (!core_rst_n)
      32'(frames_ahead) + 32'(ing_sof_req) <= FRAMES_AHEAD_MAX);

  a_frames_ahead_ends :
  assert property (@(posedge clk) disable iff (!core_rst_n)
      32'(mom_release_valid) + 32'(eof_decided) <= 32'(frames_ahead));

  // CORNER CASES
  // Records are rebuilt from the write data beats (word j in beat j / 4).
  // Frame height and pedestal are the ones the ingress took for the frame,
  // so a refused apply leaves them as the block does.
  localparam logic [11:0] REG_CTRL = 12'h010;
  localparam int CTRL_SWAP = 1;
  localparam logic [31:0] IMAGE_MAGIC = 32'h4D444248;
  localparam logic [31:0] FEATURE_MIN = 32'hFF80_0000;  // -2^23, log2 default
  localparam logic [31:0] FEATURE_ONE = 32'h0040_0000;  // 1.0 with 22 fraction bits
  localparam logic [31:0] PIXEL_ONES = (32'd1 << PIXEL_W) - 32'd1;
  localparam int REC_TILE = 1;
  localparam int REC_FLAG_INJECTED = 8;  // record flag bit 0 in word 0
  localparam int IMAGE_ROOT_OFFSET = 64;  // first tree word, the root of tree 0
  localparam int IMAGE_ID_OFFSET = 16;  // header beat 1, model ID in word 5

  logic        beat_hs;
  logic        apb_write_done;
  logic [11:0] apb_word;
  logic        swap_request;
  logic [12:0] beat_line;

  assign beat_hs = s_axis_tvalid && s_axis_tready;
  assign apb_write_done = apb_access && apb_pready && apb_pwrite && !apb_pslverr;
  assign apb_word = {apb_paddr[11:2], 2'b00};
  assign swap_request = apb_write_done && apb_word == REG_CTRL && apb_pstrb[0] &&
      apb_pwdata[CTRL_SWAP];

  // Applied set
  logic [11:0] frame_last_line;  // of the latest pixel frame with a context
  logic [12:0] line_count;  // lines of the current frame ended so far
  logic [15:0] frame_pedestal[int unsigned];  // by frame number

  assign beat_line = s_axis_tuser ? 13'd0 : line_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_count <= '0;
    end else begin
      if (beat_hs && s_axis_tlast) line_count <= beat_line + 13'd1;
      else if (beat_hs && s_axis_tuser) line_count <= '0;
    end
  end

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      frame_last_line <= 12'd255;
    end else if (ing_ctx_valid) begin
      frame_last_line <= applied_last_line;
    end
  end

  always @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) frame_pedestal.delete();
    else if (ing_ctx_valid) frame_pedestal[ing_ctx_frame] = applied_pedestal;
  end

  // Root node of tree 0 of every model image read, by model ID
  int unsigned        read_addr     [$];
  int unsigned        read_len      [$];
  int unsigned        read_beat;
  int unsigned        image_base;
  logic               image_open;
  logic        [ 4:0] root_feature  [int unsigned];
  logic        [31:0] root_threshold[int unsigned];
  int unsigned        image_id      [int unsigned];  // model ID by image base

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_addr.delete();
      read_len.delete();
      read_beat  = 0;
      image_open = 1'b0;
    end else begin
      if (r_hs && read_addr.size() > 0) begin
        int unsigned address;
        address = read_addr[0] + BEAT_BYTES * read_beat;
        if (m_axi_rdata[31:0] == IMAGE_MAGIC && m_axi_rdata[63:32] == 32'd1) begin
          image_base = address;
          image_open = 1'b1;
        end else if (image_open && address == image_base + IMAGE_ID_OFFSET) begin
          image_id[image_base] = m_axi_rdata[63:32];
        end else if (image_open && address == image_base + IMAGE_ROOT_OFFSET && image_id.exists(
                image_base
            )) begin
          root_feature[image_id[image_base]]   = m_axi_rdata[4:0];
          root_threshold[image_id[image_base]] = {{8{m_axi_rdata[28]}}, m_axi_rdata[28:5]};
        end
        if (read_beat == read_len[0]) begin
          void'(read_addr.pop_front());
          void'(read_len.pop_front());
          read_beat = 0;
        end else begin
          read_beat = read_beat + 1;
        end
      end
      if (ar_hs) begin
        read_addr.push_back(m_axi_araddr);
        read_len.push_back(32'(m_axi_arlen));
      end
    end
  end

  // Records
  logic [31:0] record_word        [64];
  logic        seen_empty;
  logic        seen_single_bright;
  logic        seen_saturated;
  logic        seen_on_threshold;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_empty         <= 1'b0;
      seen_single_bright <= 1'b0;
      seen_saturated     <= 1'b0;
      seen_on_threshold  <= 1'b0;
    end else begin
      logic tile_record;
      logic pixel_record;
      logic [31:0] flags;
      logic [31:0] model;
      logic known_frame;
      if (w_hs) begin
        for (int k = 0; k < 4; k++) record_word[4*32'(w_beat)+k] = m_axi_wdata[32*k+:32];
      end
      tile_record = w_hs && m_axi_wlast && 32'(record_word[0][7:0]) == REC_TILE;
      pixel_record = tile_record && !record_word[0][REC_FLAG_INJECTED];
      flags = record_word[6];
      model = record_word[4];
      known_frame = frame_pedestal.exists(record_word[1]);

      // Pixel tile records only, except for the threshold, which an injected
      // vector meets in the same compare
      // M00 = 0: LOGFLUX_A takes its default
      seen_empty <= pixel_record && flags[0] && record_word[16] == FEATURE_MIN;

      // Bright set not empty with mu20 + mu02 = 0 (ELONG_B default), so all of
      // its flux is on one pixel, and VARX_B, VARY_B, COV_B exactly zero
      seen_single_bright <= pixel_record && !flags[7] && flags[13] && record_word[26] == '0 &&
          record_word[27] == '0 && record_word[28] == '0;

      // Every pixel saturated, the peak at all-ones and a flat tile
      seen_saturated <= pixel_record && known_frame && record_word[31] == FEATURE_ONE &&
          record_word[32] == PIXEL_ONES - 32'(frame_pedestal[record_word[1]]) &&
          record_word[21] == '0 && record_word[22] == '0 && !flags[6] &&
          record_word[19] == record_word[20] && record_word[17] == record_word[18];

      // The tile's feature at the root of tree 0 equals that node's threshold
      seen_on_threshold <= tile_record && root_feature.exists(
          model
      ) && record_word[16+32'(root_feature[model])] == root_threshold[model];
    end
  end

  c_empty_tile :
  cover property (@(posedge clk) disable iff (!rst_n || !core_rst_n) seen_empty);

  c_single_bright_pixel :
  cover property (@(posedge clk) disable iff (!rst_n || !core_rst_n) seen_single_bright);

  c_saturated_tile :
  cover property (@(posedge clk) disable iff (!rst_n || !core_rst_n) seen_saturated);

  c_feature_on_threshold :
  cover property (@(posedge clk) disable iff (!rst_n || !core_rst_n) seen_on_threshold);

  c_swap_on_last_beat :
  cover property (@(posedge clk) disable iff (!rst_n || !core_rst_n) swap_request && beat_hs && s_axis_tlast &&
      beat_line == {1'b0, frame_last_line});

endmodule

bind hbd_top hbd_top_checker #(
    .PIXEL_W(PIXEL_W)
) u_hbd_top_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_axis_tvalid    (s_axis_tvalid),
    .s_axis_tready    (s_axis_tready),
    .s_axis_tdata     (s_axis_tdata),
    .s_axis_tuser     (s_axis_tuser),
    .s_axis_tlast     (s_axis_tlast),
    .apb_psel         (apb_psel),
    .apb_penable      (apb_penable),
    .apb_pwrite       (apb_pwrite),
    .apb_paddr        (apb_paddr),
    .apb_pwdata       (apb_pwdata),
    .apb_pstrb        (apb_pstrb),
    .apb_pprot        (apb_pprot),
    .apb_prdata       (apb_prdata),
    .apb_pready       (apb_pready),
    .apb_pslverr      (apb_pslverr),
    .m_axi_arvalid    (m_axi_arvalid),
    .m_axi_arready    (m_axi_arready),
    .m_axi_araddr     (m_axi_araddr),
    .m_axi_arlen      (m_axi_arlen),
    .m_axi_arsize     (m_axi_arsize),
    .m_axi_arburst    (m_axi_arburst),
    .m_axi_arid       (m_axi_arid),
    .m_axi_arcache    (m_axi_arcache),
    .m_axi_arprot     (m_axi_arprot),
    .m_axi_rvalid     (m_axi_rvalid),
    .m_axi_rready     (m_axi_rready),
    .m_axi_rdata      (m_axi_rdata),
    .m_axi_rresp      (m_axi_rresp),
    .m_axi_rlast      (m_axi_rlast),
    .m_axi_rid        (m_axi_rid),
    .m_axi_awvalid    (m_axi_awvalid),
    .m_axi_awready    (m_axi_awready),
    .m_axi_awaddr     (m_axi_awaddr),
    .m_axi_awlen      (m_axi_awlen),
    .m_axi_awsize     (m_axi_awsize),
    .m_axi_awburst    (m_axi_awburst),
    .m_axi_awid       (m_axi_awid),
    .m_axi_awcache    (m_axi_awcache),
    .m_axi_awprot     (m_axi_awprot),
    .m_axi_wvalid     (m_axi_wvalid),
    .m_axi_wready     (m_axi_wready),
    .m_axi_wdata      (m_axi_wdata),
    .m_axi_wstrb      (m_axi_wstrb),
    .m_axi_wlast      (m_axi_wlast),
    .m_axi_bvalid     (m_axi_bvalid),
    .m_axi_bready     (m_axi_bready),
    .m_axi_bresp      (m_axi_bresp),
    .m_axi_bid        (m_axi_bid),
    .trigger_o        (trigger_o),
    .irq_o            (irq_o),
    .core_rst_n       (rst_sync_n),
    .inj_sof_req      (inj_sof_req),
    .ing_last_beat    (ing_last_beat),
    .ing_last_frame   (ing_last_frame),
    .ing_ctx_valid    (ing_ctx_valid),
    .ing_ctx_frame    (ing_ctx[CTX_FRAME_LSB+:32]),
    .dec_valid        (dec_valid),
    .dec_trigger      (dec_trigger),
    .dec_injected     (dec_injected),
    .dec_frame        (er_data[ER_FRAME_LSB+:32]),
    .ing_sof_req      (ing_sof_req),
    .mom_release_valid(mom_release_valid),
    .mom_eof_now      (u_moments.eof_now),
    .applied_last_line(u_ingress.frm_last_line),
    .applied_pedestal (u_ingress.frm_pedestal)
);
