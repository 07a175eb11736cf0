// Register offsets, fields and reset values of the APB register map.

// IDENTIFICATION AND CONTROL
localparam [11:0] REG_ID          = 12'h000;
localparam [11:0] REG_BUILD0      = 12'h004;
localparam [11:0] REG_BUILD1      = 12'h008;
localparam [11:0] REG_CTRL        = 12'h010;
localparam [11:0] REG_STATUS      = 12'h014;
localparam [11:0] REG_IRQ_STATUS  = 12'h018;
localparam [11:0] REG_IRQ_ENABLE  = 12'h01C;
localparam [11:0] REG_LOAD_STATUS = 12'h020;
localparam [11:0] REG_INJ_STATUS  = 12'h024;
localparam [11:0] REG_FRAME_NUM   = 12'h028;
localparam [11:0] REG_MODEL_ID0   = 12'h02C;
localparam [11:0] REG_MODEL_ID1   = 12'h030;

// SHADOWED SET (live copy at offset + REG_LIVE_OFS, read only)
localparam [11:0] REG_FRAME_W     = 12'h040;
localparam [11:0] REG_FRAME_H     = 12'h044;
localparam [11:0] REG_TILE_LOG2   = 12'h048;
localparam [11:0] REG_GRID_X0     = 12'h04C;
localparam [11:0] REG_GRID_Y0     = 12'h050;
localparam [11:0] REG_TILES_X     = 12'h054;
localparam [11:0] REG_TILES_Y     = 12'h058;
localparam [11:0] REG_PEDESTAL    = 12'h05C;
localparam [11:0] REG_SAT_LEVEL   = 12'h060;
localparam [11:0] REG_BRIGHT_THR  = 12'h064;
localparam [11:0] REG_CLASS_THR0  = 12'h068;
localparam [11:0] REG_CLASS_THR1  = 12'h06C;
localparam [11:0] REG_CLASS_THR2  = 12'h070;
localparam [11:0] REG_CLASS_THR3  = 12'h074;
localparam [11:0] REG_PERSIST     = 12'h078;
localparam [11:0] REG_RECORD_MODE = 12'h07C;
localparam [11:0] REG_TRIG_WIDTH  = 12'h080;
localparam [11:0] REG_LIVE_OFS    = 12'h100;

// IMMEDIATE REGISTERS
localparam [11:0] REG_MODEL_ADDR  = 12'h090;
localparam [11:0] REG_MODEL_LEN   = 12'h094;
localparam [11:0] REG_SCRUB_INT   = 12'h098;
localparam [11:0] REG_ECC_INJ     = 12'h09C;
localparam [11:0] REG_ECC_INJ_WORD = 12'h0A0;
localparam [11:0] REG_RING_BASE   = 12'h0B0;
localparam [11:0] REG_RING_SIZE   = 12'h0B4;
localparam [11:0] REG_RING_WR     = 12'h0B8;
localparam [11:0] REG_RING_RD     = 12'h0BC;
localparam [11:0] REG_INJ_ADDR    = 12'h0C0;
localparam [11:0] REG_INJ_FRAMES  = 12'h0C4;
localparam [11:0] REG_INJ_TILES   = 12'h0C8;
localparam [11:0] REG_TS_LOAD_LO  = 12'h0D0;
localparam [11:0] REG_TS_LOAD_HI  = 12'h0D4;
localparam [11:0] REG_TS_LO       = 12'h0D8;
localparam [11:0] REG_TS_HI       = 12'h0DC;

// COUNTERS (32 bits, wrap, cleared together by CTRL.CNT_CLR)
localparam [11:0] REG_CNT_ACCEPTED  = 12'h200;
localparam [11:0] REG_CNT_SHORT     = 12'h204;
localparam [11:0] REG_CNT_LONG      = 12'h208;
localparam [11:0] REG_CNT_MISSING   = 12'h20C;
localparam [11:0] REG_CNT_STRAY     = 12'h210;
localparam [11:0] REG_CNT_INJ_DROP  = 12'h214;
localparam [11:0] REG_CNT_APPLY_REF = 12'h218;
localparam [11:0] REG_CNT_TRIGGERS  = 12'h21C;
localparam [11:0] REG_CNT_REC_MADE  = 12'h220;
localparam [11:0] REG_CNT_REC_WRITTEN = 12'h224;
localparam [11:0] REG_CNT_REC_OVERFLOW = 12'h228;
localparam [11:0] REG_CNT_REC_FAILED = 12'h22C;
localparam [11:0] REG_CNT_ECC_CORR  = 12'h230;
localparam [11:0] REG_CNT_ECC_UNCORR = 12'h234;
localparam [11:0] REG_CNT_LOADS_OK  = 12'h238;
localparam [11:0] REG_CNT_LOADS_ERR = 12'h23C;
localparam [11:0] REG_CNT_INJECTED  = 12'h240;
localparam [11:0] REG_CNT_DECIDED   = 12'h244;
localparam [11:0] REG_REC_INFLIGHT  = 12'h248;
localparam [11:0] REG_CNT_TRIG_LATE = 12'h24C;

