// Parameter shell of the small-build netlist, so the RTL testbench can instantiate it.
module hbd_top #(
    parameter PIXEL_W  = 12,
    parameter TILE_MAX = 64,
    parameter LANES    = 4,
    parameter TREES    = 64,
    parameter DEPTH    = 4
) (
    input clk,
    input rst_n,

    // PIXEL STREAM
    input         s_axis_tvalid,
    output        s_axis_tready,
    input  [63:0] s_axis_tdata,
    input         s_axis_tuser,
    input         s_axis_tlast,

    // APB
    input         apb_psel,
    input         apb_penable,
    input         apb_pwrite,
    input  [11:0] apb_paddr,
    input  [31:0] apb_pwdata,
    input  [ 3:0] apb_pstrb,
    input  [ 2:0] apb_pprot,
    output [31:0] apb_prdata,
    output        apb_pready,
    output        apb_pslverr,

    // AXI READ MASTER
    output         m_axi_arvalid,
    input          m_axi_arready,
    output [ 31:0] m_axi_araddr,
    output [  7:0] m_axi_arlen,
    output [  2:0] m_axi_arsize,
    output [  1:0] m_axi_arburst,
    output [  3:0] m_axi_arid,
    output [  3:0] m_axi_arcache,
    output [  2:0] m_axi_arprot,
    input          m_axi_rvalid,
    output         m_axi_rready,
    input  [127:0] m_axi_rdata,
    input  [  1:0] m_axi_rresp,
    input          m_axi_rlast,
    input  [  3:0] m_axi_rid,

    // AXI WRITE MASTER
    output         m_axi_awvalid,
    input          m_axi_awready,
    output [ 31:0] m_axi_awaddr,
    output [  7:0] m_axi_awlen,
    output [  2:0] m_axi_awsize,
    output [  1:0] m_axi_awburst,
    output [  3:0] m_axi_awid,
    output [  3:0] m_axi_awcache,
    output [  2:0] m_axi_awprot,
    output         m_axi_wvalid,
    input          m_axi_wready,
    output [127:0] m_axi_wdata,
    output [ 15:0] m_axi_wstrb,
    output         m_axi_wlast,
    input          m_axi_bvalid,
    output         m_axi_bready,
    input  [  1:0] m_axi_bresp,
    input  [  3:0] m_axi_bid,

    // OUTPUTS
    output trigger_o,
    output irq_o
);

  // BUILD CHECK
  // The netlist is synthesized at one build, so any other set of parameters
  // stops elaboration on a missing module.
  generate
    if (PIXEL_W != 12 || TILE_MAX != 64 || LANES != 4 || TREES != 64 || DEPTH != 4) begin : g_build
      hbd_top_netlist_is_the_small_build u_build_check ();
    end
  endgenerate

  // NETLIST
  hbd_top_netlist u_netlist (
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

endmodule
