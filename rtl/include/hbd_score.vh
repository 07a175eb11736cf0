// Slot result stream from hbd_scorer to hbd_ensemble.

// A token on sr_data is a slot result (SR_KIND = TOK_TILE) or a frame's SOF
// or EOF token, at most one a cycle and in stream order. The payload holds
// the tile's flags and vector on the tile's last slot, the frame context on
// SOF and the EOF_* bits on EOF, laid out as on the feature stream.
localparam integer SR_KIND_LSB  = 0;
localparam integer SR_FIRST     = SR_KIND_LSB + 2;                 // first slot of the tile
localparam integer SR_LAST      = SR_FIRST + 1;                    // last slot of the tile
localparam integer SR_DERR      = SR_LAST + 1;                     // some lane read an uncorrectable word
localparam integer SR_TILE_LSB  = SR_DERR + 1;
localparam integer SR_LEAF_LSB  = SR_TILE_LSB + TILE_IDX_W;        // LANES x LEAF_W, lane 0 lowest
localparam integer SR_CLASS_LSB = SR_LEAF_LSB + LANES * LEAF_W;    // LANES x CLASS_W, lane 0 lowest
localparam integer SR_PAY_LSB   = SR_CLASS_LSB + LANES * CLASS_W;  // FTOK_W bits
localparam integer SR_W         = SR_PAY_LSB + FTOK_W;

// A maintenance request reaches the memories no sooner than MNT_ISSUE_DLY
// cycles after the cycle that took it, and read data leaves MNT_RSP_DLY
// cycles after the access
localparam integer MNT_ISSUE_DLY = 2;
localparam integer MNT_RSP_DLY = 3;
