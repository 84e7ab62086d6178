// Proof harness for the DMA queues at small size: every accepted measurement
// word and symbol record is written in order, at its ring offset, and
// committed once, whatever the AXI backpressure, error responses, halts,
// clears and software read index do.
module dma_queues #(
    parameter logic [1:0] QUEUES = 2'b11
) (
    input logic clk,
    input logic meas_offer,
    input logic sym_offer,
    input logic awready,
    input logic wready,
    input logic bvalid,
    input logic berror,
    input logic consume,
    input logic clear
);

  localparam int REC_WORDS = 2;
  localparam int MEAS_DEPTH = 4;
  localparam int SYM_DEPTH = 2;
  localparam int MAX_OUT = 2;
  localparam logic [31:0] MEAS_BASE = 32'h0000_0FE8;
  localparam logic [31:0] MEAS_SIZE = 32'd48;
  localparam logic [31:0] SYM_BASE = 32'h0000_2FE8;
  localparam logic [31:0] SYM_SIZE = 32'd40;
  localparam logic [1:0] TAG_MEAS = 2'b01;
  localparam logic [1:0] TAG_SYM = 2'b10;

  // One reset cycle at the start
  logic rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  // Software side
  logic [31:0] meas_read_idx = 32'd0;
  logic [31:0] sym_read_idx = 32'd0;
  logic [95:0] dma_q_write_idx;
  logic [ 2:0] dma_q_halted;
  logic [ 5:0] dma_q_bresp;
  logic [95:0] dma_q_drop_count;
  logic [ 2:0] dma_q_done;
  logic        dma_q_full_event;
  logic        dma_axi_error;

  always @(posedge clk) begin
    if (consume) begin
      meas_read_idx <= dma_q_write_idx[31:0];
      sym_read_idx  <= dma_q_write_idx[63:32];
    end
  end

  // Producers: word and record numbers are the data
  logic [  7:0] meas_accepted = 8'd0;
  logic [  7:0] sym_accepted = 8'd0;
  logic         meas_valid = 1'b0;
  logic         meas_ready;
  logic [  7:0] sym_committed = 8'd0;
  logic [  7:0] meas_committed = 8'd0;
  wire  [  7:0] sym_held = sym_accepted - sym_committed - {7'd0, dma_q_done[1]};
  wire          sym_push = sym_offer && rst_n && QUEUES[1];
  wire          sym_taken = sym_push && (sym_held < SYM_DEPTH);
  wire  [ 63:0] meas_data = {TAG_MEAS, 54'd0, meas_accepted};
  wire          meas_last = meas_accepted[0];
  wire  [127:0] sym_data = {TAG_SYM, 53'd0, sym_accepted, 1'b1, TAG_SYM, 53'd0, sym_accepted, 1'b0};

  always @(posedge clk) begin
    if (!rst_n) begin
      meas_valid <= 1'b0;
    end else begin
      if (meas_valid && meas_ready) meas_accepted <= meas_accepted + 8'd1;
      if (!meas_valid || meas_ready) meas_valid <= meas_offer && QUEUES[0];
      if (sym_taken) sym_accepted <= sym_accepted + 8'd1;
      if (dma_q_done[0]) meas_committed <= meas_committed + 8'd1;
      if (dma_q_done[1]) sym_committed <= sym_committed + 8'd1;
    end
  end

  // AXI slave: a response only for a burst whose address and data are in
  logic [ 3:0] m_axi_awid;
  logic [31:0] m_axi_awaddr;
  logic [ 7:0] m_axi_awlen;
  logic [ 2:0] m_axi_awsize;
  logic [ 1:0] m_axi_awburst;
  logic [ 3:0] m_axi_awcache;
  logic [ 2:0] m_axi_awprot;
  logic        m_axi_awvalid;
  logic [63:0] m_axi_wdata;
  logic [ 7:0] m_axi_wstrb;
  logic        m_axi_wlast;
  logic        m_axi_wvalid;
  logic        m_axi_bready;
  logic [ 3:0] aw_count = 4'd0;
  logic [ 3:0] w_count = 4'd0;
  logic [ 3:0] b_count = 4'd0;
  logic        bvalid_q = 1'b0;
  logic        berror_q = 1'b0;
  wire  [ 1:0] bresp = {berror, 1'b0};
  wire         aw_take = m_axi_awvalid && awready;
  wire         w_take = m_axi_wvalid && wready;
  wire         b_take = bvalid && m_axi_bready;

  always @(posedge clk) begin
    if (rst_n) begin
      aw_count <= aw_count + {3'd0, aw_take};
      w_count  <= w_count + {3'd0, w_take && m_axi_wlast};
      b_count  <= b_count + {3'd0, b_take};
      assume (!bvalid || (aw_count != b_count && w_count != b_count));
      if (bvalid_q) assume (bvalid && berror == berror_q);
    end else begin
      assume (!bvalid);
    end
    bvalid_q <= bvalid && !b_take;
    berror_q <= berror;
  end

  jnd_dma #(
      .MEAS_REC_WORDS (REC_WORDS),
      .MEAS_DEPTH     (MEAS_DEPTH),
      .SYM_DEPTH      (SYM_DEPTH),
      .ACQ_DEPTH      (2),
      .MAX_OUTSTANDING(MAX_OUT),
      .MON_SPAN       (SYM_DEPTH)
  ) u_dma (
      .clk             (clk),
      .rst_n           (rst_n),
      .meas_valid      (meas_valid),
      .meas_data       (meas_data),
      .meas_last       (meas_last),
      .meas_ready      (meas_ready),
      .sym_valid       (sym_push),
      .sym_data        (sym_data),
      .sym_mon_start   (1'b0),
      .sym_mon_rest    (1'b0),
      .dma_mon_drop    (),
      .acq_valid       (1'b0),
      .acq_data        (256'd0),
      .host_q_base     ({32'd0, SYM_BASE, MEAS_BASE}),
      .host_q_size     ({32'd0, SYM_SIZE, MEAS_SIZE}),
      .host_q_read_idx ({32'd0, sym_read_idx, meas_read_idx}),
      .host_q_enable   ({1'b0, QUEUES}),
      .host_q_clear    ({1'b0, clear, clear}),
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
      .m_axi_awready   (awready),
      .m_axi_wdata     (m_axi_wdata),
      .m_axi_wstrb     (m_axi_wstrb),
      .m_axi_wlast     (m_axi_wlast),
      .m_axi_wvalid    (m_axi_wvalid),
      .m_axi_wready    (wready),
      .m_axi_bid       (4'd0),
      .m_axi_bresp     (bresp),
      .m_axi_bvalid    (bvalid),
      .m_axi_bready    (m_axi_bready)
  );

  // Beats in order, each with the ring offset its word must land on. After a
  // halt is cleared the queue writes again from the first uncommitted word.
  logic [7:0] meas_next = 8'd0;
  logic [7:0] sym_next = 8'd0;
  logic [6:0] meas_next_off = 7'd0;
  logic [6:0] sym_next_off = 7'd0;
  logic [6:0] meas_commit_off = 7'd0;
  logic [6:0] sym_commit_off = 7'd0;
  logic [2:0] halted_q = 3'd0;
  wire [1:0] beat_tag = m_axi_wdata[63:62];
  wire [7:0] beat_number = m_axi_wdata[7:0];
  wire [6:0] meas_step = (meas_next_off == 7'd40) ? 7'd0 : meas_next_off + 7'd8;
  wire [6:0] sym_step = (sym_next_off == 7'd32) ? 7'd0 : sym_next_off + 7'd8;
  wire  [6:0] meas_commit_step = (meas_commit_off >= 7'd32) ? meas_commit_off - 7'd32 : meas_commit_off + 7'd16;
  wire  [6:0] sym_commit_step = (sym_commit_off >= 7'd24) ? sym_commit_off - 7'd24 : sym_commit_off + 7'd16;
  wire [6:0] meas_commit_now = dma_q_done[0] ? meas_commit_step : meas_commit_off;
  wire [6:0] sym_commit_now = dma_q_done[1] ? sym_commit_step : sym_commit_off;

  // Burst start: the address and the first beat's offset are queued on each
  // side and compared in order, since data may lead its address
  logic [31:0] aw_addr_fifo[4];
  logic [1:0] aw_head = 2'd0;
  logic [1:0] aw_tail = 2'd0;
  logic [8:0] beat_fifo[4];
  logic [1:0] beat_head = 2'd0;
  logic [1:0] beat_tail = 2'd0;
  logic in_burst = 1'b0;
  wire pair_ready = (aw_head != aw_tail) && (beat_head != beat_tail);
  wire [8:0] first_beat = beat_fifo[beat_head];
  wire [31:0] first_addr = aw_addr_fifo[aw_head];
  wire [6:0] beat_off = (beat_tag == TAG_MEAS) ? meas_next_off : sym_next_off;

  always @(posedge clk) begin
    halted_q <= dma_q_halted;
    if (rst_n) begin
      if (aw_take) begin
        aw_addr_fifo[aw_tail] <= m_axi_awaddr;
        aw_tail <= aw_tail + 2'd1;
      end
      if (w_take) begin
        in_burst <= !m_axi_wlast;
        if (!in_burst) begin
          beat_fifo[beat_tail] <= {beat_tag, beat_off};
          beat_tail <= beat_tail + 2'd1;
        end
      end
      if (pair_ready) begin
        aw_head   <= aw_head + 2'd1;
        beat_head <= beat_head + 2'd1;
      end

      // Order, and nothing sent that was not accepted
      assert (!w_take || beat_tag == TAG_MEAS || beat_tag == TAG_SYM);
      if (w_take && beat_tag == TAG_MEAS) begin
        assert (beat_number == meas_next);
        assert (beat_number != meas_accepted);
        meas_next <= meas_next + 8'd1;
        meas_next_off <= meas_step;
      end
      if (w_take && beat_tag == TAG_SYM) begin
        assert (beat_number == sym_next);
        assert (beat_number[7:1] != sym_accepted);
        sym_next <= sym_next + 8'd1;
        sym_next_off <= sym_step;
      end
      if (halted_q[0] && !dma_q_halted[0]) begin
        meas_next <= {meas_committed[6:0], 1'b0};
        meas_next_off <= meas_commit_off;
      end
      if (halted_q[1] && !dma_q_halted[1]) begin
        sym_next <= {sym_committed[6:0], 1'b0};
        sym_next_off <= sym_commit_off;
      end

      // Each burst goes to the ring offset of its first word
      if (pair_ready) begin
        if (first_beat[8:7] == TAG_MEAS)
          assert (first_addr == MEAS_BASE + {25'd0, first_beat[6:0]});
        if (first_beat[8:7] == TAG_SYM) assert (first_addr == SYM_BASE + {25'd0, first_beat[6:0]});
      end

      // Commits follow the data, and the write index moves by one record in
      // the cycle of each done pulse, one cycle before the counters here do
      if (dma_q_done[0]) meas_commit_off <= meas_commit_step;
      if (dma_q_done[1]) sym_commit_off <= sym_commit_step;
      assert (dma_q_write_idx[31:0] == {25'd0, meas_commit_now});
      assert (dma_q_write_idx[63:32] == {25'd0, sym_commit_now});
      assert ({meas_committed, 1'b0} <= {1'b0, meas_next});
      assert ({sym_committed, 1'b0} <= {1'b0, sym_next});
    end
  end

  // A symbol push is dropped exactly when the FIFO is full, and the drop
  // count shows it one cycle later
  logic       sym_push_q = 1'b0;
  logic       sym_taken_q = 1'b0;
  logic [7:0] sym_drops = 8'd0;

  always @(posedge clk) begin
    sym_push_q  <= sym_push;
    sym_taken_q <= sym_taken;
    if (rst_n) begin
      if (sym_push_q && !sym_taken_q) sym_drops <= sym_drops + 8'd1;
      assert (dma_q_drop_count[39:32] == sym_drops + {7'd0, sym_push_q && !sym_taken_q});
    end
  end

  // Reach the commit of a record written again after a cleared halt, for
  // each queue, so that the bound is known to include it
  logic [1:0] rewrite_due = 2'b00;

  always @(posedge clk) begin
    if (rst_n) begin
      if (halted_q[0] && !dma_q_halted[0]) rewrite_due[0] <= 1'b1;
      else if (dma_q_done[0]) rewrite_due[0] <= 1'b0;
      if (halted_q[1] && !dma_q_halted[1]) rewrite_due[1] <= 1'b1;
      else if (dma_q_done[1]) rewrite_due[1] <= 1'b0;
      if (QUEUES[0]) cover (rewrite_due[0] && dma_q_done[0]);
      if (QUEUES[1]) cover (rewrite_due[1] && dma_q_done[1]);
    end
  end

  // Small counts so that the bounded run stays inside the 8-bit numbers
  always @(posedge clk) begin
    assume (meas_accepted < 8'd200 && sym_accepted < 8'd100);
  end

endmodule
