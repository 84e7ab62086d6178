// Jundiai-GNSS shared widths, fields, record layouts and states.
// Included inside module bodies, so everything here is a localparam.

// Every module includes the whole set and uses only part of it.
/* verilator lint_off UNUSEDPARAM */

// Clock and sample grid
localparam integer CLK_PER_SAMPLE = 8;
localparam integer SAMPLE_PHASE_W = 3;
localparam integer SAMPLE_COUNT_W = 64;
localparam integer CYCLE_COUNT_W = 64;
// Inputs: buses between units always carry MAX_INPUTS inputs, and a build's
// NUM_INPUTS parameter (4 or 6) says how many of them exist
localparam integer MAX_INPUTS = 6;
localparam integer INPUT_SEL_W = 3;
localparam integer STROBE_PHASES_W = MAX_INPUTS * SAMPLE_PHASE_W;

// Front end
localparam integer FE_W = 4;
localparam integer CS_W = 6;
localparam integer COND_DELAY = 2;
localparam integer DC_ACC_W = 24;
localparam integer COND_NCO_W = 32;
localparam integer HIST_BINS = 16;
localparam integer HIST_COUNT_W = 32;
localparam integer AGC_SUM_W = 32;
localparam integer STROBE_COUNT_W = 16;
localparam integer TMARK_LATENCY = 3;

// Blanker
localparam integer BLANK_PRE_MAX = 127;
localparam integer BLANK_POST_MAX = 255;
localparam integer BLANK_PRE_W = 7;
localparam integer BLANK_POST_W = 8;
localparam integer BLANK_DELAY = BLANK_PRE_MAX + 1;
localparam integer BLANK_POWER_W = 12;
localparam integer BLANK_FLOOR_W = 27;
localparam integer BLANK_SHIFT_W = 4;
localparam integer BLANK_THRESHOLD_W = 10;
localparam integer BLANK_THRESHOLD_FRAC = 4;
localparam integer BLANK_TRAIN_W = 18;
localparam integer BLANK_TRAIN_SHIFT = 2;
localparam integer BLANK_TOTAL_W = 32;
localparam integer BLANK_DUTY_W = 25;
localparam integer BLANK_RUN_MAX = 8192;
localparam integer BLANK_RUN_W = 14;
localparam integer DUTY_WINDOW_MIN = 8;
localparam integer DUTY_WINDOW_MAX = 24;

// Notch: two sections per input, each a one-pole one-zero complex filter
localparam integer NOTCH_SECTIONS = 2;
localparam integer NOTCH_DELAY = 2;
localparam integer NOTCH_FREQ_W = 32;
localparam integer NOTCH_STATE_W = 24;
localparam integer NOTCH_STATE_FRAC = 8;
localparam integer NOTCH_COEF_W = 16;
localparam integer NOTCH_COEF_FRAC = 14;
localparam integer NOTCH_TABLE_W = 8;
localparam integer NOTCH_RESIDUAL_W = 12;
localparam integer NOTCH_TWO_PI = 51472;
localparam integer NOTCH_DELTA_SHIFT = 19;
localparam integer NOTCH_GRAD_SHIFT = 8;
localparam integer NOTCH_RADIUS_W = 4;
localparam integer NOTCH_RADIUS_MIN = 2;
localparam integer NOTCH_RADIUS_MAX = 8;
localparam integer NOTCH_STEP_W = 5;

// Front-end chain: conditioning, blanker, notch
localparam integer FE_DELAY = COND_DELAY + BLANK_DELAY + NOTCH_DELAY;

// Local oscillator tables, 32 phases, amplitude 15
localparam integer LO_INDEX_W = 5;
localparam integer LO_AMP_W = 5;
localparam integer WIPE_W = 11;

// Channels and engines
localparam integer NUM_CHANNELS = 64;
localparam integer CHANNEL_W = 6;
localparam integer SLOTS_PER_ENGINE = 8;
localparam integer SLOT_W = 3;
localparam integer MAX_ENGINES = 8;
localparam integer ENGINE_W = 3;

// Carrier NCO
localparam integer CARR_PHASE_W = 48;
localparam integer CARR_RATE_W = 48;
localparam integer CARR_CYCLES_W = 32;
localparam integer CARR_START_W = 32;

