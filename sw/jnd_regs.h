/* Jundiai-GNSS register map: byte offsets from the block's base address */
#ifndef JND_REGS_H
#define JND_REGS_H

/* Global registers */
#define JND_ID                  0x0000u
#define JND_VERSION             0x0004u
#define JND_CAPS                0x0008u
#define JND_SCRATCH             0x000Cu
#define JND_FE_DELAY            0x0010u
#define JND_INT_STATUS          0x0020u
#define JND_INT_ENABLE          0x0024u
#define JND_LATE_COUNT          0x0030u
#define JND_STALE_COUNT         0x0034u
#define JND_REFUSED_COUNT       0x0038u
#define JND_EPOCH_DROP_COUNT    0x003Cu
#define JND_LOCK_LOSS_COUNT     0x0040u
#define JND_LOCK_LOSS_CHANNEL   0x0044u
#define JND_SPACING_COUNT       0x0048u
#define JND_DD_FALLBACK_COUNT   0x004Cu
#define JND_DD_FALLBACK_CHANNEL 0x0050u
#define JND_CH_CMD              0x0080u

#define JND_ID_VALUE            0x4A4E4447u
#define JND_VERSION_VALUE       0x00010000u

/* CAPS */
#define JND_CAPS_ENGINES(v)     ((v) & 0xFu)
#define JND_CAPS_NOTCH          (1u << 4)
#define JND_CAPS_CODELESS       (1u << 5)
#define JND_CAPS_ACQ            (1u << 6)
#define JND_CAPS_BLANKER        (1u << 7)
#define JND_CAPS_LOOP           (1u << 8)
#define JND_CAPS_DMA            (1u << 9)
#define JND_CAPS_ACQ_LOG2N(v)   ((((v) >> 12) & 0xFu) + 10u)
#define JND_CAPS_INPUTS(v)      (((v) >> 16) & 0xFu)

/* FE_DELAY */
#define JND_FE_DELAY_SAMPLES(v) ((v) & 0xFFu)
#define JND_UPDATE_DELAY(v)     (((v) >> 8) & 0xFFu)
#define JND_START_LEAD(v)       (((v) >> 16) & 0xFFu)

/* CH_CMD */
#define JND_CMD_START           1u
#define JND_CMD_STOP            2u
#define JND_CMD_COMMIT          3u
#define JND_CMD_RESTART         4u
#define JND_CH_CMD_VALUE(ch, cmd) (((ch) & 0x3Fu) | (((cmd) & 0x7u) << 8))

/* INT_STATUS and INT_ENABLE */
#define JND_INT_MEAS            (1u << 0)
#define JND_INT_SYMBOL          (1u << 1)
#define JND_INT_ACQ             (1u << 2)
#define JND_INT_STROBE_PHASE    (1u << 8)
#define JND_INT_STROBE_MISS     (1u << 9)
#define JND_INT_STROBE_DOUBLE   (1u << 10)
#define JND_INT_CMD_REFUSED     (1u << 11)
#define JND_INT_LATE_UPDATE     (1u << 12)
#define JND_INT_EPOCH_DROP      (1u << 13)
#define JND_INT_QUEUE_FULL      (1u << 14)
#define JND_INT_AXI_ERROR       (1u << 15)
#define JND_INT_LOCK_LOSS       (1u << 16)
#define JND_INT_TIME_MARK       (1u << 17)
#define JND_INT_SATURATION      (1u << 18)
#define JND_INT_DUMP_SPACING    (1u << 19)
#define JND_INT_BLANK_SATURATION (1u << 20)
#define JND_INT_MONITOR_ALARM   (1u << 21)
#define JND_INT_DD_FALLBACK     (1u << 22)
#define JND_INT_ALL             0x007FFF07u

