// Derived widths, token layouts and latency for one Herberton-BDT build.

// Every unit that includes this file declares the five build parameters
// PIXEL_W, TILE_MAX, LANES, TREES and DEPTH ahead of the include.

// GRID LIMITS
localparam integer TILES_X_MAX   = 8;
localparam integer TILES_MAX     = 64;
localparam integer TILE_LOG2_MIN = 6;
localparam integer TILE_LOG2_MAX = $clog2(TILE_MAX);
localparam integer TILE_IDX_W    = 6;                    // tile index 0..63
localparam integer TCOL_W        = 3;                    // tile column 0..7
localparam integer TILES_X_W     = 4;                    // tiles_x 1..8
localparam integer TILES_Y_W     = 7;                    // tiles_y 1..64
localparam integer TCOUNT_W      = 7;                    // tile count 1..64
localparam integer TLOG2_W       = 4;                    // log2 T
localparam integer DIM_W         = 13;                   // W, H, x0, y0 up to 4096
localparam integer BEAT_W        = 10;                   // beat in line 0..1023
localparam integer COORD_W       = TILE_LOG2_MAX;        // tile-local x or y

// PIXEL PATH AND MOMENTS
localparam integer PIX_LANES = 4;
localparam integer CNT_W     = 2 * TILE_LOG2_MAX + 1;    // pixel count up to T*T
localparam integer S0_W      = PIXEL_W + TILE_LOG2_MAX;
localparam integer S1_W      = S0_W + TILE_LOG2_MAX;
localparam integer S2_W      = S0_W + 2 * TILE_LOG2_MAX;
localparam integer M00_W     = PIXEL_W + 2 * TILE_LOG2_MAX;
localparam integer M10_W     = M00_W + TILE_LOG2_MAX;    // M10 and M01
localparam integer M20_W     = M00_W + 2 * TILE_LOG2_MAX; // M20, M11 and M02

// Moment set: {M02, M11, M20, M01, M10, M00}, M00 at bit 0
localparam integer SET_M00_LSB = 0;
localparam integer SET_M10_LSB = SET_M00_LSB + M00_W;
localparam integer SET_M01_LSB = SET_M10_LSB + M10_W;
localparam integer SET_M20_LSB = SET_M01_LSB + M10_W;
localparam integer SET_M11_LSB = SET_M20_LSB + M20_W;
localparam integer SET_M02_LSB = SET_M11_LSB + M20_W;
localparam integer SET_W       = SET_M02_LSB + M20_W;

// Moment token payload: {peak, sat count, bright count, bright set, all set}
localparam integer MOM_ALL_LSB    = 0;
localparam integer MOM_BRIGHT_LSB = MOM_ALL_LSB + SET_W;
localparam integer MOM_NBRIGHT_LSB = MOM_BRIGHT_LSB + SET_W;
localparam integer MOM_NSAT_LSB   = MOM_NBRIGHT_LSB + CNT_W;
localparam integer MOM_PEAK_LSB   = MOM_NSAT_LSB + CNT_W;
localparam integer MOM_W          = MOM_PEAK_LSB + PIXEL_W;

// WIDE ARITHMETIC
localparam integer MU_W       = M00_W + M20_W;           // M00*M20 and M10*M10
localparam integer DIV_NUM_W  = MU_W + 2;                // signed numerator
localparam integer DIV_DEN_W  = MU_W + 1;                // unsigned divisor
localparam integer DIV_SH_W   = 5;                       // numerator scale 0..22
localparam integer LOG_IN_W   = M00_W;
localparam integer LOG_INT_W  = 6;
localparam integer LOG_FRAC_W = 34;                      // unrounded log2 fraction
localparam integer LOG_W      = LOG_INT_W + LOG_FRAC_W;

