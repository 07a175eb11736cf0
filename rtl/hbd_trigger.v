// Trigger pin, raised a fixed number of cycles after a frame's last beat.
module hbd_trigger #(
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
  `include "hbd_params.vh"  // shared definitions, most of them unused here
  /* verilator lint_on UNUSEDPARAM */

  // ing_last_beat is seen at edge e0 + ING_ACCEPT_DLY, and the pin must be
  // set by edge e0 + LATENCY.
  localparam integer TIMER_LOAD = LATENCY - ING_ACCEPT_DLY - 1;
  localparam integer TIMER_W = $clog2(TIMER_LOAD + 1);
  localparam [TIMER_W-1:0] TIMER_START = TIMER_LOAD[TIMER_W-1:0];

  input clk;
  input rst_n;
  input ing_last_beat;
  input [31:0] ing_frame;  // number of the frame whose last beat this is
  input dec_valid;
  input dec_trigger;
  input dec_injected;
  input [31:0] dec_frame;
  input [7:0] dec_trig_width;
  output trigger_o;
  output ev_trigger;
  output ev_trig_late;

  // TIMER
  // Frames are longer than LATENCY, so one timer covers every frame.
  reg trg_active_q;
  reg [TIMER_W-1:0] trg_count_q;  // edges left until the pin is set
  reg [31:0] trg_frame_q;
  reg trg_decided_q;
  reg trg_fire_q;
  reg [7:0] trg_width_q;

  wire trg_expire = trg_active_q && (trg_count_q == {TIMER_W{1'b0}});
  // A late decision carries an older frame number and is never taken for
  // the frame that is timed now.
  wire trg_own = (dec_frame == trg_frame_q);
  wire trg_take = dec_valid && !dec_injected && trg_active_q && !trg_decided_q && trg_own;

  // A decision that arrives in the expiry cycle itself is still used.
  wire trg_fire_now = trg_take ? dec_trigger : (trg_decided_q && trg_fire_q);
  wire [7:0] trg_width_now = trg_take ? dec_trig_width : trg_width_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trg_active_q  <= 1'b0;
      trg_count_q   <= {TIMER_W{1'b0}};
      trg_frame_q   <= 32'd0;
      trg_decided_q <= 1'b0;
      trg_fire_q    <= 1'b0;
      trg_width_q   <= 8'd0;
    end else begin
      if (ing_last_beat) begin
        trg_active_q <= 1'b1;
        trg_count_q  <= TIMER_START;
        trg_frame_q  <= ing_frame;
      end else if (trg_expire) begin
        trg_active_q <= 1'b0;
      end else if (trg_active_q) begin
        trg_count_q <= trg_count_q - 1'b1;
      end

      if (ing_last_beat) begin
        trg_decided_q <= 1'b0;
      end else if (trg_take) begin
        trg_decided_q <= 1'b1;
        trg_fire_q    <= dec_trigger;
        trg_width_q   <= dec_trig_width;
      end
    end
  end

  // PULSE
  reg       trg_out_q;
  reg [7:0] trg_left_q;  // edges left until the pin is cleared
  reg       trg_rise_q;

  // A frame whose timer expires undecided is reported, and its decision is
  // dropped whenever it comes.
  reg       trg_late_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trg_out_q  <= 1'b0;
      trg_left_q <= 8'd0;
      trg_rise_q <= 1'b0;
      trg_late_q <= 1'b0;
    end else begin
      trg_rise_q <= trg_expire && trg_fire_now;
      trg_late_q <= trg_expire && !trg_decided_q && !trg_take;
      if (trg_expire && trg_fire_now) begin
        trg_out_q  <= 1'b1;
        trg_left_q <= trg_width_now - 1'b1;
      end else if (trg_out_q) begin
        if (trg_left_q == 8'd0) begin
          trg_out_q <= 1'b0;
        end else begin
          trg_left_q <= trg_left_q - 1'b1;
        end
      end
    end
  end

  assign trigger_o = trg_out_q;
  assign ev_trigger = trg_rise_q;
  assign ev_trig_late = trg_late_q;

endmodule
