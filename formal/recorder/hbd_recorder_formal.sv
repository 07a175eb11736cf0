// Formal harness of hbd_recorder: the record-count identity with free inputs.
module hbd_recorder_formal (
    input clk,
    input rst_n
);

  localparam integer PIXEL_W = 16;
  localparam integer TILE_MAX = 512;
  localparam integer LANES = 16;
  localparam integer TREES = 256;
  localparam integer DEPTH = 6;

  `include "hbd_params.vh"

  // Narrow counters keep the proof small. The identity is checked modulo
  // 2^PROOF_CNT_W, and the in-flight bound below rules out a wrap of REC_INFLIGHT.
  localparam integer PROOF_CNT_W = 6;

  // FREE INPUTS
  (* anyseq *) wire er_valid;
  (* anyseq *) wire er_kind;
  (* anyseq *) wire [ER_W-1:0] er_data;
  (* anyseq *) wire [31:0] reg_ring_base;
  (* anyseq *) wire [15:0] reg_ring_size;
  (* anyseq *) wire [15:0] reg_ring_rd;
  (* anyseq *) wire reg_ring_cfg_wr;
  (* anyseq *) wire m_axi_awready;
  (* anyseq *) wire m_axi_wready;
  (* anyseq *) wire m_axi_bvalid;
  (* anyseq *) wire [1:0] m_axi_bresp;
  (* anyseq *) wire [3:0] m_axi_bid;

  wire [15:0] rec_ring_wr;
  wire [4:0] rec_free;
  wire [4:0] rec_inflight;
  wire rec_busy;
  wire m_axi_awvalid;
  wire [31:0] m_axi_awaddr;
  wire [7:0] m_axi_awlen;
  wire [2:0] m_axi_awsize;
  wire [1:0] m_axi_awburst;
  wire [3:0] m_axi_awid;
  wire [3:0] m_axi_awcache;
  wire [2:0] m_axi_awprot;
  wire m_axi_wvalid;
  wire [127:0] m_axi_wdata;
  wire [15:0] m_axi_wstrb;
  wire m_axi_wlast;
  wire m_axi_bready;
  wire ev_rec_made;
  wire ev_rec_written;
  wire ev_rec_overflow;
  wire ev_rec_failed;

  hbd_recorder #(
      .PIXEL_W (PIXEL_W),
      .TILE_MAX(TILE_MAX),
      .LANES   (LANES),
      .TREES   (TREES),
      .DEPTH   (DEPTH)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .er_valid       (er_valid),
      .er_kind        (er_kind),
      .er_data        (er_data),
      .reg_ring_base  (reg_ring_base),
      .reg_ring_size  (reg_ring_size),
      .reg_ring_rd    (reg_ring_rd),
      .reg_ring_cfg_wr(reg_ring_cfg_wr),
      .rec_ring_wr    (rec_ring_wr),
      .rec_free       (rec_free),
      .rec_inflight   (rec_inflight),
      .rec_busy       (rec_busy),
      .m_axi_awvalid  (m_axi_awvalid),
      .m_axi_awready  (m_axi_awready),
      .m_axi_awaddr   (m_axi_awaddr),
      .m_axi_awlen    (m_axi_awlen),
      .m_axi_awsize   (m_axi_awsize),
      .m_axi_awburst  (m_axi_awburst),
      .m_axi_awid     (m_axi_awid),
      .m_axi_awcache  (m_axi_awcache),
      .m_axi_awprot   (m_axi_awprot),
      .m_axi_wvalid   (m_axi_wvalid),
      .m_axi_wready   (m_axi_wready),
      .m_axi_wdata    (m_axi_wdata),
      .m_axi_wstrb    (m_axi_wstrb),
      .m_axi_wlast    (m_axi_wlast),
      .m_axi_bvalid   (m_axi_bvalid),
      .m_axi_bready   (m_axi_bready),
      .m_axi_bresp    (m_axi_bresp),
      .m_axi_bid      (m_axi_bid),
      .ev_rec_made    (ev_rec_made),
      .ev_rec_written (ev_rec_written),
      .ev_rec_overflow(ev_rec_overflow),
      .ev_rec_failed  (ev_rec_failed)
  );

  // RESET
  reg init = 1'b1;

  always @(posedge clk) begin
    init <= 1'b0;
  end

  always @(*) begin
    if (init) assume (!rst_n);
  end

  // OWN COUNTERS
  reg [PROOF_CNT_W-1:0] made_cnt;
  reg [PROOF_CNT_W-1:0] written_cnt;
  reg [PROOF_CNT_W-1:0] overflow_cnt;
  reg [PROOF_CNT_W-1:0] failed_cnt;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      made_cnt     <= {PROOF_CNT_W{1'b0}};
      written_cnt  <= {PROOF_CNT_W{1'b0}};
      overflow_cnt <= {PROOF_CNT_W{1'b0}};
      failed_cnt   <= {PROOF_CNT_W{1'b0}};
    end else begin
      made_cnt     <= made_cnt + ev_rec_made;
      written_cnt  <= written_cnt + ev_rec_written;
      overflow_cnt <= overflow_cnt + ev_rec_overflow;
      failed_cnt   <= failed_cnt + ev_rec_failed;
    end
  end

  wire [PROOF_CNT_W-1:0] accounted = written_cnt + overflow_cnt + failed_cnt + rec_inflight;

  // STRENGTHENING INVARIANTS
  // Every accepted record is in exactly one place: a staging register, the
  // buffer waiting for the bus, or the burst in progress. The in-flight
  // count lags acceptance and completion by the registered events.
  wire [1:0] stg_valid = dut.stg_valid_q;
  wire [1:0] stg_count = {1'b0, stg_valid[0]} + {1'b0, stg_valid[1]};
  wire stg_split = (dut.stg_head_q != dut.stg_tail_q);
  wire burst_open = (dut.ax_state_q != 2'd0);
  wire [4:0] occ = dut.occ_q;
  wire [4:0] ready = dut.ready_q;
  wire [5:0] placed = {4'd0, stg_count} + {1'b0, ready} + {5'd0, burst_open};
  wire keep = dut.mk_q & ~dut.mk_drop_q;
  wire done = dut.b_ok_q | dut.b_fail_q;

  // PROPERTIES
  a_record_identity :
  assert property (@(posedge clk) !rst_n || made_cnt == accounted);
  a_inflight_max :
  assert property (@(posedge clk) !rst_n || rec_inflight <= REC_BUF);
  a_overflow_is_made :
  assert property (@(posedge clk) !rst_n || !ev_rec_overflow || ev_rec_made);
  a_occupancy_max :
  assert property (@(posedge clk) !rst_n || occ <= REC_BUF);
  a_occupancy_placed :
  assert property (@(posedge clk) !rst_n || {1'b0, occ} == placed);
  a_inflight_lags :
  assert property (@(posedge clk) !rst_n ||
      {1'b0, rec_inflight} + {5'd0, keep} == {1'b0, occ} + {5'd0, done});
  a_one_response :
  assert property (@(posedge clk) !rst_n || !(dut.b_ok_q && dut.b_fail_q));
  a_drop_with_made :
  assert property (@(posedge clk) !rst_n || !dut.mk_drop_q || dut.mk_q);
  a_staging_shape :
  assert property (@(posedge clk) !rst_n ||
      ((stg_count == 2'd1) == stg_split) && (stg_valid[dut.stg_head_q] == (stg_count != 2'd0)));
  a_state_legal :
  assert property (@(posedge clk) !rst_n || dut.ax_state_q != 2'd3);

  // REACHABILITY
  c_written :
  cover property (@(posedge clk) rst_n && ev_rec_written);
  c_failed :
  cover property (@(posedge clk) rst_n && ev_rec_failed);
  c_overflow :
  cover property (@(posedge clk) rst_n && ev_rec_overflow);

endmodule
