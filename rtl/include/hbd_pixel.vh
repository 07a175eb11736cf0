// Per-beat bus from hbd_ingress to hbd_moments.

// A beat is sent when its pixels lie in the grid or it carries a frame event.
// Within one beat the events apply in the order DISCARD_PREV, START, pixels,
// then ACCEPT or DISCARD. A beat with DISCARD carries no pixels.

// PIXELS (pixel k at bit PIX_LSB + k * PIXEL_W, k = 0 leftmost)
localparam integer ING_PIX_LSB    = 0;
localparam integer ING_BRIGHT_LSB = ING_PIX_LSB + PIX_LANES * PIXEL_W;
localparam integer ING_SAT_LSB    = ING_BRIGHT_LSB + PIX_LANES;

// TILE ADDRESS
localparam integer ING_U_LSB      = ING_SAT_LSB + PIX_LANES;     // tile-local x of pixel 0
localparam integer ING_V_LSB      = ING_U_LSB + COORD_W;         // tile-local y
localparam integer ING_TCOL_LSB   = ING_V_LSB + COORD_W;         // tile column
localparam integer ING_TILE_LSB   = ING_TCOL_LSB + TCOL_W;       // tile index r * TILES_X + c

// LINE FLAGS
localparam integer ING_GRID       = ING_TILE_LSB + TILE_IDX_W;   // the four pixels are summed
localparam integer ING_FIRST_LINE = ING_GRID + 1;                // v = 0
localparam integer ING_LAST_LINE  = ING_FIRST_LINE + 1;          // v = T - 1
localparam integer ING_SEG_END    = ING_LAST_LINE + 1;           // u = T - 4

// FRAME EVENTS
localparam integer ING_DISCARD_PREV = ING_SEG_END + 1;           // open frame lost a line (tuser)
localparam integer ING_START        = ING_DISCARD_PREV + 1;
localparam integer ING_ACCEPT       = ING_START + 1;
localparam integer ING_DISCARD      = ING_ACCEPT + 1;            // short or long line
localparam integer ING_BEAT_W       = ING_DISCARD + 1;

// ing_ctx_valid comes exactly this many cycles before the START beat
localparam integer ING_CTX_LEAD = 1;