// Code NCO: rate is unsigned U2.30, phase fraction is 32 bits
localparam integer CODE_FRAC_W = 32;
localparam integer CODE_RATE_W = 32;
localparam [CODE_RATE_W-1:0] CODE_RATE_MAX = 32'h7FFF_FFFF;
localparam integer CHIP_W = 25;
localparam integer LFSR_W = 25;
localparam integer LFSR_STAGES_W = 5;
localparam integer SEC_POS_W = 7;
localparam integer SEC_LEN_W = 8;
localparam integer SEC_IDX_W = 6;
localparam integer SEC_ENTRIES = 64;
localparam integer SEC_CHIPS_MAX = 128;
localparam integer INT_LEN_W = 5;
localparam integer INT_LEN_MAX = 20;

// Taps: offsets are signed, in 1/64 chip
localparam integer NUM_TAPS = 5;
localparam integer TAP_OFF_W = 8;
localparam integer TAP_FRAC_W = 6;
localparam integer CHIP_WINDOW = 5;

// Memory-code RAM
localparam integer MCODE_WORD_W = 64;
localparam integer MCODE_DEPTH = 4096;
localparam integer MCODE_ADDR_W = 12;
localparam integer SCODE_WORD_W = 64;
localparam integer SCODE_DEPTH = 128;
localparam integer SCODE_ADDR_W = 7;

// Acquisition
localparam integer ACQ_LOG2N_MIN = 12;
localparam integer ACQ_LOG2N_W = 4;
localparam integer ACQ_SNAP_POINTS = 131072;
localparam integer ACQ_SNAP_ADDR_W = 17;
localparam integer ACQ_POINT_W = 4;
localparam integer ACQ_FIFO_DEPTH = 4;
localparam integer ACQ_FIFO_LEVEL_W = 3;
// Short records kept for waiting and flushed requests
localparam integer ACQ_FLUSHED_DEPTH = 8;
localparam integer ACQ_FLUSHED_ADDR_W = 3;
localparam integer ACQ_FLUSHED_COUNT_W = 4;
localparam integer ACQ_RATE_W = 32;
localparam integer ACQ_RATE_FRAC_W = 31;
localparam [ACQ_RATE_W-1:0] ACQ_RATE_MIN = 32'h0800_0000;
localparam [ACQ_RATE_W-1:0] ACQ_RATE_MAX = 32'h8000_0000;
localparam integer ACQ_QUANT_W = 3;
localparam integer ACQ_SEGMENTS_W = 6;
localparam integer ACQ_COUNT_W = 8;
localparam integer ACQ_COARSE_W = 16;
localparam integer ACQ_FINE_W = 32;
localparam integer ACQ_THRESHOLD_W = 16;
localparam integer ACQ_THRESHOLD_FRAC_W = 12;
localparam integer ACQ_ZONE_W = 14;
localparam integer ACQ_LAG_W = 15;
localparam integer ACQ_SURF_W = 40;
localparam integer ACQ_SURF_BASE = 19;
localparam integer ACQ_SEQ_W = 16;
localparam integer ACQ_TPL_COUNT = 4;
localparam integer ACQ_TPL_WORDS = 16;
localparam integer ACQ_TPL_ADDR_W = 6;
localparam integer ACQ_REGION_W = 12;
localparam integer ACQ_MAX_REGIONS = 8;
localparam integer ACQ_RSP_LATENCY = 2;
localparam integer ACQ_START_LEAD = 2;

// Acquisition request fields in ACQ_CFG, ACQ_CELLS, ACQ_PEAK and ACQ_HO_CTRL
localparam integer ACFG_INPUT_LSB = 0;
localparam integer ACFG_QUANT_LSB = 4;
localparam integer ACFG_LOG2N_LSB = 8;
localparam integer ACFG_SEGMENTS_LSB = 16;
localparam integer ACFG_BOC = 24;
localparam integer ACFG_MEM = 25;
localparam integer ACELLS_FINE_LSB = 0;
localparam integer ACELLS_COARSE_LSB = 16;
localparam integer APEAK_THRESHOLD_LSB = 0;
localparam integer APEAK_ZONE_LSB = 16;
localparam integer AHO_CHANNEL_LSB = 0;
localparam integer AHO_EN = 8;
localparam integer AHO_TEMPLATE_LSB = 12;

