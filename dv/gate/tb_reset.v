// Gate-level reset check: control outputs known once reset is released from X.
`timescale 1ns / 10ps

module tb_reset;

  localparam integer RESET_CYCLES = 8;
  localparam integer CHECK_CYCLES = 64;

  // CLOCK AND RESET
  reg clk = 1'b0;
  reg rst_n = 1'bx;

  always #1.389 clk = ~clk;

  // IDLE INPUTS
  reg          s_axis_tvalid = 1'b0;
  reg  [ 63:0] s_axis_tdata = 64'd0;
  reg          s_axis_tuser = 1'b0;
  reg          s_axis_tlast = 1'b0;
  reg          apb_psel = 1'b0;
  reg          apb_penable = 1'b0;
  reg          apb_pwrite = 1'b0;
  reg  [ 11:0] apb_paddr = 12'd0;
  reg  [ 31:0] apb_pwdata = 32'd0;
  reg  [  3:0] apb_pstrb = 4'd0;

  wire         s_axis_tready;
  wire [ 31:0] apb_prdata;
  wire         apb_pready;
  wire         apb_pslverr;

  wire         m_axi_arvalid;
  wire [ 31:0] m_axi_araddr;
  wire [  7:0] m_axi_arlen;
  wire [  2:0] m_axi_arsize;
  wire [  1:0] m_axi_arburst;
  wire [  3:0] m_axi_arid;
  wire [  3:0] m_axi_arcache;
  wire [  2:0] m_axi_arprot;
  wire         m_axi_rready;

  wire         m_axi_awvalid;
  wire [ 31:0] m_axi_awaddr;
  wire [  7:0] m_axi_awlen;
  wire [  2:0] m_axi_awsize;
  wire [  1:0] m_axi_awburst;
  wire [  3:0] m_axi_awid;
  wire [  3:0] m_axi_awcache;
  wire [  2:0] m_axi_awprot;
  wire         m_axi_wvalid;
  wire [127:0] m_axi_wdata;
  wire [ 15:0] m_axi_wstrb;
  wire         m_axi_wlast;
  wire         m_axi_bready;

  wire         trigger_o;
  wire         irq_o;

  // NETLIST
  hbd_top u_dut (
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
      .apb_pprot    (3'b000),
      .apb_prdata   (apb_prdata),
      .apb_pready   (apb_pready),
      .apb_pslverr  (apb_pslverr),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(1'b0),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arid   (m_axi_arid),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_rvalid (1'b0),
      .m_axi_rready (m_axi_rready),
      .m_axi_rdata  (128'd0),
      .m_axi_rresp  (2'b00),
      .m_axi_rlast  (1'b0),
      .m_axi_rid    (4'd0),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(1'b0),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (1'b0),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_bvalid (1'b0),
      .m_axi_bready (m_axi_bready),
      .m_axi_bresp  (2'b00),
      .m_axi_bid    (4'd0),
      .trigger_o    (trigger_o),
      .irq_o        (irq_o)
  );

  // CONTROL OUTPUTS
  wire [9:0] control = {
    trigger_o,
    irq_o,
    s_axis_tready,
    apb_pready,
    apb_pslverr,
    m_axi_arvalid,
    m_axi_rready,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_bready
  };

  reg [8*14*10-1:0] names;
  integer cycle;
  integer unknown;
  integer bit_n;

  // Every flop starts at X. Reset is X for two cycles, then asserted.
  initial begin
    names = {
      "trigger_o     ",
      "irq_o         ",
      "s_axis_tready ",
      "apb_pready    ",
      "apb_pslverr   ",
      "m_axi_arvalid ",
      "m_axi_rready  ",
      "m_axi_awvalid ",
      "m_axi_wvalid  ",
      "m_axi_bready  "
    };
    unknown = 0;
    repeat (2) @(negedge clk);
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;

    for (cycle = 0; cycle < CHECK_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      for (bit_n = 0; bit_n < 10; bit_n = bit_n + 1) begin
        if (control[bit_n] !== 1'b0 && control[bit_n] !== 1'b1) begin
          if (unknown < 20) begin
            $display("reset: %0s is %b at cycle %0d after release", names[8*14*bit_n+:8*14],
                     control[bit_n], cycle);
          end
          unknown = unknown + 1;
        end
      end
    end

    if (unknown == 0) begin
      $display("reset: 10 control outputs known for %0d cycles", CHECK_CYCLES);
      $display("reset: 1 passed, 0 failed");
    end else begin
      $display("reset: %0d unknown samples", unknown);
      $display("reset: 0 passed, 1 failed");
    end
    $finish;
  end

endmodule
