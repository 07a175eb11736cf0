// AXI4 write slave on the testbench memory with random ready, latency, error responses and channel holds.
module hbd_tb_axi_wr_mem (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         awvalid,
    output logic         awready,
    input  logic [ 31:0] awaddr,
    input  logic         wvalid,
    output logic         wready,
    input  logic [127:0] wdata,
    input  logic [ 15:0] wstrb,
    input  logic         wlast,
    output logic         bvalid,
    input  logic         bready,
    output logic [  1:0] bresp,
    output logic [  3:0] bid
);

  import hbd_tb_env_pkg::CH_AW;
  import hbd_tb_env_pkg::CH_W;

  // The env's memory serves the port, and its hold mask has bit 0 for
  // AWREADY low, bit 1 for WREADY low and bit 2 for BVALID held.
  function automatic bit ready(int channel);
    return hbd_tb_env_pkg::memory.ready(channel);
  endfunction

  function automatic int latency();
    return hbd_tb_env_pkg::memory.wr_latency();
  endfunction

  function automatic int hold_mask();
    return hbd_tb_env_pkg::memory.hold;
  endfunction

  function automatic void take_beat(bit [127:0] data, bit [15:0] strb, bit last);
    hbd_tb_env_pkg::memory.wbeat(data, strb, last);
  endfunction

  function automatic int answer(int addr);
    return hbd_tb_env_pkg::memory.wburst(addr);
  endfunction

  function automatic void clear();
    hbd_tb_env_pkg::memory.wr_reset();
  endfunction

  function automatic int response_id();
    return hbd_tb_env_pkg::memory.resp_id(CH_W);
  endfunction

  localparam int HOLD_AW = 0;
  localparam int HOLD_W = 1;
  localparam int HOLD_B = 2;

  int hold;
  int addr_queue[$];  // accepted write addresses awaiting a response
  int data_done;  // complete write bursts awaiting a response
  bit response_due;
  longint response_at;
  longint now;

  task automatic clear_all();
    addr_queue.delete();
    data_done = 0;
    response_due = 1'b0;
    response_at = 0;
    now = 0;
    work_due = 1'b0;
    clear();
    awready <= 1'b0;
    wready <= 1'b0;
    bvalid <= 1'b0;
    bresp <= 2'b00;
    bid <= 4'd0;
  endtask

  // PORT VALUES OF THE EDGE
  bit aw_taken;
  int aw_addr;
  bit w_taken;
  bit [127:0] w_data;
  bit [15:0] w_strb;
  bit w_last;
  bit b_taken;
  bit b_free;
  bit work_due;

  task automatic work();
    now  = now + 1;
    hold = hold_mask();

    // ADDRESS AND DATA
    // Data is taken before its address too, as the master may send it first.
    if (aw_taken) addr_queue.push_back(aw_addr);
    if (w_taken) begin
      take_beat(w_data, w_strb, w_last);
      if (w_last) data_done = data_done + 1;
    end

    // RESPONSE
    if (b_taken) bvalid <= 1'b0;
    if (!response_due && addr_queue.size() > 0 && data_done > 0) begin
      response_due = 1'b1;
      response_at  = now + longint'(latency());
    end
    if (response_due && now >= response_at && !hold[HOLD_B] && b_free) begin
      int resp;
      resp = answer(addr_queue.pop_front());
      bvalid <= 1'b1;
      bresp  <= resp[1:0];
      bid    <= 4'(response_id());
      data_done = data_done - 1;
      response_due = 1'b0;
    end

    // The random draw is taken in every cycle, so a hold leaves the
    // sequence of the other tests unchanged.
    awready <= ready(CH_AW) && !hold[HOLD_AW];
    wready  <= ready(CH_W) && !hold[HOLD_W];
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      if (work_due) begin
        work_due = 1'b0;
        work();
      end
      clear_all();
    end else begin
      aw_taken = awvalid && awready;
      aw_addr = int'(awaddr);
      w_taken = wvalid && wready;
      w_data = wdata;
      w_strb = wstrb;
      w_last = wlast;
      b_taken = bvalid && bready;
      b_free = !bvalid || bready;
      work_due = 1'b1;
    end
  end

  // The slave keeps the ports' values of the edge and acts once the test
  // threads and the drivers are done, so a hold or a fault that a test sets
  // at an edge acts at that edge. A reset the env asserts at this edge follows
  // the edge's work, whichever of the two processes wakes first.
  always @(hbd_tb_env_pkg::memory_event) begin
    if (work_due) begin
      work_due = 1'b0;
      work();
      if (hbd_tb_env_pkg::reset_driven()) clear_all();
    end
  end

endmodule
