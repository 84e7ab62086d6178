// Host register file: classifies the access that starts and captures the read
// value of every local register in that cycle, then applies local writes in the
// execute cycle that follows. Accesses that another unit answers only get their
// kind here, and the sequencer carries them out.
module jnd_host_regs (
    clk,
    rst_n,
    acc_write,
    acc_addr,
    acc_wdata,
    acc_wstrb,
    regs_kind,
    regs_rdata,
    regs_capture,
    seq_local_write,
    seq_local_read,
    seq_rdata_q,
    seq_capture_q,
    seq_mc_done,
    seq_sc_done,
    host_mc_rdata_hi,
    host_sc_rdata_hi,
    regs_mcode_addr_q,
    regs_mcode_wr_hi_q,
    regs_scode_addr_q,
    regs_scode_wr_hi_q,
    regs_dbg_ch_q,
    regs_dbg_word_q,
    ev_int_status,
    ev_late_count,
    ev_stale_count,
    ev_refused_count,
    ev_epoch_drop_count,
    ev_lock_loss_count,
    ev_lock_loss_channel,
    ev_spacing_count,
    ev_dd_fallback_count,
    ev_dd_fallback_channel,
    regs_int_enable_q,
    regs_int_clear_q,
    regs_int_clear_bits_q,
    host_epoch_start,
    host_epoch_period,
    host_epoch_enable,
    host_epoch_arm,
    host_pps_next_wr,
    host_pps_wdata,
    host_pps_period,
    host_pps_width,
    host_pps_enable,
    tb_sample_count,
    tb_cycle_count,
    tb_tmark_cycle,
    tb_tmark_count,
    tb_pps_next,
    host_cond_ctrl,
    host_cond_ctrl_wr,
    host_nco_rate,
    host_hist_addr,
    cond_strobe_phase,
    cond_strobe_seen,
    cond_miss_count,
    cond_double_count,
    cond_dc_i,
    cond_dc_q,
    cond_agc_sum_i,
    cond_agc_sum_q,
    cond_agc_seq,
    cond_hist_data,
    host_q_base,
    host_q_size,
    host_q_read_idx,
    host_q_enable,
    host_q_clear,
    dma_q_write_idx,
    dma_q_halted,
    dma_q_bresp,
    dma_q_drop_count
);

  parameter integer NUM_INPUTS = 6;
  parameter integer NUM_ENGINES = 8;
  parameter [3:0] UNIT_PRESENT = 4'd0;
  parameter [31:0] CAPS_VALUE = 32'd0;

  `include "jnd_defs.vh"
  `include "jnd_regs.vh"

  localparam integer AXIL_STRB_W = AXIL_DATA_W / 8;
  localparam [INPUT_SEL_W-1:0] INPUT_LIMIT = NUM_INPUTS[INPUT_SEL_W-1:0];
  localparam integer COND_BLOCKS = 1 << INPUT_SEL_W;
  localparam integer PAD_BLOCKS = COND_BLOCKS - MAX_INPUTS;

  input wire clk;
  input wire rst_n;

  // Access held by the front end
  input wire acc_write;
  input wire [AXIL_ADDR_W-1:0] acc_addr;
  input wire [AXIL_DATA_W-1:0] acc_wdata;
  input wire [AXIL_STRB_W-1:0] acc_wstrb;
  output reg [HOST_KIND_W-1:0] regs_kind;
  output reg [AXIL_DATA_W-1:0] regs_rdata;
  output reg [AXIL_DATA_W-1:0] regs_capture;

  // Execute cycle and completions from the sequencer
  input wire seq_local_write;
  input wire seq_local_read;
  input wire [AXIL_DATA_W-1:0] seq_rdata_q;
  input wire [AXIL_DATA_W-1:0] seq_capture_q;
  input wire seq_mc_done;
  input wire seq_sc_done;
  input wire [AXIL_DATA_W-1:0] host_mc_rdata_hi;
  input wire [AXIL_DATA_W-1:0] host_sc_rdata_hi;

  // Registers that the sequencer sends with its requests
  output reg [MCODE_ADDR_W-1:0] regs_mcode_addr_q;
  output reg [AXIL_DATA_W-1:0] regs_mcode_wr_hi_q;
  output reg [SCODE_ADDR_W-1:0] regs_scode_addr_q;
  output reg [AXIL_DATA_W-1:0] regs_scode_wr_hi_q;
  output reg [CHANNEL_W-1:0] regs_dbg_ch_q;
  output reg [DBG_WORD_W-1:0] regs_dbg_word_q;

  // Interrupts and counters
  input wire [AXIL_DATA_W-1:0] ev_int_status;
  input wire [AXIL_DATA_W-1:0] ev_late_count;
  input wire [AXIL_DATA_W-1:0] ev_stale_count;
  input wire [AXIL_DATA_W-1:0] ev_refused_count;
  input wire [AXIL_DATA_W-1:0] ev_epoch_drop_count;
  input wire [AXIL_DATA_W-1:0] ev_lock_loss_count;
  input wire [CHANNEL_W-1:0] ev_lock_loss_channel;
  input wire [AXIL_DATA_W-1:0] ev_spacing_count;
  input wire [AXIL_DATA_W-1:0] ev_dd_fallback_count;
  input wire [CHANNEL_W-1:0] ev_dd_fallback_channel;
  output reg [AXIL_DATA_W-1:0] regs_int_enable_q;
  output reg regs_int_clear_q;
  output reg [AXIL_DATA_W-1:0] regs_int_clear_bits_q;

  // Time base
  output wire [SAMPLE_COUNT_W-1:0] host_epoch_start;
  output wire [AXIL_DATA_W-1:0] host_epoch_period;
  output wire host_epoch_enable;
  output reg host_epoch_arm;
  output reg [1:0] host_pps_next_wr;
  output reg [AXIL_DATA_W-1:0] host_pps_wdata;
  output wire [AXIL_DATA_W-1:0] host_pps_period;
  output wire [AXIL_DATA_W-1:0] host_pps_width;
  output wire host_pps_enable;
  input wire [SAMPLE_COUNT_W-1:0] tb_sample_count;
  input wire [CYCLE_COUNT_W-1:0] tb_cycle_count;
  input wire [CYCLE_COUNT_W-1:0] tb_tmark_cycle;
  input wire [AXIL_DATA_W-1:0] tb_tmark_count;
  input wire [CYCLE_COUNT_W-1:0] tb_pps_next;

  // Conditioning, element k of each vector for input k
  output wire [MAX_INPUTS*AXIL_DATA_W-1:0] host_cond_ctrl;
  output reg [MAX_INPUTS-1:0] host_cond_ctrl_wr;
  output wire [MAX_INPUTS*COND_NCO_W-1:0] host_nco_rate;
  output wire [MAX_INPUTS*HIST_ADDR_W-1:0] host_hist_addr;
  input wire [STROBE_PHASES_W-1:0] cond_strobe_phase;
  input wire [MAX_INPUTS-1:0] cond_strobe_seen;
  input wire [MAX_INPUTS*STROBE_COUNT_W-1:0] cond_miss_count;
  input wire [MAX_INPUTS*STROBE_COUNT_W-1:0] cond_double_count;
  input wire [MAX_INPUTS*DC_ACC_W-1:0] cond_dc_i;
  input wire [MAX_INPUTS*DC_ACC_W-1:0] cond_dc_q;
  input wire [MAX_INPUTS*AGC_SUM_W-1:0] cond_agc_sum_i;
  input wire [MAX_INPUTS*AGC_SUM_W-1:0] cond_agc_sum_q;
  input wire [MAX_INPUTS*AXIL_DATA_W-1:0] cond_agc_seq;
  input wire [MAX_INPUTS*HIST_COUNT_W-1:0] cond_hist_data;

  // DMA
  output wire [NUM_QUEUES*AXI_ADDR_W-1:0] host_q_base;
  output wire [NUM_QUEUES*AXI_ADDR_W-1:0] host_q_size;
  output wire [NUM_QUEUES*AXI_ADDR_W-1:0] host_q_read_idx;
  output wire [NUM_QUEUES-1:0] host_q_enable;
  output reg [NUM_QUEUES-1:0] host_q_clear;
  input wire [NUM_QUEUES*AXI_ADDR_W-1:0] dma_q_write_idx;
  input wire [NUM_QUEUES-1:0] dma_q_halted;
  input wire [NUM_QUEUES*2-1:0] dma_q_bresp;
  input wire [NUM_QUEUES*AXIL_DATA_W-1:0] dma_q_drop_count;

  localparam integer CH_COUNT = 8 * NUM_ENGINES;
  localparam [6:0] CH_LIMIT = CH_COUNT[6:0];
  localparam integer FE_DELAY_INT = (FE_DELAY << FED_FE_DELAY_LSB) + (UPDATE_DELAY << FED_UPDATE_DELAY_LSB) +
      (START_LEAD << FED_START_LEAD_LSB);
  localparam [31:0] FE_DELAY_VALUE = FE_DELAY_INT;

  // Register storage
  reg  [           31:0] regs_scratch_q;
  reg  [           63:0] regs_epoch_start_q;
  reg  [           31:0] regs_epoch_period_q;
  reg                    regs_epoch_enable_q;
  reg  [           31:0] regs_pps_period_q;
  reg  [           31:0] regs_pps_width_q;
  reg                    regs_pps_enable_q;
  reg  [           31:0] regs_sample_hi_q;
  reg  [           31:0] regs_cycle_hi_q;
  reg  [           31:0] regs_tmark_hi_q;
  reg  [           31:0] regs_cond_ctrl_q                                [0:COND_BLOCKS-1];
  reg  [           31:0] regs_nco_rate_q                                 [0:COND_BLOCKS-1];
  reg  [HIST_ADDR_W-1:0] regs_hist_addr_q                                [0:COND_BLOCKS-1];
  reg  [           31:0] regs_mcode_rd_hi_q;
  reg  [           31:0] regs_scode_rd_hi_q;
  reg  [           31:0] regs_q_base_q                                   [            0:2];
  reg  [           21:0] regs_q_size_q                                   [            0:2];
  reg  [           21:0] regs_q_read_idx_q                               [            0:2];
  reg  [            2:0] regs_q_enable_q;

  // Queue fields padded to four entries, so that the two-bit queue number of
  // the unmapped fourth block reads zeros
  wire [           31:0] regs_q_base_pad                                 [            0:3];
  wire [           21:0] regs_q_size_pad                                 [            0:3];
  wire [           21:0] regs_q_read_idx_pad                             [            0:3];
  wire [            3:0] regs_q_enable_pad = {1'b0, regs_q_enable_q};
  wire [          127:0] regs_write_idx_pad = {32'd0, dma_q_write_idx};
  wire [            3:0] regs_halted_pad = {1'b0, dma_q_halted};
  wire [            7:0] regs_bresp_pad = {2'b00, dma_q_bresp};
  wire [          127:0] regs_drop_count_pad = {32'd0, dma_q_drop_count};

  assign regs_q_base_pad[3] = 32'd0;
  assign regs_q_size_pad[3] = 22'd0;
  assign regs_q_read_idx_pad[3] = 22'd0;

  // Conditioning status padded to the eight blocks that the three-bit block
  // number can name, so that no read runs past the end of a vector. Blocks
  // from NUM_INPUTS up are never decoded.
  wire [COND_BLOCKS*SAMPLE_PHASE_W-1:0] regs_strobe_phase_pad = {
    {(PAD_BLOCKS * SAMPLE_PHASE_W) {1'b0}}, cond_strobe_phase
  };
  wire [COND_BLOCKS-1:0] regs_strobe_seen_pad = {{PAD_BLOCKS{1'b0}}, cond_strobe_seen};
  wire [COND_BLOCKS*STROBE_COUNT_W-1:0] regs_miss_count_pad = {
    {(PAD_BLOCKS * STROBE_COUNT_W) {1'b0}}, cond_miss_count
  };
  wire [COND_BLOCKS*STROBE_COUNT_W-1:0] regs_double_count_pad = {
    {(PAD_BLOCKS * STROBE_COUNT_W) {1'b0}}, cond_double_count
  };
  wire [COND_BLOCKS*DC_ACC_W-1:0] regs_dc_i_pad = {{(PAD_BLOCKS * DC_ACC_W) {1'b0}}, cond_dc_i};
  wire [COND_BLOCKS*DC_ACC_W-1:0] regs_dc_q_pad = {{(PAD_BLOCKS * DC_ACC_W) {1'b0}}, cond_dc_q};
  wire [COND_BLOCKS*AGC_SUM_W-1:0] regs_agc_sum_i_pad = {
    {(PAD_BLOCKS * AGC_SUM_W) {1'b0}}, cond_agc_sum_i
  };
  wire [COND_BLOCKS*AGC_SUM_W-1:0] regs_agc_sum_q_pad = {
    {(PAD_BLOCKS * AGC_SUM_W) {1'b0}}, cond_agc_sum_q
  };
  wire [COND_BLOCKS*AXIL_DATA_W-1:0] regs_agc_seq_pad = {
    {(PAD_BLOCKS * AXIL_DATA_W) {1'b0}}, cond_agc_seq
  };
  wire [COND_BLOCKS*HIST_COUNT_W-1:0] regs_hist_data_pad = {
    {(PAD_BLOCKS * HIST_COUNT_W) {1'b0}}, cond_hist_data
  };

  // Address fields
  wire [13:0] regs_word_addr = acc_addr[15:2];
  wire regs_full_write = (acc_wstrb == 4'hF);
  wire [31:0] regs_byte_mask = {
    {8{acc_wstrb[3]}}, {8{acc_wstrb[2]}}, {8{acc_wstrb[1]}}, {8{acc_wstrb[0]}}
  };
  // Conditioning blocks of absent inputs fall through to the global decode,
  // which answers SLVERR
  wire [INPUT_SEL_W-1:0] regs_cond_sel = acc_addr[8:6];
  wire regs_in_cond = (acc_addr[15:9] == COND_BASE[15:9]) && (regs_cond_sel < INPUT_LIMIT);
  wire [5:0] regs_cond_off = {acc_addr[5:2], 2'b00};
  wire regs_in_queue = (acc_addr[15:7] == 9'h00A) && (acc_addr[6:5] != 2'd3);
  wire [1:0] regs_queue_sel = acc_addr[6:5];
  wire [4:0] regs_queue_off = {acc_addr[4:2], 2'b00};
  wire regs_in_unit = (acc_addr[15:8] >= ACQ_WINDOW[15:8]) && (acc_addr[15:8] <= CODELESS_WINDOW[15:8]);
  // Pages 0x06 to 0x09 give unit numbers 0 to 3 in their low two bits plus 2
  wire [UNIT_SEL_W-1:0] regs_unit_sel = acc_addr[9:8] + 2'd2;
  wire regs_in_prof = (acc_addr[15:9] == 7'h06);
  wire regs_in_channel = (acc_addr[15:13] == 3'b001);
  wire [5:0] regs_channel = acc_addr[12:7];
  wire [4:0] regs_ctx_word = acc_addr[6:2];
  wire regs_channel_exists = ({1'b0, regs_channel} < CH_LIMIT);
  wire regs_ctx_shadow_word = (regs_ctx_word <= CTX_RESTART_LAST[4:0]);
  wire regs_ctx_status_word = (regs_ctx_word >= CTX_STATE[4:0]) && (regs_ctx_word <= CTX_STATUS[4:0]);
  wire [5:0] regs_cmd_channel = acc_wdata[CMD_CH_LSB+:CHANNEL_W];
  wire [2:0] regs_cmd_opcode = acc_wdata[CMD_OP_LSB+:CMD_W];
  wire regs_cmd_channel_exists = ({1'b0, regs_cmd_channel} < CH_LIMIT);
  wire regs_cmd_opcode_known = (regs_cmd_opcode >= CMD_START) && (regs_cmd_opcode <= CMD_RESTART);

  function automatic [31:0] merge;
    input [31:0] old_value;
    input [31:0] new_value;
    input [31:0] mask;
    begin
      merge = (old_value & ~mask) | (new_value & mask);
    end
  endfunction

  // Classification and read values, in the cycle the access starts
  always @(*) begin
    regs_kind = HOST_KIND_ERR;
    regs_rdata = 32'd0;
    regs_capture = 32'd0;

    if (regs_in_channel) begin
      if (!regs_channel_exists) begin
        regs_kind = HOST_KIND_ERR;
      end else if (acc_write) begin
        regs_kind = (regs_ctx_shadow_word && regs_full_write) ? HOST_KIND_CTX_WR : HOST_KIND_ERR;
      end else begin
        regs_kind = (regs_ctx_shadow_word || regs_ctx_status_word) ? HOST_KIND_CTX_RD : HOST_KIND_ERR;
      end
    end else if (regs_in_prof) begin
      regs_kind = HOST_KIND_PROF;
    end else if (regs_in_unit) begin
      if (UNIT_PRESENT[regs_unit_sel] && (!acc_write || regs_full_write)) begin
        regs_kind = HOST_KIND_UNIT;
      end
    end else if (regs_in_cond) begin
      regs_kind = acc_write ? HOST_KIND_ERR : HOST_KIND_REG;
      case (regs_cond_off)
        COND_CTRL: begin
          regs_kind  = HOST_KIND_REG;
          regs_rdata = regs_cond_ctrl_q[regs_cond_sel];
        end
        COND_NCO_RATE: begin
          regs_kind  = HOST_KIND_REG;
          regs_rdata = regs_nco_rate_q[regs_cond_sel];
        end
        COND_STROBE: begin
          regs_rdata[SAMPLE_PHASE_W-1:0] =
              regs_strobe_phase_pad[SAMPLE_PHASE_W*regs_cond_sel+:SAMPLE_PHASE_W];
          regs_rdata[STROBE_SEEN] = regs_strobe_seen_pad[regs_cond_sel];
        end
        COND_MISS_COUNT:
        regs_rdata[STROBE_COUNT_W-1:0] = regs_miss_count_pad[STROBE_COUNT_W*regs_cond_sel+:STROBE_COUNT_W];
        COND_DOUBLE_COUNT:
        regs_rdata[STROBE_COUNT_W-1:0] = regs_double_count_pad[STROBE_COUNT_W*regs_cond_sel+:STROBE_COUNT_W];
        COND_DC_I: begin
          regs_rdata = {AXIL_DATA_W{regs_dc_i_pad[DC_ACC_W*regs_cond_sel+DC_ACC_W-1]}};
          regs_rdata[DC_ACC_W-1:0] = regs_dc_i_pad[DC_ACC_W*regs_cond_sel+:DC_ACC_W];
        end
        COND_DC_Q: begin
          regs_rdata = {AXIL_DATA_W{regs_dc_q_pad[DC_ACC_W*regs_cond_sel+DC_ACC_W-1]}};
          regs_rdata[DC_ACC_W-1:0] = regs_dc_q_pad[DC_ACC_W*regs_cond_sel+:DC_ACC_W];
        end
        COND_AGC_SUM_I: regs_rdata = regs_agc_sum_i_pad[AGC_SUM_W*regs_cond_sel+:AGC_SUM_W];
        COND_AGC_SUM_Q: regs_rdata = regs_agc_sum_q_pad[AGC_SUM_W*regs_cond_sel+:AGC_SUM_W];
        COND_AGC_SEQ: regs_rdata = regs_agc_seq_pad[AXIL_DATA_W*regs_cond_sel+:AXIL_DATA_W];
        COND_HIST_ADDR: begin
          regs_kind = HOST_KIND_REG;
          regs_rdata[HIST_ADDR_W-1:0] = regs_hist_addr_q[regs_cond_sel];
        end
        COND_HIST_DATA: regs_rdata = regs_hist_data_pad[HIST_COUNT_W*regs_cond_sel+:HIST_COUNT_W];
        default: regs_kind = HOST_KIND_ERR;
      endcase
    end else if (regs_in_queue) begin
      regs_kind = HOST_KIND_REG;
      case (regs_queue_off)
        Q_RING_BASE: begin
          regs_rdata = regs_q_base_pad[regs_queue_sel];
          if (acc_write && regs_q_enable_pad[regs_queue_sel]) regs_kind = HOST_KIND_ERR;
        end
        Q_RING_SIZE: begin
          regs_rdata = {7'd0, regs_q_size_pad[regs_queue_sel], 3'd0};
          if (acc_write && regs_q_enable_pad[regs_queue_sel]) regs_kind = HOST_KIND_ERR;
        end
        Q_READ_IDX: regs_rdata = {7'd0, regs_q_read_idx_pad[regs_queue_sel], 3'd0};
        Q_WRITE_IDX: begin
          regs_rdata = regs_write_idx_pad[32*regs_queue_sel+:32];
          if (acc_write) regs_kind = HOST_KIND_ERR;
        end
        Q_CTRL: regs_rdata[QCTRL_ENABLE] = regs_q_enable_pad[regs_queue_sel];
        Q_STATUS: begin
          regs_rdata[QSTAT_HALTED] = regs_halted_pad[regs_queue_sel];
          regs_rdata[QSTAT_BRESP_LSB+:2] = regs_bresp_pad[2*regs_queue_sel+:2];
          if (acc_write) regs_kind = HOST_KIND_ERR;
        end
        Q_DROP_COUNT: begin
          regs_rdata = regs_drop_count_pad[32*regs_queue_sel+:32];
          if (acc_write) regs_kind = HOST_KIND_ERR;
        end
        default: regs_kind = HOST_KIND_ERR;
      endcase
    end else begin
      regs_kind = acc_write ? HOST_KIND_ERR : HOST_KIND_REG;
      case (regs_word_addr)
        REG_ID[15:2]: regs_rdata = ID_VALUE;
        REG_VERSION[15:2]: regs_rdata = VERSION_VALUE;
        REG_CAPS[15:2]: regs_rdata = CAPS_VALUE;
        REG_SCRATCH[15:2]: begin
          regs_kind  = HOST_KIND_REG;
          regs_rdata = regs_scratch_q;
        end
        REG_FE_DELAY[15:2]: regs_rdata = FE_DELAY_VALUE;
        REG_INT_STATUS[15:2]: begin
          regs_kind  = HOST_KIND_REG;
          regs_rdata = ev_int_status;
        end
        REG_INT_ENABLE[15:2]: begin
          regs_kind  = HOST_KIND_REG;
          regs_rdata = regs_int_enable_q;
        end
        REG_LATE_COUNT[15:2]: regs_rdata = ev_late_count;
        REG_STALE_COUNT[15:2]: regs_rdata = ev_stale_count;
        REG_REFUSED_COUNT[15:2]: regs_rdata = ev_refused_count;
        REG_EPOCH_DROP_COUNT[15:2]: regs_rdata = ev_epoch_drop_count;
        REG_LOCK_LOSS_COUNT[15:2]: regs_rdata = ev_lock_loss_count;
        REG_LOCK_LOSS_CHANNEL[15:2]: regs_rdata[5:0] = ev_lock_loss_channel;
        REG_SPACING_COUNT[15:2]: regs_rdata = ev_spacing_count;
        REG_DD_FALLBACK_COUNT[15:2]: regs_rdata = ev_dd_fallback_count;
        REG_DD_FALLBACK_CHANNEL[15:2]: regs_rdata[5:0] = ev_dd_fallback_channel;
        REG_CH_CMD[15:2]: begin
          if (!acc_write) begin
            regs_kind = HOST_KIND_REG;
          end else if (!regs_full_write) begin
            regs_kind = HOST_KIND_ERR;
          end else if (!regs_cmd_channel_exists || !regs_cmd_opcode_known) begin
            regs_kind = HOST_KIND_CMD_BAD;
          end else begin
            regs_kind = HOST_KIND_CMD;
          end
        end
        REG_SAMPLE_LO[15:2]: begin
          regs_rdata   = tb_sample_count[31:0];
          regs_capture = tb_sample_count[63:32];
        end
        REG_SAMPLE_HI[15:2]: regs_rdata = regs_sample_hi_q;
        REG_CYCLE_LO[15:2]: begin
          regs_rdata   = tb_cycle_count[31:0];
          regs_capture = tb_cycle_count[63:32];
        end
        REG_CYCLE_HI[15:2]: regs_rdata = regs_cycle_hi_q;
        REG_EPOCH_START_LO[15:2]: begin
          regs_kind  = HOST_KIND_REG;
          regs_rdata = regs_epoch_start_q[31:0];
        end
        REG_EPOCH_START_HI[15:2]: begin
          regs_kind  = HOST_KIND_REG;
          regs_rdata = regs_epoch_start_q[63:32];
        end
        REG_EPOCH_PERIOD[15:2]: begin
          regs_kind  = HOST_KIND_REG;
          regs_rdata = regs_epoch_period_q;
        end
        REG_EPOCH_CTRL[15:2]: begin
          regs_kind = HOST_KIND_REG;
          regs_rdata[0] = regs_epoch_enable_q;
        end
        REG_PPS_NEXT_LO[15:2]: begin
          regs_kind  = HOST_KIND_REG;
          regs_rdata = tb_pps_next[31:0];
        end
        REG_PPS_NEXT_HI[15:2]: begin
          regs_kind  = HOST_KIND_REG;
          regs_rdata = tb_pps_next[63:32];
        end
        REG_PPS_PERIOD[15:2]: begin
          regs_kind  = HOST_KIND_REG;
          regs_rdata = regs_pps_period_q;
        end
        REG_PPS_WIDTH[15:2]: begin
          regs_kind  = HOST_KIND_REG;
          regs_rdata = regs_pps_width_q;
        end
        REG_PPS_CTRL[15:2]: begin
          regs_kind = HOST_KIND_REG;
          regs_rdata[0] = regs_pps_enable_q;
        end
        REG_TMARK_LO[15:2]: begin
          regs_rdata   = tb_tmark_cycle[31:0];
          regs_capture = tb_tmark_cycle[63:32];
        end
        REG_TMARK_HI[15:2]: regs_rdata = regs_tmark_hi_q;
        REG_TMARK_COUNT[15:2]: regs_rdata = tb_tmark_count;
        REG_MCODE_ADDR[15:2]: begin
          regs_kind = HOST_KIND_REG;
          regs_rdata[MCODE_ADDR_W-1:0] = regs_mcode_addr_q;
        end
        REG_MCODE_DATA_LO[15:2]:
        regs_kind = (acc_write && !regs_full_write) ? HOST_KIND_ERR : HOST_KIND_MC;
        REG_MCODE_DATA_HI[15:2]: begin
          regs_kind  = (acc_write && !regs_full_write) ? HOST_KIND_ERR : HOST_KIND_REG;
          regs_rdata = regs_mcode_rd_hi_q;
        end
        REG_SCODE_ADDR[15:2]: begin
          regs_kind = HOST_KIND_REG;
          regs_rdata[SCODE_ADDR_W-1:0] = regs_scode_addr_q;
        end
        REG_SCODE_DATA_LO[15:2]:
        regs_kind = (acc_write && !regs_full_write) ? HOST_KIND_ERR : HOST_KIND_SC;
        REG_SCODE_DATA_HI[15:2]: begin
          regs_kind  = (acc_write && !regs_full_write) ? HOST_KIND_ERR : HOST_KIND_REG;
          regs_rdata = regs_scode_rd_hi_q;
        end
        REG_LOOP_DBG_ADDR[15:2]: begin
          regs_kind = HOST_KIND_REG;
          regs_rdata[DBG_CH_LSB+:6] = regs_dbg_ch_q;
          regs_rdata[DBG_WORD_LSB+:8] = regs_dbg_word_q;
        end
        REG_LOOP_DBG_DATA[15:2]: regs_kind = acc_write ? HOST_KIND_ERR : HOST_KIND_DBG;
        default: regs_kind = HOST_KIND_ERR;
      endcase
    end
  end

  // Local writes and read side effects, in the execute cycle
  wire [31:0] regs_write_merged = merge(seq_rdata_q, acc_wdata, regs_byte_mask);
  wire regs_write_global = seq_local_write && !regs_in_cond && !regs_in_queue;
  integer index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_scratch_q <= 32'd0;
      regs_int_enable_q <= 32'd0;
      regs_int_clear_q <= 1'b0;
      regs_int_clear_bits_q <= 32'd0;
      regs_epoch_start_q <= 64'd0;
      regs_epoch_period_q <= 32'd0;
      regs_epoch_enable_q <= 1'b0;
      host_epoch_arm <= 1'b0;
      host_pps_next_wr <= 2'b00;
      host_pps_wdata <= 32'd0;
      regs_pps_period_q <= 32'd0;
      regs_pps_width_q <= 32'd0;
      regs_pps_enable_q <= 1'b0;
      regs_sample_hi_q <= 32'd0;
      regs_cycle_hi_q <= 32'd0;
      regs_tmark_hi_q <= 32'd0;
      host_cond_ctrl_wr <= {MAX_INPUTS{1'b0}};
      regs_mcode_addr_q <= {MCODE_ADDR_W{1'b0}};
      regs_mcode_wr_hi_q <= 32'd0;
      regs_mcode_rd_hi_q <= 32'd0;
      regs_scode_addr_q <= {SCODE_ADDR_W{1'b0}};
      regs_scode_wr_hi_q <= 32'd0;
      regs_scode_rd_hi_q <= 32'd0;
      regs_dbg_ch_q <= 6'd0;
      regs_dbg_word_q <= 8'd0;
      regs_q_enable_q <= 3'd0;
      host_q_clear <= 3'd0;
      for (index = 0; index < COND_BLOCKS; index = index + 1) begin
        regs_cond_ctrl_q[index] <= 32'd0;
        regs_nco_rate_q[index]  <= 32'd0;
        regs_hist_addr_q[index] <= {HIST_ADDR_W{1'b0}};
      end
      for (index = 0; index < 3; index = index + 1) begin
        regs_q_base_q[index] <= 32'd0;
        regs_q_size_q[index] <= 22'd0;
        regs_q_read_idx_q[index] <= 22'd0;
      end
    end else begin
      regs_int_clear_q <= 1'b0;
      host_epoch_arm <= 1'b0;
      host_pps_next_wr <= 2'b00;
      host_cond_ctrl_wr <= {MAX_INPUTS{1'b0}};
      host_q_clear <= 3'd0;

      // Global, time base and window registers
      if (regs_write_global) begin
        case (regs_word_addr)
          REG_SCRATCH[15:2]: regs_scratch_q <= regs_write_merged;
          REG_INT_STATUS[15:2]: begin
            regs_int_clear_q <= 1'b1;
            regs_int_clear_bits_q <= acc_wdata & regs_byte_mask;
          end
          REG_INT_ENABLE[15:2]:
          regs_int_enable_q <= regs_write_merged & {{(32 - INT_BITS) {1'b0}}, INT_MASK};
          REG_EPOCH_START_LO[15:2]: regs_epoch_start_q[31:0] <= regs_write_merged;
          REG_EPOCH_START_HI[15:2]: regs_epoch_start_q[63:32] <= regs_write_merged;
          REG_EPOCH_PERIOD[15:2]: regs_epoch_period_q <= regs_write_merged;
          REG_EPOCH_CTRL[15:2]: begin
            regs_epoch_enable_q <= regs_write_merged[0];
            host_epoch_arm <= 1'b1;
          end
          REG_PPS_NEXT_LO[15:2]: begin
            host_pps_next_wr <= 2'b01;
            host_pps_wdata   <= regs_write_merged;
          end
          REG_PPS_NEXT_HI[15:2]: begin
            host_pps_next_wr <= 2'b10;
            host_pps_wdata   <= regs_write_merged;
          end
          REG_PPS_PERIOD[15:2]: regs_pps_period_q <= regs_write_merged;
          REG_PPS_WIDTH[15:2]: regs_pps_width_q <= regs_write_merged;
          REG_PPS_CTRL[15:2]: regs_pps_enable_q <= regs_write_merged[0];
          REG_MCODE_ADDR[15:2]: regs_mcode_addr_q <= regs_write_merged[MCODE_ADDR_W-1:0];
          REG_MCODE_DATA_HI[15:2]: regs_mcode_wr_hi_q <= acc_wdata;
          REG_SCODE_ADDR[15:2]: regs_scode_addr_q <= regs_write_merged[SCODE_ADDR_W-1:0];
          REG_SCODE_DATA_HI[15:2]: regs_scode_wr_hi_q <= acc_wdata;
          REG_LOOP_DBG_ADDR[15:2]: begin
            regs_dbg_ch_q   <= regs_write_merged[DBG_CH_LSB+:6];
            regs_dbg_word_q <= regs_write_merged[DBG_WORD_LSB+:8];
          end
          default: ;
        endcase
      end

      // Read side effects
      if (seq_local_read && !regs_in_cond && !regs_in_queue) begin
        case (regs_word_addr)
          REG_SAMPLE_LO[15:2]: regs_sample_hi_q <= seq_capture_q;
          REG_CYCLE_LO[15:2]: regs_cycle_hi_q <= seq_capture_q;
          REG_TMARK_LO[15:2]: regs_tmark_hi_q <= seq_capture_q;
          REG_MCODE_DATA_HI[15:2]: regs_mcode_addr_q <= regs_mcode_addr_q + 1'b1;
          REG_SCODE_DATA_HI[15:2]: regs_scode_addr_q <= regs_scode_addr_q + 1'b1;
          default: ;
        endcase
      end

      // Code RAM window completion
      if (seq_mc_done) begin
        if (acc_write) begin
          regs_mcode_addr_q <= regs_mcode_addr_q + 1'b1;
        end else begin
          regs_mcode_rd_hi_q <= host_mc_rdata_hi;
        end
      end
      if (seq_sc_done) begin
        if (acc_write) begin
          regs_scode_addr_q <= regs_scode_addr_q + 1'b1;
        end else begin
          regs_scode_rd_hi_q <= host_sc_rdata_hi;
        end
      end

      // Conditioning
      if (seq_local_write && regs_in_cond) begin
        case (regs_cond_off)
          COND_CTRL: begin
            regs_cond_ctrl_q[regs_cond_sel]  <= regs_write_merged & COND_CTRL_MASK;
            host_cond_ctrl_wr[regs_cond_sel] <= 1'b1;
          end
          COND_NCO_RATE: regs_nco_rate_q[regs_cond_sel] <= regs_write_merged;
          COND_HIST_ADDR: regs_hist_addr_q[regs_cond_sel] <= regs_write_merged[HIST_ADDR_W-1:0];
          default: ;
        endcase
      end

      // Queues
      if (seq_local_write && regs_in_queue) begin
        case (regs_queue_off)
          Q_RING_BASE: regs_q_base_q[regs_queue_sel] <= {regs_write_merged[31:3], 3'd0};
          Q_RING_SIZE: regs_q_size_q[regs_queue_sel] <= regs_write_merged[RING_IDX_W-1:3];
          Q_READ_IDX: regs_q_read_idx_q[regs_queue_sel] <= regs_write_merged[RING_IDX_W-1:3];
          Q_CTRL: begin
            regs_q_enable_q[regs_queue_sel] <= regs_write_merged[QCTRL_ENABLE];
            host_q_clear[regs_queue_sel] <= acc_wstrb[0] && acc_wdata[QCTRL_CLEAR];
          end
          default: ;
        endcase
      end
    end
  end

  // Outputs to the units
  assign host_epoch_start  = regs_epoch_start_q;
  assign host_epoch_period = regs_epoch_period_q;
  assign host_epoch_enable = regs_epoch_enable_q;
  assign host_pps_period   = regs_pps_period_q;
  assign host_pps_width    = regs_pps_width_q;
  assign host_pps_enable   = regs_pps_enable_q;

  genvar unit;
  generate
    for (unit = 0; unit < MAX_INPUTS; unit = unit + 1) begin : g_cond
      if (unit < NUM_INPUTS) begin : g_present
        assign host_cond_ctrl[AXIL_DATA_W*unit+:AXIL_DATA_W] = regs_cond_ctrl_q[unit];
        assign host_nco_rate[COND_NCO_W*unit+:COND_NCO_W] = regs_nco_rate_q[unit];
        assign host_hist_addr[HIST_ADDR_W*unit+:HIST_ADDR_W] = regs_hist_addr_q[unit];
      end else begin : g_absent
        assign host_cond_ctrl[AXIL_DATA_W*unit+:AXIL_DATA_W] = {AXIL_DATA_W{1'b0}};
        assign host_nco_rate[COND_NCO_W*unit+:COND_NCO_W] = {COND_NCO_W{1'b0}};
        assign host_hist_addr[HIST_ADDR_W*unit+:HIST_ADDR_W] = {HIST_ADDR_W{1'b0}};
      end
    end
    for (unit = 0; unit < 3; unit = unit + 1) begin : g_queue
      assign regs_q_base_pad[unit] = regs_q_base_q[unit];
      assign regs_q_size_pad[unit] = regs_q_size_q[unit];
      assign regs_q_read_idx_pad[unit] = regs_q_read_idx_q[unit];
      assign host_q_base[32*unit+:32] = regs_q_base_q[unit];
      assign host_q_size[32*unit+:32] = {7'd0, regs_q_size_q[unit], 3'd0};
      assign host_q_read_idx[32*unit+:32] = {7'd0, regs_q_read_idx_q[unit], 3'd0};
    end
  endgenerate

  assign host_q_enable = regs_q_enable_q;

  // The low address bits select no byte
  wire regs_unused_addr = ^acc_addr[1:0];

endmodule