// VALUES
localparam [31:0] HBD_ID_VALUE = 32'h4842_4454;

// CTRL bits (write 1 to act, read as zero)
localparam integer CTRL_APPLY    = 0;
localparam integer CTRL_SWAP     = 1;
localparam integer CTRL_LOAD     = 2;
localparam integer CTRL_INJECT   = 3;
localparam integer CTRL_HIST_CLR = 4;
localparam integer CTRL_CNT_CLR  = 5;
localparam integer CTRL_TS_LOAD  = 6;

// STATUS bits
localparam integer STAT_APPLY_PEND  = 0;
localparam integer STAT_SWAP_PEND   = 1;
localparam integer STAT_HIST_PEND   = 2;
localparam integer STAT_LOAD_BUSY   = 3;
localparam integer STAT_INJ_ACTIVE  = 4;
localparam integer STAT_IN_FRAME    = 5;
localparam integer STAT_REC_BUSY    = 6;
localparam integer STAT_BANK0_LSB   = 8;                         // 3-bit bank state
localparam integer STAT_BANK1_LSB   = 12;
localparam integer STAT_CORRUPT0    = 16;
localparam integer STAT_CORRUPT1    = 17;
localparam integer STAT_TRIG_LATE   = 18;                         // sticky, cleared by CNT_CLR

// Interrupt sources (IRQ_STATUS and IRQ_ENABLE bits)
localparam integer IRQ_TRIGGER    = 0;
localparam integer IRQ_DECISION   = 1;
localparam integer IRQ_REC_DONE   = 2;
localparam integer IRQ_REC_OVF    = 3;
localparam integer IRQ_REC_ERR    = 4;
localparam integer IRQ_LOAD_DONE  = 5;
localparam integer IRQ_LOAD_ERR   = 6;
localparam integer IRQ_ECC_CORR   = 7;
localparam integer IRQ_ECC_UNCORR = 8;
localparam integer IRQ_APPLY_ERR  = 9;
localparam integer IRQ_DISCARD    = 10;
localparam integer IRQ_INJ_DONE   = 11;
localparam integer IRQ_INJ_ERR    = 12;
localparam integer IRQ_SWAP       = 13;
localparam integer IRQ_TRIG_LATE  = 14;
localparam integer IRQ_BANK_LOST  = 15;
localparam integer IRQ_W          = 16;

// Field positions
localparam integer PERSIST_K_LSB   = 0;                          // 5 bits
localparam integer PERSIST_N_LSB   = 8;                          // 5 bits
localparam integer ECC_INJ_A_LSB   = 0;                          // 6 bits
localparam integer ECC_INJ_B_LSB   = 8;                          // 6 bits
localparam integer ECC_INJ_ARM     = 16;
localparam integer ECC_INJ_DOUBLE  = 17;
localparam integer LOAD_ERR_LSB    = 0;                          // 4 bits
localparam integer LOAD_BANK_BIT   = 8;
localparam integer INJ_DONE_LSB    = 0;                          // 16 bits
localparam integer INJ_ERR_BIT     = 31;

// Reset values of the shadowed set
localparam [31:0] RST_FRAME_W     = 32'd256;
localparam [31:0] RST_FRAME_H     = 32'd256;
localparam [31:0] RST_TILE_LOG2   = 32'd6;
localparam [31:0] RST_GRID_X0     = 32'd0;
localparam [31:0] RST_GRID_Y0     = 32'd0;
localparam [31:0] RST_TILES_X     = 32'd4;
localparam [31:0] RST_TILES_Y     = 32'd4;
localparam [31:0] RST_PEDESTAL    = 32'd0;
localparam [31:0] RST_SAT_LEVEL   = 32'h0000_FFFF;
localparam [31:0] RST_BRIGHT_THR  = 32'h0000_FFFF;
localparam [31:0] RST_CLASS_THR   = 32'h7FFF_FFFF;
localparam [31:0] RST_PERSIST     = 32'h0000_0101;               // k = 1, n = 1
localparam [31:0] RST_RECORD_MODE = 32'd1;
localparam [31:0] RST_TRIG_WIDTH  = 32'd4;