// Acquisition handoff arithmetic: fraction bits and shifts
localparam integer ACQ_TIME_FRAC_W = 24;
localparam integer ACQ_PERIOD_W = 48;
localparam integer ACQ_CARR_SHIFT = 15;
localparam integer ACQ_CODE_K_SHIFT = 54;
localparam integer ACQ_PERIOD_K_SHIFT = 40;
localparam integer ACQ_INV_PERIOD_SHIFT = 42;
localparam integer ACQ_FRAC_SHIFT = 22;

// Acquisition result status
localparam integer ACQ_STATUS_W = 3;
localparam [ACQ_STATUS_W-1:0] ACQ_FOUND = 3'd0;
localparam [ACQ_STATUS_W-1:0] ACQ_NOT_FOUND = 3'd1;
localparam [ACQ_STATUS_W-1:0] ACQ_TARGET_BUSY = 3'd2;
localparam [ACQ_STATUS_W-1:0] ACQ_REFUSED = 3'd3;
localparam [ACQ_STATUS_W-1:0] ACQ_ABORTED = 3'd4;
localparam [ACQ_STATUS_W-1:0] ACQ_INVALID = 3'd5;

// Acquisition stages in ACQ_STATUS
localparam integer ACQ_STAGE_W = 3;
localparam [ACQ_STAGE_W-1:0] ACQ_STAGE_IDLE = 3'd0;
localparam [ACQ_STAGE_W-1:0] ACQ_STAGE_SNAPSHOT = 3'd1;
localparam [ACQ_STAGE_W-1:0] ACQ_STAGE_SEARCH = 3'd2;
localparam [ACQ_STAGE_W-1:0] ACQ_STAGE_RERUN = 3'd3;
localparam [ACQ_STAGE_W-1:0] ACQ_STAGE_HANDOFF = 3'd4;
localparam [ACQ_STAGE_W-1:0] ACQ_STAGE_ABORT = 3'd5;

// Acquisition frame descriptor, from the feed to the product and the sums
localparam integer ACQ_PASS_W = 2;
localparam [ACQ_PASS_W-1:0] ACQ_PASS_TRANSFORM = 2'd0;
localparam [ACQ_PASS_W-1:0] ACQ_PASS_MAIN = 2'd1;
localparam [ACQ_PASS_W-1:0] ACQ_PASS_RERUN = 2'd2;
localparam integer ADESC_PASS_LSB = 0;
localparam integer ADESC_SEG_FIRST = 2;
localparam integer ADESC_SEG_LAST = 3;
localparam integer ADESC_CELL_LAST = 4;
localparam integer ADESC_FINE_LSB = 8;
localparam integer ADESC_COARSE_LSB = 16;
localparam integer ADESC_FREQ_LSB = 32;
localparam integer ADESC_W = 64;

// Acquisition FFT widths and the replica amplitude
localparam integer ACQ_FWD_IN_W = 10;
localparam integer ACQ_FWD_OUT_W = 16;
localparam integer ACQ_INV_IN_W = 20;
localparam integer ACQ_INV_OUT_W = 29;
localparam integer ACQ_PROD_SHIFT = 8;
localparam integer ACQ_REPLICA_AMP = 256;
localparam integer ACQ_CACHE_W = 32;
localparam integer ACQ_MAG_IN_W = 16;

// Acquisition result record fields (bit offsets in the 256-bit record)
localparam integer AREC_TYPE_LSB = 0;
localparam integer AREC_STATUS_LSB = 8;
localparam integer AREC_HO_EN = 12;
localparam integer AREC_CACHED = 13;
localparam integer AREC_INPUT_LSB = 14;
localparam integer AREC_INPUT_HI = 11;
localparam integer AREC_SEQ_LSB = 16;
localparam integer AREC_CHANNEL_LSB = 32;
localparam integer AREC_SHIFT_LSB = 40;
localparam integer AREC_LOG2N_LSB = 44;
localparam integer AREC_FINE_LSB = 48;
localparam integer AREC_SEGMENTS_LSB = 56;
localparam integer AREC_STAMP_LSB = 64;
localparam integer AREC_STAMP_W = 48;
localparam integer AREC_COARSE_LSB = 112;
localparam integer AREC_PEAK_LSB = 128;
localparam integer AREC_SECOND_LSB = 160;
localparam integer AREC_START_LSB = 192;
localparam integer AREC_LAG_LSB = 240;
localparam integer AREC_W = 256;

// Accumulators
localparam integer NUM_ACC = 7;
localparam integer ACC_W = 32;
localparam integer ACC_TAP0 = 0;
localparam integer ACC_DATA_PROMPT = 5;
localparam integer ACC_PILOT_PROMPT = 6;
localparam integer BLANK_COUNT_W = 21;

