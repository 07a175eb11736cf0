module hbd_recorder_checker #(
    parameter int REC_BUF = 9,
    parameter int OCC_W   = 5
) (
    input logic             clk,
    input logic             rst_n,
    input logic             er_valid,
    input logic             er_accept,
    input logic [     15:0] reg_ring_size,
    input logic             reg_ring_cfg_wr,
    input logic [     15:0] rec_ring_wr,
    input logic [      4:0] rec_free,
    input logic [      4:0] rec_inflight,
    input logic             rec_busy,
    input logic [OCC_W-1:0] occ_q,
    input logic [      1:0] stg_valid_q,
    input logic             stg_head_q,
    input logic             stg_tail_q,
    input logic [OCC_W-1:0] ready_q,
    input logic [      1:0] ax_state_q,
    input logic             mk_q,
    input logic             mk_drop_q,
    input logic             b_ok_q,
    input logic             b_fail_q,
    input logic             m_axi_awvalid,
    input logic             m_axi_awready,
    input logic [     31:0] m_axi_awaddr,
    input logic [      7:0] m_axi_awlen,
    input logic [      2:0] m_axi_awsize,
    input logic [      1:0] m_axi_awburst,
    input logic [      3:0] m_axi_awid,
    input logic [      3:0] m_axi_awcache,
    input logic [      2:0] m_axi_awprot,
    input logic             m_axi_wvalid,
    input logic             m_axi_wready,
    input logic [    127:0] m_axi_wdata,
    input logic [     15:0] m_axi_wstrb,
    input logic             m_axi_wlast,
    input logic             m_axi_bvalid,
    input logic             m_axi_bready,
    input logic             ev_rec_made,
    input logic             ev_rec_written,
    input logic             ev_rec_overflow,
    input logic             ev_rec_failed
);

  // RECORD IDENTITY
  // Own counters, never cleared by CTRL.CNT_CLR, so the identity is checked
  // from reset on.
  logic [31:0] made_cnt;
  logic [31:0] written_cnt;
  logic [31:0] overflow_cnt;
  logic [31:0] failed_cnt;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      made_cnt     <= '0;
      written_cnt  <= '0;
      overflow_cnt <= '0;
      failed_cnt   <= '0;
    end else begin
      made_cnt     <= made_cnt + 32'(ev_rec_made);
      written_cnt  <= written_cnt + 32'(ev_rec_written);
      overflow_cnt <= overflow_cnt + 32'(ev_rec_overflow);
      failed_cnt   <= failed_cnt + 32'(ev_rec_failed);
    end
  end

  a_record_identity :
  assert property (@(posedge clk) disable iff (!rst_n)
      made_cnt == written_cnt + overflow_cnt + failed_cnt + 32'(rec_inflight));

  a_overflow_is_made :
  assert property (@(posedge clk) disable iff (!rst_n) ev_rec_overflow |-> ev_rec_made);

  a_written_or_failed :
  assert property (@(posedge clk) disable iff (!rst_n) !(ev_rec_written && ev_rec_failed));

  // OCCUPANCY
  a_inflight_max :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(rec_inflight) <= REC_BUF);

  a_occupancy_max :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(occ_q) <= REC_BUF);

  a_free_is_complement :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(rec_free) + 32'(occ_q) == REC_BUF);

  a_busy_when_buffered :
  assert property (@(posedge clk) disable iff (!rst_n) rec_inflight != 0 |-> rec_busy);

  a_staged_is_buffered :
  assert property (@(posedge clk) disable iff (!rst_n) 32'($countones(stg_valid_q)) <= 32'(occ_q));

  // Every accepted record sits in a staging register, in the buffer waiting
  // for the bus, or in the burst in progress. The same invariants close the
  // k-induction of the formal proof.
  wire [1:0] stg_count = 2'(stg_valid_q[0]) + 2'(stg_valid_q[1]);

  a_occupancy_placed :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(occ_q) == 32'(stg_count) + 32'(ready_q) + 32'(ax_state_q != 2'd0));

  a_inflight_lags :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(rec_inflight) + 32'(mk_q && !mk_drop_q) == 32'(occ_q) + 32'(b_ok_q || b_fail_q));

  a_staging_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((stg_count == 2'd1) == (stg_head_q != stg_tail_q)) &&
          (stg_valid_q[stg_head_q] == (stg_count != 2'd0)));

  a_accept_needs_result :
  assert property (@(posedge clk) disable iff (!rst_n) er_accept |-> er_valid);

  a_ring_pointer_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_ring_cfg_wr || reg_ring_size == 0 || rec_ring_wr < reg_ring_size);

  // AXI WRITE ADDRESS
  a_aw_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> m_axi_awlen == 8'd15 && m_axi_awsize == 3'd4 && m_axi_awburst == 2'b01 &&
          m_axi_awid == 4'd0 && m_axi_awcache == 4'b0011 && m_axi_awprot == 3'b000 &&
          m_axi_awaddr[7:0] == 8'd0);

  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      m_axi_awaddr
  ));

  // AXI WRITE DATA
  a_w_strobes :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> m_axi_wstrb == 16'hFFFF);

  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wlast
  ));

  logic [4:0] w_beats;
  logic [1:0] aw_open;  // address handshakes not yet answered
  logic [1:0] w_open;  // data bursts not yet answered

  wire aw_hs = m_axi_awvalid && m_axi_awready;
  wire w_hs = m_axi_wvalid && m_axi_wready;
  wire b_hs = m_axi_bvalid && m_axi_bready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_beats <= '0;
      aw_open <= '0;
      w_open  <= '0;
    end else begin
      if (w_hs) begin
        w_beats <= m_axi_wlast ? 5'd0 : w_beats + 5'd1;
      end
      aw_open <= aw_open + 2'(aw_hs) - 2'(b_hs);
      w_open  <= w_open + 2'(w_hs && m_axi_wlast) - 2'(b_hs);
    end
  end

  a_wlast_on_sixteenth :
  assert property (@(posedge clk) disable iff (!rst_n) w_hs |-> m_axi_wlast == (w_beats == 5'd15));

  // ONE BURST AT A TIME
  a_one_address :
  assert property (@(posedge clk) disable iff (!rst_n) aw_open <= 2'd1);

  a_one_data_burst :
  assert property (@(posedge clk) disable iff (!rst_n) w_open <= 2'd1);

  a_no_address_while_open :
  assert property (@(posedge clk) disable iff (!rst_n) aw_open != 0 |-> !m_axi_awvalid);

  a_no_data_while_open :
  assert property (@(posedge clk) disable iff (!rst_n) w_open != 0 |-> !m_axi_wvalid);

  // AXI WRITE RESPONSE
  a_bready_while_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) aw_open != 0 && w_open != 0 |-> m_axi_bready);

  a_bready_only_when_done :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_bready |-> aw_open != 0 && w_open != 0);

  a_response_counted :
  assert property (@(posedge clk) disable iff (!rst_n) b_hs |=> ev_rec_written || ev_rec_failed);

endmodule

bind hbd_recorder hbd_recorder_checker #(
    .REC_BUF(REC_BUF),
    .OCC_W  (OCC_W)
) u_hbd_recorder_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .er_valid       (er_valid),
    .er_accept      (er_accept),
    .reg_ring_size  (reg_ring_size),
    .reg_ring_cfg_wr(reg_ring_cfg_wr),
    .rec_ring_wr    (rec_ring_wr),
    .rec_free       (rec_free),
    .rec_inflight   (rec_inflight),
    .rec_busy       (rec_busy),
    .occ_q          (occ_q),
    .stg_valid_q    (stg_valid_q),
    .stg_head_q     (stg_head_q),
    .stg_tail_q     (stg_tail_q),
    .ready_q        (ready_q),
    .ax_state_q     (ax_state_q),
    .mk_q           (mk_q),
    .mk_drop_q      (mk_drop_q),
    .b_ok_q         (b_ok_q),
    .b_fail_q       (b_fail_q),
    .m_axi_awvalid  (m_axi_awvalid),
    .m_axi_awready  (m_axi_awready),
    .m_axi_awaddr   (m_axi_awaddr),
    .m_axi_awlen    (m_axi_awlen),
    .m_axi_awsize   (m_axi_awsize),
    .m_axi_awburst  (m_axi_awburst),
    .m_axi_awid     (m_axi_awid),
    .m_axi_awcache  (m_axi_awcache),
    .m_axi_awprot   (m_axi_awprot),
    .m_axi_wvalid   (m_axi_wvalid),
    .m_axi_wready   (m_axi_wready),
    .m_axi_wdata    (m_axi_wdata),
    .m_axi_wstrb    (m_axi_wstrb),
    .m_axi_wlast    (m_axi_wlast),
    .m_axi_bvalid   (m_axi_bvalid),
    .m_axi_bready   (m_axi_bready),
    .ev_rec_made    (ev_rec_made),
    .ev_rec_written (ev_rec_written),
    .ev_rec_overflow(ev_rec_overflow),
    .ev_rec_failed  (ev_rec_failed)
);