/* Time base */
#define JND_SAMPLE_LO           0x0100u
#define JND_SAMPLE_HI           0x0104u
#define JND_CYCLE_LO            0x0108u
#define JND_CYCLE_HI            0x010Cu
#define JND_EPOCH_START_LO      0x0110u
#define JND_EPOCH_START_HI      0x0114u
#define JND_EPOCH_PERIOD        0x0118u
#define JND_EPOCH_CTRL          0x011Cu
#define JND_PPS_NEXT_LO         0x0120u
#define JND_PPS_NEXT_HI         0x0124u
#define JND_PPS_PERIOD          0x0128u
#define JND_PPS_WIDTH           0x012Cu
#define JND_PPS_CTRL            0x0130u
#define JND_TMARK_LO            0x0138u
#define JND_TMARK_HI            0x013Cu
#define JND_TMARK_COUNT         0x0140u
#define JND_EPOCH_CTRL_ENABLE   (1u << 0)
#define JND_PPS_CTRL_ENABLE     (1u << 0)

/* Conditioning, input k from 0 to 5 */
#define JND_COND(k)             (0x0200u + 0x40u * (k))
#define JND_COND_CTRL(k)        (JND_COND(k) + 0x00u)
#define JND_NCO_RATE(k)         (JND_COND(k) + 0x04u)
#define JND_STROBE(k)           (JND_COND(k) + 0x08u)
#define JND_MISS_COUNT(k)       (JND_COND(k) + 0x0Cu)
#define JND_DOUBLE_COUNT(k)     (JND_COND(k) + 0x10u)
#define JND_DC_I(k)             (JND_COND(k) + 0x14u)
#define JND_DC_Q(k)             (JND_COND(k) + 0x18u)
#define JND_AGC_SUM_I(k)        (JND_COND(k) + 0x1Cu)
#define JND_AGC_SUM_Q(k)        (JND_COND(k) + 0x20u)
#define JND_AGC_SEQ(k)          (JND_COND(k) + 0x24u)
#define JND_HIST_ADDR(k)        (JND_COND(k) + 0x28u)
#define JND_HIST_DATA(k)        (JND_COND(k) + 0x2Cu)
#define JND_COND_DC_EN          (1u << 0)
#define JND_COND_MIX_EN         (1u << 1)
#define JND_COND_DC_SHIFT(n)    (((n) & 0xFu) << 4)
#define JND_COND_AGC_WINDOW(n)  (((n) & 0x1Fu) << 8)
#define JND_STROBE_PHASE(v)     ((v) & 0x7u)
#define JND_STROBE_SEEN         (1u << 8)

/* Code RAM and loop debug windows */
#define JND_MCODE_ADDR          0x0400u
#define JND_MCODE_DATA_LO       0x0404u
#define JND_MCODE_DATA_HI       0x0408u
#define JND_SCODE_ADDR          0x0410u
#define JND_SCODE_DATA_LO       0x0414u
#define JND_SCODE_DATA_HI       0x0418u
#define JND_LOOP_DBG_ADDR       0x0420u
#define JND_LOOP_DBG_DATA       0x0424u
#define JND_LOOP_DBG_ADDR_VALUE(ch, word) (((ch) & 0x3Fu) | (((word) & 0xFFu) << 8))

/* Queues: 0 measurement, 1 symbol, 2 acquisition */
#define JND_Q_MEAS              0u
#define JND_Q_SYMBOL            1u
#define JND_Q_ACQ               2u
#define JND_Q(q)                (0x0500u + 0x20u * (q))
#define JND_RING_BASE(q)        (JND_Q(q) + 0x00u)
#define JND_RING_SIZE(q)        (JND_Q(q) + 0x04u)
#define JND_READ_IDX(q)         (JND_Q(q) + 0x08u)
#define JND_WRITE_IDX(q)        (JND_Q(q) + 0x0Cu)
#define JND_Q_CTRL(q)           (JND_Q(q) + 0x10u)
#define JND_Q_STATUS(q)         (JND_Q(q) + 0x14u)
#define JND_DROP_COUNT(q)       (JND_Q(q) + 0x18u)
#define JND_Q_CTRL_ENABLE       (1u << 0)
#define JND_Q_CTRL_CLEAR        (1u << 1)
#define JND_Q_STATUS_HALTED     (1u << 0)
#define JND_Q_STATUS_BRESP(v)   (((v) >> 1) & 0x3u)
#define JND_RING_SIZE_MAX       0x01000000u

