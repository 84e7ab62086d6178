// Binds of the AXI4-Lite and host checkers for the host bench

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
