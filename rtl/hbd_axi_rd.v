// AXI4 read master shared by two clients, one ID and in-order data.
module hbd_axi_rd #(
    parameter ADDR_W          = 32,
    parameter DATA_W          = 128,
    parameter BEATS_W         = 20,
    parameter MAX_OUTSTANDING = 4
) (
    input clk,
    input rst_n,

    // CLIENT 0
    input                c0_req_valid,
    output               c0_req_ready,
    input  [ ADDR_W-1:0] c0_req_addr,
    input  [BEATS_W-1:0] c0_req_beats,
    input                c0_abort,
    output               c0_rsp_valid,
    input                c0_rsp_ready,
    output [ DATA_W-1:0] c0_rsp_data,
    output               c0_rsp_err,
    output               c0_rsp_last,

    // CLIENT 1
    input                c1_req_valid,
    output               c1_req_ready,
    input  [ ADDR_W-1:0] c1_req_addr,
    input  [BEATS_W-1:0] c1_req_beats,
    input                c1_abort,
    output               c1_rsp_valid,
    input                c1_rsp_ready,
    output [ DATA_W-1:0] c1_rsp_data,
    output               c1_rsp_err,
    output               c1_rsp_last,

    // AXI4 READ
    output              m_axi_arvalid,
    input               m_axi_arready,
    output [ADDR_W-1:0] m_axi_araddr,
    output [       7:0] m_axi_arlen,
    output [       2:0] m_axi_arsize,
    output [       1:0] m_axi_arburst,
    output [       3:0] m_axi_arid,
    output [       3:0] m_axi_arcache,
    output [       2:0] m_axi_arprot,
    input               m_axi_rvalid,
    output              m_axi_rready,
    input  [DATA_W-1:0] m_axi_rdata,
    input  [       1:0] m_axi_rresp,
    /* verilator lint_off UNUSEDSIGNAL */
    input               m_axi_rlast,    // beats are counted from arlen, the checker compares rlast
    input  [       3:0] m_axi_rid       // one ID in use
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam integer CLIENTS = 2;
  localparam integer BYTE_SH = $clog2(DATA_W / 8);  // address bits inside a beat
  localparam integer BADDR_W = ADDR_W - BYTE_SH;  // beat address
  localparam integer PAGE_SH = 12 - BYTE_SH;  // beat address bits inside 4 KB
  localparam integer PAGE_BEATS = 1 << PAGE_SH;
  localparam integer MAX_BURST = 16;
  localparam integer LEN_W = $clog2(MAX_BURST + 1);  // 1..16
  localparam integer ARLEN_W = $clog2(MAX_BURST);  // 0..15
  localparam integer OUT_W = $clog2(MAX_OUTSTANDING + 1);
  localparam integer OWN_W = 1 + ARLEN_W + 1;  // {last burst, arlen, owner}
  localparam integer OWNFIFO_CW = $clog2(MAX_OUTSTANDING + 1);

  localparam [2:0] SIZE_BEAT = BYTE_SH[2:0];
  localparam [1:0] BURST_INCR = 2'b01;
  localparam [3:0] CACHE_MODIFIABLE = 4'b0011;
  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [LEN_W-1:0] LEN_MAX = MAX_BURST[LEN_W-1:0];
  localparam [PAGE_SH:0] PAGE_BEATS_V = PAGE_BEATS[PAGE_SH:0];

  wire [CLIENTS-1:0] req_valid = {c1_req_valid, c0_req_valid};
  wire [CLIENTS-1:0] abort = {c1_abort, c0_abort};
  wire [CLIENTS-1:0] rsp_ready = {c1_rsp_ready, c0_rsp_ready};
  wire [ ADDR_W-1:0] req_addr                                 [0:CLIENTS-1];
  wire [BEATS_W-1:0] req_beats                                [0:CLIENTS-1];

  assign req_addr[0]  = c0_req_addr;
  assign req_addr[1]  = c1_req_addr;
  assign req_beats[0] = c0_req_beats;
  assign req_beats[1] = c1_req_beats;

  // ADDRESS CHANNEL REGISTER
  reg                   arvalid_q;
  reg  [   BADDR_W-1:0] araddr_q;
  reg  [   ARLEN_W-1:0] arlen_q;
  wire                  ar_free = !arvalid_q || m_axi_arready;

  // OWNER FIFO
  // One entry per burst from the cycle it enters the address register until
  // its last beat, so the FIFO depth bounds the bursts outstanding.
  wire                  own_in_ready;
  wire                  own_out_valid;
  wire [     OWN_W-1:0] own_out_data;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [OWNFIFO_CW-1:0] own_count;  // in_ready alone bounds the bursts
  /* verilator lint_on UNUSEDSIGNAL */
  wire                  head_owner = own_out_data[0];
  wire [   ARLEN_W-1:0] head_arlen = own_out_data[ARLEN_W:1];
  wire                  head_last = own_out_data[OWN_W-1];

  // PER-CLIENT TRANSFER STATE
  reg  [   CLIENTS-1:0] active_q;
  reg  [   CLIENTS-1:0] drain_q;
  reg  [   BADDR_W-1:0] next_addr_q                                    [0:CLIENTS-1];
  reg  [   BEATS_W-1:0] left_q                                         [0:CLIENTS-1];
  reg  [     OUT_W-1:0] outstanding_q                                  [0:CLIENTS-1];
  wire [   CLIENTS-1:0] want;
  wire [   CLIENTS-1:0] grant;
  wire [   CLIENTS-1:0] req_ready;
  wire [   CLIENTS-1:0] drop;
  wire [     LEN_W-1:0] burst_len                                      [0:CLIENTS-1];
  wire [   CLIENTS-1:0] burst_last;
  reg                   rr_q;  // client that wins the next tie

  // BURST SIZING
  // A burst takes the smallest of 16 beats, the beats left to the 4 KB
  // boundary and the beats left in the transfer.
  genvar c;
  generate
    for (c = 0; c < CLIENTS; c = c + 1) begin : g_size
      wire [PAGE_SH:0] to_page = PAGE_BEATS_V - {1'b0, next_addr_q[c][PAGE_SH-1:0]};
      wire [LEN_W-1:0] page_cap = (to_page < {{(PAGE_SH + 1 - LEN_W) {1'b0}}, LEN_MAX}) ?
          to_page[LEN_W-1:0] : LEN_MAX;
      wire left_small = (left_q[c][BEATS_W-1:LEN_W] == {(BEATS_W - LEN_W) {1'b0}})
          && (left_q[c][LEN_W-1:0] <= page_cap);
      assign burst_len[c]  = left_small ? left_q[c][LEN_W-1:0] : page_cap;
      assign burst_last[c] = left_small;
      assign want[c]       = active_q[c] && !abort[c];
      assign req_ready[c]  = !active_q[c] && !drain_q[c] && !abort[c];
      assign drop[c]       = drain_q[c] || abort[c];
    end
  endgenerate

  // ROUND-ROBIN ARBITRATION
  wire issue = ar_free && own_in_ready && (|want);

  assign grant[0] = issue && want[0] && (!want[1] || !rr_q);
  assign grant[1] = issue && want[1] && !grant[0];

  wire               grant_owner = grant[1];
  wire [  LEN_W-1:0] grant_len = grant_owner ? burst_len[1] : burst_len[0];
  wire               grant_last = grant_owner ? burst_last[1] : burst_last[0];
  wire [BADDR_W-1:0] grant_addr = grant_owner ? next_addr_q[1] : next_addr_q[0];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [  LEN_W-1:0] grant_len_m1 = grant_len - 1'b1;  // top bit is zero, lengths are 1 to 16
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ARLEN_W-1:0] grant_arlen = grant_len_m1[ARLEN_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_q <= 1'b0;
    end else if (issue) begin
      rr_q <= !grant_owner;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arvalid_q <= 1'b0;
    end else if (issue) begin
      arvalid_q <= 1'b1;
    end else if (m_axi_arready) begin
      arvalid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      araddr_q <= grant_addr;
      arlen_q  <= grant_arlen;
    end
  end

  // DATA CHANNEL
  reg [ARLEN_W-1:0] beat_q;
  wire head_ready = head_owner ? (drop[1] || rsp_ready[1]) : (drop[0] || rsp_ready[0]);
  wire rready = own_out_valid && head_ready;
  wire beat_hs = m_axi_rvalid && rready;
  wire head_end = (beat_q == head_arlen);
  wire burst_done = beat_hs && head_end;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= {ARLEN_W{1'b0}};
    end else if (burst_done) begin
      beat_q <= {ARLEN_W{1'b0}};
    end else if (beat_hs) begin
      beat_q <= beat_q + 1'b1;
    end
  end

  hbd_fifo #(
      .WIDTH(OWN_W),
      .DEPTH(MAX_OUTSTANDING)
  ) u_owner_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (issue),
      .in_ready (own_in_ready),
      .in_data  ({grant_last, grant_arlen, grant_owner}),
      .out_valid(own_out_valid),
      .out_ready(burst_done),
      .out_data (own_out_data),
      .count    (own_count)
  );

  // TRANSFER BOOKKEEPING
  generate
    for (c = 0; c < CLIENTS; c = c + 1) begin : g_client
      wire accept = req_valid[c] && req_ready[c];
      wire pushed = grant[c];
      wire popped = burst_done && (head_owner == c);
      wire [  OUT_W-1:0] outstanding_next = outstanding_q[c] + {{(OUT_W - 1) {1'b0}}, pushed}
          - {{(OUT_W - 1) {1'b0}}, popped};
      wire [BEATS_W-1:0] len_wide = {{(BEATS_W - LEN_W) {1'b0}}, burst_len[c]};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          active_q[c]      <= 1'b0;
          drain_q[c]       <= 1'b0;
          outstanding_q[c] <= {OUT_W{1'b0}};
        end else begin
          outstanding_q[c] <= outstanding_next;
          drain_q[c]       <= (drain_q[c] || abort[c]) && (outstanding_next != {OUT_W{1'b0}});
          if (abort[c]) begin
            active_q[c] <= 1'b0;
          end else if (accept) begin
            active_q[c] <= (req_beats[c] != {BEATS_W{1'b0}});
          end else if (pushed && burst_last[c]) begin
            active_q[c] <= 1'b0;
          end
        end
      end

      always @(posedge clk) begin
        if (accept) begin
          next_addr_q[c] <= req_addr[c][ADDR_W-1:BYTE_SH];
          left_q[c]      <= req_beats[c];
        end else if (pushed) begin
          next_addr_q[c] <= next_addr_q[c] + {{(BADDR_W - LEN_W) {1'b0}}, burst_len[c]};
          left_q[c]      <= left_q[c] - len_wide;
        end
      end
    end
  endgenerate

  // CLIENT RESPONSES
  wire rsp_err = (m_axi_rresp != RESP_OKAY);
  wire rsp_last = head_last && head_end;
  wire beat_valid = m_axi_rvalid && own_out_valid;

  assign c0_req_ready = req_ready[0];
  assign c0_rsp_valid = beat_valid && (head_owner == 1'b0) && !drop[0];
  assign c0_rsp_data  = m_axi_rdata;
  assign c0_rsp_err   = rsp_err;
  assign c0_rsp_last  = rsp_last;

  assign c1_req_ready = req_ready[1];
  assign c1_rsp_valid = beat_valid && (head_owner == 1'b1) && !drop[1];
  assign c1_rsp_data  = m_axi_rdata;
  assign c1_rsp_err   = rsp_err;
  assign c1_rsp_last  = rsp_last;

  // AXI OUTPUTS
  assign m_axi_arvalid = arvalid_q;
  assign m_axi_araddr  = {araddr_q, {BYTE_SH{1'b0}}};
  assign m_axi_arlen   = {{(8 - ARLEN_W) {1'b0}}, arlen_q};
  assign m_axi_arsize  = SIZE_BEAT;
  assign m_axi_arburst = BURST_INCR;
  assign m_axi_arid    = 4'd0;
  assign m_axi_arcache = CACHE_MODIFIABLE;
  assign m_axi_arprot  = 3'b000;
  assign m_axi_rready  = rready;

endmodule