/* Windows of units specified with those units */
#define JND_ACQ_WINDOW          0x0600u
#define JND_CODELESS_WINDOW     0x0900u

/* Acquisition window */
#define JND_ACQ_CFG             0x0600u
#define JND_ACQ_RATE            0x0604u
#define JND_ACQ_CODE_LEN        0x0608u
#define JND_ACQ_A_TAPS          0x060Cu
#define JND_ACQ_B_TAPS          0x0610u
#define JND_ACQ_A_INIT          0x0614u
#define JND_ACQ_B_INIT          0x0618u
#define JND_ACQ_CODE_GEN        0x061Cu
#define JND_ACQ_CODE_RATE       0x0620u
#define JND_ACQ_FINE_START      0x0624u
#define JND_ACQ_FINE_STEP       0x0628u
#define JND_ACQ_COARSE          0x062Cu
#define JND_ACQ_CELLS           0x0630u
#define JND_ACQ_PEAK            0x0634u
#define JND_ACQ_HO_CTRL         0x0638u
#define JND_ACQ_HO_MARGIN       0x063Cu
#define JND_ACQ_HO_SPP          0x0640u
#define JND_ACQ_HO_OFFSET       0x0644u
#define JND_ACQ_HO_PERIOD_LO    0x0648u
#define JND_ACQ_HO_PERIOD_HI    0x064Cu
#define JND_ACQ_HO_PERIOD_K     0x0650u
#define JND_ACQ_HO_INV_PERIOD   0x0654u
#define JND_ACQ_HO_CODE_BASE    0x0658u
#define JND_ACQ_HO_CODE_K       0x065Cu
#define JND_ACQ_PUSH            0x0660u
#define JND_ACQ_CTRL            0x0664u
#define JND_ACQ_TPL_ADDR        0x0668u
#define JND_ACQ_TPL_DATA        0x066Cu
#define JND_ACQ_STATUS          0x0670u
#define JND_ACQ_NEXT_SEQ        0x0674u
#define JND_ACQ_DONE_COUNT      0x0678u
#define JND_ACQ_REFUSED_COUNT   0x067Cu
#define JND_ACQ_TRANSFORM_COUNT 0x0680u
#define JND_ACQ_CACHE           0x0684u

#define JND_ACQ_CFG_INPUT(v)    ((v) & 0x7u)
#define JND_ACQ_CFG_QUANT(v)    (((v) & 0x7u) << 4)
#define JND_ACQ_CFG_LOG2N(v)    (((v) & 0xFu) << 8)
#define JND_ACQ_CFG_SEGMENTS(v) (((v) & 0x3Fu) << 16)
#define JND_ACQ_CFG_BOC         (1u << 24)
#define JND_ACQ_CFG_MEM         (1u << 25)
#define JND_ACQ_CELLS_VALUE(f, c) (((f) & 0xFFu) | (((c) & 0xFFu) << 16))
#define JND_ACQ_PEAK_VALUE(t, z) (((t) & 0xFFFFu) | (((z) & 0x3FFFu) << 16))
#define JND_ACQ_HO_CHANNEL(v)   ((v) & 0x3Fu)
#define JND_ACQ_HO_EN           (1u << 8)
#define JND_ACQ_HO_TEMPLATE(v)  (((v) & 0x3u) << 12)
#define JND_ACQ_CTRL_ABORT      (1u << 0)
#define JND_ACQ_CTRL_FLUSH      (1u << 1)
#define JND_ACQ_CTRL_CACHE_CLEAR (1u << 2)
#define JND_ACQ_STATUS_LEVEL(v) ((v) & 0x7u)
#define JND_ACQ_STATUS_BUSY     (1u << 3)
#define JND_ACQ_STATUS_STAGE(v) (((v) >> 4) & 0x7u)
#define JND_ACQ_STATUS_SEQ(v)   (((v) >> 16) & 0xFFFFu)

