// Formal harness of hbd_trigger: the pin rises a constant L cycles after the last beat.
module hbd_trigger_formal #(
    parameter PIXEL_W  = 12,
    parameter TILE_MAX = 64,
    parameter LANES    = 4,
    parameter TREES    = 64,
    parameter DEPTH    = 4,
    parameter LATE_ENV = 0,
    parameter FROM_INV = 0,
    parameter REACH    = 0
) (
    clk,
    rst_n,
    ing_last_beat,
    ing_frame,
    dec_valid,
    dec_trigger,
    dec_injected,
    dec_frame,
    dec_trig_width
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hbd_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Samples from the one that sees ing_last_beat to the first one that sees
  // the pin high. ing_last_beat is seen at edge e0 + ING_ACCEPT_DLY and the
  // pin is first seen high at edge e0 + LATENCY + 1.
  localparam integer RISE_GAP = LATENCY - ING_ACCEPT_DLY + 1;
  localparam integer SINCE_W = $clog2(RISE_GAP + 2);
  localparam [SINCE_W-1:0] SINCE_RISE = RISE_GAP[SINCE_W-1:0];
  localparam [SINCE_W-1:0] SINCE_LAST = SINCE_RISE - 1'b1;  // last sample a decision may arrive in
  localparam [SINCE_W-1:0] SINCE_SAT = SINCE_RISE + 1'b1;

  input clk;
  input rst_n;
  input ing_last_beat;
  input [31:0] ing_frame;
  input dec_valid;
  input dec_trigger;
  input dec_injected;
  input [31:0] dec_frame;
  input [7:0] dec_trig_width;

  wire trigger_o;
  wire ev_trigger;
  wire ev_trig_late;

  hbd_trigger #(
      .PIXEL_W (PIXEL_W),
      .TILE_MAX(TILE_MAX),
      .LANES   (LANES),
      .TREES   (TREES),
      .DEPTH   (DEPTH)
  ) u_dut (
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

  // RESET AT START
  // The proof starts in reset. rst_n is free after that, so a reset may
  // also fall in the middle of a frame or a pulse. With FROM_INV a cover
  // task starts instead from any state that meets the properties and
  // invariants below, so that its witness need not sit through a whole
  // latency first.
  /* verilator lint_off PROCASSINIT */  // proof-only registers start from their initial values
  reg fv_first_q = 1'b1;
  reg fv_timed_d = 1'b0;  // not reset, to see a reset fall inside a timed frame
  reg [3:0] fv_seen_q = 4'd0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk) fv_first_q <= 1'b0;

  always @* begin
    if (fv_first_q && FROM_INV == 0) assume (!rst_n);
  end

  // FRAME TRACKER
  // Samples since the last ing_last_beat (0 before the first one after
  // reset, saturating past the rise), that frame's number and the first
  // decision of that frame taken in its window. Decision frame numbers are
  // free, so any other number stands for a stale decision.
  reg [SINCE_W-1:0] fv_since_q;
  reg [31:0] fv_frame_q;
  reg fv_decided_q;
  reg fv_fire_q;
  reg [7:0] fv_width_q;

  wire fv_pixel_dec = dec_valid && !dec_injected;
  wire fv_timed = (fv_since_q != {SINCE_W{1'b0}}) && (fv_since_q < SINCE_RISE);
  wire fv_own = (dec_frame == fv_frame_q);
  wire fv_take = fv_pixel_dec && fv_timed && !fv_decided_q && !ing_last_beat && fv_own;
  wire fv_rise = (fv_since_q == SINCE_RISE) && fv_decided_q && fv_fire_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_since_q   <= {SINCE_W{1'b0}};
      fv_frame_q   <= 32'd0;
      fv_decided_q <= 1'b0;
      fv_fire_q    <= 1'b0;
      fv_width_q   <= 8'd0;
    end else begin
      if (ing_last_beat) begin
        fv_since_q <= {{(SINCE_W - 1) {1'b0}}, 1'b1};
        fv_frame_q <= ing_frame;
      end else if (fv_since_q != {SINCE_W{1'b0}} && fv_since_q != SINCE_SAT) begin
        fv_since_q <= fv_since_q + 1'b1;
      end

      if (ing_last_beat) begin
        fv_decided_q <= 1'b0;
      end else if (fv_take) begin
        fv_decided_q <= 1'b1;
        fv_fire_q    <= dec_trigger;
        fv_width_q   <= dec_trig_width;
      end
    end
  end

  // EXPECTED PIN
  // Age of the expected pulse in samples, counted up from its first high
  // sample, and the width it was started with.
  reg        fv_on_q;
  reg  [7:0] fv_age_q;
  reg  [7:0] fv_pulse_width_q;

  wire       fv_pin = fv_rise || (fv_on_q && (fv_age_q < fv_pulse_width_q));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_on_q          <= 1'b0;
      fv_age_q         <= 8'd0;
      fv_pulse_width_q <= 8'd0;
    end else if (fv_rise) begin
      fv_on_q          <= 1'b1;
      fv_age_q         <= 8'd1;
      fv_pulse_width_q <= fv_width_q;
    end else if (fv_on_q) begin
      if (fv_age_q >= fv_pulse_width_q) begin
        fv_on_q <= 1'b0;
      end else begin
        fv_age_q <= fv_age_q + 1'b1;
      end
    end
  end

  // LATE REPORT
  // Due one sample after a timed frame reaches its last decision sample
  // without a pixel decision.
  reg fv_late_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_late_q <= 1'b0;
    end else begin
      fv_late_q <= (fv_since_q == SINCE_LAST) && !fv_decided_q && !fv_take;
    end
  end

  // PIN RISE
  reg fv_pin_prev_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_pin_prev_q <= 1'b0;
    end else begin
      fv_pin_prev_q <= trigger_o;
    end
  end

  wire fv_pin_rise = trigger_o && !fv_pin_prev_q;

  // ENVIRONMENT RULES
  // Frames are longer than L, so a last beat never meets a running timer.
  // formal/ingress proves this at the small and default builds, where every
  // frame the register check accepts has at least 1,024 beats.
  // A pixel decision comes once per timed frame, after its last beat and by
  // the edge that sets the pin, with its frame's number and a legal width
  // (1 to 255). With LATE_ENV set the decision rules are dropped, so
  // decisions come at any time with any number. The pin must then still
  // follow each frame's own timely decision and nothing else.
  wire fv_env_one_timer = !ing_last_beat || !fv_timed;
  wire fv_env_timed = !fv_pixel_dec || fv_take;
  wire fv_env_in_time = !(fv_since_q == SINCE_LAST) || fv_decided_q || fv_take;
  wire fv_env_width = !fv_pixel_dec || (dec_trig_width != 8'd0);

  always @* begin
    if (rst_n) begin
      assume (fv_env_one_timer);
      assume (fv_env_width);
      if (LATE_ENV == 0) begin
        assume (fv_env_timed);
        assume (fv_env_in_time);
      end
    end
  end

  // PROPERTIES
  wire p_rise_distance = !fv_pin_rise || (fv_since_q == SINCE_RISE);
  wire p_late_report = (ev_trig_late == fv_late_q);
  wire p_pin = (trigger_o == fv_pin);
  wire p_event = (ev_trigger == fv_rise);
  wire p_never_late = !ev_trig_late;

  always @* begin
    if (rst_n && REACH == 0) begin
      a_rise_distance : assert (p_rise_distance);
      a_late_report : assert (p_late_report);
      a_pin : assert (p_pin);
      a_event : assert (p_event);
      if (LATE_ENV == 0) begin
        a_never_late : assert (p_never_late);
      end
    end
  end

  // INDUCTION INVARIANTS
  // These tie the timer and pulse registers to the tracker, so that
  // k-induction closes at a small depth instead of the timer length.
  wire fv_pulse_on = fv_on_q && (fv_age_q < fv_pulse_width_q);
  wire fv_same_decision = (u_dut.trg_fire_q == fv_fire_q) && (u_dut.trg_width_q == fv_width_q);
  wire [7:0] fv_left = fv_pulse_width_q - 8'd1 - fv_age_q;  // pulse edges left after this one

  wire [10:0] fv_inv = {
    u_dut.trg_active_q == fv_timed,
    u_dut.trg_frame_q == fv_frame_q,
    !fv_timed || (u_dut.trg_count_q == SINCE_LAST - fv_since_q),
    !fv_decided_q || !fv_fire_q || (fv_width_q != 8'd0),
    !fv_timed || (u_dut.trg_decided_q == fv_decided_q),
    u_dut.trg_late_q == fv_late_q,
    !fv_on_q || ((fv_age_q <= fv_pulse_width_q) && (fv_pulse_width_q != 8'd0)),
    u_dut.trg_decided_q == fv_decided_q,
    !fv_decided_q || fv_same_decision,
    fv_rise || (u_dut.trg_out_q == fv_pulse_on),
    !fv_pulse_on || fv_rise || (u_dut.trg_left_q == fv_left)
  };

  always @* begin
    if (rst_n && REACH == 0) begin
      h_active : assert (fv_inv[10]);
      h_frame : assert (fv_inv[9]);
      h_count : assert (fv_inv[8]);
      h_width : assert (fv_inv[7]);
      h_decided_timed : assert (fv_inv[6]);
      h_late : assert (fv_inv[5]);
      h_age : assert (fv_inv[4]);
      h_decided : assert (fv_inv[3]);
      h_decision : assert (fv_inv[2]);
      h_out : assert (fv_inv[1]);
      h_left : assert (fv_inv[0]);
    end
  end

  wire fv_start_ok = rst_n && (&fv_inv) && p_rise_distance && p_late_report && p_pin && p_event
      && (p_never_late || LATE_ENV != 0);

  always @* begin
    if (fv_first_q && FROM_INV != 0) assume (fv_start_ok);
  end

  // REACHABILITY
  // From reset, cover mode does not get through the timer length, so each
  // group of events is asserted never to have happened all together, and
  // the task expects that assertion to fail. The counterexample is the
  // witness. A FROM_INV task covers the same group instead. The pulse
  // witness takes its rise and its end in order after the decision, because
  // a start state may hold an older pulse.
  reg [3:0] fv_seen_now;

  always @(posedge clk) begin
    fv_timed_d <= fv_timed;
    fv_seen_q  <= fv_seen_q | fv_seen_now;
  end

  always @* begin
    case (REACH)
      1: begin
        fv_seen_now[0] = rst_n && (fv_since_q == SINCE_LAST) && fv_pixel_dec && dec_trigger;
        fv_seen_now[1] = rst_n && fv_seen_q[2] && fv_pin_prev_q && !trigger_o
            && (fv_pulse_width_q >= 8'd3);
        fv_seen_now[2] = rst_n && fv_seen_q[0] && fv_rise;
        fv_seen_now[3] = 1'b1;
      end
      2: begin
        fv_seen_now[0] = rst_n && ing_last_beat && trigger_o;
        fv_seen_now[1] = 1'b1;
        fv_seen_now[2] = 1'b1;
        fv_seen_now[3] = 1'b1;
      end
      3: begin
        fv_seen_now[0] = !rst_n && fv_timed_d;
        fv_seen_now[1] = rst_n && (fv_since_q == SINCE_RISE) && fv_decided_q && !fv_fire_q;
        fv_seen_now[2] = rst_n && fv_timed && dec_valid && dec_injected;
        fv_seen_now[3] = 1'b1;
      end
      4: begin
        fv_seen_now[0] = rst_n && (fv_since_q == SINCE_LAST) && !fv_decided_q && !fv_pixel_dec;
        fv_seen_now[1] = rst_n && fv_pixel_dec && !fv_timed && (fv_since_q != {SINCE_W{1'b0}});
        fv_seen_now[2] = 1'b1;
        fv_seen_now[3] = 1'b1;
      end
      5: begin
        fv_seen_now[0] = rst_n && fv_timed && !fv_decided_q && fv_pixel_dec && !fv_own && dec_trigger;
        fv_seen_now[1] = rst_n && (fv_since_q == SINCE_LAST) && !fv_decided_q && !fv_take;
        fv_seen_now[2] = 1'b1;
        fv_seen_now[3] = 1'b1;
      end
      default: fv_seen_now = 4'd0;
    endcase
  end

  always @* begin
    if (REACH != 0 && FROM_INV == 0) begin
      r_not_all_seen : assert (!(&(fv_seen_q | fv_seen_now)));
    end
    if (REACH != 0 && FROM_INV != 0) begin
      c_all_seen : cover (&(fv_seen_q | fv_seen_now));
    end
  end

endmodule