// Contexts and generations
localparam integer GEN_W = 8;
localparam integer NUM_PROFILES = 8;
localparam integer PROFILE_W = 3;
localparam integer UPDATE_DELAY = 84;
localparam integer START_LEAD = 64;
localparam integer DUMP_SPACING_MIN = 100;
localparam integer SYNC_SPACING_MIN = 2560;

// Channel state
localparam integer CH_STATE_W = 2;
localparam [CH_STATE_W-1:0] CH_IDLE = 2'd0;
localparam [CH_STATE_W-1:0] CH_ARMED = 2'd1;
localparam [CH_STATE_W-1:0] CH_ACTIVE = 2'd2;

// Channel commands
localparam integer CMD_W = 3;
localparam [CMD_W-1:0] CMD_NONE = 3'd0;
localparam [CMD_W-1:0] CMD_START = 3'd1;
localparam [CMD_W-1:0] CMD_STOP = 3'd2;
localparam [CMD_W-1:0] CMD_COMMIT = 3'd3;
localparam [CMD_W-1:0] CMD_RESTART = 3'd4;

// Tracking ladder
localparam integer LADDER_W = 2;
localparam [LADDER_W-1:0] LADDER_PULL_IN = 2'd0;
localparam [LADDER_W-1:0] LADDER_PHASE_LOCK = 2'd1;
localparam [LADDER_W-1:0] LADDER_SYNC = 2'd2;
localparam [LADDER_W-1:0] LADDER_LOCKED = 2'd3;

// Status word
localparam integer STATUS_W = 16;
localparam integer ST_LADDER_LSB = 0;
localparam integer ST_PLL_LOCK = 2;
localparam integer ST_FLL_LOCK = 3;
localparam integer ST_POLARITY = 4;
localparam integer ST_WIPE = 5;
localparam integer ST_LONG = 6;
localparam integer ST_SYNCED = 7;
localparam integer ST_CN0_LSB = 8;
localparam integer CN0_W = 8;

// Loop profiles: word numbers and the double-delta fields
localparam integer PROF_TAPS = 8;
localparam integer PROF_LADDER = 11;
localparam integer PROF_DD_K1 = 14;
localparam integer PROF_DD_K2 = 15;
localparam integer TAPS_OUTER_EARLY_LSB = 12;
localparam integer TAPS_OUTER_LATE_LSB = 16;
localparam integer TAPS_DD_EN = 24;
localparam integer LADDER_DD_COUNT_LSB = 16;
localparam integer LADDER_CL_THR_LSB = 24;

// Loop state word: DDU and DN sit in the spare top bits of word 7
localparam integer LOOP_STATE_DDU = 247;
localparam integer LOOP_STATE_DN_LSB = 248;
localparam integer DD_COUNT_W = 8;
localparam integer LOOP_DBG_DD_WORD = 25;

// Channel context words (32-bit word index inside a channel window)
localparam integer CTX_WORDS = 32;
localparam integer CTX_WORD_W = 5;
localparam integer CTX_CFG = 0;
localparam integer CTX_CODE_LEN = 1;
localparam integer CTX_PILOT_A_TAPS = 2;
localparam integer CTX_PILOT_B_TAPS = 3;
localparam integer CTX_PILOT_A_INIT = 4;
localparam integer CTX_PILOT_B_INIT = 5;
localparam integer CTX_PILOT_GEN = 6;
localparam integer CTX_DATA_A_TAPS = 7;
localparam integer CTX_DATA_B_TAPS = 8;
localparam integer CTX_DATA_A_INIT = 9;
localparam integer CTX_DATA_B_INIT = 10;
localparam integer CTX_DATA_GEN = 11;
localparam integer CTX_SEC = 12;
localparam integer CTX_TAPS_LO = 13;
localparam integer CTX_TAPS_HI = 14;
localparam integer CTX_A_SHORT = 15;
localparam integer CTX_HOST_LAST = 15;
localparam integer A_SHORT_W = 13;
localparam integer CTX_CARR_RATE_LO = 16;
localparam integer CTX_CARR_RATE_HI = 17;
localparam integer CTX_CODE_RATE = 18;
localparam integer CTX_START_FRAC = 19;
localparam integer CTX_START_PHASE = 20;
localparam integer CTX_START_SAMPLE_LO = 21;
localparam integer CTX_START_SAMPLE_HI = 22;
localparam integer CTX_WARM = 23;
localparam integer CTX_RESTART_LAST = 23;
localparam integer CTX_STATE = 28;
localparam integer CTX_LAST_DUMP = 29;
localparam integer CTX_STATUS = 30;

