// Jundiai-GNSS register offsets and fields, included inside module bodies

// Every module includes the whole set and uses only part of it.
/* verilator lint_off UNUSEDPARAM */

// Global registers
localparam [15:0] REG_ID = 16'h0000;
localparam [15:0] REG_VERSION = 16'h0004;
localparam [15:0] REG_CAPS = 16'h0008;
localparam [15:0] REG_SCRATCH = 16'h000C;
localparam [15:0] REG_FE_DELAY = 16'h0010;
localparam [15:0] REG_INT_STATUS = 16'h0020;
localparam [15:0] REG_INT_ENABLE = 16'h0024;
localparam [15:0] REG_LATE_COUNT = 16'h0030;
localparam [15:0] REG_STALE_COUNT = 16'h0034;
localparam [15:0] REG_REFUSED_COUNT = 16'h0038;
localparam [15:0] REG_EPOCH_DROP_COUNT = 16'h003C;
localparam [15:0] REG_LOCK_LOSS_COUNT = 16'h0040;
localparam [15:0] REG_LOCK_LOSS_CHANNEL = 16'h0044;
localparam [15:0] REG_SPACING_COUNT = 16'h0048;
localparam [15:0] REG_DD_FALLBACK_COUNT = 16'h004C;
localparam [15:0] REG_DD_FALLBACK_CHANNEL = 16'h0050;
localparam [15:0] REG_CH_CMD = 16'h0080;

localparam [31:0] ID_VALUE = 32'h4A4E_4447;
localparam [31:0] VERSION_VALUE = 32'h0001_0000;

// CAPS fields
localparam integer CAPS_ENGINES_LSB = 0;
localparam integer CAPS_NOTCH = 4;
localparam integer CAPS_CODELESS = 5;
localparam integer CAPS_ACQ = 6;
localparam integer CAPS_BLANKER = 7;
localparam integer CAPS_LOOP = 8;
localparam integer CAPS_DMA = 9;
localparam integer CAPS_ACQ_LOG2N_LSB = 12;
localparam integer CAPS_ACQ_LOG2N_BASE = 10;
localparam integer CAPS_INPUTS_LSB = 16;

// FE_DELAY fields
localparam integer FED_FE_DELAY_LSB = 0;
localparam integer FED_UPDATE_DELAY_LSB = 8;
localparam integer FED_START_LEAD_LSB = 16;

// CH_CMD fields
localparam integer CMD_CH_LSB = 0;
localparam integer CMD_OP_LSB = 8;

// Interrupt status bits and lines
localparam integer INT_BITS = 23;
localparam integer INT_MEAS = 0;
localparam integer INT_SYMBOL = 1;
localparam integer INT_ACQ = 2;
localparam integer INT_STROBE_PHASE = 8;
localparam integer INT_STROBE_MISS = 9;
localparam integer INT_STROBE_DOUBLE = 10;
localparam integer INT_CMD_REFUSED = 11;
localparam integer INT_LATE_UPDATE = 12;
localparam integer INT_EPOCH_DROP = 13;
localparam integer INT_QUEUE_FULL = 14;
localparam integer INT_AXI_ERROR = 15;
localparam integer INT_LOCK_LOSS = 16;
localparam integer INT_TIME_MARK = 17;
localparam integer INT_SATURATION = 18;
localparam integer INT_DUMP_SPACING = 19;
localparam integer INT_BLANK_SATURATION = 20;
localparam integer INT_MONITOR_ALARM = 21;
localparam integer INT_DD_FALLBACK = 22;
localparam [INT_BITS-1:0] INT_MASK = 23'h7F_FF07;
localparam [INT_BITS-1:0] INT_EVENT_MASK = 23'h7F_FF00;
localparam integer NUM_IRQ = 4;
localparam integer IRQ_EVENT = 3;

