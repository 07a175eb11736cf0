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

  import hbd_tb_pkg::*;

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
        queue.push_back('{int'(araddr), int'(arlen), now + longint'(tb_rd_latency())});
        tb_rd_burst(int'(araddr), int'(arlen));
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
        if (queue.size() > 0 && now >= queue[0].ready_at && tb_ready(CH_R)) begin
          bit [127:0] data;
          int resp;
          tb_rd_position(beat, queue[0].len);
          resp = tb_mem_read(queue[0].addr + BEAT_BYTES * beat, data);
          rvalid <= 1'b1;
          rdata <= data;
          rresp <= resp[1:0];
          beat_last = beat == queue[0].len;
          rlast <= tb_rlast(beat_last);
          rid <= 4'(tb_resp_id(CH_R));
        end else begin
          rvalid <= 1'b0;
        end
      end

      arready <= queue.size() < QUEUE_MAX - 1 && tb_ready(CH_AR);
    end
  end

endmodule
