#ifndef HBD_REGS_H
#define HBD_REGS_H

/* Herberton-BDT APB register map, 32-bit registers at byte offsets. */

/* IDENTIFICATION AND CONTROL */
#define HBD_REG_ID                       0x000u
#define HBD_REG_BUILD0                   0x004u
#define HBD_REG_BUILD1                   0x008u
#define HBD_REG_CTRL                     0x010u
#define HBD_REG_STATUS                   0x014u
#define HBD_REG_IRQ_STATUS               0x018u
#define HBD_REG_IRQ_ENABLE               0x01Cu
#define HBD_REG_LOAD_STATUS              0x020u
#define HBD_REG_INJ_STATUS               0x024u
#define HBD_REG_FRAME_NUM                0x028u
#define HBD_REG_MODEL_ID0                0x02Cu
#define HBD_REG_MODEL_ID1                0x030u

/* SHADOWED SET (live copy at offset + REG_LIVE_OFS, read only) */
#define HBD_REG_FRAME_W                  0x040u
#define HBD_REG_FRAME_H                  0x044u
#define HBD_REG_TILE_LOG2                0x048u
#define HBD_REG_GRID_X0                  0x04Cu
#define HBD_REG_GRID_Y0                  0x050u
#define HBD_REG_TILES_X                  0x054u
#define HBD_REG_TILES_Y                  0x058u
#define HBD_REG_PEDESTAL                 0x05Cu
#define HBD_REG_SAT_LEVEL                0x060u
#define HBD_REG_BRIGHT_THR               0x064u
#define HBD_REG_CLASS_THR0               0x068u
#define HBD_REG_CLASS_THR1               0x06Cu
#define HBD_REG_CLASS_THR2               0x070u
#define HBD_REG_CLASS_THR3               0x074u
#define HBD_REG_PERSIST                  0x078u
#define HBD_REG_RECORD_MODE              0x07Cu
#define HBD_REG_TRIG_WIDTH               0x080u
#define HBD_REG_LIVE_OFS                 0x100u
#define HBD_LIVE(reg)                    ((reg) + HBD_REG_LIVE_OFS)

/* IMMEDIATE REGISTERS */
#define HBD_REG_MODEL_ADDR               0x090u
#define HBD_REG_MODEL_LEN                0x094u
#define HBD_REG_SCRUB_INT                0x098u
#define HBD_REG_ECC_INJ                  0x09Cu
#define HBD_REG_ECC_INJ_WORD             0x0A0u
#define HBD_REG_RING_BASE                0x0B0u
#define HBD_REG_RING_SIZE                0x0B4u
#define HBD_REG_RING_WR                  0x0B8u
#define HBD_REG_RING_RD                  0x0BCu
#define HBD_REG_INJ_ADDR                 0x0C0u
#define HBD_REG_INJ_FRAMES               0x0C4u
#define HBD_REG_INJ_TILES                0x0C8u
#define HBD_REG_TS_LOAD_LO               0x0D0u
#define HBD_REG_TS_LOAD_HI               0x0D4u
#define HBD_REG_TS_LO                    0x0D8u
#define HBD_REG_TS_HI                    0x0DCu

/* COUNTERS (32 bits, wrap, cleared together by CTRL.CNT_CLR) */
#define HBD_REG_CNT_ACCEPTED             0x200u
#define HBD_REG_CNT_SHORT                0x204u
#define HBD_REG_CNT_LONG                 0x208u
#define HBD_REG_CNT_MISSING              0x20Cu
#define HBD_REG_CNT_STRAY                0x210u
#define HBD_REG_CNT_INJ_DROP             0x214u
#define HBD_REG_CNT_APPLY_REF            0x218u
#define HBD_REG_CNT_TRIGGERS             0x21Cu
#define HBD_REG_CNT_REC_MADE             0x220u
#define HBD_REG_CNT_REC_WRITTEN          0x224u
#define HBD_REG_CNT_REC_OVERFLOW         0x228u
#define HBD_REG_CNT_REC_FAILED           0x22Cu
#define HBD_REG_CNT_ECC_CORR             0x230u
#define HBD_REG_CNT_ECC_UNCORR           0x234u
#define HBD_REG_CNT_LOADS_OK             0x238u
#define HBD_REG_CNT_LOADS_ERR            0x23Cu
#define HBD_REG_CNT_INJECTED             0x240u
#define HBD_REG_CNT_DECIDED              0x244u
#define HBD_REG_REC_INFLIGHT             0x248u
#define HBD_REG_CNT_TRIG_LATE            0x24Cu

/* Values */
#define HBD_ID_VALUE                 0x48424454u

