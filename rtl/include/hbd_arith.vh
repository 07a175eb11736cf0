// Latencies and table format of the wide arithmetic units.

/* verilator lint_off UNUSEDPARAM */  // every includer uses only some of these

// LATENCY (cycles from in_valid to out_valid)
localparam integer MUL_LAT  = 5;     // hbd_mul_wide, operands up to 64 x 64 bits
localparam integer DIV_LAT  = 55;    // hbd_div, Q_W 24, any NUM_W up to 96
localparam integer LOG2_LAT = 6;     // hbd_log2

// LOG2 TABLE
localparam integer LOG2_MANT_F = 35;  // normalized fraction bits
localparam integer LOG2_SEG_W  = 9;   // 512 segments
localparam integer LOG2_T_W    = LOG2_MANT_F - LOG2_SEG_W;
localparam integer LOG2_C0_W   = 36;  // c0 * 2^36, rounding bias included
localparam integer LOG2_C1_W   = 32;  // c1 * 2^40
localparam integer LOG2_C2_W   = 16;  // -c2 * 2^34
localparam integer LOG2_C2_LSB = 0;
localparam integer LOG2_C1_LSB = LOG2_C2_LSB + LOG2_C2_W;
localparam integer LOG2_C0_LSB = LOG2_C1_LSB + LOG2_C1_W;
localparam integer LOG2_ROM_W  = LOG2_C0_LSB + LOG2_C0_W;

/* verilator lint_on UNUSEDPARAM */
