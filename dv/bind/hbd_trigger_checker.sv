module hbd_trigger_checker #(
    parameter PIXEL_W  = 16,
    parameter TILE_MAX = 512,
    parameter LANES    = 16,
    parameter TREES    = 256,
    parameter DEPTH    = 6
) (
    clk,
    rst_n,
    ing_last_beat,
    ing_frame,
    dec_valid,
    dec_trigger,
    dec_injected,
    dec_frame,
    dec_trig_width,
    trigger_o,
    ev_trigger,
    ev_trig_late
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hbd_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer RISE_GAP = LATENCY - ING_ACCEPT_DLY + 1;

  input clk;
  input rst_n;
  input ing_last_beat;
  input [31:0] ing_frame;
  input dec_valid;
  input dec_trigger;
  input dec_injected;
  input [31:0] dec_frame;
  input [7:0] dec_trig_width;
  input trigger_o;
  input ev_trigger;
  input ev_trig_late;

  // CHECKER MODEL
  // Cycles since the last ing_last_beat, whether that frame's own decision
  // has come and what it said, and the length of the current pulse. The next
  // frame's decision can arrive while a pulse is still high, so the width is
  // kept from the rise.
  reg [31:0] chk_since_q;
  reg [31:0] chk_frame_q;
  reg chk_timed_q;
  reg chk_decided_q;
  reg chk_fire_q;
  reg [7:0] chk_width_q;
  reg [7:0] chk_pulse_width_q;
  reg [8:0] chk_high_q;

  // A test that breaks the decision rules on purpose clears this for that
  // phase. Verilator ignores the scope of $assertoff, so the switch is here.
  reg chk_decision_rules_on = 1'b1;

  wire chk_pixel_decision = dec_valid && !dec_injected;
  wire        chk_own_decision = chk_pixel_decision && chk_timed_q && !chk_decided_q &&
      (dec_frame == chk_frame_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_since_q   <= 32'hFFFF_FFFF;
      chk_frame_q   <= 32'd0;
      chk_timed_q   <= 1'b0;
      chk_decided_q <= 1'b0;
      chk_fire_q    <= 1'b0;
      chk_width_q   <= 8'd0;
      chk_pulse_width_q <= 8'd0;
      chk_high_q    <= 9'd0;
    end else begin
      if (ing_last_beat) begin
        chk_since_q   <= 32'd1;
        chk_frame_q   <= ing_frame;
        chk_timed_q   <= 1'b1;
        chk_decided_q <= 1'b0;
      end else begin
        if (chk_since_q != 32'hFFFF_FFFF) chk_since_q <= chk_since_q + 1'b1;
        if (chk_since_q == RISE_GAP - 1) chk_timed_q <= 1'b0;
        if (chk_own_decision) begin
          chk_decided_q <= 1'b1;
          chk_fire_q    <= dec_trigger;
          chk_width_q   <= dec_trig_width;
        end
      end
      chk_high_q <= trigger_o ? chk_high_q + 1'b1 : 9'd0;
      if (trigger_o && chk_high_q == 9'd0) chk_pulse_width_q <= chk_width_q;
    end
  end

  // TIMING
  a_one_timer :
  assert property (@(posedge clk) disable iff (!rst_n) ing_last_beat |-> !chk_timed_q);

  a_decision_timed :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_decision_rules_on)
      chk_pixel_decision |-> chk_timed_q && !chk_decided_q && !ing_last_beat);

  a_decision_in_time :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_decision_rules_on)
      chk_timed_q && chk_since_q == RISE_GAP - 1 |-> chk_decided_q || chk_own_decision);

  a_decision_frame :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_decision_rules_on)
      chk_pixel_decision && chk_timed_q && !ing_last_beat |-> dec_frame == chk_frame_q);

  a_width_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_pixel_decision |-> dec_trig_width != 8'd0);

  // PULSE
  a_rise_exact :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      trigger_o
  ) |-> chk_since_q == RISE_GAP && chk_decided_q && chk_fire_q);

  a_rise_when_triggered :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_since_q == RISE_GAP && chk_decided_q && chk_fire_q |-> $rose(
      trigger_o
  ));

  a_pulse_width :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      trigger_o
  ) |-> chk_high_q == {1'b0, chk_pulse_width_q});

  a_pulse_not_long :
  assert property (@(posedge clk) disable iff (!rst_n)
      trigger_o && chk_high_q != 9'd0 |-> chk_high_q < {1'b0, chk_pulse_width_q});

  a_event :
  assert property (@(posedge clk) disable iff (!rst_n) ev_trigger == $rose(trigger_o));

  // LATE DECISION REPORT
  wire chk_expired_undecided = chk_timed_q && chk_since_q == RISE_GAP - 1 && !chk_decided_q &&
      !chk_own_decision;

  a_late_event :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> ev_trig_late == $past(
      chk_expired_undecided
  ));

endmodule

bind hbd_trigger hbd_trigger_checker #(
    .PIXEL_W (PIXEL_W),
    .TILE_MAX(TILE_MAX),
    .LANES   (LANES),
    .TREES   (TREES),
    .DEPTH   (DEPTH)
) u_hbd_trigger_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .ing_last_beat (ing_last_beat),
    .ing_frame     (ing_frame),
    .dec_valid     (dec_valid),
    .dec_trigger   (dec_trigger),
    .dec_injected  (dec_injected),
    .dec_frame     (dec_frame),
    .dec_trig_width(dec_trig_width),
    .trigger_o     (trigger_o),
    .ev_trigger    (ev_trigger),
    .ev_trig_late  (ev_trig_late)
);
