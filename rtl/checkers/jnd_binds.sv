// Binds of the unit checkers for top-level simulation and lint
bind jnd_timebase jnd_timebase_chk u_timebase_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .tb_tick        (tb_tick),
    .tb_phase       (tb_phase),
    .tb_sample_count(tb_sample_count),
    .tb_cycle_count (tb_cycle_count),
    .tb_epoch       (tb_epoch),
    .tb_epoch_tick  (tb_epoch_tick),
    .tb_tmark_count (tb_tmark_count),
    .tb_tmark_event (tb_tmark_event),
    .pps            (pps),
    .host_pps_enable(host_pps_enable)
);

bind jnd_cond jnd_cond_chk u_cond_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .tb_tick          (tb_tick),
    .tb_phase         (tb_phase),
    .fe_strobe        (fe_strobe),
    .cond_i           (cond_i),
    .cond_q           (cond_q),
    .cond_blank       (cond_blank),
    .cond_strobe_phase(cond_strobe_phase),
    .cond_strobe_seen (cond_strobe_seen),
    .cond_miss_count  (cond_miss_count),
    .cond_double_count(cond_double_count),
    .cond_ev_phase    (cond_ev_phase),
    .cond_ev_miss     (cond_ev_miss),
    .cond_ev_double   (cond_ev_double)
);

bind jnd_blanker jnd_blanker_chk u_blanker_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .tb_tick        (tb_tick),
    .step_q         (step_q),
    .cond_i         (cond_i),
    .cond_q         (cond_q),
    .cond_blank     (cond_blank),
    .blank_out_i    (blank_out_i),
    .blank_out_q    (blank_out_q),
    .blank_out_flag (blank_out_flag),
    .out_own_q      (out_own_q),
    .own_line_q     (own_line_q),
    .filled_q       (filled_q),
    .count_q        (count_q),
    .run_q          (run_q),
    .floor_q        (floor_q),
    .blank_ev_sat   (blank_ev_sat),
    .blank_rsp_valid(blank_rsp_valid),
    .blank_rsp_err  (blank_rsp_err),
    .blank_rsp_rdata(blank_rsp_rdata),
    .answer_write_q (answer_write_q),
    .answer_word_q  (answer_word_q),
    .commit_valid_q (commit_valid_q),
    .commit_word_q  (commit_word_q)
);

bind jnd_top jnd_front_chk #(
    .NOTCH_EN(NOTCH_EN)
) u_front_chk (
    .clk           (clk),
    .rst_n         (rst_sync_n),
    .tb_tick       (tb_tick),
    .blank_out_i   (blank_out_i),
    .blank_out_q   (blank_out_q),
    .blank_out_flag(blank_out_flag),
    .front_i       (front_i),
    .front_q       (front_q),
    .front_blank   (front_blank)
);

bind jnd_meas jnd_meas_chk u_meas_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .tb_epoch_tick(tb_epoch_tick),
    .cap_rd_valid (cap_rd_valid),
    .cap_rd_ch    (cap_rd_ch),
    .meas_valid   (meas_valid),
    .meas_data    (meas_data),
    .meas_last    (meas_last),
    .meas_ready   (meas_ready),
    .meas_drop    (meas_drop)
);

bind jnd_code_gen jnd_code_gen_chk u_code_gen_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .cg_load_valid   (cg_load_valid),
    .cg_load_slot    (cg_load_slot),
    .cg_ready        (cg_ready),
    .cg_started      (cg_started),
    .cg_op_valid     (cg_op_valid),
    .cg_op_slot      (cg_op_slot),
    .cg_op_first     (cg_op_first),
    .cg_op_advance   (cg_op_advance),
    .cg_out_valid    (cg_out_valid),
    .cg_out_slot     (cg_out_slot),
    .mc_word_late    (mc_word_late),
    .wb_fetch_valid_q(wb_fetch_valid_q),
    .wb_fetch_slot_q (wb_fetch_slot_q),
    .cg_load_valid_q (cg_load_valid_q),
    .cg_load_slot_q  (cg_load_slot_q),
    .cg_slot_s1      (cg_slot_s1),
    .cg_update_s1    (cg_update_s1),
    .cg_run_s0       (cg_run_s0),
    .cg_prep_s0      (cg_prep_s0),
    .mc_fill_valid   (mc_fill_valid),
    .mc_fill_stream  (mc_fill_stream),
    .mc_fill_next    (mc_fill_next),
    .mc_req_valid    (mc_req_valid),
    .mc_req_addr     (mc_req_addr),
    .mc_req_tag      (mc_req_tag),
    .mc_req_ready    (mc_req_ready),
    .sc_req_valid    (sc_req_valid),
    .sc_req_addr     (sc_req_addr),
    .sc_req_tag      (sc_req_tag),
    .sc_req_ready    (sc_req_ready)
);

