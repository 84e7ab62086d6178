// Jundiai-GNSS baseband top level.
// NUM_INPUTS conditioned inputs (6, or 4 in the build with the ports of
// release 1.0) feed NUM_ENGINES correlator engines of eight slots each; the
// loop processor closes the loops from the engines' dump mailboxes, and
// measurements and symbols leave through the DMA. The mailbox and capture
// read buses are OR-ed over the engines and registered once here, which is the
// second cycle of their two-cycle read latency.
module jnd_top #(
    parameter integer NOTCH_EN      = 1,
    parameter integer CODELESS_EN   = 1,
    parameter integer NUM_ENGINES   = 8,
    parameter integer ACQ_LOG2N_MAX = 15,
    // Last, so that a positional override written for release 1.0 still lines up
    parameter integer NUM_INPUTS    = 6
) (
    input wire clk,
    input wire rst_n,

    input wire [  NUM_INPUTS-1:0] fe_strobe,
    input wire [4*NUM_INPUTS-1:0] fe_i,
    input wire [4*NUM_INPUTS-1:0] fe_q,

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

    output wire [ 3:0] m_axi_awid,
    output wire [31:0] m_axi_awaddr,
    output wire [ 7:0] m_axi_awlen,
    output wire [ 2:0] m_axi_awsize,
    output wire [ 1:0] m_axi_awburst,
    output wire [ 3:0] m_axi_awcache,
    output wire [ 2:0] m_axi_awprot,
    output wire        m_axi_awvalid,
    input  wire        m_axi_awready,
    output wire [63:0] m_axi_wdata,
    output wire [ 7:0] m_axi_wstrb,
    output wire        m_axi_wlast,
    output wire        m_axi_wvalid,
    input  wire        m_axi_wready,
    input  wire [ 3:0] m_axi_bid,
    input  wire [ 1:0] m_axi_bresp,
    input  wire        m_axi_bvalid,
    output wire        m_axi_bready,

    input  wire       time_mark,
    output wire       pps,
    output wire [3:0] irq
);

  `include "jnd_defs.vh"
  `include "jnd_regs.vh"

  localparam integer NUM_CH = SLOTS_PER_ENGINE * NUM_ENGINES;

  generate
    if (NUM_INPUTS != 4 && NUM_INPUTS != MAX_INPUTS) begin : g_bad_inputs
      $error("jnd_top: NUM_INPUTS is %0d, and only 4 and %0d are built", NUM_INPUTS, MAX_INPUTS);
    end
  endgenerate

  // Reset
  wire rst_sync_n;

  jnd_reset_sync u_reset_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(rst_sync_n)
  );

  // Time base
  wire                      tb_tick;
  wire [SAMPLE_PHASE_W-1:0] tb_phase;
  wire [SAMPLE_COUNT_W-1:0] tb_sample_count;
  wire [ CYCLE_COUNT_W-1:0] tb_cycle_count;
  wire                      tb_epoch;
  wire                      tb_epoch_tick;
  wire [ CYCLE_COUNT_W-1:0] tb_tmark_cycle;
  wire [              31:0] tb_tmark_count;
  wire                      tb_tmark_event;
  wire [ CYCLE_COUNT_W-1:0] tb_pps_next;

  wire [SAMPLE_COUNT_W-1:0] host_epoch_start;
  wire [              31:0] host_epoch_period;
  wire                      host_epoch_enable;
  wire                      host_epoch_arm;
  wire [               1:0] host_pps_next_wr;
  wire [              31:0] host_pps_wdata;
  wire [              31:0] host_pps_period;
  wire [              31:0] host_pps_width;
  wire                      host_pps_enable;

  jnd_timebase u_timebase (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .tb_tick          (tb_tick),
      .tb_phase         (tb_phase),
      .tb_sample_count  (tb_sample_count),
      .tb_cycle_count   (tb_cycle_count),
      .tb_epoch         (tb_epoch),
      .tb_epoch_tick    (tb_epoch_tick),
      .tb_tmark_cycle   (tb_tmark_cycle),
      .tb_tmark_count   (tb_tmark_count),
      .tb_tmark_event   (tb_tmark_event),
      .tb_pps_next      (tb_pps_next),
      .time_mark        (time_mark),
      .pps              (pps),
      .host_epoch_start (host_epoch_start),
      .host_epoch_period(host_epoch_period),
      .host_epoch_enable(host_epoch_enable),
      .host_epoch_arm   (host_epoch_arm),
      .host_pps_next_wr (host_pps_next_wr),
      .host_pps_wdata   (host_pps_wdata),
      .host_pps_period  (host_pps_period),
      .host_pps_width   (host_pps_width),
      .host_pps_enable  (host_pps_enable)
  );

  // Front-end chain: conditioning, blanker and notch of each input. Every bus
  // carries MAX_INPUTS inputs, and the front end holds the slices of absent
  // inputs constant.
  wire [            MAX_INPUTS*32-1:0] host_cond_ctrl;
  wire [               MAX_INPUTS-1:0] host_cond_ctrl_wr;
  wire [    MAX_INPUTS*COND_NCO_W-1:0] host_nco_rate;
  wire [   MAX_INPUTS*HIST_ADDR_W-1:0] host_hist_addr;
  wire [          STROBE_PHASES_W-1:0] cond_strobe_phase;
  wire [               MAX_INPUTS-1:0] cond_strobe_seen;
  wire [MAX_INPUTS*STROBE_COUNT_W-1:0] cond_miss_count;
  wire [MAX_INPUTS*STROBE_COUNT_W-1:0] cond_double_count;
  wire [      MAX_INPUTS*DC_ACC_W-1:0] cond_dc_i;
  wire [      MAX_INPUTS*DC_ACC_W-1:0] cond_dc_q;
  wire [     MAX_INPUTS*AGC_SUM_W-1:0] cond_agc_sum_i;
  wire [     MAX_INPUTS*AGC_SUM_W-1:0] cond_agc_sum_q;
  wire [            MAX_INPUTS*32-1:0] cond_agc_seq;
  wire [  MAX_INPUTS*HIST_COUNT_W-1:0] cond_hist_data;
  wire [               MAX_INPUTS-1:0] cond_ev_phase;
  wire [               MAX_INPUTS-1:0] cond_ev_miss;
  wire [               MAX_INPUTS-1:0] cond_ev_double;
  wire [               MAX_INPUTS-1:0] blank_ev_sat;
  wire [          MAX_INPUTS*CS_W-1:0] blank_out_i;
  wire [          MAX_INPUTS*CS_W-1:0] blank_out_q;
  wire [               MAX_INPUTS-1:0] blank_out_flag;
  wire [          MAX_INPUTS*CS_W-1:0] front_i;
  wire [          MAX_INPUTS*CS_W-1:0] front_q;
  wire [               MAX_INPUTS-1:0] front_blank;

  // Unit register bus from the host, and the units' answers OR-ed back
  wire                                 unit_req_valid;
  wire [               UNIT_SEL_W-1:0] unit_req_sel;
  wire                                 unit_req_write;
  wire [                          7:0] unit_req_addr;
  wire [                         31:0] unit_req_wdata;
  wire                                 unit_rsp_valid;
  wire                                 unit_rsp_err;
  wire [                         31:0] unit_rsp_rdata;
  wire                                 front_rsp_valid;
  wire                                 front_rsp_err;
  wire [                         31:0] front_rsp_rdata;
  wire                                 mon_rsp_valid;
  wire                                 mon_rsp_err;
  wire [                         31:0] mon_rsp_rdata;
  wire                                 acq_rsp_valid;
  wire                                 acq_rsp_err;
  wire [                         31:0] acq_rsp_rdata;
  wire                                 acq_ho_valid;
  wire [                CHANNEL_W-1:0] acq_ho_ch;
  wire [                        767:0] acq_ho_words;
  wire                                 acq_valid;
  wire [                        255:0] acq_data;

  jnd_front #(
      .NUM_INPUTS(NUM_INPUTS),
      .NOTCH_EN  (NOTCH_EN)
  ) u_front (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .tb_tick          (tb_tick),
      .tb_phase         (tb_phase),
      .fe_strobe        (fe_strobe),
      .fe_i             (fe_i),
      .fe_q             (fe_q),
      .host_cond_ctrl   (host_cond_ctrl),
      .host_cond_ctrl_wr(host_cond_ctrl_wr),
      .host_nco_rate    (host_nco_rate),
      .host_hist_addr   (host_hist_addr),
      .cond_strobe_phase(cond_strobe_phase),
      .cond_strobe_seen (cond_strobe_seen),
      .cond_miss_count  (cond_miss_count),
      .cond_double_count(cond_double_count),
      .cond_dc_i        (cond_dc_i),
      .cond_dc_q        (cond_dc_q),
      .cond_agc_sum_i   (cond_agc_sum_i),
      .cond_agc_sum_q   (cond_agc_sum_q),
      .cond_agc_seq     (cond_agc_seq),
      .cond_hist_data   (cond_hist_data),
      .cond_ev_phase    (cond_ev_phase),
      .cond_ev_miss     (cond_ev_miss),
      .cond_ev_double   (cond_ev_double),
      .unit_req_valid   (unit_req_valid),
      .unit_req_sel     (unit_req_sel),
      .unit_req_write   (unit_req_write),
      .unit_req_addr    (unit_req_addr),
      .unit_req_wdata   (unit_req_wdata),
      .front_rsp_valid  (front_rsp_valid),
      .front_rsp_err    (front_rsp_err),
      .front_rsp_rdata  (front_rsp_rdata),
      .blank_ev_sat     (blank_ev_sat),
      .blank_out_i      (blank_out_i),
      .blank_out_q      (blank_out_q),
      .blank_out_flag   (blank_out_flag),
      .front_i          (front_i),
      .front_q          (front_q),
      .front_blank      (front_blank)
  );

  assign unit_rsp_valid = front_rsp_valid | mon_rsp_valid | acq_rsp_valid;
  assign unit_rsp_err   = front_rsp_err | mon_rsp_err | acq_rsp_err;
  assign unit_rsp_rdata = front_rsp_rdata | mon_rsp_rdata | acq_rsp_rdata;

  // Host-side buses to the engines
  wire                                ctx_wr_valid;
  wire [               CHANNEL_W-1:0] ctx_wr_ch;
  wire [              CTX_WORD_W-1:0] ctx_wr_word;
  wire [                        31:0] ctx_wr_data;
  wire                                ctx_rd_valid;
  wire [               CHANNEL_W-1:0] ctx_rd_ch;
  wire [              CTX_WORD_W-1:0] ctx_rd_word;
  wire                                cmd_valid;
  wire [               CHANNEL_W-1:0] cmd_ch;
  wire [                   CMD_W-1:0] cmd_op;

  wire [             NUM_ENGINES-1:0] eng_ctx_wr_done_e;
  wire [             NUM_ENGINES-1:0] eng_ctx_wr_refused_e;
  wire [             NUM_ENGINES-1:0] eng_ctx_rd_done_e;
  wire [          NUM_ENGINES*32-1:0] eng_ctx_rd_data_e;
  wire [             NUM_ENGINES-1:0] eng_cmd_done_e;
  wire [             NUM_ENGINES-1:0] eng_cmd_refused_e;
  wire [             NUM_ENGINES-1:0] eng_late;
  wire [             NUM_ENGINES-1:0] eng_stale;
  wire [             NUM_ENGINES-1:0] eng_sat;

  // Read only by the top checker. An overrun cannot happen within the loop's
  // issue bound, and the checker asserts that it never fires.
  wire [             NUM_ENGINES-1:0] eng_mbox_overrun;

  wire [             NUM_ENGINES-1:0] eng_spacing;

  // Codeless taps, read only by the codeless monitor, which a build can leave out
  /* verilator lint_off UNUSEDSIGNAL */
  wire [             NUM_ENGINES-1:0] eng_tap_valid;
  wire [      SLOT_W*NUM_ENGINES-1:0] eng_tap_slot;
  wire [       TAP_W*NUM_ENGINES-1:0] eng_tap_data;
  /* verilator lint_on UNUSEDSIGNAL */

  // Mailboxes, updates and captures
  wire [                  NUM_CH-1:0] eng_mbox_full;
  wire [            NUM_CHANNELS-1:0] mbox_full;
  wire                                mbox_rd_valid;
  wire [               CHANNEL_W-1:0] mbox_rd_ch;
  wire [        NUM_ENGINES*DR_W-1:0] eng_mbox_rd_data_e;
  reg  [                    DR_W-1:0] mbox_rd_data;
  wire                                upd_valid;
  wire [                    UP_W-1:0] upd_data;
  wire                                cap_rd_valid;
  wire [               CHANNEL_W-1:0] cap_rd_ch;
  wire [        NUM_ENGINES*MC_W-1:0] eng_cap_rd_data_e;
  reg  [                    MC_W-1:0] cap_rd_data;

  // Code RAM request ports
  wire [             NUM_ENGINES-1:0] mc_req_valid;
  wire [NUM_ENGINES*MCODE_ADDR_W-1:0] mc_req_addr;
  wire [           NUM_ENGINES*5-1:0] mc_req_tag;
  wire [             NUM_ENGINES-1:0] mc_req_ready;
  wire [             NUM_ENGINES-1:0] mc_rsp_valid;
  wire [                         4:0] mc_rsp_tag;
  wire [            MCODE_WORD_W-1:0] mc_rsp_data;
  wire [             NUM_ENGINES-1:0] sc_req_valid;
  wire [NUM_ENGINES*SCODE_ADDR_W-1:0] sc_req_addr;
  wire [           NUM_ENGINES*5-1:0] sc_req_tag;
  wire [             NUM_ENGINES-1:0] sc_req_ready;
  wire [             NUM_ENGINES-1:0] sc_rsp_valid;
  wire [                         4:0] sc_rsp_tag;
  wire [            SCODE_WORD_W-1:0] sc_rsp_data;

  genvar ge;
  generate
    for (ge = 0; ge < NUM_ENGINES; ge = ge + 1) begin : g_engine
      wire mbox_sel = mbox_rd_valid && (mbox_rd_ch[CHANNEL_W-1:SLOT_W] == ge);
      wire cap_sel = cap_rd_valid && (cap_rd_ch[CHANNEL_W-1:SLOT_W] == ge);

      jnd_corr_engine #(
          .ENGINE    (ge),
          .NUM_INPUTS(NUM_INPUTS)
      ) u_engine (
          .clk               (clk),
          .rst_n             (rst_sync_n),
          .tb_tick           (tb_tick),
          .tb_sample_count   (tb_sample_count),
          .tb_epoch          (tb_epoch),
          .cond_i            (front_i),
          .cond_q            (front_q),
          .cond_blank        (front_blank),
          .ctx_wr_valid      (ctx_wr_valid),
          .ctx_wr_ch         (ctx_wr_ch),
          .ctx_wr_word       (ctx_wr_word),
          .ctx_wr_data       (ctx_wr_data),
          .eng_ctx_wr_done   (eng_ctx_wr_done_e[ge]),
          .eng_ctx_wr_refused(eng_ctx_wr_refused_e[ge]),
          .ctx_rd_valid      (ctx_rd_valid),
          .ctx_rd_ch         (ctx_rd_ch),
          .ctx_rd_word       (ctx_rd_word),
          .eng_ctx_rd_done   (eng_ctx_rd_done_e[ge]),
          .eng_ctx_rd_data   (eng_ctx_rd_data_e[32*ge+:32]),
          .cmd_valid         (cmd_valid),
          .cmd_ch            (cmd_ch),
          .cmd_op            (cmd_op),
          .eng_cmd_done      (eng_cmd_done_e[ge]),
          .eng_cmd_refused   (eng_cmd_refused_e[ge]),
          .eng_mbox_full     (eng_mbox_full[SLOTS_PER_ENGINE*ge+:SLOTS_PER_ENGINE]),
          .mbox_rd_valid     (mbox_sel),
          .mbox_rd_slot      (mbox_rd_ch[SLOT_W-1:0]),
          .eng_mbox_rd_data  (eng_mbox_rd_data_e[DR_W*ge+:DR_W]),
          .upd_valid         (upd_valid),
          .upd_data          (upd_data),
          .cap_rd_valid      (cap_sel),
          .cap_rd_slot       (cap_rd_ch[SLOT_W-1:0]),
          .eng_cap_rd_data   (eng_cap_rd_data_e[MC_W*ge+:MC_W]),
          .eng_late          (eng_late[ge]),
          .eng_stale         (eng_stale[ge]),
          .eng_sat           (eng_sat[ge]),
          .eng_mbox_overrun  (eng_mbox_overrun[ge]),
          .eng_spacing       (eng_spacing[ge]),
          .eng_tap_valid     (eng_tap_valid[ge]),
          .eng_tap_slot      (eng_tap_slot[SLOT_W*ge+:SLOT_W]),
          .eng_tap_data      (eng_tap_data[TAP_W*ge+:TAP_W]),
          .mc_req_valid      (mc_req_valid[ge]),
          .mc_req_addr       (mc_req_addr[MCODE_ADDR_W*ge+:MCODE_ADDR_W]),
          .mc_req_tag        (mc_req_tag[5*ge+:5]),
          .mc_req_ready      (mc_req_ready[ge]),
          .mc_rsp_valid      (mc_rsp_valid[ge]),
          .mc_rsp_tag        (mc_rsp_tag),
          .mc_rsp_data       (mc_rsp_data),
          .sc_req_valid      (sc_req_valid[ge]),
          .sc_req_addr       (sc_req_addr[SCODE_ADDR_W*ge+:SCODE_ADDR_W]),
          .sc_req_tag        (sc_req_tag[5*ge+:5]),
          .sc_req_ready      (sc_req_ready[ge]),
          .sc_rsp_valid      (sc_rsp_valid[ge]),
          .sc_rsp_tag        (sc_rsp_tag),
          .sc_rsp_data       (sc_rsp_data)
      );
    end
  endgenerate

  // Channels that the build does not have never dump
  generate
    if (NUM_CH < NUM_CHANNELS) begin : g_mbox_pad
      assign mbox_full = {{(NUM_CHANNELS - NUM_CH) {1'b0}}, eng_mbox_full};
    end else begin : g_mbox_full
      assign mbox_full = eng_mbox_full;
    end
  endgenerate

  // Engine responses, OR-ed; only the addressed engine answers
  reg                eng_ctx_wr_done;
  reg                eng_ctx_wr_refused;
  reg                eng_ctx_rd_done;
  reg     [    31:0] eng_ctx_rd_data;
  reg                eng_cmd_done;
  reg                eng_cmd_refused;
  reg     [DR_W-1:0] mbox_or;
  reg     [MC_W-1:0] cap_or;
  integer            e;

  always @(*) begin
    eng_ctx_wr_done    = 1'b0;
    eng_ctx_wr_refused = 1'b0;
    eng_ctx_rd_done    = 1'b0;
    eng_ctx_rd_data    = 32'd0;
    eng_cmd_done       = 1'b0;
    eng_cmd_refused    = 1'b0;
    mbox_or            = {DR_W{1'b0}};
    cap_or             = {MC_W{1'b0}};
    for (e = 0; e < NUM_ENGINES; e = e + 1) begin
      eng_ctx_wr_done    = eng_ctx_wr_done | eng_ctx_wr_done_e[e];
      eng_ctx_wr_refused = eng_ctx_wr_refused | eng_ctx_wr_refused_e[e];
      eng_ctx_rd_done    = eng_ctx_rd_done | eng_ctx_rd_done_e[e];
      eng_ctx_rd_data    = eng_ctx_rd_data | eng_ctx_rd_data_e[32*e+:32];
      eng_cmd_done       = eng_cmd_done | eng_cmd_done_e[e];
      eng_cmd_refused    = eng_cmd_refused | eng_cmd_refused_e[e];
      mbox_or            = mbox_or | eng_mbox_rd_data_e[DR_W*e+:DR_W];
      cap_or             = cap_or | eng_cap_rd_data_e[MC_W*e+:MC_W];
    end
  end

  // Second cycle of the mailbox and capture read latency
  always @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      mbox_rd_data <= {DR_W{1'b0}};
      cap_rd_data  <= {MC_W{1'b0}};
    end else begin
      mbox_rd_data <= mbox_or;
      cap_rd_data  <= cap_or;
    end
  end

  // Code RAMs
  wire                    sync_sc_req_valid;
  wire [SCODE_ADDR_W-1:0] sync_sc_req_addr;
  wire                    sync_sc_req_ready;
  wire                    sync_sc_rsp_valid;
  wire [SCODE_WORD_W-1:0] sync_sc_rsp_data;
  wire                    host_mc_valid;
  wire                    host_mc_write;
  wire [MCODE_ADDR_W-1:0] host_mc_addr;
  wire [MCODE_WORD_W-1:0] host_mc_wdata;
  wire                    host_mc_ready;
  wire                    host_mc_rsp_valid;
  wire [MCODE_WORD_W-1:0] host_mc_rdata;
  wire                    host_sc_valid;
  wire                    host_sc_write;
  wire [SCODE_ADDR_W-1:0] host_sc_addr;
  wire [SCODE_WORD_W-1:0] host_sc_wdata;
  wire                    host_sc_ready;
  wire                    host_sc_rsp_valid;
  wire [SCODE_WORD_W-1:0] host_sc_rdata;
  wire                    mc_host_write_event;
  wire                    acq_mc_req_valid;
  wire [MCODE_ADDR_W-1:0] acq_mc_req_addr;
  wire [             4:0] acq_mc_req_tag;
  wire                    acq_mc_req_ready;
  wire                    acq_mc_rsp_valid;
  wire [MCODE_WORD_W-1:0] acq_mc_rsp_data;

  jnd_code_ram #(
      .NUM_ENGINES(NUM_ENGINES)
  ) u_code_ram (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .mc_req_valid       (mc_req_valid),
      .mc_req_addr        (mc_req_addr),
      .mc_req_tag         (mc_req_tag),
      .mc_req_ready       (mc_req_ready),
      .mc_rsp_valid       (mc_rsp_valid),
      .mc_rsp_tag         (mc_rsp_tag),
      .mc_rsp_data        (mc_rsp_data),
      .sc_req_valid       (sc_req_valid),
      .sc_req_addr        (sc_req_addr),
      .sc_req_tag         (sc_req_tag),
      .sc_req_ready       (sc_req_ready),
      .sc_rsp_valid       (sc_rsp_valid),
      .sc_rsp_tag         (sc_rsp_tag),
      .sc_rsp_data        (sc_rsp_data),
      .sync_sc_req_valid  (sync_sc_req_valid),
      .sync_sc_req_addr   (sync_sc_req_addr),
      .sync_sc_req_ready  (sync_sc_req_ready),
      .sync_sc_rsp_valid  (sync_sc_rsp_valid),
      .sync_sc_rsp_data   (sync_sc_rsp_data),
      .host_mc_valid      (host_mc_valid),
      .host_mc_write      (host_mc_write),
      .host_mc_addr       (host_mc_addr),
      .host_mc_wdata      (host_mc_wdata),
      .host_mc_ready      (host_mc_ready),
      .host_mc_rsp_valid  (host_mc_rsp_valid),
      .host_mc_rdata      (host_mc_rdata),
      .host_sc_valid      (host_sc_valid),
      .host_sc_write      (host_sc_write),
      .host_sc_addr       (host_sc_addr),
      .host_sc_wdata      (host_sc_wdata),
      .host_sc_ready      (host_sc_ready),
      .host_sc_rsp_valid  (host_sc_rsp_valid),
      .host_sc_rdata      (host_sc_rdata),
      .acq_mc_req_valid   (acq_mc_req_valid),
      .acq_mc_req_addr    (acq_mc_req_addr),
      .acq_mc_req_tag     (acq_mc_req_tag),
      .acq_mc_req_ready   (acq_mc_req_ready),
      .acq_mc_rsp_valid   (acq_mc_rsp_valid),
      .acq_mc_rsp_data    (acq_mc_rsp_data),
      .mc_host_write_event(mc_host_write_event)
  );

  // Loop processor
  wire                 sym_valid;
  wire [        127:0] sym_data;
  wire                 loop_lock_loss;
  wire [CHANNEL_W-1:0] loop_lock_loss_ch;
  wire                 loop_dd_fallback;
  wire [CHANNEL_W-1:0] loop_dd_fallback_ch;
  wire                 prof_wr_valid;
  wire [          6:0] prof_addr;
  wire [         31:0] prof_wdata;
  wire [         31:0] prof_rdata;
  wire                 dbg_rd_valid;
  wire [CHANNEL_W-1:0] dbg_rd_ch;
  wire [          7:0] dbg_rd_word;
  wire                 dbg_rd_done;
  wire [         31:0] dbg_rd_data;

  jnd_loop u_loop (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .mbox_full          (mbox_full),
      .mbox_rd_valid      (mbox_rd_valid),
      .mbox_rd_ch         (mbox_rd_ch),
      .mbox_rd_data       (mbox_rd_data),
      .upd_valid          (upd_valid),
      .upd_data           (upd_data),
      .sym_valid          (sym_valid),
      .sym_data           (sym_data),
      .loop_lock_loss     (loop_lock_loss),
      .loop_lock_loss_ch  (loop_lock_loss_ch),
      .loop_dd_fallback   (loop_dd_fallback),
      .loop_dd_fallback_ch(loop_dd_fallback_ch),
      .prof_wr_valid      (prof_wr_valid),
      .prof_addr          (prof_addr),
      .prof_wdata         (prof_wdata),
      .prof_rdata         (prof_rdata),
      .dbg_rd_valid       (dbg_rd_valid),
      .dbg_rd_ch          (dbg_rd_ch),
      .dbg_rd_word        (dbg_rd_word),
      .dbg_rd_done        (dbg_rd_done),
      .dbg_rd_data        (dbg_rd_data),
      .sync_sc_req_valid  (sync_sc_req_valid),
      .sync_sc_req_addr   (sync_sc_req_addr),
      .sync_sc_req_ready  (sync_sc_req_ready),
      .sync_sc_rsp_valid  (sync_sc_rsp_valid),
      .sync_sc_rsp_data   (sync_sc_rsp_data)
  );

  // Measurement
  wire        meas_valid;
  wire [63:0] meas_data;
  wire        meas_last;
  wire        meas_ready;
  wire        meas_drop;

  jnd_meas u_meas (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .tb_epoch_tick    (tb_epoch_tick),
      .tb_sample_count  (tb_sample_count),
      .tb_cycle_count   (tb_cycle_count),
      .tb_tmark_cycle   (tb_tmark_cycle),
      .tb_tmark_count   (tb_tmark_count),
      .cond_strobe_phase(cond_strobe_phase),
      .cap_rd_valid     (cap_rd_valid),
      .cap_rd_ch        (cap_rd_ch),
      .cap_rd_data      (cap_rd_data),
      .meas_valid       (meas_valid),
      .meas_data        (meas_data),
      .meas_last        (meas_last),
      .meas_ready       (meas_ready),
      .meas_drop        (meas_drop)
  );

  // Host interface
  wire [NUM_QUEUES*32-1:0] host_q_base;
  wire [NUM_QUEUES*32-1:0] host_q_size;
  wire [NUM_QUEUES*32-1:0] host_q_read_idx;
  wire [   NUM_QUEUES-1:0] host_q_enable;
  wire [   NUM_QUEUES-1:0] host_q_clear;
  wire [NUM_QUEUES*32-1:0] dma_q_write_idx;
  wire [   NUM_QUEUES-1:0] dma_q_halted;
  wire [ NUM_QUEUES*2-1:0] dma_q_bresp;
  wire [NUM_QUEUES*32-1:0] dma_q_drop_count;
  wire [   NUM_QUEUES-1:0] dma_q_done;
  wire                     dma_q_full_event;
  wire                     dma_axi_error;

  wire                     host_ho_done;
  wire [  HO_RESULT_W-1:0] host_ho_result;

  // Acquisition engine
  jnd_acq #(
      .NUM_INPUTS(NUM_INPUTS),
      .LOG2N_MAX (ACQ_LOG2N_MAX)
  ) u_acq (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .tb_tick            (tb_tick),
      .tb_sample_count    (tb_sample_count),
      .cond_i             (front_i),
      .cond_q             (front_q),
      .cond_blank         (front_blank),
      .unit_req_valid     (unit_req_valid),
      .unit_req_sel       (unit_req_sel),
      .unit_req_write     (unit_req_write),
      .unit_req_addr      (unit_req_addr),
      .unit_req_wdata     (unit_req_wdata),
      .acq_rsp_valid      (acq_rsp_valid),
      .acq_rsp_err        (acq_rsp_err),
      .acq_rsp_rdata      (acq_rsp_rdata),
      .acq_ho_valid       (acq_ho_valid),
      .acq_ho_ch          (acq_ho_ch),
      .acq_ho_words       (acq_ho_words),
      .host_ho_done       (host_ho_done),
      .host_ho_result     (host_ho_result),
      .acq_mc_req_valid   (acq_mc_req_valid),
      .acq_mc_req_addr    (acq_mc_req_addr),
      .acq_mc_req_tag     (acq_mc_req_tag),
      .acq_mc_req_ready   (acq_mc_req_ready),
      .acq_mc_rsp_valid   (acq_mc_rsp_valid),
      .acq_mc_rsp_data    (acq_mc_rsp_data),
      .mc_host_write_event(mc_host_write_event),
      .acq_valid          (acq_valid),
      .acq_data           (acq_data)
  );


  // Codeless monitor
  wire         mon_sym_valid;
  wire [127:0] mon_sym_data;
  wire         mon_sym_first;
  // Read only by the monitor, which a build can leave out
  /* verilator lint_off UNUSEDSIGNAL */
  wire         mon_sym_ready;
  wire         dma_mon_drop;
  /* verilator lint_on UNUSEDSIGNAL */
  wire         mon_ev_alarm;

  generate
    if (CODELESS_EN != 0) begin : g_codeless
      jnd_codeless #(
          .NUM_INPUTS (NUM_INPUTS),
          .NUM_ENGINES(NUM_ENGINES)
      ) u_codeless (
          .clk              (clk),
          .rst_n            (rst_sync_n),
          .tb_tick          (tb_tick),
          .tb_sample_count  (tb_sample_count),
          .cond_i           (front_i),
          .cond_q           (front_q),
          .cond_blank       (front_blank),
          .eng_tap_valid    (eng_tap_valid),
          .eng_tap_slot     (eng_tap_slot),
          .eng_tap_data     (eng_tap_data),
          .loop_lock_loss   (loop_lock_loss),
          .loop_lock_loss_ch(loop_lock_loss_ch),
          .unit_req_valid   (unit_req_valid),
          .unit_req_sel     (unit_req_sel),
          .unit_req_write   (unit_req_write),
          .unit_req_addr    (unit_req_addr),
          .unit_req_wdata   (unit_req_wdata),
          .mon_rsp_valid    (mon_rsp_valid),
          .mon_rsp_err      (mon_rsp_err),
          .mon_rsp_rdata    (mon_rsp_rdata),
          .mon_sym_valid    (mon_sym_valid),
          .mon_sym_data     (mon_sym_data),
          .mon_sym_first    (mon_sym_first),
          .mon_sym_ready    (mon_sym_ready),
          .dma_mon_drop     (dma_mon_drop),
          .mon_ev_alarm     (mon_ev_alarm)
      );
    end else begin : g_no_codeless
      assign mon_rsp_valid = 1'b0;
      assign mon_rsp_err   = 1'b0;
      assign mon_rsp_rdata = 32'd0;
      assign mon_sym_valid = 1'b0;
      assign mon_sym_data  = 128'd0;
      assign mon_sym_first = 1'b0;
      assign mon_ev_alarm  = 1'b0;
    end
  endgenerate

  // Monitor record entries join the symbol push, and the loop's symbols go
  // first. The DMA is told which pushes are monitor entries, so that it can
  // take a record whole or drop it whole.
  wire         dma_sym_valid = sym_valid || mon_sym_valid;
  wire [127:0] dma_sym_data = sym_valid ? sym_data : mon_sym_data;
  wire         dma_sym_mon = mon_sym_valid && !sym_valid;
  wire         dma_sym_mon_start = dma_sym_mon && mon_sym_first;
  wire         dma_sym_mon_rest = dma_sym_mon && !mon_sym_first;
  assign mon_sym_ready = !sym_valid;

  jnd_host #(
      .NUM_INPUTS   (NUM_INPUTS),
      .NUM_ENGINES  (NUM_ENGINES),
      .ACQ_EN       (1),
      .BLANKER_EN   (1),
      .NOTCH_EN     (NOTCH_EN),
      .CODELESS_EN  (CODELESS_EN),
      .ACQ_LOG2N_MAX(ACQ_LOG2N_MAX)
  ) u_host (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .s_axil_awaddr      (s_axil_awaddr),
      .s_axil_awprot      (s_axil_awprot),
      .s_axil_awvalid     (s_axil_awvalid),
      .s_axil_awready     (s_axil_awready),
      .s_axil_wdata       (s_axil_wdata),
      .s_axil_wstrb       (s_axil_wstrb),
      .s_axil_wvalid      (s_axil_wvalid),
      .s_axil_wready      (s_axil_wready),
      .s_axil_bresp       (s_axil_bresp),
      .s_axil_bvalid      (s_axil_bvalid),
      .s_axil_bready      (s_axil_bready),
      .s_axil_araddr      (s_axil_araddr),
      .s_axil_arprot      (s_axil_arprot),
      .s_axil_arvalid     (s_axil_arvalid),
      .s_axil_arready     (s_axil_arready),
      .s_axil_rdata       (s_axil_rdata),
      .s_axil_rresp       (s_axil_rresp),
      .s_axil_rvalid      (s_axil_rvalid),
      .s_axil_rready      (s_axil_rready),
      .irq                (irq),
      .tb_sample_count    (tb_sample_count),
      .tb_cycle_count     (tb_cycle_count),
      .tb_tmark_cycle     (tb_tmark_cycle),
      .tb_tmark_count     (tb_tmark_count),
      .tb_tmark_event     (tb_tmark_event),
      .tb_pps_next        (tb_pps_next),
      .host_epoch_start   (host_epoch_start),
      .host_epoch_period  (host_epoch_period),
      .host_epoch_enable  (host_epoch_enable),
      .host_epoch_arm     (host_epoch_arm),
      .host_pps_next_wr   (host_pps_next_wr),
      .host_pps_wdata     (host_pps_wdata),
      .host_pps_period    (host_pps_period),
      .host_pps_width     (host_pps_width),
      .host_pps_enable    (host_pps_enable),
      .host_cond_ctrl     (host_cond_ctrl),
      .host_cond_ctrl_wr  (host_cond_ctrl_wr),
      .host_nco_rate      (host_nco_rate),
      .host_hist_addr     (host_hist_addr),
      .cond_strobe_phase  (cond_strobe_phase),
      .cond_strobe_seen   (cond_strobe_seen),
      .cond_miss_count    (cond_miss_count),
      .cond_double_count  (cond_double_count),
      .cond_dc_i          (cond_dc_i),
      .cond_dc_q          (cond_dc_q),
      .cond_agc_sum_i     (cond_agc_sum_i),
      .cond_agc_sum_q     (cond_agc_sum_q),
      .cond_agc_seq       (cond_agc_seq),
      .cond_hist_data     (cond_hist_data),
      .cond_ev_phase      (cond_ev_phase),
      .cond_ev_miss       (cond_ev_miss),
      .cond_ev_double     (cond_ev_double),
      .ctx_wr_valid       (ctx_wr_valid),
      .ctx_wr_ch          (ctx_wr_ch),
      .ctx_wr_word        (ctx_wr_word),
      .ctx_wr_data        (ctx_wr_data),
      .eng_ctx_wr_done    (eng_ctx_wr_done),
      .eng_ctx_wr_refused (eng_ctx_wr_refused),
      .ctx_rd_valid       (ctx_rd_valid),
      .ctx_rd_ch          (ctx_rd_ch),
      .ctx_rd_word        (ctx_rd_word),
      .eng_ctx_rd_done    (eng_ctx_rd_done),
      .eng_ctx_rd_data    (eng_ctx_rd_data),
      .cmd_valid          (cmd_valid),
      .cmd_ch             (cmd_ch),
      .cmd_op             (cmd_op),
      .eng_cmd_done       (eng_cmd_done),
      .eng_cmd_refused    (eng_cmd_refused),
      .eng_late           (eng_late),
      .eng_stale          (eng_stale),
      .eng_sat            (eng_sat),
      .eng_spacing        (eng_spacing),
      .host_mc_valid      (host_mc_valid),
      .host_mc_write      (host_mc_write),
      .host_mc_addr       (host_mc_addr),
      .host_mc_wdata      (host_mc_wdata),
      .host_mc_ready      (host_mc_ready),
      .host_mc_rsp_valid  (host_mc_rsp_valid),
      .host_mc_rdata      (host_mc_rdata),
      .host_sc_valid      (host_sc_valid),
      .host_sc_write      (host_sc_write),
      .host_sc_addr       (host_sc_addr),
      .host_sc_wdata      (host_sc_wdata),
      .host_sc_ready      (host_sc_ready),
      .host_sc_rsp_valid  (host_sc_rsp_valid),
      .host_sc_rdata      (host_sc_rdata),
      .prof_wr_valid      (prof_wr_valid),
      .prof_addr          (prof_addr),
      .prof_wdata         (prof_wdata),
      .prof_rdata         (prof_rdata),
      .dbg_rd_valid       (dbg_rd_valid),
      .dbg_rd_ch          (dbg_rd_ch),
      .dbg_rd_word        (dbg_rd_word),
      .dbg_rd_done        (dbg_rd_done),
      .dbg_rd_data        (dbg_rd_data),
      .loop_lock_loss     (loop_lock_loss),
      .loop_lock_loss_ch  (loop_lock_loss_ch),
      .loop_dd_fallback   (loop_dd_fallback),
      .loop_dd_fallback_ch(loop_dd_fallback_ch),
      .unit_req_valid     (unit_req_valid),
      .unit_req_sel       (unit_req_sel),
      .unit_req_write     (unit_req_write),
      .unit_req_addr      (unit_req_addr),
      .unit_req_wdata     (unit_req_wdata),
      .unit_rsp_valid     (unit_rsp_valid),
      .unit_rsp_err       (unit_rsp_err),
      .unit_rsp_rdata     (unit_rsp_rdata),
      .acq_ho_valid       (acq_ho_valid),
      .acq_ho_ch          (acq_ho_ch),
      .acq_ho_words       (acq_ho_words),
      .host_ho_done       (host_ho_done),
      .host_ho_result     (host_ho_result),
      .meas_drop          (meas_drop),
      .blank_ev_sat       (blank_ev_sat),
      .mon_ev_alarm       (mon_ev_alarm),
      .host_q_base        (host_q_base),
      .host_q_size        (host_q_size),
      .host_q_read_idx    (host_q_read_idx),
      .host_q_enable      (host_q_enable),
      .host_q_clear       (host_q_clear),
      .dma_q_write_idx    (dma_q_write_idx),
      .dma_q_halted       (dma_q_halted),
      .dma_q_bresp        (dma_q_bresp),
      .dma_q_drop_count   (dma_q_drop_count),
      .dma_q_done         (dma_q_done),
      .dma_q_full_event   (dma_q_full_event),
      .dma_axi_error      (dma_axi_error)
  );

  // DMA
  jnd_dma #(
      .ACQ_STORAGE(1),
      .MON_SPAN   (MON_ENTRIES)
  ) u_dma (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .meas_valid      (meas_valid),
      .meas_data       (meas_data),
      .meas_last       (meas_last),
      .meas_ready      (meas_ready),
      .sym_valid       (dma_sym_valid),
      .sym_data        (dma_sym_data),
      .sym_mon_start   (dma_sym_mon_start),
      .sym_mon_rest    (dma_sym_mon_rest),
      .dma_mon_drop    (dma_mon_drop),
      .acq_valid       (acq_valid),
      .acq_data        (acq_data),
      .host_q_base     (host_q_base),
      .host_q_size     (host_q_size),
      .host_q_read_idx (host_q_read_idx),
      .host_q_enable   (host_q_enable),
      .host_q_clear    (host_q_clear),
      .dma_q_write_idx (dma_q_write_idx),
      .dma_q_halted    (dma_q_halted),
      .dma_q_bresp     (dma_q_bresp),
      .dma_q_drop_count(dma_q_drop_count),
      .dma_q_done      (dma_q_done),
      .dma_q_full_event(dma_q_full_event),
      .dma_axi_error   (dma_axi_error),
      .m_axi_awid      (m_axi_awid),
      .m_axi_awaddr    (m_axi_awaddr),
      .m_axi_awlen     (m_axi_awlen),
      .m_axi_awsize    (m_axi_awsize),
      .m_axi_awburst   (m_axi_awburst),
      .m_axi_awcache   (m_axi_awcache),
      .m_axi_awprot    (m_axi_awprot),
      .m_axi_awvalid   (m_axi_awvalid),
      .m_axi_awready   (m_axi_awready),
      .m_axi_wdata     (m_axi_wdata),
      .m_axi_wstrb     (m_axi_wstrb),
      .m_axi_wlast     (m_axi_wlast),
      .m_axi_wvalid    (m_axi_wvalid),
      .m_axi_wready    (m_axi_wready),
      .m_axi_bid       (m_axi_bid),
      .m_axi_bresp     (m_axi_bresp),
      .m_axi_bvalid    (m_axi_bvalid),
      .m_axi_bready    (m_axi_bready)
  );

endmodule