// FEATURES
localparam integer FEATURES   = 32;
localparam integer FEAT_W     = 24;
localparam integer FVEC_W     = FEATURES * FEAT_W;       // 768
localparam integer FEAT_IDX_W = 5;
localparam integer FRAC_CENT  = 23;                      // centroids, offsets, shifts
localparam integer FRAC_MOM2  = 25;                      // variances, covariance
localparam integer FRAC_UNIT  = 22;                      // elongation, areas
localparam integer FRAC_LOG   = 18;                      // log2 flux, bright fraction
localparam integer FRAC_DLOG  = 20;                      // log2 flux changes

// Feature slots
localparam integer F_LOGFLUX_A  = 0;
localparam integer F_CX_A       = 1;
localparam integer F_CY_A       = 2;
localparam integer F_VARX_A     = 3;
localparam integer F_VARY_A     = 4;
localparam integer F_COV_A      = 5;
localparam integer F_ELONG_A    = 6;
localparam integer F_LOGFLUX_B  = 7;
localparam integer F_CX_B       = 8;
localparam integer F_CY_B       = 9;
localparam integer F_VARX_B     = 10;
localparam integer F_VARY_B     = 11;
localparam integer F_COV_B      = 12;
localparam integer F_ELONG_B    = 13;
localparam integer F_AREA_B     = 14;
localparam integer F_AREA_SAT   = 15;
localparam integer F_PEAK       = 16;
localparam integer F_FRAC_B     = 17;
localparam integer F_DLOGFLUX   = 18;
localparam integer F_DLOGMIN    = 19;
localparam integer F_DPEAK      = 20;
localparam integer F_DCX        = 21;
localparam integer F_DCY        = 22;
localparam integer F_OFFX_B     = 23;
localparam integer F_OFFY_B     = 24;
localparam integer F_USED       = 25;                    // slots 25..31 read zero

// Feature token payload: {default flags, vector}, feature i at bits 24i+23:24i
localparam integer FTOK_VEC_LSB   = 0;
localparam integer FTOK_FLAGS_LSB = FVEC_W;
localparam integer FTOK_TILE_W    = FVEC_W + FEATURES;

// HISTORY
localparam integer HIST_SLOTS  = 9;
localparam integer HIST_FRAMES = 8;

// TREES AND LANES
localparam integer SLOTS      = TREES / LANES;           // tree slots per lane
localparam integer SLOT_W     = $clog2(SLOTS);
localparam integer LANE_W     = $clog2(LANES);
localparam integer GROUPS     = LANES / 4;               // loader write groups
localparam integer GROUP_W    = (GROUPS > 1) ? $clog2(GROUPS) : 1;
localparam integer TREES_LOG2 = $clog2(TREES);
localparam integer LEVELS     = DEPTH + 1;               // node levels plus leaf level
localparam integer LEVEL_W    = $clog2(LEVELS + 1);
localparam integer MEM_AW     = 1 + SLOT_W + DEPTH;      // widest level memory: {bank, slot, node}
localparam integer DATA_W     = 32;                      // node or leaf word before ECC
localparam integer CHECK_W    = 7;
localparam integer CODE_W     = DATA_W + CHECK_W;        // Hsiao (39,32)

// Node word {3'b0, threshold, feature} and leaf word {14'b0, class, leaf}
localparam integer NODE_FEAT_LSB = 0;
localparam integer NODE_THR_LSB  = 5;
localparam integer LEAF_W        = 16;
localparam integer LEAF_VAL_LSB  = 0;
localparam integer LEAF_CLS_LSB  = 16;

// ENSEMBLE
localparam integer CLASSES  = 4;
localparam integer CLASS_W  = 2;
localparam integer BASE_W   = 24;
localparam integer SCORE_W  = BASE_W + 3;                // base plus 512 leaves
localparam integer THR_W    = 32;
localparam integer MARGIN_W = THR_W + 1;
localparam integer PERSIST_W = 16;