bind jnd_code_ram_bank jnd_code_ram_chk #(
    .REQUESTERS(REQUESTERS),
    .TAG_W     (TAG_W)
) u_code_ram_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .bank_req_valid  (bank_req_valid),
    .bank_req_write  (bank_req_write),
    .bank_req_ready  (bank_req_ready),
    .bank_tag_mux    (bank_tag_mux),
    .bank_rsp_valid  (bank_rsp_valid),
    .bank_rsp_tag    (bank_rsp_tag),
    .bank_write_event(bank_write_event)
);

bind jnd_corr_engine jnd_corr_engine_chk u_engine_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .eng_phase             (eng_phase),
    .eng_valid_s0          (eng_valid_s0),
    .eng_proc_epoch        (eng_proc_epoch),
    .eng_proc_sample       (eng_proc_sample),
    .eng_slot_s0           (eng_slot_s0),
    .eng_state_s0          (eng_state_s0),
    .eng_active_s0         (u_pipe.eng_active_s0),
    .eng_start_s0          (u_pipe.eng_start_s0),
    .eng_pilot_dump_s0     (u_pipe.eng_pilot_dump_s0),
    .eng_commit_apply_s0   (eng_commit_apply_s0),
    .eng_restart_apply_s0  (eng_restart_apply_s0),
    .eng_stage_apply_s0    (eng_stage_apply_s0),
    .cg_op_valid           (cg_op_valid),
    .cg_op_slot            (cg_op_slot),
    .cg_op_first           (cg_op_first),
    .cg_op_advance         (cg_op_advance),
    .cg_out_valid          (cg_out_valid),
    .cg_out_slot           (cg_out_slot),
    .cg_chip               (cg_chip),
    .eng_active_s4         (u_pipe.eng_active_s4),
    .eng_slot_s4           (u_pipe.eng_slot_s4),
    .eng_active_s5         (u_pipe.eng_active_s5),
    .eng_slot_s5           (u_pipe.eng_slot_s5),
    .eng_blank_s5          (u_pipe.eng_blank_s5),
    .eng_pilot_done_s5     (u_pipe.eng_pilot_done_s5),
    .eng_blank_count_s5    (u_pipe.u_acc.eng_blank_count_s5),
    .eng_blank_base_s5     (u_pipe.u_acc.eng_blank_base_s5),
    .eng_cap_wr_valid      (eng_cap_wr_valid),
    .eng_cap_wr_slot       (eng_cap_wr_slot),
    .cg_load_valid         (cg_load_valid),
    .cg_load_slot          (cg_load_slot),
    .cg_load_code_len      (cg_load_code_len),
    .cg_ready              (cg_ready),
    .eng_mbox_overrun      (eng_mbox_overrun),
    .ctx_wr_valid          (ctx_wr_valid),
    .ctx_rd_valid          (ctx_rd_valid),
    .eng_cmd_state         (u_ctl.u_cmd.eng_cmd_state),
    .eng_tap_valid         (eng_tap_valid),
    .eng_tap_slot          (eng_tap_slot),
    .eng_tap_data          (eng_tap_data),
    .eng_spacing           (eng_spacing),
    .eng_mbox_wr_valid     (eng_mbox_wr_valid),
    .eng_mbox_wr_pilot_done(eng_mbox_wr_data[DR_PILOT_DONE]),
    .eng_mbox_wr_first     (eng_mbox_wr_data[DR_FIRST])
);

bind jnd_loop jnd_loop_chk #(
    .DR_WIDTH(DR_WIDTH)
) u_loop_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .mbox_full     (mbox_full),
    .mbox_rd_valid (mbox_rd_valid),
    .mbox_rd_ch    (mbox_rd_ch),
    .mbox_rd_data  (mbox_rd_data),
    .upd_valid     (upd_valid),
    .upd_ch        (upd_data[5:0]),
    .sym_valid     (sym_valid),
    .loop_lock_loss(loop_lock_loss),
    .ram_en        (ram_en),
    .ram_we        (ram_we),
    .sched_issue   (sched_issue),
    .dp_wr_valid   (dp_wr_valid),
    .sched_phase   (sched_phase),
    .dbg_rd_valid  (dbg_rd_valid),
    .dbg_rd_done   (dbg_rd_done)
);

