// Binds of the DMA checkers for the DMA bench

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
    .DEPTH_WORDS(DEPTH_WORDS),
    .REC_BYTES  (REC_BYTES),
    .PTR_W      (PTR_W),
    .IDX_W      (IDX_W),
    .OUT_W      (OUT_W)
) u_dma_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .wr_ptr         (wr_ptr),
    .send_ptr       (send_ptr),
    .commit_ptr     (commit_ptr),
    .running        (running),
    .halted         (halted),
    .size_q         (size_q),
    .issue_idx      (issue_idx),
    .write_idx      (write_idx),
    .host_read_idx  (host_read_idx),
    .at_record_start(at_record_start),
    .out_count      (out_count),
    .burst_offer    (burst_offer),
    .burst_take     (burst_take),
    .burst_len      (burst_len),
    .b_valid        (b_valid),
    .q_done         (q_done)
);
