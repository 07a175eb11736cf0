// Unit testbench of hbd_trigger: pin timing, width and decision handling.
module tb_trigger #(
    parameter int PIXEL_W  = 16,
    parameter int TILE_MAX = 512,
    parameter int LANES    = 16,
    parameter int TREES    = 256,
    parameter int DEPTH    = 6,
    parameter int FRAMES   = 400,
    parameter int SEED     = 1
);

  `include "hbd_params.vh"

  // Sample edges from ing_last_beat to the first edge that sees the pin high
  localparam int RISE = LATENCY - ING_ACCEPT_DLY + 1;
  localparam int RESET_FRAME = FRAMES / 2;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  longint cycle = 0;

  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // DUT
  logic        ing_last_beat = 1'b0;
  logic [31:0] ing_frame = 32'd0;
  logic        dec_valid = 1'b0;
  logic       dec_trigger = 1'b0;
  logic        dec_injected = 1'b0;
  logic [31:0] dec_frame = 32'd0;
  logic [ 7:0] dec_trig_width = 8'd0;
  logic       trigger_o;
  logic       ev_trigger;
  logic       ev_trig_late;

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

  // CHECKS
  int passed = 0;
  int failed = 0;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) $display("FAIL: cycle %0d: %s", cycle + 1, what);
    end
  endfunction

  logic [63:0] rng_state = 64'hBB67_AE85_84CA_A73B ^ 64'(SEED);

  function automatic int urand(input int range);
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return int'(rng_state % 64'(range));
  endfunction

  // SCHEDULE
  // Every event is keyed by the sample edge at which the DUT sees it.
  typedef struct {
    bit        injected;
    bit        trigger;
    bit [7:0]  width;
    bit [31:0] frame;
  } decision_t;

  bit [31:0] last_beat_at[longint];  // frame number of the last beat
  bit late_at[longint];
  decision_t decision_at[longint];
  bit high_at[longint];
  bit rise_at[longint];
  longint reset_at;
  longint stale_from;
  longint stale_to;
  longint end_at;
  int pulses = 0;
  int late_decisions = 0;
  int injected_after = 0;
  int injected_before = 0;
  int stale_kinds[4] = '{0, 0, 0, 0};

  // Frame numbers start close to the wrap, and skipped numbers stand for
  // discarded and injected frames.
  bit [31:0] number = 32'hFFFF_FF00 + 32'(SEED);

  function automatic bit [31:0] next_number();
    number += (urand(4) == 0) ? 32'(2 + urand(3)) : 32'd1;
    return number;
  endfunction

  task automatic plan();
    longint beat = 20;
    longint when;
    int offset;
    decision_t decision;
    for (int frame = 0; frame < FRAMES; frame++) begin
      last_beat_at[beat] = next_number();

      // The decision comes at any edge up to the one that sets the pin.
      case (urand(6))
        0: offset = 1;
        1: offset = RISE - 1;
        default: offset = 1 + urand(RISE - 1);
      endcase
      if (offset == RISE - 1) late_decisions++;
      decision.injected = 1'b0;
      decision.frame = number;
      decision.trigger = (urand(5) < 3);
      case (urand(8))
        0: decision.width = 8'd1;
        1: decision.width = 8'd255;
        default: decision.width = 8'(1 + urand(255));
      endcase
      if (frame == RESET_FRAME) begin
        reset_at = beat + RISE / 2;
        if (beat + offset < reset_at) decision_at[beat+offset] = decision;
      end else begin
        decision_at[beat+offset] = decision;
        if (decision.trigger) begin
          pulses++;
          rise_at[beat+RISE] = 1'b1;
          for (int i = 0; i < int'(decision.width); i++) high_at[beat+RISE+i] = 1'b1;
        end
      end

      // Injected decisions land anywhere else and must change nothing.
      repeat (urand(3)) begin
        when = beat + 1 + urand(RISE + 300);
        if (!decision_at.exists(when)) begin
          decision.injected = 1'b1;
          decision.trigger = urand(2);
          decision.width = 8'(urand(256));
          decision.frame = (urand(2) == 0) ? number : 32'(urand(1 << 30));
          decision_at[when] = decision;
        end
      end

      beat += (urand(4) == 0) ? LATENCY + 1 : LATENCY + 1 + urand(300);
    end

    // Directed frames: a pixel decision waits for the pin and an injected
    // decision with the opposite outcome and another width arrives before
    // the pin is set, after the pixel decision or before it.
    for (int frame = 0; frame < 40; frame++) begin
      decision_t pixel;
      decision_t injected;
      int pixel_at;
      int injected_at;
      last_beat_at[beat] = next_number();
      pixel.injected = 1'b0;
      pixel.frame = number;
      injected.frame = number;
      pixel.trigger = frame[0];
      pixel.width = 8'(1 + urand(255));
      injected.injected = 1'b1;
      injected.trigger = !pixel.trigger;
      injected.width = 8'(1 + urand(255));
      if (frame % 4 < 2) begin
        pixel_at = 1 + urand(RISE / 2);
        injected_at = (frame % 4 == 0) ? RISE - 1 : pixel_at + 1 + urand(RISE - 2 - pixel_at);
        injected_after++;
      end else begin
        injected_at = 1 + urand(RISE / 2);
        pixel_at = injected_at + 1 + urand(RISE - 2 - injected_at);
        injected_before++;
      end
      decision_at[beat+pixel_at] = pixel;
      decision_at[beat+injected_at] = injected;
      if (pixel.trigger) begin
        pulses++;
        rise_at[beat+RISE] = 1'b1;
        for (int i = 0; i < int'(pixel.width); i++) high_at[beat+RISE+i] = 1'b1;
      end
      beat += LATENCY + 1 + urand(300);
    end

    // Directed stale decisions: frame a gets no decision in time, and its
    // decision, which would raise the pin, arrives after the last beat of
    // frame b. It must never be taken for b. Kind 0 comes before b's own
    // decision, 1 after it, 2 with b undecided at b's last decision edge
    // and 3 with b undecided at b's last beat edge.
    stale_from = beat;
    for (int pair = 0; pair < 48; pair++) begin
      decision_t stale;
      decision_t own;
      longint beat_b;
      int kind = pair % 4;
      int stale_at;
      int own_at;
      last_beat_at[beat] = next_number();
      late_at[beat+RISE] = 1'b1;
      stale.injected = 1'b0;
      stale.trigger = 1'b1;
      stale.width = 8'(1 + urand(255));
      stale.frame = number;
      beat_b = beat + LATENCY + 1 + urand(200);
      last_beat_at[beat_b] = next_number();
      own.injected = 1'b0;
      own.trigger = urand(2);
      own.width = 8'(1 + urand(255));
      own.frame = number;
      case (kind)
        0: begin
          stale_at = 1 + urand(RISE / 2);
          own_at = stale_at + 1 + urand(RISE - 2 - stale_at);
        end
        1: begin
          own_at = 1 + urand(RISE / 2);
          stale_at = own_at + 1 + urand(RISE - 2 - own_at);
        end
        2: begin
          stale_at = RISE - 1;
          own_at = 0;
        end
        default: begin
          stale_at = 0;
          own_at = 0;
        end
      endcase
      stale_kinds[kind]++;
      decision_at[beat_b+stale_at] = stale;
      if (own_at != 0) begin
        decision_at[beat_b+own_at] = own;
        if (own.trigger) begin
          pulses++;
          rise_at[beat_b+RISE] = 1'b1;
          for (int i = 0; i < int'(own.width); i++) high_at[beat_b+RISE+i] = 1'b1;
        end
      end else begin
        late_at[beat_b+RISE] = 1'b1;
      end
      beat = beat_b + LATENCY + 1 + urand(300);
    end
    stale_to = beat;
    end_at = beat + RISE + 300;
  endtask

  // DRIVER
  initial begin
    longint next;
    plan();
    #1 rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    while (cycle < end_at) begin
      @(negedge clk);
      next = cycle + 1;
      ing_last_beat = last_beat_at.exists(next);
      ing_frame = ing_last_beat ? last_beat_at[next] : 32'(urand(1 << 30));
      dec_valid = decision_at.exists(next);
      if (dec_valid) begin
        dec_injected   = decision_at[next].injected;
        dec_trigger    = decision_at[next].trigger;
        dec_trig_width = decision_at[next].width;
        dec_frame      = decision_at[next].frame;
      end else begin
        dec_injected   = urand(2);
        dec_trigger    = urand(2);
        dec_trig_width = 8'(urand(256));
        dec_frame      = 32'(urand(1 << 30));
      end
      // The stale frames break the checker's decision rules on purpose, so
      // only those rules are off for them and the pin rules stay on.
      if (next == stale_from) begin
        u_dut.u_hbd_trigger_checker.chk_decision_rules_on = 1'b0;
      end else if (next == stale_to) begin
        u_dut.u_hbd_trigger_checker.chk_decision_rules_on = 1'b1;
      end
      if (next == reset_at) begin
        rst_n = 1'b0;
      end else if (next == reset_at + 3) begin
        rst_n = 1'b1;
      end
    end
    check(pulses > 0 && late_decisions > 0, "schedule has pulses and deadline decisions");
    check(injected_after > 0 && injected_before > 0,
          "schedule has injected decisions after and before a waiting pixel decision");
    foreach (stale_kinds[kind]) begin
      check(stale_kinds[kind] > 0, $sformatf("schedule has stale decisions of kind %0d", kind));
    end
    check(number < 32'h0000_1000, "frame numbers wrapped");
    $display("latency %0d: %0d pulses, %0d decisions at the deadline", LATENCY, pulses,
             late_decisions);
    $display("stale decisions from cycle %0d to %0d", stale_from, stale_to);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "trigger unit test failed");
    $finish;
  end

  // MONITOR
  always @(posedge clk) begin
    longint now;
    now = cycle + 1;
    if (now > 20) begin
      check(trigger_o == high_at.exists(now), $sformatf("trigger_o %0d", trigger_o));
      check(ev_trigger == rise_at.exists(now), $sformatf("ev_trigger %0d", ev_trigger));
      check(ev_trig_late == late_at.exists(now), $sformatf("ev_trig_late %0d", ev_trig_late));
    end
  end

  always @(posedge clk) begin
    if (cycle > 64'd10_000_000) begin
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog: test did not finish");
    end
  end

endmodule
