// Pipelined divider with an exact remainder and one round to nearest even.
module hbd_div #(
    parameter NUM_W = 88,
    parameter DEN_W = 87,
    parameter SH_W  = 5,
    parameter Q_W   = 24
) (
    input                     clk,
    input                     rst_n,
    input                     in_valid,
    input  signed [NUM_W-1:0] in_num,
    input         [DEN_W-1:0] in_den,
    input         [ SH_W-1:0] in_shift,
    output                    out_valid,
    output signed [  Q_W-1:0] out_q,
    output                    out_sat
);

  /* verilator lint_off UNUSEDPARAM */  // shared definitions, most unused here
  `include "hbd_arith.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer STEPS = Q_W + 1;  // quotient bits Q_W-1 to 0, then the round bit
  localparam integer DIV_STAGES = 2 * STEPS + 5;
  localparam integer SHIFT_MAX = (1 << SH_W) - 1;
  localparam integer NUM_LO_W = NUM_W / 2;
  localparam integer NUM_HI_W = NUM_W - NUM_LO_W;
  localparam integer X_W = (NUM_W + SHIFT_MAX > DEN_W + Q_W) ? NUM_W + SHIFT_MAX : DEN_W + Q_W + 1;
  localparam integer TOP_W = X_W - Q_W - DEN_W;  // dividend bits above the divisor's width
  localparam integer REM_W = DEN_W + 1;  // partial remainder before the subtraction
  localparam integer LO_W = (REM_W + 1) / 2;  // split of every remainder subtraction
  localparam integer HI_W = REM_W - LO_W;
  localparam integer OVF_DEPTH = 2 * STEPS - 1;  // overflow flag, stages 5 to 2 * STEPS + 3
  localparam integer NEG_DEPTH = 2 * STEPS;  // sign, stages 4 to 2 * STEPS + 3
  localparam [Q_W-1:0] Q_MAX = {1'b0, {(Q_W - 1) {1'b1}}};
  localparam [Q_W-1:0] Q_MIN = {1'b1, {(Q_W - 1) {1'b0}}};

  // The feature engine schedules on DIV_LAT, so a Q_W that changes the stage
  // count stops elaboration on this missing module.
  generate
    if (DIV_STAGES != DIV_LAT) begin : g_latency_check
      hbd_div_stage_count_differs_from_div_lat u_latency_check ();
    end
  endgenerate

  // VALID PIPELINE
  reg [DIV_STAGES-1:0] div_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      div_valid <= {DIV_STAGES{1'b0}};
    end else begin
      div_valid <= {div_valid[DIV_STAGES-2:0], in_valid};
    end
  end

  // S1 OPERAND REGISTERS
  // The operands are registered first because the feature engine muxes
  // several sources onto these ports.
  reg [NUM_W-1:0] div_num_s1;
  reg [DEN_W-1:0] div_den_s1;
  reg [ SH_W-1:0] div_shift_s1;

  always @(posedge clk) begin
    div_num_s1   <= in_num;
    div_den_s1   <= in_den;
    div_shift_s1 <= in_shift;
  end

  // S2 MAGNITUDE, LOW HALF
  wire div_neg_s1 = div_num_s1[NUM_W-1];
  wire [NUM_W-1:0] div_flip_s1 = div_num_s1 ^ {NUM_W{div_neg_s1}};
  wire [NUM_LO_W:0] div_mag_lo_sum = {1'b0, div_flip_s1[NUM_LO_W-1:0]}
                                   + {{NUM_LO_W{1'b0}}, div_neg_s1};

  reg [NUM_LO_W-1:0] div_mag_lo_s2;
  reg div_mag_cy_s2;
  reg [NUM_HI_W-1:0] div_flip_hi_s2;
  reg div_neg_s2;
  reg [DEN_W-1:0] div_den_s2;
  reg [SH_W-1:0] div_shift_s2;

  always @(posedge clk) begin
    div_mag_lo_s2  <= div_mag_lo_sum[NUM_LO_W-1:0];
    div_mag_cy_s2  <= div_mag_lo_sum[NUM_LO_W];
    div_flip_hi_s2 <= div_flip_s1[NUM_W-1:NUM_LO_W];
    div_neg_s2     <= div_neg_s1;
    div_den_s2     <= div_den_s1;
    div_shift_s2   <= div_shift_s1;
  end

  // S3 MAGNITUDE, HIGH HALF AND SCALE
  // The scaled dividend X = |num| * 2^shift splits into W0 = X >> Q_W, which
  // seeds the remainder, and the Q_W bits that the steps shift in.
  wire [NUM_HI_W-1:0] div_mag_hi = div_flip_hi_s2 + {{(NUM_HI_W - 1) {1'b0}}, div_mag_cy_s2};
  reg [X_W-1:0] div_mag_ext;
  wire [X_W-1:0] div_dividend;

  always @(*) begin
    div_mag_ext = {X_W{1'b0}};
    div_mag_ext[NUM_W-1:0] = {div_mag_hi, div_mag_lo_s2};
  end

  hbd_norm #(
      .W (X_W),
      .CW(SH_W)
  ) u_scale (
      .in_x    (div_mag_ext),
      .in_shift(div_shift_s2),
      .out_x   (div_dividend)
  );

  reg [DEN_W-1:0] div_rem_s3;
  reg div_top_s3;
  reg [STEPS-1:0] div_xq_s3;
  reg div_neg_s3;
  reg [DEN_W-1:0] div_den_s3;

  always @(posedge clk) begin
    div_rem_s3 <= div_dividend[Q_W+:DEN_W];
    div_top_s3 <= |div_dividend[X_W-1-:TOP_W];
    div_xq_s3  <= {div_dividend[Q_W-1:0], 1'b0};
    div_neg_s3 <= div_neg_s2;
    div_den_s3 <= div_den_s2;
  end

  // S4 AND S5 OVERFLOW
  // X >= den * 2^Q_W exactly when W0 >= den, and then |q| >= 2^Q_W saturates
  // whatever the rounding. The steps assume W0 < den and produce garbage
  // otherwise, which this flag overrides.
  reg div_ovf_borrow_s4;
  reg [DEN_W-LO_W-1:0] div_ovf_rem_hi_s4;
  reg [DEN_W-LO_W-1:0] div_ovf_den_hi_s4;
  reg div_ovf_top_s4;
  reg [OVF_DEPTH-1:0] div_ovf_pipe;
  wire [DEN_W-LO_W:0] div_ovf_diff = {1'b0, div_ovf_rem_hi_s4} - {1'b0, div_ovf_den_hi_s4}
                                   - {{(DEN_W - LO_W) {1'b0}}, div_ovf_borrow_s4};

  always @(posedge clk) begin
    div_ovf_borrow_s4 <= div_rem_s3[LO_W-1:0] < div_den_s3[LO_W-1:0];
    div_ovf_rem_hi_s4 <= div_rem_s3[DEN_W-1:LO_W];
    div_ovf_den_hi_s4 <= div_den_s3[DEN_W-1:LO_W];
    div_ovf_top_s4    <= div_top_s3;
    div_ovf_pipe      <= {div_ovf_pipe[OVF_DEPTH-2:0], div_ovf_top_s4 | ~div_ovf_diff[DEN_W-LO_W]};
  end

  // SIGN
  reg [NEG_DEPTH-1:0] div_neg_pipe;

  always @(posedge clk) begin
    div_neg_pipe <= {div_neg_pipe[NEG_DEPTH-2:0], div_neg_s3};
  end

  // RESTORING STEPS
  // Step t holds stages 4 + 2t (a) and 5 + 2t (b). Stage a shifts the next
  // dividend bit into the remainder and registers the borrow of the low
  // half, stage b finishes the subtraction and keeps or restores. xq holds
  // the dividend bits still to come above the quotient bits found so far.
  wire [(STEPS+1)*DEN_W-1:0] div_rem_chain;
  wire [STEPS*DEN_W-1:0] div_den_chain;
  wire [(STEPS+1)*STEPS-1:0] div_xq_chain;

  assign div_rem_chain[0+:DEN_W] = div_rem_s3;
  assign div_den_chain[0+:DEN_W] = div_den_s3;
  assign div_xq_chain[0+:STEPS]  = div_xq_s3;

  genvar t;
  generate
    for (t = 0; t < STEPS; t = t + 1) begin : g_step
      wire [DEN_W-1:0] rem_in = div_rem_chain[t*DEN_W+:DEN_W];
      wire [DEN_W-1:0] den_in = div_den_chain[t*DEN_W+:DEN_W];
      wire [STEPS-1:0] xq_in = div_xq_chain[t*STEPS+:STEPS];
      wire [REM_W-1:0] part_in = {rem_in, xq_in[STEPS-1]};

      reg [REM_W-1:0] div_part_a;
      reg [DEN_W-1:0] div_den_a;
      reg [STEPS-2:0] div_xq_a;
      reg div_borrow_a;

      always @(posedge clk) begin
        div_part_a   <= part_in;
        div_den_a    <= den_in;
        div_xq_a     <= xq_in[STEPS-2:0];
        div_borrow_a <= part_in[LO_W-1:0] < den_in[LO_W-1:0];
      end

      // The partial remainder is below 2 * den, so the top bit of the
      // difference is its sign.
      wire [LO_W-1:0] diff_lo = div_part_a[LO_W-1:0] - div_den_a[LO_W-1:0];
      wire [HI_W-1:0] diff_hi = div_part_a[REM_W-1:LO_W] - {1'b0, div_den_a[DEN_W-1:LO_W]}
                              - {{(HI_W - 1) {1'b0}}, div_borrow_a};
      wire q_bit = ~diff_hi[HI_W-1];

      reg [DEN_W-1:0] div_rem_b;
      reg [STEPS-1:0] div_xq_b;

      always @(posedge clk) begin
        div_rem_b <= q_bit ? {diff_hi[HI_W-2:0], diff_lo} : div_part_a[DEN_W-1:0];
        div_xq_b  <= {div_xq_a, q_bit};
      end

      assign div_rem_chain[(t+1)*DEN_W+:DEN_W] = div_rem_b;
      assign div_xq_chain[(t+1)*STEPS+:STEPS]  = div_xq_b;

      if (t < STEPS - 1) begin : g_den
        reg [DEN_W-1:0] div_den_b;

        always @(posedge clk) begin
          div_den_b <= div_den_a;
        end

        assign div_den_chain[(t+1)*DEN_W+:DEN_W] = div_den_b;
      end
    end
  endgenerate

  // ROUND AND CLAMP
  // A tie is a round bit with a zero final remainder, and it goes to the
  // even magnitude. Rounding the magnitude and negating equals RNE of the
  // signed value.
  wire [DEN_W-1:0] div_rem_end = div_rem_chain[STEPS*DEN_W+:DEN_W];
  wire [STEPS-1:0] div_q_end = div_xq_chain[STEPS*STEPS+:STEPS];
  wire div_ovf_end = div_ovf_pipe[OVF_DEPTH-1];
  wire div_neg_end = div_neg_pipe[NEG_DEPTH-1];
  wire div_round_up = div_q_end[0] & ((|div_rem_end) | div_q_end[1]);
  wire [Q_W:0] div_mag_round = {1'b0, div_q_end[STEPS-1:1]} + {{Q_W{1'b0}}, div_round_up};
  wire div_over_pos = div_mag_round[Q_W] | div_mag_round[Q_W-1];
  wire div_over_neg = div_mag_round[Q_W] | (div_mag_round[Q_W-1] & (|div_mag_round[Q_W-2:0]));

  reg [Q_W-1:0] div_mag_rnd;
  reg div_sat_rnd;
  reg div_neg_rnd;

  always @(posedge clk) begin
    div_mag_rnd <= div_mag_round[Q_W-1:0];
    div_sat_rnd <= div_ovf_end | (div_neg_end ? div_over_neg : div_over_pos);
    div_neg_rnd <= div_neg_end;
  end

  // OUTPUT
  reg [Q_W-1:0] div_q_out;
  reg div_sat_out;

  always @(posedge clk) begin
    if (div_sat_rnd) begin
      div_q_out <= div_neg_rnd ? Q_MIN : Q_MAX;
    end else begin
      div_q_out <= div_neg_rnd ? (~div_mag_rnd + {{(Q_W - 1) {1'b0}}, 1'b1}) : div_mag_rnd;
    end
    div_sat_out <= div_sat_rnd;
  end

  assign out_valid = div_valid[DIV_STAGES-1];
  assign out_q     = div_q_out;
  assign out_sat   = div_sat_out;

endmodule