// Time base
localparam [15:0] REG_SAMPLE_LO = 16'h0100;
localparam [15:0] REG_SAMPLE_HI = 16'h0104;
localparam [15:0] REG_CYCLE_LO = 16'h0108;
localparam [15:0] REG_CYCLE_HI = 16'h010C;
localparam [15:0] REG_EPOCH_START_LO = 16'h0110;
localparam [15:0] REG_EPOCH_START_HI = 16'h0114;
localparam [15:0] REG_EPOCH_PERIOD = 16'h0118;
localparam [15:0] REG_EPOCH_CTRL = 16'h011C;
localparam [15:0] REG_PPS_NEXT_LO = 16'h0120;
localparam [15:0] REG_PPS_NEXT_HI = 16'h0124;
localparam [15:0] REG_PPS_PERIOD = 16'h0128;
localparam [15:0] REG_PPS_WIDTH = 16'h012C;
localparam [15:0] REG_PPS_CTRL = 16'h0130;
localparam [15:0] REG_TMARK_LO = 16'h0138;
localparam [15:0] REG_TMARK_HI = 16'h013C;
localparam [15:0] REG_TMARK_COUNT = 16'h0140;

// Conditioning, one block per input
localparam [15:0] COND_BASE = 16'h0200;
localparam [15:0] COND_STRIDE = 16'h0040;
localparam [5:0] COND_CTRL = 6'h00;
localparam [5:0] COND_NCO_RATE = 6'h04;
localparam [5:0] COND_STROBE = 6'h08;
localparam [5:0] COND_MISS_COUNT = 6'h0C;
localparam [5:0] COND_DOUBLE_COUNT = 6'h10;
localparam [5:0] COND_DC_I = 6'h14;
localparam [5:0] COND_DC_Q = 6'h18;
localparam [5:0] COND_AGC_SUM_I = 6'h1C;
localparam [5:0] COND_AGC_SUM_Q = 6'h20;
localparam [5:0] COND_AGC_SEQ = 6'h24;
localparam [5:0] COND_HIST_ADDR = 6'h28;
localparam [5:0] COND_HIST_DATA = 6'h2C;
localparam [31:0] COND_CTRL_MASK = 32'h0000_1FF3;
localparam integer COND_DC_EN = 0;
localparam integer COND_MIX_EN = 1;
localparam integer COND_DC_SHIFT_LSB = 4;
localparam integer COND_AGC_WINDOW_LSB = 8;
localparam integer STROBE_SEEN = 8;
localparam integer HIST_ADDR_W = 5;

// Code RAM and loop debug windows
localparam [15:0] REG_MCODE_ADDR = 16'h0400;
localparam [15:0] REG_MCODE_DATA_LO = 16'h0404;
localparam [15:0] REG_MCODE_DATA_HI = 16'h0408;
localparam [15:0] REG_SCODE_ADDR = 16'h0410;
localparam [15:0] REG_SCODE_DATA_LO = 16'h0414;
localparam [15:0] REG_SCODE_DATA_HI = 16'h0418;
localparam [15:0] REG_LOOP_DBG_ADDR = 16'h0420;
localparam [15:0] REG_LOOP_DBG_DATA = 16'h0424;
localparam integer DBG_CH_LSB = 0;
localparam integer DBG_WORD_LSB = 8;
localparam integer DBG_WORD_W = 8;
localparam [31:0] LOOP_DBG_ADDR_MASK = 32'h0000_FF3F;