/* CTRL bits (write 1 to act, read as zero) */
#define HBD_CTRL_APPLY                   0
#define HBD_CTRL_SWAP                    1
#define HBD_CTRL_LOAD                    2
#define HBD_CTRL_INJECT                  3
#define HBD_CTRL_HIST_CLR                4
#define HBD_CTRL_CNT_CLR                 5
#define HBD_CTRL_TS_LOAD                 6

/* STATUS bits */
#define HBD_STAT_APPLY_PEND              0
#define HBD_STAT_SWAP_PEND               1
#define HBD_STAT_HIST_PEND               2
#define HBD_STAT_LOAD_BUSY               3
#define HBD_STAT_INJ_ACTIVE              4
#define HBD_STAT_IN_FRAME                5
#define HBD_STAT_REC_BUSY                6
#define HBD_STAT_BANK0_LSB               8
#define HBD_STAT_BANK1_LSB               12
#define HBD_STAT_BANK_W                  3
#define HBD_STAT_CORRUPT0                16
#define HBD_STAT_CORRUPT1                17
#define HBD_STAT_TRIG_LATE               18

/* Interrupt sources (IRQ_STATUS and IRQ_ENABLE bits) */
#define HBD_IRQ_TRIGGER                  0
#define HBD_IRQ_DECISION                 1
#define HBD_IRQ_REC_DONE                 2
#define HBD_IRQ_REC_OVF                  3
#define HBD_IRQ_REC_ERR                  4
#define HBD_IRQ_LOAD_DONE                5
#define HBD_IRQ_LOAD_ERR                 6
#define HBD_IRQ_ECC_CORR                 7
#define HBD_IRQ_ECC_UNCORR               8
#define HBD_IRQ_APPLY_ERR                9
#define HBD_IRQ_DISCARD                  10
#define HBD_IRQ_INJ_DONE                 11
#define HBD_IRQ_INJ_ERR                  12
#define HBD_IRQ_SWAP                     13
#define HBD_IRQ_TRIG_LATE                14
#define HBD_IRQ_BANK_LOST                15
#define HBD_IRQ_W                        16

/* Field positions and widths */
#define HBD_PERSIST_K_LSB                0
#define HBD_PERSIST_K_W                  5
#define HBD_PERSIST_N_LSB                8
#define HBD_PERSIST_N_W                  5
#define HBD_ECC_INJ_A_LSB                0
#define HBD_ECC_INJ_A_W                  6
#define HBD_ECC_INJ_B_LSB                8
#define HBD_ECC_INJ_B_W                  6
#define HBD_ECC_INJ_ARM                  16
#define HBD_ECC_INJ_DOUBLE               17
#define HBD_LOAD_ERR_LSB                 0
#define HBD_LOAD_ERR_W                   4
#define HBD_LOAD_BANK_BIT                8
#define HBD_INJ_DONE_LSB                 0
#define HBD_INJ_DONE_W                   16
#define HBD_INJ_ERR_BIT                  31

/* Bank states (STATUS bank fields) */
#define HBD_BANK_EMPTY                   0
#define HBD_BANK_LOADING                 1
#define HBD_BANK_READY                   2
#define HBD_BANK_LIVE                    3
#define HBD_BANK_RETIRING                4

/* Load causes (LOAD_STATUS bits 3:0) */
#define HBD_LERR_NONE                    0
#define HBD_LERR_MAGIC                   1
#define HBD_LERR_BUILD                   2
#define HBD_LERR_CLASSES                 3
#define HBD_LERR_LENGTH                  4
#define HBD_LERR_CRC                     5
#define HBD_LERR_RRESP                   6
#define HBD_LERR_BUSY                    7

/* Reset values of the shadowed set */
#define HBD_RST_FRAME_W                  0x00000100u
#define HBD_RST_FRAME_H                  0x00000100u
#define HBD_RST_TILE_LOG2                0x00000006u
#define HBD_RST_GRID_X0                  0x00000000u
#define HBD_RST_GRID_Y0                  0x00000000u
#define HBD_RST_TILES_X                  0x00000004u
#define HBD_RST_TILES_Y                  0x00000004u
#define HBD_RST_PEDESTAL                 0x00000000u
#define HBD_RST_SAT_LEVEL                0x0000FFFFu
#define HBD_RST_BRIGHT_THR               0x0000FFFFu
#define HBD_RST_CLASS_THR                0x7FFFFFFFu
#define HBD_RST_PERSIST                  0x00000101u
#define HBD_RST_RECORD_MODE              0x00000001u
#define HBD_RST_TRIG_WIDTH               0x00000004u

#define HBD_BIT(n) (1u << (n))

#endif
