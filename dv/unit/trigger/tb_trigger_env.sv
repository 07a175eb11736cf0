// Checks that the trigger checker flags an environment that breaks its rules.
module tb_trigger_env;

  parameter int PIXEL_W = 12;
  parameter int TILE_MAX = 64;
  parameter int LANES = 4;
  parameter int TREES = 64;
  parameter int DEPTH = 4;

  /* verilator lint_off UNUSEDPARAM */
  `include "hbd_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Edges from the one that samples ing_last_beat to the first one that sees
  // the pin high (the pin is seen high from edge e0 + L + 1).
  localparam int RISE_GAP = LATENCY - ING_ACCEPT_DLY + 1;
  localparam int FRAMES = 400;
  localparam int FAULTS = 6;  // broken frames in a fault scenario
  localparam longint WATCHDOG = 2_000_000;

  // CLOCK
  logic   clk = 1'b0;
  longint cycle = 0;

  always #5 clk = ~clk;

  // DUT
  logic       rst_n = 1'b1;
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

  // SCENARIO
  // normal drives only legal traffic and checks the pin, so that no checker
  // assertion may fire. Every other scenario breaks one environment rule in
  // FAULTS frames, and the run script counts the checker assertions that fire.
  string scenario;

  // FRAME RESULTS
  int    frames_ok = 0;
  int    frames_bad = 0;
  bit    frame_clean = 1'b1;
  int    pin_errors = 0;
  int    late_events = 0;
  int    late_expected = 0;
  int    late_errors = 0;

  // Edge numbers at which a late report is due, one after each undecided
  // expiry of a timed frame
  bit    late_due[longint];

  // Frame numbers, and a stale decision held back for the next frame
  logic  [31:0] frame_number = 32'd0;
  bit           stale_held = 1'b0;
  bit           stale_fire;
  logic  [ 7:0] stale_width;
  logic  [31:0] stale_frame;
  int           stale_sent = 0;

  // COVERAGE COUNTS
  int    n_rise = 0;
  int    n_at_expiry = 0;
  int    n_at_first = 0;
  int    n_beat_in_pulse = 0;
  int    n_min_gap = 0;
  int    n_reset_timed = 0;
  int    n_reset_pulse = 0;
  int    n_injected_timed = 0;
  int    n_width_max = 0;

  // PIN MODEL
  // Expected pulses as [first, last] edge numbers, oldest first.
  typedef struct {
    longint first;
    longint last;
  } pulse_t;
  typedef pulse_t pulse_queue_t[$];

  pulse_queue_t pulses;

  function automatic bit expected_pin(longint at);
    foreach (pulses[i]) begin
      if (at >= pulses[i].first && at <= pulses[i].last) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit expected_rise(longint at);
    foreach (pulses[i]) begin
      if (at == pulses[i].first) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Late reports are compared in every scenario except short frames, where
  // a new last beat restarts the timer before it expires.
  always @(posedge clk) begin
    if (rst_n && ev_trig_late === 1'b1) late_events++;
    if (rst_n && scenario != "short_frame" && ev_trig_late !== late_due.exists(cycle)) begin
      late_errors++;
      if (late_errors <= 10) begin
        $display("cycle %0d: ev_trig_late %b, expected %b", cycle, ev_trig_late,
                 late_due.exists(cycle));
      end
    end
  end

  // Compare the pin at every edge, before this edge's update. The late and
  // missing scenarios are compared too, where a frame without a timely
  // decision must leave the pin low.
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (scenario == "normal" || scenario == "late" || scenario == "missing" ||
        scenario == "stale") begin
      if (!rst_n) begin
        if (trigger_o !== 1'b0 || ev_trigger !== 1'b0) begin
          pin_errors++;
          frame_clean = 1'b0;
          if (pin_errors <= 10) $display("cycle %0d: pin high in reset", cycle);
        end
      end else begin
        if (trigger_o !== expected_pin(cycle) || ev_trigger !== expected_rise(cycle)) begin
          pin_errors++;
          frame_clean = 1'b0;
          if (pin_errors <= 10) begin
            $display("cycle %0d: trigger_o %b ev_trigger %b, expected %b %b", cycle, trigger_o,
                     ev_trigger, expected_pin(cycle), expected_rise(cycle));
          end
        end
        if (trigger_o === 1'b1 && expected_rise(cycle)) n_rise++;
        if (ing_last_beat && trigger_o === 1'b1) n_beat_in_pulse++;
      end
      while (pulses.size() > 0 && pulses[0].last < cycle) void'(pulses.pop_front());
    end
  end

  // DRIVE
  // Inputs change just after an edge and are sampled at the next one, whose
  // number is cycle at the time of the assignment.
  task automatic step();
    @(posedge clk);
    #1;
  endtask

  task automatic idle_inputs();
    ing_last_beat  = 1'b0;
    ing_frame      = 32'($urandom());
    dec_valid      = 1'b0;
    dec_trigger    = 1'b0;
    dec_injected   = 1'b0;
    dec_frame      = 32'($urandom());
    dec_trig_width = 8'd0;
  endtask

  function automatic logic [7:0] pick_width();
    int r = $urandom_range(0, 9);
    case (r)
      0: return 8'd1;
      1: return 8'd2;
      2: return 8'd255;
      default: return 8'($urandom_range(1, 255));
    endcase
  endfunction

  // An injected decision with free fields, on a cycle without a pixel one.
  task automatic maybe_injected(bit timed);
    if ($urandom_range(0, 19) == 0) begin
      dec_valid      = 1'b1;
      dec_injected   = 1'b1;
      dec_trigger    = 1'($urandom_range(0, 1));
      dec_trig_width = 8'($urandom_range(0, 255));
      if ($urandom_range(0, 1) == 0) dec_frame = frame_number;
      if (timed) n_injected_timed++;
    end
  endtask

  task automatic apply_reset(int cycles);
    rst_n = 1'b0;
    idle_inputs();
    repeat (cycles) step();
    pulses.delete();
    late_due.delete();
    rst_n = 1'b1;
    step();
  endtask

  // One frame, from its last beat to the cycle before the next one. fault
  // selects the rule to break in this frame ("" for none).
  task automatic run_frame(string fault);
    longint       beat_edge;
    int           dec_at;
    int           gap;
    int           reset_at;
    int           stale_at;
    bit           fire;
    logic   [7:0] width;
    int           r;

    // decision time, relative to the edge that samples ing_last_beat
    r = $urandom_range(0, 9);
    if (r < 2) dec_at = RISE_GAP - 1;
    else if (r == 2) dec_at = 1;
    else dec_at = $urandom_range(1, RISE_GAP - 1);

    // distance to the next last beat; RISE_GAP is the checker's minimum and
    // L + 1 the shortest legal frame
    r = $urandom_range(0, 9);
    if (r < 2) gap = RISE_GAP;
    else if (r < 4) gap = LATENCY + 1;
    else gap = RISE_GAP + $urandom_range(1, 700);
    if (gap == RISE_GAP) n_min_gap++;

    fire  = 1'($urandom_range(0, 1));
    width = pick_width();
    if (fault == "zero_width") begin
      fire  = 1'b1;
      width = 8'd0;
    end
    if (fault == "late") begin
      dec_at = RISE_GAP + $urandom_range(0, 20);
      gap = RISE_GAP + 40 + $urandom_range(0, 100);
    end
    if (fault == "double") gap = RISE_GAP + 10 + $urandom_range(0, 100);
    if (fault == "short_frame") gap = $urandom_range(RISE_GAP / 2, RISE_GAP - 1);
    if (fault == "stale") gap = RISE_GAP + 10 + $urandom_range(0, 300);

    // A stale decision of the previous frame arrives inside this frame's
    // window, before or after this frame's own decision.
    stale_at = 0;
    if (stale_held) begin
      do stale_at = $urandom_range(1, RISE_GAP - 1); while (stale_at == dec_at);
    end

    // an occasional reset inside the timer or inside the pulse
    reset_at = 0;
    if (fault == "" && !stale_held && $urandom_range(0, 19) == 0) begin
      if (fire && gap > RISE_GAP + 1 && $urandom_range(0, 1) == 0) begin
        reset_at = RISE_GAP + $urandom_range(0, int'(width) - 1);
        if (reset_at >= gap) reset_at = gap - 1;
      end else begin
        reset_at = $urandom_range(1, gap - 1);
      end
    end

    // The timer expires undecided when the decision is missing or late and
    // no reset falls inside the frame.
    if ((fault == "missing" || fault == "late" || fault == "stale") && reset_at == 0) begin
      late_due[cycle+longint'(RISE_GAP)] = 1'b1;
      late_expected++;
    end

    frame_clean = 1'b1;
    frame_number += 32'($urandom_range(1, 3));
    idle_inputs();
    ing_last_beat = 1'b1;
    ing_frame = frame_number;
    if (fault == "early") begin
      dec_valid      = 1'b1;
      dec_trigger    = fire;
      dec_trig_width = width;
      dec_frame      = frame_number;
    end else begin
      maybe_injected(1'b0);
    end
    beat_edge = cycle;
    step();

    for (int k = 1; k < gap; k++) begin
      idle_inputs();
      if (k == reset_at) begin
        if (k < RISE_GAP) n_reset_timed++;
        else if (expected_pin(cycle)) n_reset_pulse++;
        apply_reset($urandom_range(1, 4));
        break;
      end
      if (k == stale_at) begin
        dec_valid      = 1'b1;
        dec_trigger    = stale_fire;
        dec_trig_width = stale_width;
        dec_frame      = stale_frame;
        stale_held     = 1'b0;
        stale_sent++;
      end else if ((k == dec_at && fault != "missing" && fault != "stale") ||
          (fault == "double" && k == dec_at + 1)) begin
        dec_valid      = 1'b1;
        dec_trigger    = fire;
        dec_trig_width = width;
        dec_frame      = frame_number;
        if (k == dec_at && fault == "") begin
          if (k == RISE_GAP - 1) n_at_expiry++;
          if (k == 1) n_at_first++;
          if (fire && width == 8'd255) n_width_max++;
          if (fire) begin
            pulses.push_back('{beat_edge + longint'(RISE_GAP),
                             beat_edge + longint'(RISE_GAP) + longint'(width) - 1});
          end
        end
      end else begin
        maybe_injected(k < RISE_GAP);
      end
      step();
    end

    // The stale frame's decision would raise the pin, and it is held for
    // the next frame.
    if (fault == "stale") begin
      stale_held  = 1'b1;
      stale_fire  = 1'b1;
      stale_width = pick_width();
      stale_frame = frame_number;
    end

    if (frame_clean) frames_ok++;
    else frames_bad++;
  endtask

  // WATCHDOG
  initial begin
    #(WATCHDOG * 10);
    $display("watchdog: no finish after %0d cycles", WATCHDOG);
    $display("tb_trigger_env: checks passed=0 failed=1");
    $finish;
  end

  // MAIN
  initial begin
    automatic int fault_frames = 0;
    automatic int warmup;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "normal";
    $display("tb_trigger_env: scenario %s, L %0d, rise gap %0d", scenario, LATENCY, RISE_GAP);

    // Take rst_n low after time zero so that the reset edge is seen.
    #1 rst_n = 1'b0;
    idle_inputs();
    repeat (3) step();
    rst_n  = 1'b1;
    warmup = $urandom_range(2, 40);
    repeat (warmup) begin
      maybe_injected(1'b0);
      step();
      idle_inputs();
    end

    if (scenario == "normal") begin
      int passed;
      int failed;
      for (int f = 0; f < FRAMES; f++) run_frame("");
      idle_inputs();
      repeat (RISE_GAP + 300) step();

      // every frame checked, then the cases the random traffic must reach
      passed = frames_ok;
      failed = frames_bad;
      if (pin_errors == 0) passed++;
      else begin
        failed++;
        $display("pin mismatches: %0d", pin_errors);
      end
      $display("rises %0d, decisions at expiry %0d, at first edge %0d, beats in a pulse %0d",
               n_rise, n_at_expiry, n_at_first, n_beat_in_pulse);
      $display("minimum gaps %0d, resets in timer %0d, in pulse %0d, timed injected %0d",
               n_min_gap, n_reset_timed, n_reset_pulse, n_injected_timed);
      if (n_rise >= 100) passed++;
      else failed++;
      if (n_at_expiry >= 20) passed++;
      else failed++;
      if (n_at_first >= 10) passed++;
      else failed++;
      if (n_beat_in_pulse >= 5) passed++;
      else failed++;
      if (n_min_gap >= 20) passed++;
      else failed++;
      if (n_reset_timed >= 3) passed++;
      else failed++;
      if (n_reset_pulse >= 1) passed++;
      else failed++;
      if (n_injected_timed >= 100) passed++;
      else failed++;
      if (n_width_max >= 5) passed++;
      else failed++;
      if (late_errors == 0 && late_events == 0) passed++;
      else begin
        failed++;
        $display("late reports on legal traffic: %0d, mismatches %0d", late_events, late_errors);
      end
      $display("tb_trigger_env: checks passed=%0d failed=%0d", passed, failed);
    end else begin
      for (int f = 0; f < 3 * FAULTS; f++) begin
        if (f % 3 == 1) begin
          run_frame(scenario);
          fault_frames++;
        end else begin
          run_frame("");
        end
      end
      idle_inputs();
      repeat (RISE_GAP + 300) step();
      if (scenario == "stale" && stale_sent != fault_frames) fault_frames = 0;
      $display("tb_trigger_env: faults injected=%0d", fault_frames);
      $display("tb_trigger_env: late reports=%0d expected=%0d mismatches=%0d pin errors=%0d",
               late_events, late_expected, late_errors, pin_errors);
    end
    $finish;
  end

endmodule
