module inj_axi_mem #(
    parameter int SEED = 1
) (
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

  // BEHAVIOUR, set by the test
  int          ar_ready_pct = 100;
  int          r_valid_pct = 100;
  int          latency_min = 2;
  int          latency_max = 10;
  bit          error_beat         [int unsigned];  // beat address (byte address / 16)
  int unsigned beats_served       [$];  // beat addresses in the order they were sent

  // Memory contents are a hash of the byte address, so nothing is stored.
  function automatic logic [31:0] word_at(input logic [31:0] addr);
    logic [31:0] h;
    h = addr ^ 32'h9E37_79B9;
    h = h ^ (h >> 16);
    h = h * 32'h85EB_CA6B;
    h = h ^ (h >> 13);
    h = h * 32'hC2B2_AE35;
    h = h ^ (h >> 16);
    return h;
  endfunction

  function automatic logic [127:0] beat_at(input int unsigned beat);
    logic [127:0] data;
    for (int w = 0; w < 4; w++) data[w*32+:32] = word_at(32'(beat * 16 + w * 4));
    return data;
  endfunction

  logic [63:0] rng_state = 64'h3C6E_F372_FE94_F82B ^ 64'(SEED);

  function automatic int urand(input int range);
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return int'(rng_state % 64'(range));
  endfunction

  typedef struct {
    int unsigned beat;
    int          beats;
    longint      ready_at;
  } burst_t;

  burst_t queue         [$];
  int     beat_in_burst;
  longint now;

  function automatic bit busy_below(input int unsigned beat_limit);
    foreach (queue[i]) if (queue[i].beat < beat_limit) return 1'b1;
    return 1'b0;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue.delete();
      beat_in_burst = 0;
      now = 0;
      arready <= 1'b0;
      rvalid  <= 1'b0;
      rdata   <= '0;
      rresp   <= 2'b00;
      rlast   <= 1'b0;
      rid     <= 4'd0;
    end else begin
      bit showing;
      now++;

      // ADDRESS
      if (arvalid && arready) begin
        queue.push_back('{araddr >> 4, int'(arlen) + 1,
                        now + longint'(latency_min + urand(latency_max - latency_min + 1))});
      end
      arready <= urand(100) < ar_ready_pct;

      // DATA
      showing = rvalid;
      if (rvalid && rready) begin
        showing = 1'b0;
        beat_in_burst++;
        if (beat_in_burst == queue[0].beats) begin
          void'(queue.pop_front());
          beat_in_burst = 0;
        end
      end
      if (!showing) begin
        rvalid <= 1'b0;
        if (queue.size() > 0 && now >= queue[0].ready_at && urand(100) < r_valid_pct) begin
          int unsigned beat;
          beat = queue[0].beat + beat_in_burst;
          rvalid <= 1'b1;
          rdata  <= beat_at(beat);
          rresp  <= error_beat.exists(beat) ? 2'b10 : 2'b00;
          rlast  <= (beat_in_burst + 1 == queue[0].beats);
          beats_served.push_back(beat);
        end
      end
    end
  end

endmodule