// CFG word fields
localparam integer CFG_INPUT_LSB = 0;
localparam integer CFG_PROFILE_LSB = 2;
localparam integer CFG_DATA_EN = 5;
localparam integer CFG_PILOT_BOC = 6;
localparam integer CFG_DATA_BOC = 7;
localparam integer CFG_PILOT_MEM = 8;
localparam integer CFG_DATA_MEM = 9;
localparam integer CFG_PILOT_LEN_LSB = 10;
localparam integer CFG_DATA_LEN_LSB = 15;
localparam integer CFG_BIT_SYNC = 20;
localparam integer CFG_INPUT_HI = 21;

// GEN word fields (per code)
localparam integer GEN_A_STAGES_LSB = 0;
localparam integer GEN_B_STAGES_LSB = 8;

// SEC word fields
localparam integer SEC_PILOT_IDX_LSB = 0;
localparam integer SEC_PILOT_LEN_LSB = 8;
localparam integer SEC_DATA_IDX_LSB = 16;
localparam integer SEC_DATA_LEN_LSB = 24;

// WARM word fields
localparam integer WARM_LADDER_LSB = 0;
localparam integer WARM_EN = 2;
localparam integer WARM_PILOT_OFF_LSB = 3;
localparam integer WARM_DATA_OFF_LSB = 10;
localparam integer WARM_POLARITY = 17;
localparam integer WARM_WIPE = 18;
localparam integer WARM_LONG = 19;

// Dump record (engine mailbox to loop), bit offsets in a flat vector
localparam integer DR_ACC_LSB = 0;
localparam integer DR_ACC_W = NUM_ACC * 2 * ACC_W;
localparam integer DR_SAMPLE_LSB = DR_ACC_LSB + DR_ACC_W;
localparam integer DR_GEN_LSB = DR_SAMPLE_LSB + SAMPLE_COUNT_W;
localparam integer DR_PILOT_DONE = DR_GEN_LSB + GEN_W;
localparam integer DR_DATA_DONE = DR_PILOT_DONE + 1;
localparam integer DR_DATA_FULL = DR_DATA_DONE + 1;
localparam integer DR_FIRST = DR_DATA_FULL + 1;
localparam integer DR_BLANK_LSB = DR_FIRST + 1;
localparam integer DR_SAT_LSB = DR_BLANK_LSB + BLANK_COUNT_W;
localparam integer DR_PILOT_POS_LSB = DR_SAT_LSB + NUM_ACC;
localparam integer DR_DATA_POS_LSB = DR_PILOT_POS_LSB + SEC_POS_W;
localparam integer DR_PILOT_LEN_LSB = DR_DATA_POS_LSB + SEC_POS_W;
localparam integer DR_DATA_LEN_LSB = DR_PILOT_LEN_LSB + INT_LEN_W;
localparam integer DR_WIPE = DR_DATA_LEN_LSB + INT_LEN_W;
localparam integer DR_LONG = DR_WIPE + 1;
localparam integer DR_POLARITY = DR_LONG + 1;
localparam integer DR_PROFILE_LSB = DR_POLARITY + 1;
localparam integer DR_CARR_RATE_LSB = DR_PROFILE_LSB + PROFILE_W;
localparam integer DR_CODE_RATE_LSB = DR_CARR_RATE_LSB + CARR_RATE_W;
localparam integer DR_PILOT_OFF_LSB = DR_CODE_RATE_LSB + CODE_RATE_W;
localparam integer DR_DATA_OFF_LSB = DR_PILOT_OFF_LSB + SEC_POS_W;
localparam integer DR_WARM_LADDER_LSB = DR_DATA_OFF_LSB + SEC_POS_W;
localparam integer DR_WARM = DR_WARM_LADDER_LSB + LADDER_W;
localparam integer DR_CHANNEL_LSB = DR_WARM + 1;
localparam integer DR_CFG_LSB = DR_CHANNEL_LSB + CHANNEL_W;
localparam integer DR_SEC_LSB = DR_CFG_LSB + 32;
localparam integer DR_W = DR_SEC_LSB + 32;

