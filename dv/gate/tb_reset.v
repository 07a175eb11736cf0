// Gate-level reset check: control outputs known once reset is released from X,
// and APB read data known (and right where the value is fixed) in the access
// phase of every register read after reset.
`timescale 1ns / 10ps

module tb_reset;

  localparam integer RESET_CYCLES = 8;
  localparam integer CHECK_CYCLES = 64;
  localparam integer READ_START = 8;  // cycles after release before the first APB read
  localparam integer READS = 24;
  localparam real SAMPLE_DELAY = 1.0;  // ns after the negedge that starts the access phase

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
  integer checks_passed;
  integer checks_failed;
  reg released = 1'b0;
  reg reads_done = 1'b0;

  reg [11:0] rd_addr[0:READS-1];
  reg [31:0] rd_value[0:READS-1];
  reg rd_fixed[0:READS-1];
  reg rd_error[0:READS-1];
  integer rd_n;
  integer bad_reads = 0;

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
    released = 1'b1;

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

    checks_passed = 0;
    checks_failed = 0;
    if (unknown == 0) begin
      $display("reset: 10 control outputs known for %0d cycles", CHECK_CYCLES);
      checks_passed = checks_passed + 1;
    end else begin
      $display("reset: %0d unknown samples of the control outputs", unknown);
      checks_failed = checks_failed + 1;
    end
    if (!reads_done) begin
      $display("reset: the APB reads did not end within %0d cycles", CHECK_CYCLES);
      checks_failed = checks_failed + 1;
    end else if (bad_reads == 0) begin
      $display("reset: prdata known and as expected in %0d register reads", READS);
      checks_passed = checks_passed + 1;
    end else begin
      $display("reset: %0d of %0d register reads wrong", bad_reads, READS);
      checks_failed = checks_failed + 1;
    end
    $display("reset: %0d passed, %0d failed", checks_passed, checks_failed);
    $finish;
  end

  // APB READS
  // Real registers of every group (identification, status, interrupts, the
  // shadowed set and its live copy, ring, timestamp, counters) and one
  // unlisted offset. The read data is registered in the setup phase and
  // sampled in the access phase, shortly before the edge that completes the
  // transfer (pready is always 1, so that is the next edge). A value
  // fixed by the build or by reset is compared too, so a read of the wrong
  // register or of the error path does not pass as known. Back-to-back reads
  // keep psel high from one access phase into the next setup phase.

  task read_reg;
    input integer n;
    begin
      apb_psel    = 1'b1;
      apb_penable = 1'b0;
      apb_pwrite  = 1'b0;
      apb_paddr   = rd_addr[n];
      @(negedge clk);
      apb_penable = 1'b1;
      #(SAMPLE_DELAY);
      if (^apb_prdata === 1'bx || apb_pready !== 1'b1 || apb_pslverr !== rd_error[n] ||
          (rd_fixed[n] && apb_prdata !== rd_value[n])) begin
        $display("reset: read of 0x%03h gave prdata %h pready %b pslverr %b, expected %0s%h pslverr %b",
                 rd_addr[n], apb_prdata, apb_pready, apb_pslverr, rd_fixed[n] ? "" : "known ",
                 rd_fixed[n] ? rd_value[n] : 32'd0, rd_error[n]);
        bad_reads = bad_reads + 1;
      end
      @(negedge clk);
    end
  endtask

  task entry;
    input integer n;
    input [11:0] addr;
    input fixed;
    input [31:0] value;
    input error;
    begin
      rd_addr[n]  = addr;
      rd_fixed[n] = fixed;
      rd_value[n] = value;
      rd_error[n] = error;
    end
  endtask

  initial begin
    // offset, value fixed, value (sw/hbd_regs.h, doc/interface.rst), PSLVERR
    entry(0, 12'h000, 1'b1, 32'h48424454, 1'b0);  // ID
    entry(1, 12'h004, 1'b1, 32'h0404060C, 1'b0);  // BUILD0: DEPTH 4, LANES 4, log2 TILE_MAX 6, PIXEL_W 12
    entry(2, 12'h008, 1'b1, 32'h017F0040, 1'b0);  // BUILD1: L 383, TREES 64
    entry(3, 12'h010, 1'b1, 32'h00000000, 1'b0);  // CTRL reads 0
    entry(4, 12'h014, 1'b1, 32'h00000000, 1'b0);  // STATUS
    entry(5, 12'h018, 1'b1, 32'h00000000, 1'b0);  // IRQ_STATUS
    entry(6, 12'h01C, 1'b1, 32'h00000000, 1'b0);  // IRQ_ENABLE
    entry(7, 12'h020, 1'b1, 32'h00000000, 1'b0);  // LOAD_STATUS
    entry(8, 12'h024, 1'b1, 32'h00000000, 1'b0);  // INJ_STATUS
    entry(9, 12'h028, 1'b1, 32'h00000000, 1'b0);  // FRAME_NUM
    entry(10, 12'h02C, 1'b1, 32'h00000000, 1'b0);  // MODEL_ID0
    entry(11, 12'h030, 1'b1, 32'h00000000, 1'b0);  // MODEL_ID1
    entry(12, 12'h040, 1'b1, 32'h00000100, 1'b0);  // FRAME_W
    entry(13, 12'h140, 1'b1, 32'h00000100, 1'b0);  // FRAME_W live copy
    entry(14, 12'h078, 1'b1, 32'h00000101, 1'b0);  // PERSIST
    entry(15, 12'h07C, 1'b1, 32'h00000001, 1'b0);  // RECORD_MODE
    entry(16, 12'h0B8, 1'b1, 32'h00000000, 1'b0);  // RING_WR
    entry(17, 12'h0BC, 1'b1, 32'h00000000, 1'b0);  // RING_RD
    entry(18, 12'h0D8, 1'b0, 32'h00000000, 1'b0);  // TS_LO, counting
    entry(19, 12'h0DC, 1'b0, 32'h00000000, 1'b0);  // TS_HI
    entry(20, 12'h200, 1'b1, 32'h00000000, 1'b0);  // CNT_ACCEPTED
    entry(21, 12'h244, 1'b1, 32'h00000000, 1'b0);  // CNT_DECIDED
    entry(22, 12'h248, 1'b1, 32'h00000000, 1'b0);  // REC_INFLIGHT
    entry(23, 12'h00C, 1'b1, 32'h00000000, 1'b1);  // unlisted: PSLVERR, reads 0

    wait (released);
    repeat (READ_START) @(negedge clk);
    for (rd_n = 0; rd_n < READS; rd_n = rd_n + 1) begin
      read_reg(rd_n);
    end
    apb_psel    = 1'b0;
    apb_penable = 1'b0;
    reads_done  = 1'b1;
  end

endmodule
