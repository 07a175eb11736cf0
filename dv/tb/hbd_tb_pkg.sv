// DPI-C imports shared by the top-level testbench modules.
package hbd_tb_pkg;

  // Random ready channels of the memory model
  localparam int CH_AR = 0;
  localparam int CH_R = 1;
  localparam int CH_AW = 2;
  localparam int CH_W = 3;

  // SEQUENCER
  import "DPI-C" context function int tb_init(
    input string test,
    input string cases,
    input string out,
    input int    seed,
    input int    pixel_w,
    input int    tile_max,
    input int    lanes,
    input int    trees,
    input int    depth
  );

  // One call per rising edge: samples of this edge in, drive for the next cycle out.
  import "DPI-C" context function int tb_cycle(
    input  longint edge_n,
    input  bit     tready,
    input  bit     pready,
    input  int     prdata,
    input  bit     pslverr,
    input  bit     bvalid,
    input  bit     bready,
    input  int     bresp,
    input  bit     trigger,
    input  bit     irq,
    output bit     rst_n,
    output bit     psel,
    output bit     penable,
    output bit     pwrite,
    output int     paddr,
    output int     pwdata,
    output int     pstrb,
    output bit     tvalid,
    output longint tdata,
    output bit     tuser,
    output bit     tlast
  );

  import "DPI-C" context function longint tb_budget();
  import "DPI-C" context function int tb_watchdog(input longint edge_n);
  import "DPI-C" context function int tb_final();
  import "DPI-C" context function int tb_apb_pprot();

  // MEMORY MODEL
  import "DPI-C" context function bit tb_ready(input int channel);
  import "DPI-C" context function int tb_rd_latency();
  import "DPI-C" context function int tb_wr_latency();
  import "DPI-C" context function int tb_mem_read(
    input  int         addr,
    output bit [127:0] data
  );
  import "DPI-C" context function void tb_mem_wbeat(
    input bit [127:0] data,
    input int         strb,
    input bit         last
  );
  // Read log: a burst at its address handshake, and the place of the beat
  // tb_mem_read answers next
  import "DPI-C" context function void tb_rd_burst(
    input int addr,
    input int len
  );
  import "DPI-C" context function void tb_rd_position(
    input int beat,
    input int len
  );
  import "DPI-C" context function int tb_mem_wburst(input int addr);
  import "DPI-C" context function void tb_wr_reset();

  // Response fields the block ignores, wrong or non-zero when a test asks
  import "DPI-C" context function bit tb_rlast(input bit last);
  import "DPI-C" context function int tb_resp_id(input int channel);

endpackage