// Loop update (loop to engine), bit offsets in a flat vector
localparam integer UP_CHANNEL_LSB = 0;
localparam integer UP_GEN_LSB = UP_CHANNEL_LSB + CHANNEL_W;
localparam integer UP_CARR_RATE_LSB = UP_GEN_LSB + GEN_W;
localparam integer UP_CODE_RATE_LSB = UP_CARR_RATE_LSB + CARR_RATE_W;
localparam integer UP_STATUS_LSB = UP_CODE_RATE_LSB + CODE_RATE_W;
localparam integer UP_STAGE_VALID = UP_STATUS_LSB + STATUS_W;
localparam integer UP_PILOT_OFF_LSB = UP_STAGE_VALID + 1;
localparam integer UP_DATA_OFF_LSB = UP_PILOT_OFF_LSB + SEC_POS_W;
localparam integer UP_POLARITY = UP_DATA_OFF_LSB + SEC_POS_W;
localparam integer UP_WIPE = UP_POLARITY + 1;
localparam integer UP_LONG = UP_WIPE + 1;
localparam integer UP_W = UP_LONG + 1;

// Measurement capture (engine to measurement unit)
localparam integer MC_FRAC_LSB = 0;
localparam integer MC_CHIP_LSB = MC_FRAC_LSB + CODE_FRAC_W;
localparam integer MC_POS_LSB = MC_CHIP_LSB + CHIP_W;
localparam integer MC_PHASE_LSB = MC_POS_LSB + SEC_POS_W;
localparam integer MC_GEN_LSB = MC_PHASE_LSB + CARR_PHASE_W;
localparam integer MC_STATE_LSB = MC_GEN_LSB + GEN_W;
localparam integer MC_CYCLES_LSB = MC_STATE_LSB + CH_STATE_W;
localparam integer MC_CODE_RATE_LSB = MC_CYCLES_LSB + CARR_CYCLES_W;
localparam integer MC_CARR_RATE_LSB = MC_CODE_RATE_LSB + CODE_RATE_W;
localparam integer MC_STATUS_LSB = MC_CARR_RATE_LSB + CARR_RATE_W;
localparam integer MC_W = MC_STATUS_LSB + STATUS_W;

// Codeless tap (engine to codeless monitor), bit offsets in a flat vector
localparam integer TAP_CARR_PHASE_LSB = 0;
localparam integer TAP_CARR_RATE_LSB = TAP_CARR_PHASE_LSB + CARR_PHASE_W;
localparam integer TAP_CHIP_LSB = TAP_CARR_RATE_LSB + CARR_RATE_W;
localparam integer TAP_CODE_FRAC_LSB = TAP_CHIP_LSB + CHIP_W;
localparam integer TAP_CODE_RATE_LSB = TAP_CODE_FRAC_LSB + CODE_FRAC_W;
localparam integer TAP_EPOCH_LSB = TAP_CODE_RATE_LSB + CODE_RATE_W;
localparam integer TAP_STATE_LSB = TAP_EPOCH_LSB + 1;
localparam integer TAP_GEN_LSB = TAP_STATE_LSB + CH_STATE_W;
localparam integer TAP_INPUT_LSB = TAP_GEN_LSB + GEN_W;
localparam integer TAP_W = TAP_INPUT_LSB + INPUT_SEL_W;
// Cycles from the tick of a sample to the tap of slot 0 for that sample; slot
// s follows s cycles later
localparam integer TAP_LATENCY = 8;

// Codeless monitor
localparam integer MON_DELAYS = 21;
localparam integer MON_PROMPT = 10;
localparam integer MON_SLL_TAP_MAX = 10;
localparam integer MON_PHASE_W = 32;
localparam integer MON_RATIO_W = 16;
localparam integer MON_CHIP_RATIO_FRAC = 12;
localparam integer MON_CARR_RATIO_FRAC = 15;
localparam integer MON_SC_HALF_W = 6;
localparam integer MON_SC_INDEX_W = 12;
localparam integer MON_CHIP_SHIFT_W = 4;
localparam integer MON_CHIP_ACC_W = 24;
localparam integer MON_SQ_IN_W = 16;
localparam integer MON_SQ_IN_MAX = 32767;
localparam integer MON_SUM_W = 48;
localparam integer MON_CHIP_COUNT_W = 24;
localparam integer MON_NORM_BITS = 28;
localparam integer MON_SHIFT_W = 5;
localparam integer MON_MAG_W = 30;
localparam integer MON_ASYM_W = 35;
localparam integer MON_ERR_W = 16;
localparam integer MON_GAIN_W = 16;
localparam integer MON_GAIN_SHIFT_W = 5;
localparam integer MON_UPDATE_DELAY = 256;
localparam integer MON_RECORD_BOUND = 2048;
localparam integer MON_SEQ_W = 8;
localparam integer MON_FLAGS_W = 5;
localparam integer MON_FLAG_ABSENT = 0;
localparam integer MON_FLAG_ASYMMETRY = 1;
localparam integer MON_FLAG_POWER_LOW = 2;
localparam integer MON_FLAG_SATURATED = 3;
localparam integer MON_FLAG_AID_LOCK_LOST = 4;

