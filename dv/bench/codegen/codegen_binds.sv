// Binds of the code generator and code RAM checkers

bind jnd_code_gen jnd_code_gen_chk u_code_gen_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .cg_load_valid   (cg_load_valid),
    .cg_load_slot    (cg_load_slot),
    .cg_ready        (cg_ready),
    .cg_started      (cg_started),
    .fetch_slot_busy (fetch_slot_busy),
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
    .TAG_W     (TAG_W),
    .LATENCY   (2 + RSP_REG)
) u_code_ram_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .bank_live       (bank_live),
    .bank_req_valid  (bank_req_valid),
    .bank_req_write  (bank_req_write),
    .bank_req_ready  (bank_req_ready),
    .bank_tag_mux    (bank_tag_mux),
    .bank_rsp_valid  (bank_rsp_valid),
    .bank_rsp_tag    (bank_rsp_tag),
    .bank_write_event(bank_write_event)
);