// Acquisition window, offsets from ACQ_WINDOW
localparam [7:0] ACQ_CFG = 8'h00;
localparam [7:0] ACQ_RATE = 8'h04;
localparam [7:0] ACQ_CODE_LEN = 8'h08;
localparam [7:0] ACQ_A_TAPS = 8'h0C;
localparam [7:0] ACQ_B_TAPS = 8'h10;
localparam [7:0] ACQ_A_INIT = 8'h14;
localparam [7:0] ACQ_B_INIT = 8'h18;
localparam [7:0] ACQ_CODE_GEN = 8'h1C;
localparam [7:0] ACQ_CODE_RATE = 8'h20;
localparam [7:0] ACQ_FINE_START = 8'h24;
localparam [7:0] ACQ_FINE_STEP = 8'h28;
localparam [7:0] ACQ_COARSE = 8'h2C;
localparam [7:0] ACQ_CELLS = 8'h30;
localparam [7:0] ACQ_PEAK = 8'h34;
localparam [7:0] ACQ_HO_CTRL = 8'h38;
localparam [7:0] ACQ_HO_MARGIN = 8'h3C;
localparam [7:0] ACQ_HO_SPP = 8'h40;
localparam [7:0] ACQ_HO_OFFSET = 8'h44;
localparam [7:0] ACQ_HO_PERIOD_LO = 8'h48;
localparam [7:0] ACQ_HO_PERIOD_HI = 8'h4C;
localparam [7:0] ACQ_HO_PERIOD_K = 8'h50;
localparam [7:0] ACQ_HO_INV_PERIOD = 8'h54;
localparam [7:0] ACQ_HO_CODE_BASE = 8'h58;
localparam [7:0] ACQ_HO_CODE_K = 8'h5C;
localparam [7:0] ACQ_PUSH = 8'h60;
localparam [7:0] ACQ_CTRL = 8'h64;
localparam [7:0] ACQ_TPL_ADDR = 8'h68;
localparam [7:0] ACQ_TPL_DATA = 8'h6C;
localparam [7:0] ACQ_STATUS = 8'h70;
localparam [7:0] ACQ_NEXT_SEQ = 8'h74;
localparam [7:0] ACQ_DONE_COUNT = 8'h78;
localparam [7:0] ACQ_REFUSED_COUNT = 8'h7C;
localparam [7:0] ACQ_TRANSFORM_COUNT = 8'h80;
localparam [7:0] ACQ_CACHE = 8'h84;
localparam integer ACQ_STAGING_WORDS = 24;

// Acquisition staging words, by index (offset / 4)
localparam integer ACQW_CFG = 0;
localparam integer ACQW_RATE = 1;
localparam integer ACQW_CODE_LEN = 2;
localparam integer ACQW_A_TAPS = 3;
localparam integer ACQW_B_TAPS = 4;
localparam integer ACQW_A_INIT = 5;
localparam integer ACQW_B_INIT = 6;
localparam integer ACQW_CODE_GEN = 7;
localparam integer ACQW_CODE_RATE = 8;
localparam integer ACQW_FINE_START = 9;
localparam integer ACQW_FINE_STEP = 10;
localparam integer ACQW_COARSE = 11;
localparam integer ACQW_CELLS = 12;
localparam integer ACQW_PEAK = 13;
localparam integer ACQW_HO_CTRL = 14;
localparam integer ACQW_HO_MARGIN = 15;
localparam integer ACQW_HO_SPP = 16;
localparam integer ACQW_HO_OFFSET = 17;
localparam integer ACQW_HO_PERIOD_LO = 18;
localparam integer ACQW_HO_PERIOD_HI = 19;
localparam integer ACQW_HO_PERIOD_K = 20;
localparam integer ACQW_HO_INV_PERIOD = 21;
localparam integer ACQW_HO_CODE_BASE = 22;
localparam integer ACQW_HO_CODE_K = 23;
localparam [31:0] ACQ_CFG_MASK = 32'h033F_0F77;
localparam [31:0] ACQ_CODE_GEN_MASK = 32'h1FFF_1F1F;
localparam [31:0] ACQ_CELLS_MASK = 32'h00FF_00FF;
localparam [31:0] ACQ_PEAK_MASK = 32'h3FFF_FFFF;
localparam [31:0] ACQ_HO_CTRL_MASK = 32'h0000_313F;
localparam [31:0] ACQ_PERIOD_HI_MASK = 32'h0000_FFFF;
localparam [31:0] ACQ_CODE_FIELD_MASK = 32'h01FF_FFFF;
localparam integer ACTRL_ABORT = 0;
localparam integer ACTRL_FLUSH = 1;
localparam integer ACTRL_CACHE_CLEAR = 2;
localparam integer ASTAT_LEVEL_LSB = 0;
localparam integer ASTAT_BUSY = 3;
localparam integer ASTAT_STAGE_LSB = 4;
localparam integer ASTAT_SEQ_LSB = 16;
localparam integer ACACHE_MEM_LSB = 8;
localparam integer ACACHE_TRANSFORM = 16;

