// Codeless monitor. It follows an aiding channel through that channel's NCO
// tap, derives the chip, subcarrier and carrier timing of a component with an
// unknown code, and squares 21 delays of it chip by chip. At every integration
// end it updates its codeless PLL and SLL, tests the squared correlation shape
// and power, and writes a monitor record into the symbol queue.
module jnd_codeless #(
    parameter integer NUM_INPUTS  = 6,
    parameter integer NUM_ENGINES = 8
) (
    clk,
    rst_n,
    tb_tick,
    tb_sample_count,
    cond_i,
    cond_q,
    cond_blank,
    eng_tap_valid,
    eng_tap_slot,
    eng_tap_data,
    loop_lock_loss,
    loop_lock_loss_ch,
    unit_req_valid,
    unit_req_sel,
    unit_req_write,
    unit_req_addr,
    unit_req_wdata,
    mon_rsp_valid,
    mon_rsp_err,
    mon_rsp_rdata,
    mon_sym_valid,
    mon_sym_data,
    mon_sym_first,
    mon_sym_ready,
    dma_mon_drop,
    mon_ev_alarm
);

  `include "jnd_defs.vh"


  input wire clk;
  input wire rst_n;

  input wire tb_tick;
  input wire [63:0] tb_sample_count;

  input wire [MAX_INPUTS*CS_W-1:0] cond_i;
  input wire [MAX_INPUTS*CS_W-1:0] cond_q;
  input wire [MAX_INPUTS-1:0] cond_blank;

  input wire [NUM_ENGINES-1:0] eng_tap_valid;
  input wire [3*NUM_ENGINES-1:0] eng_tap_slot;
  input wire [TAP_W*NUM_ENGINES-1:0] eng_tap_data;

  input wire loop_lock_loss;
  input wire [5:0] loop_lock_loss_ch;

  input wire unit_req_valid;
  input wire [1:0] unit_req_sel;
  input wire unit_req_write;
  input wire [7:0] unit_req_addr;
  input wire [31:0] unit_req_wdata;
  output wire mon_rsp_valid;
  output wire mon_rsp_err;
  output wire [31:0] mon_rsp_rdata;

  output wire mon_sym_valid;
  output wire [127:0] mon_sym_data;
  output wire mon_sym_first;
  input wire mon_sym_ready;
  input wire dma_mon_drop;

  output wire mon_ev_alarm;


  // Registers
  wire        mon_run_write;
  wire [31:0] mon_reg_ctrl;
  wire [31:0] mon_reg_aid;
  wire [15:0] mon_reg_chip_ratio;
  wire [15:0] mon_reg_carr_ratio;
  wire [31:0] mon_reg_code_offset;
  wire [31:0] mon_reg_carr_offset;
  wire [31:0] mon_reg_spacing;
  wire [31:0] mon_reg_subcarrier;
  wire [20:0] mon_reg_pll_k1;
  wire [20:0] mon_reg_pll_k2;
  wire [20:0] mon_reg_sll_k1;
  wire [ 3:0] mon_reg_sll_tap;
  wire [15:0] mon_reg_pres_thr;
  wire [15:0] mon_reg_asym_thr;
  wire [31:0] mon_reg_power_min;
  wire [ 4:0] mon_reg_alarm_mask;
  wire        mon_running;
  wire        mon_waiting;
  wire [ 7:0] rec_next_seq;
  wire [ 4:0] rec_last_flags;
  wire        rec_taken;
  wire        mon_break_event;

  jnd_codeless_regs #(
      .NUM_INPUTS(NUM_INPUTS)
  ) u_regs (
      .clk                (clk),
      .rst_n              (rst_n),
      .unit_req_valid     (unit_req_valid),
      .unit_req_sel       (unit_req_sel),
      .unit_req_write     (unit_req_write),
      .unit_req_addr      (unit_req_addr),
      .unit_req_wdata     (unit_req_wdata),
      .mon_rsp_valid      (mon_rsp_valid),
      .mon_rsp_err        (mon_rsp_err),
      .mon_rsp_rdata      (mon_rsp_rdata),
      .mon_run_write      (mon_run_write),
      .mon_reg_ctrl       (mon_reg_ctrl),
      .mon_reg_aid        (mon_reg_aid),
      .mon_reg_chip_ratio (mon_reg_chip_ratio),
      .mon_reg_carr_ratio (mon_reg_carr_ratio),
      .mon_reg_code_offset(mon_reg_code_offset),
      .mon_reg_carr_offset(mon_reg_carr_offset),
      .mon_reg_spacing    (mon_reg_spacing),
      .mon_reg_subcarrier (mon_reg_subcarrier),
      .mon_reg_pll_k1     (mon_reg_pll_k1),
      .mon_reg_pll_k2     (mon_reg_pll_k2),
      .mon_reg_sll_k1     (mon_reg_sll_k1),
      .mon_reg_sll_tap    (mon_reg_sll_tap),
      .mon_reg_pres_thr   (mon_reg_pres_thr),
      .mon_reg_asym_thr   (mon_reg_asym_thr),
      .mon_reg_power_min  (mon_reg_power_min),
      .mon_reg_alarm_mask (mon_reg_alarm_mask),
      .mon_running        (mon_running),
      .mon_waiting        (mon_waiting),
      .mon_next_seq       (rec_next_seq),
      .mon_last_flags     (rec_last_flags),
      .mon_record_taken   (rec_taken),
      .mon_record_drop    (dma_mon_drop),
      .mon_break_event    (mon_break_event)
  );

  // Front end
  wire        mon_upd_valid;
  wire [ 7:0] mon_upd_tag;
  wire [31:0] mon_upd_apply;
  wire [31:0] mon_upd_tau;
  wire [47:0] mon_upd_rate;
  wire [47:0] mon_upd_step;
  wire        mon_bank_load;
  wire        mon_bank_valid;
  wire        mon_bank_start;
  wire        mon_bank_dump;
  wire [31:0] mon_bank_pp;
  wire [10:0] mon_bank_wi;
  wire [10:0] mon_bank_wq;
  wire [ 5:0] mon_bank_sc_half;
  wire        mon_bank_cos;
  wire [ 3:0] mon_bank_chip_shift;
  wire [31:0] mon_bank_spacing;
  wire [47:0] mon_hdr_n_end;
  wire [ 5:0] mon_hdr_channel;
  wire [ 7:0] mon_hdr_gen;
  wire [ 4:0] mon_hdr_len;
  wire        mon_hdr_first;
  wire        mon_hdr_pll_close;
  wire        mon_hdr_sll_close;
  wire        mon_hdr_marked;
  wire [47:0] mon_hdr_phi;
  wire [ 7:0] mon_hdr_tag;

  // Seen only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire        mon_tap_snapshot;
  wire        mon_tap_pick;
  /* verilator lint_on UNUSEDSIGNAL */

  jnd_codeless_front #(
      .NUM_INPUTS (NUM_INPUTS),
      .NUM_ENGINES(NUM_ENGINES)
  ) u_front (
      .clk                (clk),
      .rst_n              (rst_n),
      .tb_tick            (tb_tick),
      .tb_sample_count    (tb_sample_count),
      .cond_i             (cond_i),
      .cond_q             (cond_q),
      .cond_blank         (cond_blank),
      .eng_tap_valid      (eng_tap_valid),
      .eng_tap_slot       (eng_tap_slot),
      .eng_tap_data       (eng_tap_data),
      .loop_lock_loss     (loop_lock_loss),
      .loop_lock_loss_ch  (loop_lock_loss_ch),
      .mon_run_write      (mon_run_write),
      .mon_reg_ctrl       (mon_reg_ctrl),
      .mon_reg_aid        (mon_reg_aid),
      .mon_reg_chip_ratio (mon_reg_chip_ratio),
      .mon_reg_carr_ratio (mon_reg_carr_ratio),
      .mon_reg_code_offset(mon_reg_code_offset),
      .mon_reg_carr_offset(mon_reg_carr_offset),
      .mon_reg_spacing    (mon_reg_spacing),
      .mon_reg_subcarrier (mon_reg_subcarrier),
      .mon_upd_valid      (mon_upd_valid),
      .mon_upd_tag        (mon_upd_tag),
      .mon_upd_apply      (mon_upd_apply),
      .mon_upd_tau        (mon_upd_tau),
      .mon_upd_rate       (mon_upd_rate),
      .mon_upd_step       (mon_upd_step),
      .mon_bank_load      (mon_bank_load),
      .mon_bank_valid     (mon_bank_valid),
      .mon_bank_start     (mon_bank_start),
      .mon_bank_dump      (mon_bank_dump),
      .mon_bank_pp        (mon_bank_pp),
      .mon_bank_wi        (mon_bank_wi),
      .mon_bank_wq        (mon_bank_wq),
      .mon_bank_sc_half   (mon_bank_sc_half),
      .mon_bank_cos       (mon_bank_cos),
      .mon_bank_chip_shift(mon_bank_chip_shift),
      .mon_bank_spacing   (mon_bank_spacing),
      .mon_hdr_n_end      (mon_hdr_n_end),
      .mon_hdr_channel    (mon_hdr_channel),
      .mon_hdr_gen        (mon_hdr_gen),
      .mon_hdr_len        (mon_hdr_len),
      .mon_hdr_first      (mon_hdr_first),
      .mon_hdr_pll_close  (mon_hdr_pll_close),
      .mon_hdr_sll_close  (mon_hdr_sll_close),
      .mon_hdr_marked     (mon_hdr_marked),
      .mon_hdr_phi        (mon_hdr_phi),
      .mon_hdr_tag        (mon_hdr_tag),
      .mon_running        (mon_running),
      .mon_waiting        (mon_waiting),
      .mon_break_event    (mon_break_event),
      .mon_tap_snapshot   (mon_tap_snapshot),
      .mon_tap_pick       (mon_tap_pick)
  );

  // Delay bank and dump buffer
  wire                 bank_dump_done;
  wire [MON_SUM_W-1:0] bank_dump_or;
  wire [         23:0] bank_dump_chips;
  wire [          4:0] bank_rd_delay;
  wire [MON_SUM_W-1:0] bank_rd_sr;
  wire [MON_SUM_W-1:0] bank_rd_si;
  wire                 bank_rd_sat;

  jnd_codeless_bank u_bank (
      .clk            (clk),
      .rst_n          (rst_n),
      .bank_load      (mon_bank_load),
      .bank_valid     (mon_bank_valid),
      .bank_start     (mon_bank_start),
      .bank_dump      (mon_bank_dump),
      .bank_pp        (mon_bank_pp),
      .bank_wi        (mon_bank_wi),
      .bank_wq        (mon_bank_wq),
      .bank_sc_half   (mon_bank_sc_half),
      .bank_cos       (mon_bank_cos),
      .bank_chip_shift(mon_bank_chip_shift),
      .bank_spacing   (mon_bank_spacing),
      .bank_dump_done (bank_dump_done),
      .bank_dump_or   (bank_dump_or),
      .bank_dump_chips(bank_dump_chips),
      .bank_rd_delay  (bank_rd_delay),
      .bank_rd_sr     (bank_rd_sr),
      .bank_rd_si     (bank_rd_si),
      .bank_rd_sat    (bank_rd_sat)
  );

  // Loop update
  wire        loop_busy;
  wire        loop_done;
  wire [ 4:0] loop_rd_delay;
  wire [ 4:0] loop_shift;
  wire [ 4:0] loop_flags;
  wire [ 4:0] loop_alarm_mask;
  wire [15:0] loop_ep16;
  wire [15:0] loop_es16;
  wire [29:0] loop_m_prompt;
  wire [30:0] loop_m_off;
  wire [34:0] loop_asym;
  wire [47:0] loop_pll_rate;
  wire [47:0] loop_pll_phase;
  wire [31:0] loop_tau;

  jnd_codeless_loop u_loop (
      .clk               (clk),
      .rst_n             (rst_n),
      .loop_dump_done    (bank_dump_done),
      .loop_dump_or      (bank_dump_or),
      .loop_rd_delay     (loop_rd_delay),
      .loop_rd_sr        (bank_rd_sr),
      .loop_rd_si        (bank_rd_si),
      .loop_rd_sat       (bank_rd_sat),
      .loop_hdr_n_end    (mon_hdr_n_end[31:0]),
      .loop_hdr_first    (mon_hdr_first),
      .loop_hdr_pll_close(mon_hdr_pll_close),
      .loop_hdr_sll_close(mon_hdr_sll_close),
      .loop_hdr_marked   (mon_hdr_marked),
      .loop_hdr_tag      (mon_hdr_tag),
      .mon_reg_pll_k1    (mon_reg_pll_k1),
      .mon_reg_pll_k2    (mon_reg_pll_k2),
      .mon_reg_sll_k1    (mon_reg_sll_k1),
      .mon_reg_sll_tap   (mon_reg_sll_tap),
      .mon_reg_pres_thr  (mon_reg_pres_thr),
      .mon_reg_asym_thr  (mon_reg_asym_thr),
      .mon_reg_power_min (mon_reg_power_min),
      .mon_reg_alarm_mask(mon_reg_alarm_mask),
      .loop_busy         (loop_busy),
      .loop_done         (loop_done),
      .loop_shift        (loop_shift),
      .loop_flags        (loop_flags),
      .loop_alarm_mask   (loop_alarm_mask),
      .loop_ep16         (loop_ep16),
      .loop_es16         (loop_es16),
      .loop_m_prompt     (loop_m_prompt),
      .loop_m_off        (loop_m_off),
      .loop_asym         (loop_asym),
      .loop_pll_rate     (loop_pll_rate),
      .loop_pll_phase    (loop_pll_phase),
      .loop_tau          (loop_tau),
      .mon_upd_valid     (mon_upd_valid),
      .mon_upd_tag       (mon_upd_tag),
      .mon_upd_apply     (mon_upd_apply),
      .mon_upd_tau       (mon_upd_tau),
      .mon_upd_rate      (mon_upd_rate),
      .mon_upd_step      (mon_upd_step)
  );

  // Record writer; the loop owns the dump buffer read port while it runs
  wire [4:0] rec_rd_delay;
  // Seen only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire       rec_busy;
  /* verilator lint_on UNUSEDSIGNAL */

  assign bank_rd_delay = loop_busy ? loop_rd_delay : rec_rd_delay;

  jnd_codeless_rec u_rec (
      .clk            (clk),
      .rst_n          (rst_n),
      .rec_start      (loop_done),
      .rec_n_end      (mon_hdr_n_end),
      .rec_channel    (mon_hdr_channel),
      .rec_gen        (mon_hdr_gen),
      .rec_len        (mon_hdr_len),
      .rec_first      (mon_hdr_first),
      .rec_pll_close  (mon_hdr_pll_close),
      .rec_sll_close  (mon_hdr_sll_close),
      .rec_phi        (mon_hdr_phi),
      .rec_chips      (bank_dump_chips),
      .loop_shift     (loop_shift),
      .loop_flags     (loop_flags),
      .loop_alarm_mask(loop_alarm_mask),
      .loop_ep16      (loop_ep16),
      .loop_es16      (loop_es16),
      .loop_m_prompt  (loop_m_prompt),
      .loop_m_off     (loop_m_off),
      .loop_asym      (loop_asym),
      .loop_pll_rate  (loop_pll_rate),
      .loop_pll_phase (loop_pll_phase),
      .loop_tau       (loop_tau),
      .rec_rd_delay   (rec_rd_delay),
      .rec_rd_sr      (bank_rd_sr),
      .rec_rd_si      (bank_rd_si),
      .rec_rd_sat     (bank_rd_sat),
      .mon_sym_valid  (mon_sym_valid),
      .mon_sym_data   (mon_sym_data),
      .mon_sym_first  (mon_sym_first),
      .mon_sym_ready  (mon_sym_ready),
      .rec_busy       (rec_busy),
      .rec_taken      (rec_taken),
      .mon_ev_alarm   (mon_ev_alarm),
      .rec_next_seq   (rec_next_seq),
      .rec_last_flags (rec_last_flags)
  );

endmodule
