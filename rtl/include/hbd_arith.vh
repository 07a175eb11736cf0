// Latencies and table format of the wide arithmetic units.

// LATENCY (cycles from in_valid to out_valid)
localparam integer MUL_LAT  = 5;     // hbd_mul_wide, operands up to 64 x 64 bits
localparam integer DIV_LAT  = 55;    // hbd_div, Q_W 24, any NUM_W up to 96
localparam integer LOG2_LAT = 6;     // hbd_log2

// LOG2 TABLE
// Segment i covers 1 + (i + t) / 2^LOG2_SEG_W for t in [0, 1), on which
// log2 is c0 + c1 t + c2 t^2. The table holds c0, c1 and -c2 as unsigned
// fixed point with the fraction bits given here.
localparam integer LOG2_MANT_F = 35;                     // normalized fraction bits
localparam integer LOG2_SEG_W  = 10;                     // 1024 segments
localparam integer LOG2_T_W    = LOG2_MANT_F - LOG2_SEG_W;
localparam integer LOG2_SQ_W   = 16;                     // top bits of t that are squared
localparam integer LOG2_SUM_F  = 38;                     // fraction bits of the sum
localparam integer LOG2_C0_W   = 38;
localparam integer LOG2_C0_F   = 38;
localparam integer LOG2_C1_W   = 32;
localparam integer LOG2_C1_F   = 41;
localparam integer LOG2_C2_W   = 16;
localparam integer LOG2_C2_F   = 36;

// Table word: {c0, c1, -c2}
localparam integer LOG2_C2_LSB = 0;
localparam integer LOG2_C1_LSB = LOG2_C2_LSB + LOG2_C2_W;
localparam integer LOG2_C0_LSB = LOG2_C1_LSB + LOG2_C1_W;
localparam integer LOG2_ROM_W  = LOG2_C0_LSB + LOG2_C0_W;