bind jnd_host jnd_axil_chk u_axil_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_wvalid (s_axil_wvalid),
    .s_axil_wready (s_axil_wready),
    .s_axil_bresp  (s_axil_bresp),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_bready (s_axil_bready),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_rdata  (s_axil_rdata),
    .s_axil_rresp  (s_axil_rresp),
    .s_axil_rvalid (s_axil_rvalid),
    .s_axil_rready (s_axil_rready)
);

bind jnd_host jnd_host_chk #(
    .NUM_ENGINES (NUM_ENGINES),
    .UNIT_PRESENT(UNIT_PRESENT)
) u_host_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .acc_start         (acc_start),
    .acc_done          (acc_done),
    .acc_wstrb         (acc_wstrb),
    .unit_req_valid    (unit_req_valid),
    .unit_req_sel      (unit_req_sel),
    .unit_req_write    (unit_req_write),
    .unit_rsp_valid    (unit_rsp_valid),
    .acq_ho_valid      (acq_ho_valid),
    .acq_ho_ch         (acq_ho_ch),
    .acq_ho_words      (acq_ho_words),
    .host_ho_done      (host_ho_done),
    .host_ho_result    (host_ho_result),
    .ctx_wr_valid      (ctx_wr_valid),
    .ctx_rd_valid      (ctx_rd_valid),
    .cmd_valid         (cmd_valid),
    .eng_ctx_wr_refused(eng_ctx_wr_refused),
    .ctx_grant_host    (u_ctx.ctx_grant_host),
    .ctx_grant_ho      (u_ctx.ctx_grant_ho),
    .ctx_busy_q        (u_ctx.ctx_busy_q),
    .ctx_loading       (u_ctx.ctx_loading),
    .ctx_owner_host_q  (u_ctx.ctx_owner_host_q),
    .ctx_op_q          (u_ctx.ctx_op_q),
    .ctx_answer        (u_ctx.ctx_answer),
    .ctx_ho_ch_q       (u_ctx.ctx_ho_ch_q),
    .seq_ctx_op        (seq_ctx_op),
    .seq_ctx_ch        (seq_ctx_ch)
);

bind jnd_dma jnd_axi_wr_chk #(
    .MAX_OUTSTANDING(MAX_OUTSTANDING),
    .MEAS_REC_WORDS (MEAS_REC_WORDS)
) u_axi_wr_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .m_axi_awid   (m_axi_awid),
    .m_axi_awaddr (m_axi_awaddr),
    .m_axi_awlen  (m_axi_awlen),
    .m_axi_awsize (m_axi_awsize),
    .m_axi_awburst(m_axi_awburst),
    .m_axi_awcache(m_axi_awcache),
    .m_axi_awprot (m_axi_awprot),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_wdata  (m_axi_wdata),
    .m_axi_wstrb  (m_axi_wstrb),
    .m_axi_wlast  (m_axi_wlast),
    .m_axi_wvalid (m_axi_wvalid),
    .m_axi_wready (m_axi_wready),
    .m_axi_bvalid (m_axi_bvalid),
    .m_axi_bready (m_axi_bready),
    .meas_valid   (meas_valid),
    .meas_ready   (meas_ready),
    .meas_data    (meas_data),
    .meas_last    (meas_last),
    .beat_level   (beat_level),
    .beat_push    (beat_push),
    .beat_pop     (beat_pop),
    .oq_count     (8'(oq_count)),
    .grant        (grant),
    .b_accept     (b_accept)
);

bind jnd_dma_queue jnd_dma_chk #(
    .ENTRY_WORDS(ENTRY_WORDS),
    .DEPTH_WORDS(DEPTH_WORDS),
    .REC_WORDS  (REC_WORDS),
    .REC_BYTES  (REC_BYTES),
    .STREAM     (STREAM),
    .STORAGE    (STORAGE),
    .PTR_W      (PTR_W),
    .IDX_W      (IDX_W),
    .OUT_W      (OUT_W)
) u_dma_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .push_valid     (push_valid),
    .push_ready     (push_ready),
    .push_drop      (push_drop),
    .host_base      (host_base),
    .host_size      (host_size),
    .host_enable    (host_enable),
    .wr_ptr         (wr_ptr),
    .send_ptr       (send_ptr),
    .commit_ptr     (commit_ptr),
    .running        (running),
    .halted         (halted),
    .size_q         (size_q),
    .issue_idx      (issue_idx),
    .write_idx      (write_idx),
    .host_read_idx  (host_read_idx[IDX_W-1:0]),
    .at_record_start(at_record_start),
    .out_count      (out_count),
    .burst_offer    (burst_offer),
    .burst_take     (burst_take),
    .burst_addr     (burst_addr),
    .burst_len      (burst_len),
    .burst_last     (burst_last),
    .burst_next_idx (burst_next_idx),
    .burst_start_ptr(burst_start_ptr),
    .burst_next_ptr (burst_next_ptr),
    .rd_en          (rd_en),
    .rd_ptr         (rd_ptr),
    .b_valid        (b_valid),
    .b_resp         (b_resp),
    .q_done         (q_done)
);