// MODEL IMAGE
localparam integer IMG_HDR_BEATS  = 4;
localparam integer IMG_TREE_WORDS = (2 << DEPTH) - 1;    // nodes plus leaves
localparam integer IMG_BODY_BEATS = TREES * IMG_TREE_WORDS / 4;
localparam integer IMG_BEATS      = IMG_HDR_BEATS + IMG_BODY_BEATS + 1;
localparam integer IMG_BYTES      = IMG_BEATS * 16;
localparam [31:0]  IMG_MAGIC      = 32'h4D44_4248;       // "HBDM" in memory order
localparam [31:0]  IMG_FORMAT     = 32'd1;

// TOKEN STREAMS
localparam [1:0] TOK_TILE = 2'd0;
localparam [1:0] TOK_SOF  = 2'd1;
localparam [1:0] TOK_EOF  = 2'd2;

// Frame-end payload bits
localparam integer EOF_ACCEPTED   = 0;
localparam integer EOF_BANK       = 1;
localparam integer EOF_BANK_VALID = 2;
localparam integer EOF_INJECTED   = 3;
localparam integer EOF_W          = 4;

// Frame context carried by every frame-start token
localparam integer CTX_FRAME_LSB    = 0;
localparam integer CTX_TS_LSB       = CTX_FRAME_LSB + 32;
localparam integer CTX_MODEL_ID_LSB = CTX_TS_LSB + 64;
localparam integer CTX_BASE_LSB     = CTX_MODEL_ID_LSB + 32;     // 4 x BASE_W, class 0 lowest
localparam integer CTX_THR_LSB      = CTX_BASE_LSB + CLASSES * BASE_W; // 4 x THR_W
localparam integer CTX_BANK         = CTX_THR_LSB + CLASSES * THR_W;
localparam integer CTX_BANK_VALID   = CTX_BANK + 1;
localparam integer CTX_CLASSES_LSB  = CTX_BANK_VALID + 1;        // classes minus one
localparam integer CTX_INJECTED     = CTX_CLASSES_LSB + CLASS_W;
localparam integer CTX_HIST_RESET   = CTX_INJECTED + 1;
localparam integer CTX_CLR_PERSIST  = CTX_HIST_RESET + 1;
localparam integer CTX_TLOG2_LSB    = CTX_CLR_PERSIST + 1;
localparam integer CTX_TILES_X_LSB  = CTX_TLOG2_LSB + TLOG2_W;
localparam integer CTX_TCOUNT_LSB   = CTX_TILES_X_LSB + TILES_X_W;
localparam integer CTX_K_LSB        = CTX_TCOUNT_LSB + TCOUNT_W;
localparam integer CTX_N_LSB        = CTX_K_LSB + 5;
localparam integer CTX_RMODE_LSB    = CTX_N_LSB + 5;
localparam integer CTX_TWIDTH_LSB   = CTX_RMODE_LSB + 2;
localparam integer CTX_W            = CTX_TWIDTH_LSB + 8;

// Stream payload widths
localparam integer MTOK_W = (MOM_W > CTX_W) ? MOM_W : CTX_W;
localparam integer FTOK_W = (FTOK_TILE_W > CTX_W) ? FTOK_TILE_W : CTX_W;

// RECORDS
localparam integer REC_BYTES   = 256;
localparam integer REC_BEATS   = 16;
localparam integer REC_BUF     = TILES_X_MAX + 1;
localparam [1:0]   RMODE_TRIG  = 2'd0;
localparam [1:0]   RMODE_FRAME = 2'd1;
localparam [1:0]   RMODE_TILE  = 2'd2;

// AXI
localparam integer AXI_AW = 32;
localparam integer AXI_DW = 128;
localparam integer AXI_IDW = 4;

