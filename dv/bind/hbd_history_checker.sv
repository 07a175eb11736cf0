module hbd_history_checker #(
    parameter HSLOT_W = 4,
    parameter COUNT_W = 4,
    parameter SLOTS   = 9,
    parameter FRAMES  = 8
) (
    input               clk,
    input               rst_n,
    input [HSLOT_W-1:0] newest,
    input [COUNT_W-1:0] count,
    input               frame_reset,
    input               commit,
    input               rd_en,
    input               wr_valid,
    input [HSLOT_W-1:0] wr_slot,
    input [HSLOT_W-1:0] spare,
    input               view_none
);

  localparam int unsigned REPORTED = 10;  // failures printed, the rest only counted

  int unsigned failures = 0;

  // RING STATE
  a_ring_range :
  assert property (@(posedge clk) disable iff (!rst_n) newest < SLOTS && count <= FRAMES)
  else begin
    failures++;
    if (failures <= REPORTED) $error("hbd_history: ring pointer or count out of range");
  end

  a_ring_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !commit |=> $stable(
      newest
  ) && $stable(
      count
  ))
  else begin
    failures++;
    if (failures <= REPORTED) $error("hbd_history: ring moved without an accepted frame end");
  end

  a_ring_commit :
  assert property (@(posedge clk) disable iff (!rst_n) commit |=> newest == $past(
      spare
  ) && count == ($past(
      frame_reset
  ) ? 1 : ($past(
      count
  ) == FRAMES ? FRAMES : $past(
      count
  ) + 1)))
  else begin
    failures++;
    if (failures <= REPORTED) $error("hbd_history: wrong ring update at a frame end");
  end

  // MEMORY
  // A tile writes the spare slot, or the newest one once its own frame end
  // has moved the ring, and never a slot of an older kept frame.
  a_write_slot :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> wr_slot == spare || wr_slot == newest)
  else begin
    failures++;
    if (failures <= REPORTED) $error("hbd_history: write into a kept frame");
  end

  a_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) !(rd_en && wr_valid))
  else begin
    failures++;
    if (failures <= REPORTED) $error("hbd_history: read and write in one cycle");
  end

  a_no_read_without_history :
  assert property (@(posedge clk) disable iff (!rst_n) rd_en |-> !view_none)
  else begin
    failures++;
    if (failures <= REPORTED) $error("hbd_history: read for a tile with no history");
  end

endmodule

bind hbd_history hbd_history_checker #(
    .HSLOT_W(HSLOT_W),
    .COUNT_W(COUNT_W),
    .SLOTS  (HIST_SLOTS),
    .FRAMES (HIST_FRAMES)
) u_hbd_history_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .newest         (hist_newest_q),
    .count          (hist_count_q),
    .frame_reset    (hist_frame_reset_q),
    .commit         (hist_commit),
    .rd_en          (rd_en),
    .wr_valid       (wr_valid),
    .wr_slot        (view_wr_slot_q),
    .spare          (hist_spare),
    .view_none      (view_none_q)
);
