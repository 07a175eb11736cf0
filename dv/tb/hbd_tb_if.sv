// The env writes these signals directly, 1 ps after the edge they were
// decided at, so the block takes them at the next edge. A clocking-block drive
// would land on that edge itself and come one cycle late.

interface hbd_apb_if (
    input logic clk
);
  logic        psel = 1'b0;
  logic        penable = 1'b0;
  logic        pwrite = 1'b0;
  logic [11:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [ 3:0] pstrb = '0;
  logic [ 2:0] pprot = '0;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;

  clocking cb @(posedge clk);
    default input #1step;
    input prdata, pready, pslverr;
  endclocking
endinterface

interface hbd_axis_if (
    input logic clk
);
  logic        tvalid = 1'b0;
  logic        tready;
  logic [63:0] tdata = '0;
  logic        tuser = 1'b0;
  logic        tlast = 1'b0;

  clocking cb @(posedge clk);
    default input #1step;
    input tready;
  endclocking
endinterface

interface hbd_axi_rd_if (
    input logic clk
);
  logic         arvalid;
  logic         arready;
  logic [ 31:0] araddr;
  logic [  7:0] arlen;
  logic [  2:0] arsize;
  logic [  1:0] arburst;
  logic [  3:0] arid;
  logic [  3:0] arcache;
  logic [  2:0] arprot;
  logic         rvalid;
  logic         rready;
  logic [127:0] rdata;
  logic [  1:0] rresp;
  logic         rlast;
  logic [  3:0] rid;

  clocking cb @(posedge clk);
    default input #1step;
    input arvalid, arready, araddr, arlen, rvalid, rready, rresp, rlast, rid;
  endclocking
endinterface

interface hbd_axi_wr_if (
    input logic clk
);
  logic         awvalid;
  logic         awready;
  logic [ 31:0] awaddr;
  logic [  7:0] awlen;
  logic [  2:0] awsize;
  logic [  1:0] awburst;
  logic [  3:0] awid;
  logic [  3:0] awcache;
  logic [  2:0] awprot;
  logic         wvalid;
  logic         wready;
  logic [127:0] wdata;
  logic [ 15:0] wstrb;
  logic         wlast;
  logic         bvalid;
  logic         bready;
  logic [  1:0] bresp;
  logic [  3:0] bid;

  clocking cb @(posedge clk);
    default input #1step;
    input awvalid, awready, awaddr, wvalid, wready, wdata, wstrb, wlast, bvalid, bready, bresp, bid;
  endclocking
endinterface

interface hbd_pins_if (
    input logic clk
);
  logic rst_n = 1'b1;
  logic trigger_o;
  logic irq_o;

  clocking cb @(posedge clk);
    default input #1step;
    input trigger_o, irq_o;
  endclocking
endinterface