// Queues, one block per queue
localparam [15:0] Q_BASE = 16'h0500;
localparam [15:0] Q_STRIDE = 16'h0020;
localparam [4:0] Q_RING_BASE = 5'h00;
localparam [4:0] Q_RING_SIZE = 5'h04;
localparam [4:0] Q_READ_IDX = 5'h08;
localparam [4:0] Q_WRITE_IDX = 5'h0C;
localparam [4:0] Q_CTRL = 5'h10;
localparam [4:0] Q_STATUS = 5'h14;
localparam [4:0] Q_DROP_COUNT = 5'h18;
localparam integer QCTRL_ENABLE = 0;
localparam integer QCTRL_CLEAR = 1;
localparam integer QSTAT_HALTED = 0;
localparam integer QSTAT_BRESP_LSB = 1;
localparam integer RING_IDX_W = 25;
localparam [31:0] RING_SIZE_MAX = 32'h0100_0000;

// Windows of units that are specified with those units, one 256-byte page
// each, reached through the unit register bus
localparam [15:0] ACQ_WINDOW = 16'h0600;
localparam [15:0] BLANKER_WINDOW = 16'h0700;
localparam [15:0] NOTCH_WINDOW = 16'h0800;
localparam [15:0] CODELESS_WINDOW = 16'h0900;
localparam integer UNIT_ADDR_W = 8;
localparam integer UNIT_SLICE_W = 5;

// Blankers, one slice per input
localparam [15:0] BLANK_STRIDE = 16'h0020;
localparam [4:0] BLANK_CTRL = 5'h00;
localparam [4:0] BLANK_THRESHOLD = 5'h04;
localparam [4:0] BLANK_GUARD = 5'h08;
localparam [4:0] BLANK_FLOOR = 5'h0C;
localparam [4:0] BLANK_COUNT = 5'h10;
localparam [4:0] BLANK_DUTY = 5'h14;
localparam [4:0] BLANK_DUTY_SEQ = 5'h18;
localparam [4:0] BLANK_STATUS = 5'h1C;
localparam integer BLANK_EN = 0;
localparam integer BLANK_TRAIN = 1;
localparam integer BLANK_SHIFT_LSB = 4;
localparam integer BLANK_WINDOW_LSB = 8;
localparam integer BLANK_PRE_LSB = 0;
localparam integer BLANK_POST_LSB = 16;
localparam integer BLANK_STATUS_TRAINING = 0;
localparam [31:0] BLANK_CTRL_MASK = 32'h0000_1FF1;
localparam [31:0] BLANK_THRESHOLD_MASK = 32'h0000_03FF;
localparam [31:0] BLANK_GUARD_MASK = 32'h00FF_007F;
localparam [31:0] BLANK_FLOOR_MASK = 32'h07FF_FFFF;

// Notches, one slice per input with two sections
localparam [15:0] NOTCH_STRIDE = 16'h0020;
localparam [4:0] NOTCH0_CTRL = 5'h00;
localparam [4:0] NOTCH0_FREQ = 5'h04;
localparam [4:0] NOTCH1_CTRL = 5'h08;
localparam [4:0] NOTCH1_FREQ = 5'h0C;
localparam [4:0] NOTCH_SECTION_STRIDE = 5'h08;
localparam integer NOTCH_CTRL_EN = 0;
localparam integer NOTCH_RADIUS_LSB = 4;
localparam integer NOTCH_STEP_LSB = 8;
localparam [31:0] NOTCH_CTRL_MASK = 32'h0000_1FF1;
localparam [UNIT_SEL_W-1:0] UNIT_SEL_ACQ = 2'd0;
localparam [UNIT_SEL_W-1:0] UNIT_SEL_BLANKER = 2'd1;
localparam [UNIT_SEL_W-1:0] UNIT_SEL_NOTCH = 2'd2;
localparam [UNIT_SEL_W-1:0] UNIT_SEL_CODELESS = 2'd3;