/* Acquisition result status (record word 0, bits 10:8) */
#define JND_ACQ_FOUND           0u
#define JND_ACQ_NOT_FOUND       1u
#define JND_ACQ_TARGET_BUSY     2u
#define JND_ACQ_REFUSED         3u
#define JND_ACQ_ABORTED         4u
#define JND_ACQ_INVALID         5u

/* Blankers, input k from 0 to 5 */
#define JND_BLANKER(k)          (0x0700u + 0x20u * (k))
#define JND_BLANK_CTRL(k)       (JND_BLANKER(k) + 0x00u)
#define JND_BLANK_THRESHOLD(k)  (JND_BLANKER(k) + 0x04u)
#define JND_BLANK_GUARD(k)      (JND_BLANKER(k) + 0x08u)
#define JND_BLANK_FLOOR(k)      (JND_BLANKER(k) + 0x0Cu)
#define JND_BLANK_COUNT(k)      (JND_BLANKER(k) + 0x10u)
#define JND_BLANK_DUTY(k)       (JND_BLANKER(k) + 0x14u)
#define JND_BLANK_DUTY_SEQ(k)   (JND_BLANKER(k) + 0x18u)
#define JND_BLANK_STATUS(k)     (JND_BLANKER(k) + 0x1Cu)
#define JND_BLANK_EN            (1u << 0)
#define JND_BLANK_TRAIN         (1u << 1)
#define JND_BLANK_FLOOR_SHIFT(n) (((n) & 0xFu) << 4)
#define JND_BLANK_DUTY_WINDOW(n) (((n) & 0x1Fu) << 8)
#define JND_BLANK_THRESHOLD_X16(v) ((v) & 0x3FFu)
#define JND_BLANK_GUARD_VALUE(pre, post) (((pre) & 0x7Fu) | (((post) & 0xFFu) << 16))
#define JND_BLANK_FLOOR_MASK    0x07FFFFFFu
#define JND_BLANK_STATUS_TRAINING (1u << 0)

/* Notches, input k from 0 to 5, section s 0 or 1 */
#define JND_NOTCH(k)            (0x0800u + 0x20u * (k))
#define JND_NOTCH_CTRL(k, s)    (JND_NOTCH(k) + 0x08u * (s))
#define JND_NOTCH_FREQ(k, s)    (JND_NOTCH(k) + 0x08u * (s) + 0x04u)
#define JND_NOTCH_EN            (1u << 0)
#define JND_NOTCH_RADIUS(r)     (((r) & 0xFu) << 4)
#define JND_NOTCH_STEP(n)       (((n) & 0x1Fu) << 8)
/* Codeless monitor (window 0x0900) */
#define JND_MON_CTRL            0x0900u
#define JND_MON_AID             0x0904u
#define JND_MON_CHIP_RATIO      0x0908u
#define JND_MON_CARR_RATIO      0x090Cu
#define JND_MON_CODE_OFFSET     0x0910u
#define JND_MON_CARR_OFFSET     0x0914u
#define JND_MON_SPACING         0x0918u
#define JND_MON_SUBCARRIER      0x091Cu
#define JND_MON_PLL_K1          0x0920u
#define JND_MON_PLL_K2          0x0924u
#define JND_MON_SLL_K1          0x0928u
#define JND_MON_SLL_TAP         0x092Cu
#define JND_MON_PRES_THR        0x0930u
#define JND_MON_ASYM_THR        0x0934u
#define JND_MON_POWER_MIN       0x0938u
#define JND_MON_ALARM_MASK      0x093Cu
#define JND_MON_STATUS          0x0980u
#define JND_MON_RECORD_COUNT    0x0984u
#define JND_MON_BREAK_COUNT     0x0988u
#define JND_MON_DROP_COUNT      0x098Cu
#define JND_MON_REFUSED_COUNT   0x0990u
#define JND_MON_CTRL_ENABLE     (1u << 0)
#define JND_MON_CTRL_PLL_CLOSE  (1u << 1)
#define JND_MON_CTRL_SLL_CLOSE  (1u << 2)
#define JND_MON_CTRL_INT_LEN(n) (((n) & 0x1Fu) << 8)
#define JND_MON_AID_VALUE(ch, input, own) \
  (((ch) & 0x3Fu) | (((input) & 0x7u) << 8) | ((own) ? (1u << 12) : 0u))
