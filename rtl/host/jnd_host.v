// Host interface: the AXI4-Lite register file, the channel, code RAM, profile
// and loop debug windows, and the interrupt controller. One access is served
// at a time. The cycle that starts it classifies the address and captures the
// read value of every local register, the next cycle applies local writes, and
// accesses that belong to another unit wait there for that unit's answer.
module jnd_host #(
    parameter integer NUM_ENGINES = 8,
    parameter integer NOTCH_EN = 1,
    parameter integer CODELESS_EN = 1,
    parameter integer ACQ_LOG2N_MAX = 15
) (
    input wire clk,
    input wire rst_n,

    // AXI4-Lite slave
    input  wire [15:0] s_axil_awaddr,
    input  wire [ 2:0] s_axil_awprot,
    input  wire        s_axil_awvalid,
    output wire        s_axil_awready,
    input  wire [31:0] s_axil_wdata,
    input  wire [ 3:0] s_axil_wstrb,
    input  wire        s_axil_wvalid,
    output wire        s_axil_wready,
    output wire [ 1:0] s_axil_bresp,
    output wire        s_axil_bvalid,
    input  wire        s_axil_bready,
    input  wire [15:0] s_axil_araddr,
    input  wire [ 2:0] s_axil_arprot,
    input  wire        s_axil_arvalid,
    output wire        s_axil_arready,
    output wire [31:0] s_axil_rdata,
    output wire [ 1:0] s_axil_rresp,
    output wire        s_axil_rvalid,
    input  wire        s_axil_rready,

    output wire [3:0] irq,

    // Time base
    output wire [63:0] host_epoch_start,
    output wire [31:0] host_epoch_period,
    output wire        host_epoch_enable,
    output reg         host_epoch_arm,
    output reg  [ 1:0] host_pps_next_wr,
    output reg  [31:0] host_pps_wdata,
    output wire [31:0] host_pps_period,
    output wire [31:0] host_pps_width,
    output wire        host_pps_enable,
    input  wire [63:0] tb_sample_count,
    input  wire [63:0] tb_cycle_count,
    input  wire [63:0] tb_tmark_cycle,
    input  wire [31:0] tb_tmark_count,
    input  wire        tb_tmark_event,
    input  wire [63:0] tb_pps_next,

    // Conditioning, element k of each vector for input k
    output wire [127:0] host_cond_ctrl,
    output reg  [  3:0] host_cond_ctrl_wr,
    output wire [127:0] host_nco_rate,
    output wire [ 19:0] host_hist_addr,
    input  wire [ 11:0] cond_strobe_phase,
    input  wire [  3:0] cond_strobe_seen,
    input  wire [ 63:0] cond_miss_count,
    input  wire [ 63:0] cond_double_count,
    input  wire [ 95:0] cond_dc_i,
    input  wire [ 95:0] cond_dc_q,
    input  wire [127:0] cond_agc_sum_i,
    input  wire [127:0] cond_agc_sum_q,
    input  wire [127:0] cond_agc_seq,
    input  wire [127:0] cond_hist_data,
    input  wire [  3:0] cond_ev_phase,
    input  wire [  3:0] cond_ev_miss,
    input  wire [  3:0] cond_ev_double,

    // Engines
    output reg                    ctx_wr_valid,
    output reg  [            5:0] ctx_wr_ch,
    output reg  [            4:0] ctx_wr_word,
    output reg  [           31:0] ctx_wr_data,
    input  wire                   eng_ctx_wr_done,
    input  wire                   eng_ctx_wr_refused,
    output reg                    ctx_rd_valid,
    output reg  [            5:0] ctx_rd_ch,
    output reg  [            4:0] ctx_rd_word,
    input  wire                   eng_ctx_rd_done,
    input  wire [           31:0] eng_ctx_rd_data,
    output reg                    cmd_valid,
    output reg  [            5:0] cmd_ch,
    output reg  [            2:0] cmd_op,
    input  wire                   eng_cmd_done,
    input  wire                   eng_cmd_refused,
    input  wire [NUM_ENGINES-1:0] eng_late,
    input  wire [NUM_ENGINES-1:0] eng_stale,
    input  wire [NUM_ENGINES-1:0] eng_sat,

    // Code RAMs
    output reg         host_mc_valid,
    output reg         host_mc_write,
    output reg  [ 9:0] host_mc_addr,
    output reg  [63:0] host_mc_wdata,
    input  wire        host_mc_ready,
    input  wire        host_mc_rsp_valid,
    input  wire [63:0] host_mc_rdata,
    output reg         host_sc_valid,
    output reg         host_sc_write,
    output reg  [ 6:0] host_sc_addr,
    output reg  [63:0] host_sc_wdata,
    input  wire        host_sc_ready,
    input  wire        host_sc_rsp_valid,
    input  wire [63:0] host_sc_rdata,

    // Loop
    output reg         prof_wr_valid,
    output reg  [ 6:0] prof_addr,
    output reg  [31:0] prof_wdata,
    input  wire [31:0] prof_rdata,
    output reg         dbg_rd_valid,
    output reg  [ 5:0] dbg_rd_ch,
    output reg  [ 7:0] dbg_rd_word,
    input  wire        dbg_rd_done,
    input  wire [31:0] dbg_rd_data,
    input  wire        loop_lock_loss,
    input  wire [ 5:0] loop_lock_loss_ch,

    // Measurement
    input wire meas_drop,

    // DMA
    output wire [95:0] host_q_base,
    output wire [95:0] host_q_size,
    output wire [95:0] host_q_read_idx,
    output wire [ 2:0] host_q_enable,
    output reg  [ 2:0] host_q_clear,
    input  wire [95:0] dma_q_write_idx,
    input  wire [ 2:0] dma_q_halted,
    input  wire [ 5:0] dma_q_bresp,
    input  wire [95:0] dma_q_drop_count,
    input  wire [ 2:0] dma_q_done,
    input  wire        dma_q_full_event,
    input  wire        dma_axi_error
);

  `include "jnd_defs.vh"
  `include "jnd_regs.vh"

  // Access kinds
  localparam [3:0] K_REG = 4'd0;
  localparam [3:0] K_ERR = 4'd1;
  localparam [3:0] K_CTX_WR = 4'd2;
  localparam [3:0] K_CTX_RD = 4'd3;
  localparam [3:0] K_CMD = 4'd4;
  localparam [3:0] K_CMD_BAD = 4'd5;
  localparam [3:0] K_MC = 4'd6;
  localparam [3:0] K_SC = 4'd7;
  localparam [3:0] K_PROF = 4'd8;
  localparam [3:0] K_DBG = 4'd9;

  // Sequencer states
  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_EXEC = 2'd1;
  localparam [1:0] ST_WAIT = 2'd2;

  localparam integer TIMEOUT_W = 8;
  localparam integer CH_COUNT = 8 * NUM_ENGINES;
  localparam [6:0] CH_LIMIT = CH_COUNT[6:0];
  // The notch and the codeless monitor are not in the RTL yet, so every build
  // reports them absent whatever its parameters ask for.
  localparam integer NOTCH_BUILT = 0;
  localparam integer CODELESS_BUILT = 0;
  localparam integer CAPS_INT = (NUM_ENGINES << CAPS_ENGINES_LSB) +
      ((NOTCH_EN != 0 && NOTCH_BUILT != 0) ? (1 << CAPS_NOTCH) : 0) +
      ((CODELESS_EN != 0 && CODELESS_BUILT != 0) ? (1 << CAPS_CODELESS) : 0) +
      (1 << CAPS_LOOP) + (1 << CAPS_DMA) + ((ACQ_LOG2N_MAX - CAPS_ACQ_LOG2N_BASE) << CAPS_ACQ_LOG2N_LSB);
  localparam [31:0] CAPS_VALUE = CAPS_INT;
  localparam integer FE_DELAY_INT = (FE_DELAY << FED_FE_DELAY_LSB) + (UPDATE_DELAY << FED_UPDATE_DELAY_LSB) +
      (START_LEAD << FED_START_LEAD_LSB);
  localparam [31:0] FE_DELAY_VALUE = FE_DELAY_INT;

  // AXI4-Lite front end
  wire        acc_start;
  wire        acc_write;
  wire [15:0] acc_addr;
  wire [31:0] acc_wdata;
  wire [ 3:0] acc_wstrb;
  reg         acc_done;
  reg         acc_error;
  reg  [31:0] acc_rdata;

  jnd_host_axil u_axil (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .acc_start     (acc_start),
      .acc_write     (acc_write),
      .acc_addr      (acc_addr),
      .acc_wdata     (acc_wdata),
      .acc_wstrb     (acc_wstrb),
      .acc_done      (acc_done),
      .acc_error     (acc_error),
      .acc_rdata     (acc_rdata)
  );

  // Register storage
  reg  [ 31:0] scratch_q;
  reg  [ 31:0] int_enable_q;
  reg  [ 63:0] epoch_start_q;
  reg  [ 31:0] epoch_period_q;
  reg          epoch_enable_q;
  reg  [ 31:0] pps_period_q;
  reg  [ 31:0] pps_width_q;
  reg          pps_enable_q;
  reg  [ 31:0] sample_hi_q;
  reg  [ 31:0] cycle_hi_q;
  reg  [ 31:0] tmark_hi_q;
  reg  [ 31:0] cond_ctrl_q                                [0:3];
  reg  [ 31:0] nco_rate_q                                 [0:3];
  reg  [  4:0] hist_addr_q                                [0:3];
  reg  [  9:0] mcode_addr_q;
  reg  [ 31:0] mcode_wr_hi_q;
  reg  [ 31:0] mcode_rd_hi_q;
  reg  [  6:0] scode_addr_q;
  reg  [ 31:0] scode_wr_hi_q;
  reg  [ 31:0] scode_rd_hi_q;
  reg  [  5:0] dbg_ch_q;
  reg  [  7:0] dbg_word_q;
  reg  [ 31:0] q_base_q                                   [0:2];
  reg  [ 21:0] q_size_q                                   [0:2];
  reg  [ 21:0] q_read_idx_q                               [0:2];
  reg  [  2:0] q_enable_q;

  // Queue fields padded to four entries, so that the two-bit queue number of
  // the unmapped fourth block reads zeros
  wire [ 31:0] q_base_pad                                 [0:3];
  wire [ 21:0] q_size_pad                                 [0:3];
  wire [ 21:0] q_read_idx_pad                             [0:3];
  wire [  3:0] q_enable_pad = {1'b0, q_enable_q};
  wire [127:0] write_idx_pad = {32'd0, dma_q_write_idx};
  wire [  3:0] halted_pad = {1'b0, dma_q_halted};
  wire [  7:0] bresp_pad = {2'b00, dma_q_bresp};
  wire [127:0] drop_count_pad = {32'd0, dma_q_drop_count};

  assign q_base_pad[3] = 32'd0;
  assign q_size_pad[3] = 22'd0;
  assign q_read_idx_pad[3] = 22'd0;

  // Events and counters
  reg         cmd_refused_pulse;
  reg         int_clear_pulse;
  reg  [31:0] int_clear_bits_q;
  wire [31:0] int_status;
  wire [31:0] late_count;
  wire [31:0] stale_count;
  wire [31:0] refused_count;
  wire [31:0] epoch_drop_count;
  wire [31:0] lock_loss_count;
  wire [ 5:0] lock_loss_channel;

  jnd_host_events #(
      .NUM_ENGINES(NUM_ENGINES)
  ) u_events (
      .clk              (clk),
      .rst_n            (rst_n),
      .eng_late         (eng_late),
      .eng_stale        (eng_stale),
      .eng_sat          (eng_sat),
      .meas_drop        (meas_drop),
      .loop_lock_loss   (loop_lock_loss),
      .loop_lock_loss_ch(loop_lock_loss_ch),
      .cond_ev_phase    (cond_ev_phase),
      .cond_ev_miss     (cond_ev_miss),
      .cond_ev_double   (cond_ev_double),
      .tb_tmark_event   (tb_tmark_event),
      .dma_q_done       (dma_q_done),
      .dma_q_full_event (dma_q_full_event),
      .dma_axi_error    (dma_axi_error),
      .cmd_refused      (cmd_refused_pulse),
      .int_clear        (int_clear_pulse),
      .int_clear_bits   (int_clear_bits_q),
      .int_enable       (int_enable_q),
      .int_status       (int_status),
      .late_count       (late_count),
      .stale_count      (stale_count),
      .refused_count    (refused_count),
      .epoch_drop_count (epoch_drop_count),
      .lock_loss_count  (lock_loss_count),
      .lock_loss_channel(lock_loss_channel),
      .irq              (irq)
  );

  // Address fields
  wire [13:0] word_addr = acc_addr[15:2];
  wire full_write = (acc_wstrb == 4'hF);
  wire [31:0] byte_mask = {
    {8{acc_wstrb[3]}}, {8{acc_wstrb[2]}}, {8{acc_wstrb[1]}}, {8{acc_wstrb[0]}}
  };
  wire in_cond = (acc_addr[15:8] == 8'h02);
  wire [1:0] cond_sel = acc_addr[7:6];
  wire [5:0] cond_off = {acc_addr[5:2], 2'b00};
  wire in_queue = (acc_addr[15:7] == 9'h00A) && (acc_addr[6:5] != 2'd3);
  wire [1:0] queue_sel = acc_addr[6:5];
  wire [4:0] queue_off = {acc_addr[4:2], 2'b00};
  wire in_prof = (acc_addr[15:9] == 7'h06);
  wire in_channel = (acc_addr[15:13] == 3'b001);
  wire [5:0] channel = acc_addr[12:7];
  wire [4:0] ctx_word = acc_addr[6:2];
  wire channel_exists = ({1'b0, channel} < CH_LIMIT);
  wire ctx_shadow_word = (ctx_word <= CTX_RESTART_LAST[4:0]);
  wire ctx_status_word = (ctx_word >= CTX_STATE[4:0]) && (ctx_word <= CTX_STATUS[4:0]);
  wire [5:0] cmd_channel = acc_wdata[CMD_CH_LSB+:CHANNEL_W];
  wire [2:0] cmd_opcode = acc_wdata[CMD_OP_LSB+:CMD_W];
  wire cmd_channel_exists = ({1'b0, cmd_channel} < CH_LIMIT);
  wire cmd_opcode_known = (cmd_opcode >= CMD_START) && (cmd_opcode <= CMD_RESTART);

  function automatic [31:0] merge;
    input [31:0] old_value;
    input [31:0] new_value;
    input [31:0] mask;
    begin
      merge = (old_value & ~mask) | (new_value & mask);
    end
  endfunction

  // Classification and read values, in the cycle the access starts
  reg [ 3:0] dec_kind;
  reg [31:0] dec_rdata;
  reg [31:0] dec_capture;

  always @(*) begin
    dec_kind = K_ERR;
    dec_rdata = 32'd0;
    dec_capture = 32'd0;

    if (in_channel) begin
      if (!channel_exists) begin
        dec_kind = K_ERR;
      end else if (acc_write) begin
        dec_kind = (ctx_shadow_word && full_write) ? K_CTX_WR : K_ERR;
      end else begin
        dec_kind = (ctx_shadow_word || ctx_status_word) ? K_CTX_RD : K_ERR;
      end
    end else if (in_prof) begin
      dec_kind = K_PROF;
    end else if (in_cond) begin
      dec_kind = acc_write ? K_ERR : K_REG;
      case (cond_off)
        COND_CTRL: begin
          dec_kind  = K_REG;
          dec_rdata = cond_ctrl_q[cond_sel];
        end
        COND_NCO_RATE: begin
          dec_kind  = K_REG;
          dec_rdata = nco_rate_q[cond_sel];
        end
        COND_STROBE: begin
          dec_rdata[2:0] = cond_strobe_phase[3*cond_sel+:3];
          dec_rdata[STROBE_SEEN] = cond_strobe_seen[cond_sel];
        end
        COND_MISS_COUNT: dec_rdata[15:0] = cond_miss_count[16*cond_sel+:16];
        COND_DOUBLE_COUNT: dec_rdata[15:0] = cond_double_count[16*cond_sel+:16];
        COND_DC_I: dec_rdata = {{8{cond_dc_i[24*cond_sel+23]}}, cond_dc_i[24*cond_sel+:24]};
        COND_DC_Q: dec_rdata = {{8{cond_dc_q[24*cond_sel+23]}}, cond_dc_q[24*cond_sel+:24]};
        COND_AGC_SUM_I: dec_rdata = cond_agc_sum_i[32*cond_sel+:32];
        COND_AGC_SUM_Q: dec_rdata = cond_agc_sum_q[32*cond_sel+:32];
        COND_AGC_SEQ: dec_rdata = cond_agc_seq[32*cond_sel+:32];
        COND_HIST_ADDR: begin
          dec_kind = K_REG;
          dec_rdata[4:0] = hist_addr_q[cond_sel];
        end
        COND_HIST_DATA: dec_rdata = cond_hist_data[32*cond_sel+:32];
        default: dec_kind = K_ERR;
      endcase
    end else if (in_queue) begin
      dec_kind = K_REG;
      case (queue_off)
        Q_RING_BASE: begin
          dec_rdata = q_base_pad[queue_sel];
          if (acc_write && q_enable_pad[queue_sel]) dec_kind = K_ERR;
        end
        Q_RING_SIZE: begin
          dec_rdata = {7'd0, q_size_pad[queue_sel], 3'd0};
          if (acc_write && q_enable_pad[queue_sel]) dec_kind = K_ERR;
        end
        Q_READ_IDX: dec_rdata = {7'd0, q_read_idx_pad[queue_sel], 3'd0};
        Q_WRITE_IDX: begin
          dec_rdata = write_idx_pad[32*queue_sel+:32];
          if (acc_write) dec_kind = K_ERR;
        end
        Q_CTRL: dec_rdata[QCTRL_ENABLE] = q_enable_pad[queue_sel];
        Q_STATUS: begin
          dec_rdata[QSTAT_HALTED] = halted_pad[queue_sel];
          dec_rdata[QSTAT_BRESP_LSB+:2] = bresp_pad[2*queue_sel+:2];
          if (acc_write) dec_kind = K_ERR;
        end
        Q_DROP_COUNT: begin
          dec_rdata = drop_count_pad[32*queue_sel+:32];
          if (acc_write) dec_kind = K_ERR;
        end
        default: dec_kind = K_ERR;
      endcase
    end else begin
      dec_kind = acc_write ? K_ERR : K_REG;
      case (word_addr)
        REG_ID[15:2]: dec_rdata = ID_VALUE;
        REG_VERSION[15:2]: dec_rdata = VERSION_VALUE;
        REG_CAPS[15:2]: dec_rdata = CAPS_VALUE;
        REG_SCRATCH[15:2]: begin
          dec_kind  = K_REG;
          dec_rdata = scratch_q;
        end
        REG_FE_DELAY[15:2]: dec_rdata = FE_DELAY_VALUE;
        REG_INT_STATUS[15:2]: begin
          dec_kind  = K_REG;
          dec_rdata = int_status;
        end
        REG_INT_ENABLE[15:2]: begin
          dec_kind  = K_REG;
          dec_rdata = int_enable_q;
        end
        REG_LATE_COUNT[15:2]: dec_rdata = late_count;
        REG_STALE_COUNT[15:2]: dec_rdata = stale_count;
        REG_REFUSED_COUNT[15:2]: dec_rdata = refused_count;
        REG_EPOCH_DROP_COUNT[15:2]: dec_rdata = epoch_drop_count;
        REG_LOCK_LOSS_COUNT[15:2]: dec_rdata = lock_loss_count;
        REG_LOCK_LOSS_CHANNEL[15:2]: dec_rdata[5:0] = lock_loss_channel;
        REG_CH_CMD[15:2]: begin
          if (!acc_write) begin
            dec_kind = K_REG;
          end else if (!full_write) begin
            dec_kind = K_ERR;
          end else if (!cmd_channel_exists || !cmd_opcode_known) begin
            dec_kind = K_CMD_BAD;
          end else begin
            dec_kind = K_CMD;
          end
        end
        REG_SAMPLE_LO[15:2]: begin
          dec_rdata   = tb_sample_count[31:0];
          dec_capture = tb_sample_count[63:32];
        end
        REG_SAMPLE_HI[15:2]: dec_rdata = sample_hi_q;
        REG_CYCLE_LO[15:2]: begin
          dec_rdata   = tb_cycle_count[31:0];
          dec_capture = tb_cycle_count[63:32];
        end
        REG_CYCLE_HI[15:2]: dec_rdata = cycle_hi_q;
        REG_EPOCH_START_LO[15:2]: begin
          dec_kind  = K_REG;
          dec_rdata = epoch_start_q[31:0];
        end
        REG_EPOCH_START_HI[15:2]: begin
          dec_kind  = K_REG;
          dec_rdata = epoch_start_q[63:32];
        end
        REG_EPOCH_PERIOD[15:2]: begin
          dec_kind  = K_REG;
          dec_rdata = epoch_period_q;
        end
        REG_EPOCH_CTRL[15:2]: begin
          dec_kind = K_REG;
          dec_rdata[0] = epoch_enable_q;
        end
        REG_PPS_NEXT_LO[15:2]: begin
          dec_kind  = K_REG;
          dec_rdata = tb_pps_next[31:0];
        end
        REG_PPS_NEXT_HI[15:2]: begin
          dec_kind  = K_REG;
          dec_rdata = tb_pps_next[63:32];
        end
        REG_PPS_PERIOD[15:2]: begin
          dec_kind  = K_REG;
          dec_rdata = pps_period_q;
        end
        REG_PPS_WIDTH[15:2]: begin
          dec_kind  = K_REG;
          dec_rdata = pps_width_q;
        end
        REG_PPS_CTRL[15:2]: begin
          dec_kind = K_REG;
          dec_rdata[0] = pps_enable_q;
        end
        REG_TMARK_LO[15:2]: begin
          dec_rdata   = tb_tmark_cycle[31:0];
          dec_capture = tb_tmark_cycle[63:32];
        end
        REG_TMARK_HI[15:2]: dec_rdata = tmark_hi_q;
        REG_TMARK_COUNT[15:2]: dec_rdata = tb_tmark_count;
        REG_MCODE_ADDR[15:2]: begin
          dec_kind = K_REG;
          dec_rdata[9:0] = mcode_addr_q;
        end
        REG_MCODE_DATA_LO[15:2]: dec_kind = (acc_write && !full_write) ? K_ERR : K_MC;
        REG_MCODE_DATA_HI[15:2]: begin
          dec_kind  = (acc_write && !full_write) ? K_ERR : K_REG;
          dec_rdata = mcode_rd_hi_q;
        end
        REG_SCODE_ADDR[15:2]: begin
          dec_kind = K_REG;
          dec_rdata[6:0] = scode_addr_q;
        end
        REG_SCODE_DATA_LO[15:2]: dec_kind = (acc_write && !full_write) ? K_ERR : K_SC;
        REG_SCODE_DATA_HI[15:2]: begin
          dec_kind  = (acc_write && !full_write) ? K_ERR : K_REG;
          dec_rdata = scode_rd_hi_q;
        end
        REG_LOOP_DBG_ADDR[15:2]: begin
          dec_kind = K_REG;
          dec_rdata[DBG_CH_LSB+:6] = dbg_ch_q;
          dec_rdata[DBG_WORD_LSB+:8] = dbg_word_q;
        end
        REG_LOOP_DBG_DATA[15:2]: dec_kind = acc_write ? K_ERR : K_DBG;
        default: dec_kind = K_ERR;
      endcase
    end
  end

  // Sequencer
  reg  [          1:0] state;
  reg  [          3:0] kind_q;
  reg  [         31:0] rdata_q;
  reg  [         31:0] capture_q;
  reg  [TIMEOUT_W-1:0] wait_count;
  reg                  ram_granted;
  wire                 timed_out = (wait_count == {TIMEOUT_W{1'b1}});

  // Local write strobes, valid in the execute cycle
  wire                 exec_write = (state == ST_EXEC) && acc_write && (kind_q == K_REG);
  wire                 exec_read = (state == ST_EXEC) && !acc_write && (kind_q == K_REG);
  wire [         31:0] write_merged = merge(rdata_q, acc_wdata, byte_mask);

  // Unit answers
  reg                  unit_done;
  reg                  unit_error;
  reg  [         31:0] unit_rdata;

  always @(*) begin
    unit_done  = 1'b0;
    unit_error = 1'b0;
    unit_rdata = 32'd0;
    case (kind_q)
      K_CTX_WR: begin
        unit_done  = eng_ctx_wr_done;
        unit_error = eng_ctx_wr_refused;
      end
      K_CTX_RD: begin
        unit_done  = eng_ctx_rd_done;
        unit_rdata = eng_ctx_rd_data;
      end
      K_CMD: begin
        unit_done  = eng_cmd_done;
        unit_error = eng_cmd_refused;
      end
      K_MC: begin
        unit_done  = acc_write ? (host_mc_valid && host_mc_ready) : (ram_granted && host_mc_rsp_valid);
        unit_rdata = host_mc_rdata[31:0];
      end
      K_SC: begin
        unit_done  = acc_write ? (host_sc_valid && host_sc_ready) : (ram_granted && host_sc_rsp_valid);
        unit_rdata = host_sc_rdata[31:0];
      end
      K_DBG: begin
        unit_done  = dbg_rd_done;
        unit_rdata = dbg_rd_data;
      end
      default: begin
        unit_done  = 1'b0;
        unit_error = 1'b0;
      end
    endcase
  end

  // Completion toward the front end
  always @(*) begin
    acc_done  = 1'b0;
    acc_error = 1'b0;
    acc_rdata = 32'd0;
    if (state == ST_EXEC) begin
      case (kind_q)
        K_REG: begin
          acc_done  = 1'b1;
          acc_rdata = acc_write ? 32'd0 : rdata_q;
        end
        K_ERR, K_CMD_BAD: begin
          acc_done  = 1'b1;
          acc_error = 1'b1;
        end
        K_PROF: begin
          acc_done  = 1'b1;
          acc_rdata = acc_write ? 32'd0 : prof_rdata;
        end
        default: acc_done = 1'b0;
      endcase
    end else if (state == ST_WAIT) begin
      if (unit_done) begin
        acc_done  = 1'b1;
        acc_error = unit_error;
        acc_rdata = acc_write ? 32'd0 : unit_rdata;
      end else if (timed_out) begin
        acc_done  = 1'b1;
        acc_error = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      kind_q <= K_ERR;
      rdata_q <= 32'd0;
      capture_q <= 32'd0;
      wait_count <= {TIMEOUT_W{1'b0}};
      ram_granted <= 1'b0;
    end else begin
      case (state)
        ST_IDLE: begin
          if (acc_start) begin
            state <= ST_EXEC;
            kind_q <= dec_kind;
            rdata_q <= dec_rdata;
            capture_q <= dec_capture;
          end
        end
        ST_EXEC: begin
          wait_count <= {TIMEOUT_W{1'b0}};
          ram_granted <= 1'b0;
          state <= acc_done ? ST_IDLE : ST_WAIT;
        end
        default: begin
          wait_count <= wait_count + {{(TIMEOUT_W - 1) {1'b0}}, 1'b1};
          if ((host_mc_valid && host_mc_ready) || (host_sc_valid && host_sc_ready)) begin
            ram_granted <= 1'b1;
          end
          if (acc_done) begin
            state <= ST_IDLE;
          end
        end
      endcase
    end
  end

  // Unit requests
  wire exec_unit = (state == ST_EXEC);
  wire ram_abort = (state == ST_WAIT) && timed_out;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_wr_valid <= 1'b0;
      ctx_wr_ch <= 6'd0;
      ctx_wr_word <= 5'd0;
      ctx_wr_data <= 32'd0;
      ctx_rd_valid <= 1'b0;
      ctx_rd_ch <= 6'd0;
      ctx_rd_word <= 5'd0;
      cmd_valid <= 1'b0;
      cmd_ch <= 6'd0;
      cmd_op <= CMD_NONE;
      cmd_refused_pulse <= 1'b0;
      host_mc_valid <= 1'b0;
      host_mc_write <= 1'b0;
      host_mc_addr <= 10'd0;
      host_mc_wdata <= 64'd0;
      host_sc_valid <= 1'b0;
      host_sc_write <= 1'b0;
      host_sc_addr <= 7'd0;
      host_sc_wdata <= 64'd0;
      prof_wr_valid <= 1'b0;
      prof_addr <= 7'd0;
      prof_wdata <= 32'd0;
      dbg_rd_valid <= 1'b0;
      dbg_rd_ch <= 6'd0;
      dbg_rd_word <= 8'd0;
    end else begin
      ctx_wr_valid <= 1'b0;
      ctx_rd_valid <= 1'b0;
      cmd_valid <= 1'b0;
      cmd_refused_pulse <= 1'b0;
      prof_wr_valid <= 1'b0;
      dbg_rd_valid <= 1'b0;

      if (state == ST_IDLE && acc_start) begin
        prof_addr <= acc_addr[8:2];
      end

      if (exec_unit) begin
        case (kind_q)
          K_CTX_WR: begin
            ctx_wr_valid <= 1'b1;
            ctx_wr_ch <= channel;
            ctx_wr_word <= ctx_word;
            ctx_wr_data <= acc_wdata;
          end
          K_CTX_RD: begin
            ctx_rd_valid <= 1'b1;
            ctx_rd_ch <= channel;
            ctx_rd_word <= ctx_word;
          end
          K_CMD: begin
            cmd_valid <= 1'b1;
            cmd_ch <= cmd_channel;
            cmd_op <= cmd_opcode;
          end
          K_CMD_BAD: cmd_refused_pulse <= 1'b1;
          K_MC: begin
            host_mc_valid <= 1'b1;
            host_mc_write <= acc_write;
            host_mc_addr  <= mcode_addr_q;
            host_mc_wdata <= {mcode_wr_hi_q, acc_wdata};
          end
          K_SC: begin
            host_sc_valid <= 1'b1;
            host_sc_write <= acc_write;
            host_sc_addr  <= scode_addr_q;
            host_sc_wdata <= {scode_wr_hi_q, acc_wdata};
          end
          K_PROF: begin
            prof_wr_valid <= acc_write;
            prof_wdata <= merge(prof_rdata, acc_wdata, byte_mask);
          end
          K_DBG: begin
            dbg_rd_valid <= 1'b1;
            dbg_rd_ch <= dbg_ch_q;
            dbg_rd_word <= dbg_word_q;
          end
          default: begin
            cmd_refused_pulse <= 1'b0;
          end
        endcase
      end

      if (state == ST_WAIT && kind_q == K_CMD && eng_cmd_done && eng_cmd_refused) begin
        cmd_refused_pulse <= 1'b1;
      end
      if ((host_mc_valid && host_mc_ready) || ram_abort) begin
        host_mc_valid <= 1'b0;
      end
      if ((host_sc_valid && host_sc_ready) || ram_abort) begin
        host_sc_valid <= 1'b0;
      end
    end
  end

  // Local registers
  wire write_here_global = exec_write && !in_cond && !in_queue;
  integer index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scratch_q <= 32'd0;
      int_enable_q <= 32'd0;
      int_clear_pulse <= 1'b0;
      int_clear_bits_q <= 32'd0;
      epoch_start_q <= 64'd0;
      epoch_period_q <= 32'd0;
      epoch_enable_q <= 1'b0;
      host_epoch_arm <= 1'b0;
      host_pps_next_wr <= 2'b00;
      host_pps_wdata <= 32'd0;
      pps_period_q <= 32'd0;
      pps_width_q <= 32'd0;
      pps_enable_q <= 1'b0;
      sample_hi_q <= 32'd0;
      cycle_hi_q <= 32'd0;
      tmark_hi_q <= 32'd0;
      host_cond_ctrl_wr <= 4'd0;
      mcode_addr_q <= 10'd0;
      mcode_wr_hi_q <= 32'd0;
      mcode_rd_hi_q <= 32'd0;
      scode_addr_q <= 7'd0;
      scode_wr_hi_q <= 32'd0;
      scode_rd_hi_q <= 32'd0;
      dbg_ch_q <= 6'd0;
      dbg_word_q <= 8'd0;
      q_enable_q <= 3'd0;
      host_q_clear <= 3'd0;
      for (index = 0; index < 4; index = index + 1) begin
        cond_ctrl_q[index] <= 32'd0;
        nco_rate_q[index]  <= 32'd0;
        hist_addr_q[index] <= 5'd0;
      end
      for (index = 0; index < 3; index = index + 1) begin
        q_base_q[index] <= 32'd0;
        q_size_q[index] <= 22'd0;
        q_read_idx_q[index] <= 22'd0;
      end
    end else begin
      int_clear_pulse <= 1'b0;
      host_epoch_arm <= 1'b0;
      host_pps_next_wr <= 2'b00;
      host_cond_ctrl_wr <= 4'd0;
      host_q_clear <= 3'd0;

      // Global, time base and window registers
      if (write_here_global) begin
        case (word_addr)
          REG_SCRATCH[15:2]: scratch_q <= write_merged;
          REG_INT_STATUS[15:2]: begin
            int_clear_pulse  <= 1'b1;
            int_clear_bits_q <= acc_wdata & byte_mask;
          end
          REG_INT_ENABLE[15:2]: int_enable_q <= write_merged & {{(32 - INT_BITS) {1'b0}}, INT_MASK};
          REG_EPOCH_START_LO[15:2]: epoch_start_q[31:0] <= write_merged;
          REG_EPOCH_START_HI[15:2]: epoch_start_q[63:32] <= write_merged;
          REG_EPOCH_PERIOD[15:2]: epoch_period_q <= write_merged;
          REG_EPOCH_CTRL[15:2]: begin
            epoch_enable_q <= write_merged[0];
            host_epoch_arm <= 1'b1;
          end
          REG_PPS_NEXT_LO[15:2]: begin
            host_pps_next_wr <= 2'b01;
            host_pps_wdata   <= write_merged;
          end
          REG_PPS_NEXT_HI[15:2]: begin
            host_pps_next_wr <= 2'b10;
            host_pps_wdata   <= write_merged;
          end
          REG_PPS_PERIOD[15:2]: pps_period_q <= write_merged;
          REG_PPS_WIDTH[15:2]: pps_width_q <= write_merged;
          REG_PPS_CTRL[15:2]: pps_enable_q <= write_merged[0];
          REG_MCODE_ADDR[15:2]: mcode_addr_q <= write_merged[9:0];
          REG_MCODE_DATA_HI[15:2]: mcode_wr_hi_q <= acc_wdata;
          REG_SCODE_ADDR[15:2]: scode_addr_q <= write_merged[6:0];
          REG_SCODE_DATA_HI[15:2]: scode_wr_hi_q <= acc_wdata;
          REG_LOOP_DBG_ADDR[15:2]: begin
            dbg_ch_q   <= write_merged[DBG_CH_LSB+:6];
            dbg_word_q <= write_merged[DBG_WORD_LSB+:8];
          end
          default: ;
        endcase
      end

      // Read side effects
      if (exec_read && !in_cond && !in_queue) begin
        case (word_addr)
          REG_SAMPLE_LO[15:2]: sample_hi_q <= capture_q;
          REG_CYCLE_LO[15:2]: cycle_hi_q <= capture_q;
          REG_TMARK_LO[15:2]: tmark_hi_q <= capture_q;
          REG_MCODE_DATA_HI[15:2]: mcode_addr_q <= mcode_addr_q + 10'd1;
          REG_SCODE_DATA_HI[15:2]: scode_addr_q <= scode_addr_q + 7'd1;
          default: ;
        endcase
      end

      // Code RAM window completion
      if (state == ST_WAIT && kind_q == K_MC && unit_done) begin
        if (acc_write) begin
          mcode_addr_q <= mcode_addr_q + 10'd1;
        end else begin
          mcode_rd_hi_q <= host_mc_rdata[63:32];
        end
      end
      if (state == ST_WAIT && kind_q == K_SC && unit_done) begin
        if (acc_write) begin
          scode_addr_q <= scode_addr_q + 7'd1;
        end else begin
          scode_rd_hi_q <= host_sc_rdata[63:32];
        end
      end

      // Conditioning
      if (exec_write && in_cond) begin
        case (cond_off)
          COND_CTRL: begin
            cond_ctrl_q[cond_sel] <= write_merged & COND_CTRL_MASK;
            host_cond_ctrl_wr[cond_sel] <= 1'b1;
          end
          COND_NCO_RATE: nco_rate_q[cond_sel] <= write_merged;
          COND_HIST_ADDR: hist_addr_q[cond_sel] <= write_merged[4:0];
          default: ;
        endcase
      end

      // Queues
      if (exec_write && in_queue) begin
        case (queue_off)
          Q_RING_BASE: q_base_q[queue_sel] <= {write_merged[31:3], 3'd0};
          Q_RING_SIZE: q_size_q[queue_sel] <= write_merged[RING_IDX_W-1:3];
          Q_READ_IDX: q_read_idx_q[queue_sel] <= write_merged[RING_IDX_W-1:3];
          Q_CTRL: begin
            q_enable_q[queue_sel]   <= write_merged[QCTRL_ENABLE];
            host_q_clear[queue_sel] <= acc_wstrb[0] && acc_wdata[QCTRL_CLEAR];
          end
          default: ;
        endcase
      end
    end
  end

  // Outputs to the units
  assign host_epoch_start = epoch_start_q;
  assign host_epoch_period = epoch_period_q;
  assign host_epoch_enable = epoch_enable_q;
  assign host_pps_period = pps_period_q;
  assign host_pps_width = pps_width_q;
  assign host_pps_enable = pps_enable_q;

  genvar unit;
  generate
    for (unit = 0; unit < 4; unit = unit + 1) begin : g_cond
      assign host_cond_ctrl[32*unit+:32] = cond_ctrl_q[unit];
      assign host_nco_rate[32*unit+:32]  = nco_rate_q[unit];
      assign host_hist_addr[5*unit+:5]   = hist_addr_q[unit];
    end
    for (unit = 0; unit < 3; unit = unit + 1) begin : g_queue
      assign q_base_pad[unit] = q_base_q[unit];
      assign q_size_pad[unit] = q_size_q[unit];
      assign q_read_idx_pad[unit] = q_read_idx_q[unit];
      assign host_q_base[32*unit+:32] = q_base_q[unit];
      assign host_q_size[32*unit+:32] = {7'd0, q_size_q[unit], 3'd0};
      assign host_q_read_idx[32*unit+:32] = {7'd0, q_read_idx_q[unit], 3'd0};
    end
  endgenerate

  assign host_q_enable = q_enable_q;

  // Protection bits are ignored, and the low address bits select no byte
  wire unused_inputs = (^s_axil_awprot) ^ (^s_axil_arprot) ^ (^acc_addr[1:0]);

endmodule