// Codeless monitor window, byte offsets inside it
localparam [7:0] MON_CTRL = 8'h00;
localparam [7:0] MON_AID = 8'h04;
localparam [7:0] MON_CHIP_RATIO = 8'h08;
localparam [7:0] MON_CARR_RATIO = 8'h0C;
localparam [7:0] MON_CODE_OFFSET = 8'h10;
localparam [7:0] MON_CARR_OFFSET = 8'h14;
localparam [7:0] MON_SPACING = 8'h18;
localparam [7:0] MON_SUBCARRIER = 8'h1C;
localparam [7:0] MON_PLL_K1 = 8'h20;
localparam [7:0] MON_PLL_K2 = 8'h24;
localparam [7:0] MON_SLL_K1 = 8'h28;
localparam [7:0] MON_SLL_TAP = 8'h2C;
localparam [7:0] MON_PRES_THR = 8'h30;
localparam [7:0] MON_ASYM_THR = 8'h34;
localparam [7:0] MON_POWER_MIN = 8'h38;
localparam [7:0] MON_ALARM_MASK = 8'h3C;
localparam [7:0] MON_STATUS = 8'h80;
localparam [7:0] MON_RECORD_COUNT = 8'h84;
localparam [7:0] MON_BREAK_COUNT = 8'h88;
localparam [7:0] MON_DROP_COUNT = 8'h8C;
localparam [7:0] MON_REFUSED_COUNT = 8'h90;
localparam [7:0] MON_RUN_LAST = 8'h1C;
localparam [31:0] MON_CTRL_MASK = 32'h0000_1F07;
localparam [31:0] MON_AID_MASK = 32'h0000_173F;
localparam [31:0] MON_SUBCARRIER_MASK = 32'h000F_013F;
localparam [31:0] MON_GAIN_MASK = 32'h001F_FFFF;
localparam integer MON_CTRL_ENABLE = 0;
localparam integer MON_CTRL_PLL_CLOSE = 1;
localparam integer MON_CTRL_SLL_CLOSE = 2;
localparam integer MON_CTRL_INT_LEN_LSB = 8;
localparam integer MON_AID_CH_LSB = 0;
localparam integer MON_AID_INPUT_LSB = 8;
localparam integer MON_AID_OWN_INPUT = 12;
localparam integer MON_SC_HALF_LSB = 0;
localparam integer MON_SC_COS = 8;
localparam integer MON_CHIP_SHIFT_LSB = 16;
localparam integer MON_GAIN_K_LSB = 0;
localparam integer MON_GAIN_S_LSB = 16;
localparam integer MON_STATUS_RUNNING = 0;
localparam integer MON_STATUS_WAITING = 1;
localparam integer MON_STATUS_SEQ_LSB = 8;
localparam integer MON_STATUS_FLAGS_LSB = 16;

// Loop profiles
localparam [15:0] PROF_BASE = 16'h0C00;
localparam [15:0] PROF_STRIDE = 16'h0040;
localparam integer PROF_WORDS = 16;
localparam integer PROF_ADDR_W = 7;

// Channel windows, and the fields of the STATE word
localparam integer STATE_CH_LSB = 0;
localparam integer STATE_COMMIT = 2;
localparam integer STATE_RESTART = 3;
localparam integer STATE_HO_LOADING = 4;
localparam [15:0] CH_BASE = 16'h2000;
localparam [15:0] CH_STRIDE = 16'h0080;
localparam [15:0] CH_WINDOW_END = 16'h4000;

// Host access kinds, decided when an access starts
localparam integer HOST_KIND_W = 4;
localparam [HOST_KIND_W-1:0] HOST_KIND_REG = 4'd0;
localparam [HOST_KIND_W-1:0] HOST_KIND_ERR = 4'd1;
localparam [HOST_KIND_W-1:0] HOST_KIND_CTX_WR = 4'd2;
localparam [HOST_KIND_W-1:0] HOST_KIND_CTX_RD = 4'd3;
localparam [HOST_KIND_W-1:0] HOST_KIND_CMD = 4'd4;
localparam [HOST_KIND_W-1:0] HOST_KIND_CMD_BAD = 4'd5;
localparam [HOST_KIND_W-1:0] HOST_KIND_MC = 4'd6;
localparam [HOST_KIND_W-1:0] HOST_KIND_SC = 4'd7;
localparam [HOST_KIND_W-1:0] HOST_KIND_PROF = 4'd8;
localparam [HOST_KIND_W-1:0] HOST_KIND_DBG = 4'd9;
localparam [HOST_KIND_W-1:0] HOST_KIND_UNIT = 4'd10;

/* verilator lint_on UNUSEDPARAM */
