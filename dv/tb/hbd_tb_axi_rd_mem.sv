// AXI4 read slave on the testbench memory with random ready, gaps and latency.
module hbd_tb_axi_rd_mem (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         arvalid,
    output logic         arready,
    input  logic [ 31:0] araddr,
    input  logic [  7:0] arlen,
    output logic         rvalid,
    input  logic         rready,
    output logic [127:0] rdata,
    output logic [  1:0] rresp,
    output logic         rlast,
    output logic [  3:0] rid
);

  import hbd_tb_env_pkg::CH_AR;
  import hbd_tb_env_pkg::CH_R;

  // The env's memory serves the port
  function automatic bit ready(int channel);
    return hbd_tb_env_pkg::memory.ready(channel);
  endfunction

  function automatic int latency();
    return hbd_tb_env_pkg::memory.rd_latency();
  endfunction

  function automatic void log_burst(int addr, int len);
    hbd_tb_env_pkg::memory.rd_burst(addr, len);
  endfunction

  function automatic int read_beat(int addr, int beat, int len, output bit [127:0] data);
    hbd_tb_env_pkg::memory.rd_position(beat, len);
    return hbd_tb_env_pkg::memory.read(addr, data);
  endfunction

  function automatic bit last_flag(bit last);
    return hbd_tb_env_pkg::memory.rlast(last);
  endfunction

  function automatic int response_id();
    return hbd_tb_env_pkg::memory.resp_id(CH_R);
  endfunction

  localparam int QUEUE_MAX = 8;  // accepts more than the master may issue
  localparam int BEAT_BYTES = 16;

  typedef struct {
    int     addr;
    int     len;
    longint ready_at;
  } burst_t;

  burst_t queue[$];
  int     beat;
  bit     beat_last;  // the beat on rdata ends its burst, whatever rlast says
  longint now;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue.delete();
      beat = 0;
      beat_last = 1'b0;
      now = 0;
      arready <= 1'b0;
      rvalid <= 1'b0;
      rdata <= '0;
      rresp <= 2'b00;
      rlast <= 1'b0;
      rid <= 4'd0;
    end else begin
      now = now + 1;

      // ADDRESS
      if (arvalid && arready) begin
        queue.push_back('{int'(araddr), int'(arlen), now + longint'(latency())});
        log_burst(int'(araddr), int'(arlen));
      end

      // DATA
      if (rvalid && rready) begin
        if (beat_last) begin
          void'(queue.pop_front());
          beat = 0;
        end else begin
          beat = beat + 1;
        end
      end

      if (!rvalid || rready) begin
        if (queue.size() > 0 && now >= queue[0].ready_at && ready(CH_R)) begin
          bit [127:0] data;
          int resp;
          resp = read_beat(queue[0].addr + BEAT_BYTES * beat, beat, queue[0].len, data);
          rvalid <= 1'b1;
          rdata <= data;
          rresp <= resp[1:0];
          beat_last = beat == queue[0].len;
          rlast <= last_flag(beat_last);
          rid <= 4'(response_id());
        end else begin
          rvalid <= 1'b0;
        end
      end

      arready <= queue.size() < QUEUE_MAX - 1 && ready(CH_AR);
    end
  end

endmodule
