// Top-level testbench of hbd_top, sequenced and scored by the C side over DPI-C.

module tb_top #(
    parameter int PIXEL_W  = 16,
    parameter int TILE_MAX = 512,
    parameter int LANES    = 16,
    parameter int TREES    = 256,
    parameter int DEPTH    = 6
);

  import hbd_tb_pkg::*;

  localparam int HALF_PERIOD_PS = 1389;  // 360 MHz core clock

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n;
  logic rst_drive_n = 1'b1;
  logic power_on_n = 1'b1;
  longint edge_n = 0;

  always #(HALF_PERIOD_PS) clk = ~clk;

  // A falling edge ahead of the first clock edge, so the asynchronous reset
  // acts before any flop is sampled.
  initial begin
    #1 power_on_n = 1'b0;
    #(2 * HALF_PERIOD_PS) power_on_n = 1'b1;
  end
  assign rst_n = rst_drive_n & power_on_n;

  // PORTS
  logic s_axis_tvalid = 1'b0;
  logic s_axis_tready;
  logic [63:0] s_axis_tdata = '0;
  logic s_axis_tuser = 1'b0;
  logic s_axis_tlast = 1'b0;

  logic apb_psel = 1'b0;
  logic apb_penable = 1'b0;
  logic apb_pwrite = 1'b0;
  logic [11:0] apb_paddr = '0;
  logic [31:0] apb_pwdata = '0;
  logic [3:0] apb_pstrb = '0;
  logic [2:0] apb_pprot = '0;
  logic [31:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;

  logic m_axi_arvalid;
  logic m_axi_arready;
  logic [31:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic [3:0] m_axi_arid;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  logic m_axi_rvalid;
  logic m_axi_rready;
  logic [127:0] m_axi_rdata;
  logic [1:0] m_axi_rresp;
  logic m_axi_rlast;
  logic [3:0] m_axi_rid;

  logic m_axi_awvalid;
  logic m_axi_awready;
  logic [31:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic [3:0] m_axi_awid;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic m_axi_wvalid;
  logic m_axi_wready;
  logic [127:0] m_axi_wdata;
  logic [15:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_bvalid;
  logic m_axi_bready;
  logic [1:0] m_axi_bresp;
  logic [3:0] m_axi_bid;

  logic trigger_o;
  logic irq_o;

  // DESIGN UNDER TEST
  hbd_top #(
      .PIXEL_W (PIXEL_W),
      .TILE_MAX(TILE_MAX),
      .LANES   (LANES),
      .TREES   (TREES),
      .DEPTH   (DEPTH)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tuser (s_axis_tuser),
      .s_axis_tlast (s_axis_tlast),
      .apb_psel     (apb_psel),
      .apb_penable  (apb_penable),
      .apb_pwrite   (apb_pwrite),
      .apb_paddr    (apb_paddr),
      .apb_pwdata   (apb_pwdata),
      .apb_pstrb    (apb_pstrb),
      .apb_pprot    (apb_pprot),
      .apb_prdata   (apb_prdata),
      .apb_pready   (apb_pready),
      .apb_pslverr  (apb_pslverr),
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
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rid    (m_axi_rid),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bid    (m_axi_bid),
      .trigger_o    (trigger_o),
      .irq_o        (irq_o)
  );

  // MEMORY MODEL ON BOTH MASTERS
  hbd_tb_axi_rd_mem u_rd_mem (
      .clk    (clk),
      .rst_n  (rst_n),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .araddr (m_axi_araddr),
      .arlen  (m_axi_arlen),
      .rvalid (m_axi_rvalid),
      .rready (m_axi_rready),
      .rdata  (m_axi_rdata),
      .rresp  (m_axi_rresp),
      .rlast  (m_axi_rlast),
      .rid    (m_axi_rid)
  );

  hbd_tb_axi_wr_mem u_wr_mem (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .awaddr (m_axi_awaddr),
      .wvalid (m_axi_wvalid),
      .wready (m_axi_wready),
      .wdata  (m_axi_wdata),
      .wstrb  (m_axi_wstrb),
      .wlast  (m_axi_wlast),
      .bvalid (m_axi_bvalid),
      .bready (m_axi_bready),
      .bresp  (m_axi_bresp),
      .bid    (m_axi_bid)
  );

  // START
  initial begin
    string test;
    string cases;
    string out;
    int seed;

    if (!$value$plusargs("test=%s", test)) test = "smoke";
    if (!$value$plusargs("cases=%s", cases)) cases = ".";
    if (!$value$plusargs("out=%s", out)) out = ".";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (tb_init(test, cases, out, seed, PIXEL_W, TILE_MAX, LANES, TREES, DEPTH) != 0) begin
      void'(tb_final());
      $finish;
    end
  end

  // SEQUENCER, DRIVERS AND MONITORS
  // A single process samples every port and drives every input, so the C
  // side sees the events of one edge in a fixed order.
  always @(posedge clk) begin
    bit next_rst_n;
    bit psel;
    bit penable;
    bit pwrite;
    int paddr;
    int pwdata;
    int pstrb;
    bit tvalid;
    longint tdata;
    bit tuser;
    bit tlast;
    int done;

    edge_n = edge_n + 1;
    done = tb_cycle(
        edge_n,
        s_axis_tready,
        apb_pready,
        int'(apb_prdata),
        apb_pslverr,
        m_axi_bvalid,
        m_axi_bready,
        int'(m_axi_bresp),
        trigger_o,
        irq_o,
        next_rst_n,
        psel,
        penable,
        pwrite,
        paddr,
        pwdata,
        pstrb,
        tvalid,
        tdata,
        tuser,
        tlast
    );

    rst_drive_n <= next_rst_n;
    apb_psel <= psel;
    apb_penable <= penable;
    apb_pwrite <= pwrite;
    apb_paddr <= paddr[11:0];
    apb_pwdata <= pwdata;
    apb_pstrb <= pstrb[3:0];
    apb_pprot <= 3'(tb_apb_pprot());
    s_axis_tvalid <= tvalid;
    s_axis_tdata <= tdata;
    s_axis_tuser <= tuser;
    s_axis_tlast <= tlast;

    // WATCHDOG
    if (done == 0 && edge_n >= tb_budget()) begin
      void'(tb_watchdog(edge_n));
      done = 1;
    end

    if (done != 0) begin
      void'(tb_final());
      $finish;
    end
  end

endmodule