#define JND_MON_SUBCARRIER_VALUE(half, cos, chip_shift) \
  (((half) & 0x3Fu) | ((cos) ? (1u << 8) : 0u) | (((chip_shift) & 0xFu) << 16))
#define JND_MON_GAIN(k, s)      (((k) & 0xFFFFu) | (((s) & 0x1Fu) << 16))
#define JND_MON_FLAG_ABSENT     (1u << 0)
#define JND_MON_FLAG_ASYMMETRY  (1u << 1)
#define JND_MON_FLAG_POWER_LOW  (1u << 2)
#define JND_MON_FLAG_SATURATED  (1u << 3)
#define JND_MON_FLAG_AID_LOCK_LOST (1u << 4)
#define JND_MON_STATUS_RUNNING  (1u << 0)
#define JND_MON_STATUS_WAITING  (1u << 1)
#define JND_MON_STATUS_SEQ(v)   (((v) >> 8) & 0xFFu)
#define JND_MON_STATUS_FLAGS(v) (((v) >> 16) & 0x1Fu)

/* Monitor record: 26 entries of two 64-bit words, type JND_REC_TYPE_MONITOR */
#define JND_MON_ENTRIES         26u
#define JND_MON_ENTRY_INDEX(w0) ((unsigned)(((w0) >> 48) & 0xFFu))
#define JND_MON_ENTRY_SEQ(w1)   ((unsigned)(((w1) >> 56) & 0xFFu))

/* Loop profiles: 8 profiles of 16 words */
#define JND_PROFILE(p, word)    (0x0C00u + 0x40u * (p) + 4u * (word))

/* Channel windows: word w of channel ch */
#define JND_CH(ch, word)        (0x2000u + 0x80u * (ch) + 4u * (word))
#define JND_CTX_CFG             0u
#define JND_CTX_CODE_LEN        1u
#define JND_CTX_PILOT_A_TAPS    2u
#define JND_CTX_PILOT_B_TAPS    3u
#define JND_CTX_PILOT_A_INIT    4u
#define JND_CTX_PILOT_B_INIT    5u
#define JND_CTX_PILOT_GEN       6u
#define JND_CTX_DATA_A_TAPS     7u
#define JND_CTX_DATA_B_TAPS     8u
#define JND_CTX_DATA_A_INIT     9u
#define JND_CTX_DATA_B_INIT     10u
#define JND_CTX_DATA_GEN        11u
#define JND_CTX_SEC             12u
#define JND_CTX_TAPS_LO         13u
#define JND_CTX_TAPS_HI         14u
#define JND_CTX_A_SHORT         15u
#define JND_CTX_CARR_RATE_LO    16u
#define JND_CTX_CARR_RATE_HI    17u
#define JND_CTX_CODE_RATE       18u
#define JND_CTX_START_FRAC      19u
#define JND_CTX_START_PHASE     20u
#define JND_CTX_START_SAMPLE_LO 21u
#define JND_CTX_START_SAMPLE_HI 22u
#define JND_CTX_WARM            23u
#define JND_CTX_STATE           28u
#define JND_CTX_LAST_DUMP       29u
#define JND_CTX_STATUS          30u