bind jnd_top jnd_top_chk #(
    .NUM_ENGINES(NUM_ENGINES)
) u_top_chk (
    .clk             (clk),
    .rst_n           (rst_sync_n),
    .eng_mbox_overrun(eng_mbox_overrun),
    .eng_late        (eng_late),
    .tb_epoch_tick   (tb_epoch_tick),
    .tb_sample_count (tb_sample_count)
);

bind jnd_acq_fft_dif jnd_acq_fft_chk #(
    .LOG2N_MAX  (LOG2N_MAX),
    .BIT_REVERSE(1)
) u_fft_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .fft_log2n    (fft_log2n),
    .fft_in_valid (fft_in_valid),
    .fft_flush    (fft_flush),
    .fft_out_valid(fft_out_valid),
    .fft_out_index(fft_out_index),
    .fft_out_first(fft_out_first),
    .fft_out_last (fft_out_last),
    .fft_busy     (fft_busy)
);

bind jnd_acq_fft_dit jnd_acq_fft_chk #(
    .LOG2N_MAX  (LOG2N_MAX),
    .BIT_REVERSE(0)
) u_fft_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .fft_log2n    (fft_log2n),
    .fft_in_valid (fft_in_valid),
    .fft_flush    (fft_flush),
    .fft_out_valid(fft_out_valid),
    .fft_out_index(fft_out_index),
    .fft_out_first(fft_out_first),
    .fft_out_last (fft_out_last),
    .fft_busy     (fft_busy)
);

bind jnd_acq jnd_acq_chk u_acq_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .unit_req_valid  (unit_req_valid),
    .unit_req_sel    (unit_req_sel),
    .acq_rsp_valid   (acq_rsp_valid),
    .acq_rsp_err     (acq_rsp_err),
    .acq_rsp_rdata   (acq_rsp_rdata),
    .regs_fifo_level (regs_fifo_level),
    .fifo_write      (u_regs.fifo_write),
    .ctl_fifo_pop    (ctl_fifo_pop),
    .ctl_busy        (ctl_busy),
    .push_ho_ctrl    (u_regs.stage_ho_ctrl),
    .ctl_abort_held  (u_ctl.abort_held),
    .ctl_abort_now   (u_ctl.abort_now),
    .ctl_rec_push    (ctl_rec_push),
    .tpl_host_write  (u_regs.tpl_host && u_regs.rq_write_s1),
    .tpl_write       (u_regs.tpl_write),
    .tpl_addr        (u_regs.tpl_addr),
    .regs_flush      (regs_flush),
    .flushed_count   (u_regs.flushed_count),
    .ctl_flushed_take(ctl_flushed_take),
    .acq_mc_req_valid(acq_mc_req_valid),
    .acq_mc_req_addr (acq_mc_req_addr),
    .acq_mc_req_ready(acq_mc_req_ready),
    .acq_mc_rsp_valid(acq_mc_rsp_valid),
    .acq_ho_valid    (acq_ho_valid),
    .acq_ho_ch       (acq_ho_ch),
    .acq_ho_words    (acq_ho_words),
    .host_ho_done    (host_ho_done),
    .acq_valid       (acq_valid),
    .acq_data        (acq_data),
    .feed_fft_valid  (feed_fft_valid),
    .ctl_dif_flush   (ctl_dif_flush),
    .prod_fft_valid  (prod_fft_valid),
    .ctl_dit_flush   (ctl_dit_flush),
    .snap_start      (ctl_snap_start),
    .snap_add        (u_snap.add_s2),
    .snap_write      (u_snap.write_s5),
    .feed_rd_valid   (feed_rd_valid),
    .cache_write     (prod_cache_wr_valid),
    .cache_read      (prod_cache_rd_valid),
    .sum_read        (u_accum.pair_read),
    .sum_write       (u_accum.pair_r3),
    .mag_valid       (u_accum.mag_valid),
    .mag_lag         (u_accum.mag_lag)
);
