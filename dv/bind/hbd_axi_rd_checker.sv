module hbd_axi_rd_checker #(
    parameter ADDR_W          = 32,
    parameter DATA_W          = 128,
    parameter BEATS_W         = 20,
    parameter MAX_OUTSTANDING = 4
) (
    input               clk,
    input               rst_n,
    input               c0_req_valid,
    input               c0_req_ready,
    input [ ADDR_W-1:0] c0_req_addr,
    input [BEATS_W-1:0] c0_req_beats,
    input               c0_abort,
    input               c0_rsp_valid,
    input               c0_rsp_ready,
    input               c0_rsp_last,
    input               c1_req_valid,
    input               c1_req_ready,
    input [ ADDR_W-1:0] c1_req_addr,
    input [BEATS_W-1:0] c1_req_beats,
    input               c1_abort,
    input               c1_rsp_valid,
    input               c1_rsp_ready,
    input               c1_rsp_last,
    input               m_axi_arvalid,
    input               m_axi_arready,
    input [ ADDR_W-1:0] m_axi_araddr,
    input [        7:0] m_axi_arlen,
    input [        2:0] m_axi_arsize,
    input [        1:0] m_axi_arburst,
    input [        3:0] m_axi_arid,
    input [        3:0] m_axi_arcache,
    input [        2:0] m_axi_arprot,
    input               m_axi_rvalid,
    input               m_axi_rready,
    input               m_axi_rlast
);

  localparam int BYTE_SH = $clog2(DATA_W / 8);

  // Failed assertions, read by testbenches for their summary line
  int unsigned fails = 0;

  function automatic void fail(string what);
    fails++;
    $error("hbd_axi_rd_checker: %s", what);
  endfunction

  // ADDRESS CHANNEL
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      m_axi_araddr
  ) && $stable(
      m_axi_arlen
  ))
  else fail("AR changed before arready");

  a_ar_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> int'(m_axi_arsize) == BYTE_SH && m_axi_arburst == 2'b01 && m_axi_arid == 4'd0
      && m_axi_arcache == 4'b0011 && m_axi_arprot == 3'b000)
  else fail("AR size, burst, ID, cache or prot");

  a_ar_len :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> m_axi_arlen <= 8'd15)
  else fail("burst longer than 16 beats");

  a_ar_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> m_axi_araddr[BYTE_SH-1:0] == '0)
  else fail("unaligned burst address");

  a_ar_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> int'(m_axi_araddr[11:BYTE_SH]) + int'(m_axi_arlen) < (4096 >> BYTE_SH))
  else fail("burst crosses a 4 KB boundary");

  // OUTSTANDING BURSTS AND DATA
  // Bursts accepted on AR and not yet finished, with their beat counts.
  int unsigned burst_beats[$];
  int unsigned beat_in_burst = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_beats.delete();
      beat_in_burst = 0;
    end else begin
      if (m_axi_rvalid && m_axi_rready) begin
        if (burst_beats.size() == 0) begin
          fail("R beat with no burst outstanding");
        end else begin
          // A testbench that drives a wrong rlast on purpose sets +rlast_free,
          // because the block does not count with rlast.
          if (m_axi_rlast != (beat_in_burst + 1 == burst_beats[0]) && !$test$plusargs("rlast_free")) begin
            fail("rlast does not match arlen");
          end
          beat_in_burst++;
          if (beat_in_burst == burst_beats[0]) begin
            void'(burst_beats.pop_front());
            beat_in_burst = 0;
          end
        end
      end
      if (m_axi_arvalid && m_axi_arready) begin
        burst_beats.push_back(int'(m_axi_arlen) + 1);
      end
      if (burst_beats.size() > MAX_OUTSTANDING) begin
        fail($sformatf("%0d bursts outstanding", burst_beats.size()));
      end
    end
  end

  // CLIENT REQUESTS
  a_c0_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      c0_req_valid && !c0_req_ready && !c0_abort |=> c0_req_valid && $stable(
      c0_req_addr
  ) && $stable(
      c0_req_beats
  ))
  else fail("client 0 request changed before it was taken");

  a_c1_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      c1_req_valid && !c1_req_ready && !c1_abort |=> c1_req_valid && $stable(
      c1_req_addr
  ) && $stable(
      c1_req_beats
  ))
  else fail("client 1 request changed before it was taken");

  a_c0_req_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) c0_req_valid |-> c0_req_beats != '0)
  else fail("client 0 asks for zero beats");

  a_c1_req_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) c1_req_valid |-> c1_req_beats != '0)
  else fail("client 1 asks for zero beats");

  a_c0_req_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      c0_req_valid |-> c0_req_addr[BYTE_SH-1:0] == '0)
  else fail("client 0 address not beat aligned");

  a_c1_req_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      c1_req_valid |-> c1_req_addr[BYTE_SH-1:0] == '0)
  else fail("client 1 address not beat aligned");

  // CLIENT RESPONSES
  // Beats still owed to each accepted transfer, oldest first. An abort
  // forgets them, because the master drops every beat issued before it.
  int unsigned owed0[$];
  int unsigned owed1[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed0.delete();
      owed1.delete();
    end else begin
      if (c0_rsp_valid && c0_rsp_ready) begin
        if (owed0.size() == 0) begin
          fail("client 0 beat with no transfer open");
        end else begin
          if (c0_rsp_last != (owed0[0] == 1)) fail("client 0 rsp_last misplaced");
          owed0[0]--;
          if (owed0[0] == 0) void'(owed0.pop_front());
        end
      end
      if (c1_rsp_valid && c1_rsp_ready) begin
        if (owed1.size() == 0) begin
          fail("client 1 beat with no transfer open");
        end else begin
          if (c1_rsp_last != (owed1[0] == 1)) fail("client 1 rsp_last misplaced");
          owed1[0]--;
          if (owed1[0] == 0) void'(owed1.pop_front());
        end
      end
      if (c0_abort) owed0.delete();
      if (c1_abort) owed1.delete();
      if (c0_req_valid && c0_req_ready) owed0.push_back(int'(c0_req_beats));
      if (c1_req_valid && c1_req_ready) owed1.push_back(int'(c1_req_beats));
    end
  end

  a_c0_no_beat_on_abort :
  assert property (@(posedge clk) disable iff (!rst_n) c0_abort |-> !c0_rsp_valid)
  else fail("client 0 beat in its abort cycle");

  a_c1_no_beat_on_abort :
  assert property (@(posedge clk) disable iff (!rst_n) c1_abort |-> !c1_rsp_valid)
  else fail("client 1 beat in its abort cycle");

  a_one_client_beat :
  assert property (@(posedge clk) disable iff (!rst_n) !(c0_rsp_valid && c1_rsp_valid))
  else fail("beat offered to both clients");

  a_beat_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      (c0_rsp_valid && c0_rsp_ready) || (c1_rsp_valid && c1_rsp_ready)
      |-> m_axi_rvalid && m_axi_rready)
  else fail("client beat without an R handshake");

endmodule

bind hbd_axi_rd hbd_axi_rd_checker #(
    .ADDR_W         (ADDR_W),
    .DATA_W         (DATA_W),
    .BEATS_W        (BEATS_W),
    .MAX_OUTSTANDING(MAX_OUTSTANDING)
) u_hbd_axi_rd_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .c0_req_valid (c0_req_valid),
    .c0_req_ready (c0_req_ready),
    .c0_req_addr  (c0_req_addr),
    .c0_req_beats (c0_req_beats),
    .c0_abort     (c0_abort),
    .c0_rsp_valid (c0_rsp_valid),
    .c0_rsp_ready (c0_rsp_ready),
    .c0_rsp_last  (c0_rsp_last),
    .c1_req_valid (c1_req_valid),
    .c1_req_ready (c1_req_ready),
    .c1_req_addr  (c1_req_addr),
    .c1_req_beats (c1_req_beats),
    .c1_abort     (c1_abort),
    .c1_rsp_valid (c1_rsp_valid),
    .c1_rsp_ready (c1_rsp_ready),
    .c1_rsp_last  (c1_rsp_last),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_araddr (m_axi_araddr),
    .m_axi_arlen  (m_axi_arlen),
    .m_axi_arsize (m_axi_arsize),
    .m_axi_arburst(m_axi_arburst),
    .m_axi_arid   (m_axi_arid),
    .m_axi_arcache(m_axi_arcache),
    .m_axi_arprot (m_axi_arprot),
    .m_axi_rvalid (m_axi_rvalid),
    .m_axi_rready (m_axi_rready),
    .m_axi_rlast  (m_axi_rlast)
);