/* CFG word */
/* Input bit 2 sits in bit 21, so inputs 0 to 3 keep their release 1.0 encoding */
#define JND_CFG_INPUT(v)        (((v) & 0x3u) | ((((v) >> 2) & 0x1u) << 21))
#define JND_CFG_PROFILE(v)      (((v) & 0x7u) << 2)
#define JND_CFG_DATA_EN         (1u << 5)
#define JND_CFG_PILOT_BOC       (1u << 6)
#define JND_CFG_DATA_BOC        (1u << 7)
#define JND_CFG_PILOT_MEM       (1u << 8)
#define JND_CFG_DATA_MEM        (1u << 9)
#define JND_CFG_PILOT_LEN(v)    (((v) & 0x1Fu) << 10)
#define JND_CFG_DATA_LEN(v)     (((v) & 0x1Fu) << 15)
#define JND_CFG_BIT_SYNC        (1u << 20)

/* GEN, SEC, A_SHORT and WARM words */
#define JND_GEN_VALUE(n_a, n_b) (((n_a) & 0x1Fu) | (((n_b) & 0x1Fu) << 8))
#define JND_SEC_VALUE(pilot_entry, pilot_len, data_entry, data_len) \
  (((pilot_entry) & 0x3Fu) | (((pilot_len) & 0xFFu) << 8) | \
   (((data_entry) & 0x3Fu) << 16) | (((data_len) & 0xFFu) << 24))
#define JND_A_SHORT_VALUE(pilot, data) (((pilot) & 0x1FFFu) | (((data) & 0x1FFFu) << 16))
#define JND_WARM_LADDER(v)      ((v) & 0x3u)
#define JND_WARM_EN             (1u << 2)
#define JND_WARM_PILOT_OFF(v)   (((v) & 0x7Fu) << 3)
#define JND_WARM_DATA_OFF(v)    (((v) & 0x7Fu) << 10)
#define JND_WARM_POLARITY       (1u << 17)
#define JND_WARM_WIPE           (1u << 18)
#define JND_WARM_LONG           (1u << 19)

/* STATE word */
#define JND_STATE_STATE(v)      ((v) & 0x3u)
#define JND_STATE_IDLE          0u
#define JND_STATE_ARMED         1u
#define JND_STATE_ACTIVE        2u
#define JND_STATE_COMMIT        (1u << 2)
#define JND_STATE_RESTART       (1u << 3)
#define JND_STATE_HANDOFF       (1u << 4)
#define JND_STATE_GENERATION(v) (((v) >> 8) & 0xFFu)

/* Status word, as in STATUS and in measurement records */
#define JND_STATUS_LADDER(v)    ((v) & 0x3u)
#define JND_STATUS_PLL_LOCK     (1u << 2)
#define JND_STATUS_FLL_LOCK     (1u << 3)
#define JND_STATUS_POLARITY     (1u << 4)
#define JND_STATUS_WIPE         (1u << 5)
#define JND_STATUS_LONG         (1u << 6)
#define JND_STATUS_SYNCED       (1u << 7)
/* A locked channel clears SYNCED while it tracks on the double-delta discriminator */
#define JND_STATUS_DOUBLE_DELTA(v) (JND_STATUS_LADDER(v) == 3u && ((v) & JND_STATUS_SYNCED) == 0u)
#define JND_STATUS_CN0_QDBHZ(v) (((v) >> 8) & 0xFFu)

/* Records in memory */
#define JND_REC_TYPE_MEAS       0x4Du
#define JND_REC_TYPE_SYMBOL     0x53u
#define JND_REC_TYPE_ACQ        0x41u
#define JND_REC_TYPE_MONITOR    0x43u
#define JND_MEAS_SET_BYTES      2080u
#define JND_SYMBOL_BYTES        16u
#define JND_ACQ_BYTES           32u

/* Strobe phase of input k in measurement header word 0 */
#define JND_MEAS_HDR_PHASE(w, k) \
  ((k) < 4u ? (((w) >> (16u + 3u * (k))) & 0x7u) : (((w) >> (8u + 3u * ((k) - 4u))) & 0x7u))
/* Input of an acquisition record, from word 0 */
#define JND_ACQ_REC_INPUT(w)    ((((w) >> 14) & 0x3u) | ((((w) >> 11) & 0x1u) << 2))
#define JND_NUM_INPUTS_MAX      6u

#endif
