module tb_top #(
    parameter int PIXEL_W  = 16,
    parameter int TILE_MAX = 512,
    parameter int LANES    = 16,
    parameter int TREES    = 256,
    parameter int DEPTH    = 6
);

  localparam int HALF_PERIOD_PS = 1389;  // 360 MHz core clock

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n;
  logic power_on_n = 1'b1;

  always #(HALF_PERIOD_PS) clk = ~clk;

  // A falling edge ahead of the first clock edge, so the asynchronous reset
  // acts before any flop is sampled.
  initial begin
    #1 power_on_n = 1'b0;
    #(2 * HALF_PERIOD_PS) power_on_n = 1'b1;
  end

  // PORTS
  hbd_apb_if apb (clk);
  hbd_axis_if axis (clk);
  hbd_axi_rd_if axi_rd (clk);
  hbd_axi_wr_if axi_wr (clk);
  hbd_pins_if pins (clk);

  assign rst_n = pins.rst_n & power_on_n;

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
      .s_axis_tvalid(axis.tvalid),
      .s_axis_tready(axis.tready),
      .s_axis_tdata (axis.tdata),
      .s_axis_tuser (axis.tuser),
      .s_axis_tlast (axis.tlast),
      .apb_psel     (apb.psel),
      .apb_penable  (apb.penable),
      .apb_pwrite   (apb.pwrite),
      .apb_paddr    (apb.paddr),
      .apb_pwdata   (apb.pwdata),
      .apb_pstrb    (apb.pstrb),
      .apb_pprot    (apb.pprot),
      .apb_prdata   (apb.prdata),
      .apb_pready   (apb.pready),
      .apb_pslverr  (apb.pslverr),
      .m_axi_arvalid(axi_rd.arvalid),
      .m_axi_arready(axi_rd.arready),
      .m_axi_araddr (axi_rd.araddr),
      .m_axi_arlen  (axi_rd.arlen),
      .m_axi_arsize (axi_rd.arsize),
      .m_axi_arburst(axi_rd.arburst),
      .m_axi_arid   (axi_rd.arid),
      .m_axi_arcache(axi_rd.arcache),
      .m_axi_arprot (axi_rd.arprot),
      .m_axi_rvalid (axi_rd.rvalid),
      .m_axi_rready (axi_rd.rready),
      .m_axi_rdata  (axi_rd.rdata),
      .m_axi_rresp  (axi_rd.rresp),
      .m_axi_rlast  (axi_rd.rlast),
      .m_axi_rid    (axi_rd.rid),
      .m_axi_awvalid(axi_wr.awvalid),
      .m_axi_awready(axi_wr.awready),
      .m_axi_awaddr (axi_wr.awaddr),
      .m_axi_awlen  (axi_wr.awlen),
      .m_axi_awsize (axi_wr.awsize),
      .m_axi_awburst(axi_wr.awburst),
      .m_axi_awid   (axi_wr.awid),
      .m_axi_awcache(axi_wr.awcache),
      .m_axi_awprot (axi_wr.awprot),
      .m_axi_wvalid (axi_wr.wvalid),
      .m_axi_wready (axi_wr.wready),
      .m_axi_wdata  (axi_wr.wdata),
      .m_axi_wstrb  (axi_wr.wstrb),
      .m_axi_wlast  (axi_wr.wlast),
      .m_axi_bvalid (axi_wr.bvalid),
      .m_axi_bready (axi_wr.bready),
      .m_axi_bresp  (axi_wr.bresp),
      .m_axi_bid    (axi_wr.bid),
      .trigger_o    (pins.trigger_o),
      .irq_o        (pins.irq_o)
  );

  // MEMORY MODEL ON BOTH MASTERS
  hbd_tb_axi_rd_mem u_rd_mem (
      .clk    (clk),
      .rst_n  (rst_n),
      .arvalid(axi_rd.arvalid),
      .arready(axi_rd.arready),
      .araddr (axi_rd.araddr),
      .arlen  (axi_rd.arlen),
      .rvalid (axi_rd.rvalid),
      .rready (axi_rd.rready),
      .rdata  (axi_rd.rdata),
      .rresp  (axi_rd.rresp),
      .rlast  (axi_rd.rlast),
      .rid    (axi_rd.rid)
  );

  hbd_tb_axi_wr_mem u_wr_mem (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(axi_wr.awvalid),
      .awready(axi_wr.awready),
      .awaddr (axi_wr.awaddr),
      .wvalid (axi_wr.wvalid),
      .wready (axi_wr.wready),
      .wdata  (axi_wr.wdata),
      .wstrb  (axi_wr.wstrb),
      .wlast  (axi_wr.wlast),
      .bvalid (axi_wr.bvalid),
      .bready (axi_wr.bready),
      .bresp  (axi_wr.bresp),
      .bid    (axi_wr.bid)
  );

  // START
  initial begin
    string test;
    string cases;
    string out;
    int seed;
    longint unsigned budget;

    if (!$value$plusargs("test=%s", test)) test = "smoke";
    if (!$value$plusargs("cases=%s", cases)) cases = ".";
    if (!$value$plusargs("out=%s", out)) out = ".";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    budget = hbd_tb_tests_pkg::test_budget(test);
    if (budget == 0) begin
      $display("[0] FAIL no test named %s", test);
      $display("%s: 0 passed, 1 failed", test);
      $finish;
    end
    hbd_tb_env_pkg::env_start(apb, axis, axi_wr, pins, test, cases, out, seed, PIXEL_W, TILE_MAX,
                              LANES, TREES, DEPTH, budget);
    hbd_tb_env_pkg::attach_axi_rd(axi_rd);
    hbd_tb_env_pkg::wait_start();
    hbd_tb_tests_pkg::run_test(test);
    hbd_tb_env_pkg::test_done();
  end

endmodule