// Monitor record entries: two words, index in word 0 [55:48], sequence in
// word 1 [63:56]
localparam integer MON_ENTRIES = 26;
localparam integer MON_ENTRY_HEADER = 0;
localparam integer MON_ENTRY_DELAY0 = 1;
localparam integer MON_ENTRY_PLL = 22;
localparam integer MON_ENTRY_SLL = 23;
localparam integer MON_ENTRY_POWER = 24;
localparam integer MON_ENTRY_SHAPE = 25;
localparam integer MON_TYPE_LSB = 56;
localparam integer MON_INDEX_LSB = 48;
localparam integer MON_FIELD_W = 48;
localparam integer MON_SEQ_LSB = 56;
localparam integer MON_FIELD1_W = 56;
localparam integer MON_HDR_CHANNEL_LSB = 0;
localparam integer MON_HDR_GEN_LSB = 6;
localparam integer MON_HDR_LEN_LSB = 14;
localparam integer MON_HDR_FIRST = 19;
localparam integer MON_HDR_PLL_CLOSE = 20;
localparam integer MON_HDR_SLL_CLOSE = 21;
localparam integer MON_HDR_FLAGS_LSB = 22;
localparam integer MON_HDR_SHIFT_LSB = 27;
localparam integer MON_HDR_CHIPS_LSB = 32;
localparam integer MON_DELAY_SAT = 48;
localparam integer MON_SLL_EP_LSB = 0;
localparam integer MON_SLL_ES_LSB = 16;

// Records in memory (64-bit words)
localparam integer REC_WORD_W = 64;
localparam [7:0] REC_TYPE_MEAS = 8'h4D;
localparam [7:0] REC_TYPE_SYMBOL = 8'h53;
localparam [7:0] REC_TYPE_ACQ = 8'h41;
localparam [7:0] REC_TYPE_MONITOR = 8'h43;
localparam integer MEAS_HDR_WORDS = 4;
localparam integer MEAS_HDR_PHASE_HI_LSB = 8;
localparam integer MEAS_HDR_PHASE_LO_LSB = 16;
localparam integer MEAS_HDR_TMARK = 28;
localparam integer MEAS_CH_WORDS = 4;
localparam integer MEAS_SET_WORDS = MEAS_HDR_WORDS + NUM_CHANNELS * MEAS_CH_WORDS;
localparam integer SYM_WORDS = 2;
localparam integer ACQ_WORDS = 4;

// DMA queues
localparam integer NUM_QUEUES = 3;
localparam integer Q_MEAS = 0;
localparam integer Q_SYM = 1;
localparam integer Q_ACQ = 2;
localparam integer AXI_ADDR_W = 32;
localparam integer AXI_DATA_W = 64;
localparam integer AXI_ID_W = 4;
localparam integer AXI_MAX_BEATS = 16;
localparam integer AXIL_ADDR_W = 16;
localparam integer AXIL_DATA_W = 32;
localparam [1:0] RESP_OKAY = 2'b00;
localparam [1:0] RESP_SLVERR = 2'b10;

// Unit register bus: window select width, and cycles from a request to its
// answer, at most
localparam integer UNIT_SEL_W = 2;
localparam integer UNIT_RSP_MAX = 16;

// Handoff load results
localparam integer HO_RESULT_W = 2;
localparam [HO_RESULT_W-1:0] HO_STARTED = 2'd0;
localparam [HO_RESULT_W-1:0] HO_BUSY = 2'd1;
localparam [HO_RESULT_W-1:0] HO_REFUSED = 2'd2;

/* verilator lint_on UNUSEDPARAM */