// LATENCY BUDGET (cycles after the edge that accepts the frame's last beat)
localparam integer LAT_FRONT  = 32;                      // ingress, segment close, fold
localparam integer LAT_FEAT   = 160;                     // feature engine and history
localparam integer LAT_QUEUE  = 4;
localparam integer LAT_ISSUE  = TILES_X_MAX * SLOTS;     // worst band on the lanes
localparam integer LAT_LANE   = 3 * LEVELS + 4;
localparam integer LAT_ENS    = 24;                      // class sums to decision
localparam integer LAT_MARGIN = 16;
localparam integer LATENCY    = LAT_FRONT + LAT_FEAT + LAT_QUEUE + LAT_ISSUE
                              + LAT_LANE + LAT_ENS + LAT_MARGIN;
localparam integer ING_ACCEPT_DLY = 2;                   // ingress accept pulse after the port edge

// ENSEMBLE RESULT STREAM (hbd_ensemble to hbd_recorder)
// One result per scored tile (ER_TILE) and one per decided frame (ER_FRAME).
// Tile results are at least 16 cycles apart. A frame result may follow the
// frame's last tile result in the next cycle.
localparam ER_TILE  = 1'b0;
localparam ER_FRAME = 1'b1;
localparam integer ER_FRAME_LSB  = 0;
localparam integer ER_TS_LSB     = ER_FRAME_LSB + 32;
localparam integer ER_MODEL_LSB  = ER_TS_LSB + 64;
localparam integer ER_TILE_LSB   = ER_MODEL_LSB + 32;        // tile, or the winning tile
localparam integer ER_CLASS_LSB  = ER_TILE_LSB + TILE_IDX_W;  // winning class
localparam integer ER_TCOUNT_LSB = ER_CLASS_LSB + CLASS_W;
localparam integer ER_BANK       = ER_TCOUNT_LSB + TCOUNT_W;
localparam integer ER_FLAGS_LSB  = ER_BANK + 1;              // record flag byte
localparam integer ER_FFLAGS_LSB = ER_FLAGS_LSB + 8;         // feature default flags
localparam integer ER_PHIST_LSB  = ER_FFLAGS_LSB + FEATURES;  // persistence history
localparam integer ER_SCORE_LSB  = ER_PHIST_LSB + PERSIST_W;  // 4 x SCORE_W, class 0 lowest
localparam integer ER_VEC_LSB    = ER_SCORE_LSB + CLASSES * SCORE_W;
localparam integer ER_RMODE_LSB  = ER_VEC_LSB + FVEC_W;
localparam integer ER_W          = ER_RMODE_LSB + 2;

// Record flag byte (record word 0 bits 15:8)
localparam integer RF_INJECTED    = 0;
localparam integer RF_INVALID     = 1;
localparam integer RF_HIT         = 2;
localparam integer RF_TRIGGER     = 3;
localparam integer RF_HIST_RESET  = 4;
localparam integer RF_CLR_PERSIST = 5;
localparam integer RF_DERR        = 6;
localparam integer RF_NO_MODEL    = 7;

// MODEL STORE
localparam [2:0] BANK_EMPTY    = 3'd0;
localparam [2:0] BANK_LOADING  = 3'd1;
localparam [2:0] BANK_READY    = 3'd2;
localparam [2:0] BANK_LIVE     = 3'd3;
localparam [2:0] BANK_RETIRING = 3'd4;

localparam [3:0] LERR_NONE    = 4'd0;
localparam [3:0] LERR_MAGIC   = 4'd1;                        // magic or format
localparam [3:0] LERR_BUILD   = 4'd2;                        // TREES or DEPTH differ
localparam [3:0] LERR_CLASSES = 4'd3;                        // class count or base score
localparam [3:0] LERR_LENGTH  = 4'd4;
localparam [3:0] LERR_CRC     = 4'd5;
localparam [3:0] LERR_RRESP   = 4'd6;
localparam [3:0] LERR_BUSY    = 4'd7;

// AXI READ CLIENTS (hbd_axi_rd)
localparam integer RD_BEATS_W = 20;
