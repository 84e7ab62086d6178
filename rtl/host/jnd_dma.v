// DMA of the measurement, symbol and acquisition queues onto the AXI4 write
// master. Each queue offers its next burst, and the issue stage takes the
// highest-priority offer whenever the address register is free, the previous
// burst's data has been fetched and fewer than MAX_OUTSTANDING bursts wait for
// their B response. Write data comes from the queue FIFOs through a short
// beat FIFO, and B responses are matched in order to the bursts they answer.
// Monitor records of MON_SPAN symbol entries enter the symbol FIFO whole or
// not at all.
module jnd_dma #(
    parameter integer MEAS_REC_WORDS = 260,
    parameter integer MEAS_DEPTH = 512,
    parameter integer SYM_DEPTH = 64,
    parameter integer ACQ_DEPTH = 8,
    parameter integer ACQ_STORAGE = 1,
    parameter integer MAX_OUTSTANDING = 8,
    parameter integer MON_SPAN = 26
) (
    input wire clk,
    input wire rst_n,

    input  wire        meas_valid,
    input  wire [63:0] meas_data,
    input  wire        meas_last,
    output wire        meas_ready,

    input  wire         sym_valid,
    input  wire [127:0] sym_data,
    input  wire         sym_mon_start,
    input  wire         sym_mon_rest,
    output wire         dma_mon_drop,

    input wire         acq_valid,
    input wire [255:0] acq_data,

    input wire [95:0] host_q_base,
    input wire [95:0] host_q_size,
    input wire [95:0] host_q_read_idx,
    input wire [ 2:0] host_q_enable,
    input wire [ 2:0] host_q_clear,

    output wire [95:0] dma_q_write_idx,
    output wire [ 2:0] dma_q_halted,
    output wire [ 5:0] dma_q_bresp,
    output wire [95:0] dma_q_drop_count,
    output wire [ 2:0] dma_q_done,
    output wire        dma_q_full_event,
    output wire        dma_axi_error,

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
    output wire        m_axi_bready
);

  `include "jnd_defs.vh"
  `include "jnd_regs.vh"

  // Pointer widths, as each queue computes them
  localparam integer MEAS_PTR_W = ($clog2(MEAS_DEPTH) + 1 < 6) ? 6 : $clog2(MEAS_DEPTH) + 1;
  localparam integer SYM_PTR_W = ($clog2(
      SYM_DEPTH * SYM_WORDS
  ) + 1 < 6) ? 6 : $clog2(
      SYM_DEPTH * SYM_WORDS
  ) + 1;
  localparam integer ACQ_PTR_W = ($clog2(
      ACQ_DEPTH * ACQ_WORDS
  ) + 1 < 6) ? 6 : $clog2(
      ACQ_DEPTH * ACQ_WORDS
  ) + 1;
  localparam integer PTR_W = (MEAS_PTR_W > SYM_PTR_W) ?
      ((MEAS_PTR_W > ACQ_PTR_W) ? MEAS_PTR_W : ACQ_PTR_W) : ((SYM_PTR_W > ACQ_PTR_W) ? SYM_PTR_W : ACQ_PTR_W);
  localparam integer OUT_W = $clog2(MAX_OUTSTANDING + 1);
  localparam integer OQ_AW = $clog2(MAX_OUTSTANDING);
  localparam integer BEAT_DEPTH = 4;
  localparam [1:0] Q_MEAS_ID = 2'd0;
  localparam [1:0] Q_SYM_ID = 2'd1;
  localparam [1:0] Q_ACQ_ID = 2'd2;
  localparam [3:0] AWCACHE_VALUE = 4'b0011;
  localparam [1:0] AWBURST_INCR = 2'b01;
  localparam [2:0] AWSIZE_64 = 3'd3;

  // The set length is fixed, so meas_last only feeds the bound checker, and
  // every burst uses ID 0, so bid carries nothing
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_inputs = meas_last ^ (^m_axi_bid);
  /* verilator lint_on UNUSEDSIGNAL */

  // Queue offers. The tables have a fourth, constant entry so that a two-bit
  // queue number never reads past their end.
  wire [2:0] offer;
  wire [1:0] pending;
  wire [31:0] offer_addr[0:3];
  wire [4:0] offer_len[0:3];
  wire [3:0] offer_last;
  wire [RING_IDX_W-1:0] offer_next_idx[0:3];
  wire [PTR_W-1:0] offer_start_ptr[0:3];
  wire [PTR_W-1:0] offer_next_ptr[0:3];
  wire [2:0] take;
  wire [2:0] rd_en;
  wire [63:0] rd_word[0:3];
  wire [2:0] b_route;
  wire [2:0] queue_error;
  wire sym_drop;
  wire acq_drop;

  // Pointer slices per queue
  wire [MEAS_PTR_W-1:0] meas_start_ptr;
  wire [MEAS_PTR_W-1:0] meas_next_ptr;
  wire [SYM_PTR_W-1:0] sym_start_ptr;
  wire [SYM_PTR_W-1:0] sym_next_ptr;
  wire [ACQ_PTR_W-1:0] acq_start_ptr;
  wire [ACQ_PTR_W-1:0] acq_next_ptr;

  // Issue state
  reg aw_valid_q;
  reg [31:0] aw_addr_q;
  reg [7:0] aw_len_q;
  reg [1:0] fetch_queue;
  reg [PTR_W-1:0] fetch_ptr;
  reg [4:0] fetch_left;
  reg bready_q;

  // Outstanding bursts
  reg [1:0] oq_queue[0:MAX_OUTSTANDING-1];
  reg oq_last[0:MAX_OUTSTANDING-1];
  reg [RING_IDX_W-1:0] oq_next_idx[0:MAX_OUTSTANDING-1];
  reg [PTR_W-1:0] oq_next_ptr[0:MAX_OUTSTANDING-1];
  reg [OQ_AW-1:0] oq_head;
  reg [OQ_AW-1:0] oq_tail;
  reg [OUT_W-1:0] oq_count;
  wire b_accept = m_axi_bvalid && bready_q;

  // Grant: measurement, then symbol, then acquisition. A queue that claims
  // but does not offer yet makes the lower ones wait.
  wire can_issue = !aw_valid_q && (fetch_left == 5'd0) && (oq_count < MAX_OUTSTANDING[OUT_W-1:0]);
  wire [1:0] claim = offer[1:0] | pending;
  wire [1:0] grant_queue = claim[0] ? Q_MEAS_ID : (claim[1] ? Q_SYM_ID : Q_ACQ_ID);
  wire grant = can_issue && (claim[0] ? offer[0] : (claim[1] ? offer[1] : offer[2]));

  assign take[0] = grant && (grant_queue == Q_MEAS_ID);
  assign take[1] = grant && (grant_queue == Q_SYM_ID);
  assign take[2] = grant && (grant_queue == Q_ACQ_ID);

  // Queues. The stream queue never drops, the record queues have no ready and
  // only the symbol queue takes monitor records, so those ports stay open.
  /* verilator lint_off PINCONNECTEMPTY */
  jnd_dma_queue #(
      .ENTRY_WORDS(1),
      .DEPTH      (MEAS_DEPTH),
      .REC_WORDS  (MEAS_REC_WORDS),
      .STREAM     (1),
      .OUT_W      (OUT_W),
      .PTR_W      (MEAS_PTR_W),
      .IDX_W      (RING_IDX_W)
  ) u_meas_queue (
      .clk            (clk),
      .rst_n          (rst_n),
      .push_valid     (meas_valid),
      .push_data      (meas_data),
      .push_ready     (meas_ready),
      .push_drop      (),
      .push_span_start(1'b0),
      .push_span_rest (1'b0),
      .push_span_drop (),
      .host_base      (host_q_base[0+:32]),
      .host_size      (host_q_size[0+:32]),
      .host_read_idx  (host_q_read_idx[0+:32]),
      .host_enable    (host_q_enable[0]),
      .host_clear     (host_q_clear[0]),
      .q_write_idx    (dma_q_write_idx[0+:32]),
      .q_halted       (dma_q_halted[0]),
      .q_bresp        (dma_q_bresp[0+:2]),
      .q_drop_count   (dma_q_drop_count[0+:32]),
      .q_done         (dma_q_done[0]),
      .q_error        (queue_error[0]),
      .burst_offer    (offer[0]),
      .burst_pending  (pending[0]),
      .burst_addr     (offer_addr[0]),
      .burst_len      (offer_len[0]),
      .burst_last     (offer_last[0]),
      .burst_next_idx (offer_next_idx[0]),
      .burst_start_ptr(meas_start_ptr),
      .burst_next_ptr (meas_next_ptr),
      .burst_take     (take[0]),
      .rd_en          (rd_en[0]),
      .rd_ptr         (fetch_ptr[MEAS_PTR_W-1:0]),
      .rd_word        (rd_word[0]),
      .b_valid        (b_route[0]),
      .b_resp         (m_axi_bresp),
      .b_last         (oq_last[oq_head]),
      .b_next_idx     (oq_next_idx[oq_head]),
      .b_next_ptr     (oq_next_ptr[oq_head][MEAS_PTR_W-1:0])
  );

  jnd_dma_queue #(
      .ENTRY_WORDS (SYM_WORDS),
      .DEPTH       (SYM_DEPTH),
      .REC_WORDS   (SYM_WORDS),
      .STREAM      (0),
      .SPAN_ENTRIES(MON_SPAN),
      .OUT_W       (OUT_W),
      .PTR_W       (SYM_PTR_W),
      .IDX_W       (RING_IDX_W)
  ) u_sym_queue (
      .clk            (clk),
      .rst_n          (rst_n),
      .push_valid     (sym_valid),
      .push_data      (sym_data),
      .push_ready     (),
      .push_drop      (sym_drop),
      .push_span_start(sym_mon_start),
      .push_span_rest (sym_mon_rest),
      .push_span_drop (dma_mon_drop),
      .host_base      (host_q_base[32+:32]),
      .host_size      (host_q_size[32+:32]),
      .host_read_idx  (host_q_read_idx[32+:32]),
      .host_enable    (host_q_enable[1]),
      .host_clear     (host_q_clear[1]),
      .q_write_idx    (dma_q_write_idx[32+:32]),
      .q_halted       (dma_q_halted[1]),
      .q_bresp        (dma_q_bresp[2+:2]),
      .q_drop_count   (dma_q_drop_count[32+:32]),
      .q_done         (dma_q_done[1]),
      .q_error        (queue_error[1]),
      .burst_offer    (offer[1]),
      .burst_pending  (pending[1]),
      .burst_addr     (offer_addr[1]),
      .burst_len      (offer_len[1]),
      .burst_last     (offer_last[1]),
      .burst_next_idx (offer_next_idx[1]),
      .burst_start_ptr(sym_start_ptr),
      .burst_next_ptr (sym_next_ptr),
      .burst_take     (take[1]),
      .rd_en          (rd_en[1]),
      .rd_ptr         (fetch_ptr[SYM_PTR_W-1:0]),
      .rd_word        (rd_word[1]),
      .b_valid        (b_route[1]),
      .b_resp         (m_axi_bresp),
      .b_last         (oq_last[oq_head]),
      .b_next_idx     (oq_next_idx[oq_head]),
      .b_next_ptr     (oq_next_ptr[oq_head][SYM_PTR_W-1:0])
  );

  jnd_dma_queue #(
      .ENTRY_WORDS(ACQ_WORDS),
      .DEPTH      (ACQ_DEPTH),
      .REC_WORDS  (ACQ_WORDS),
      .STREAM     (0),
      .STORAGE    (ACQ_STORAGE),
      .OUT_W      (OUT_W),
      .PTR_W      (ACQ_PTR_W),
      .IDX_W      (RING_IDX_W)
  ) u_acq_queue (
      .clk            (clk),
      .rst_n          (rst_n),
      .push_valid     (acq_valid),
      .push_data      (acq_data),
      .push_ready     (),
      .push_drop      (acq_drop),
      .push_span_start(1'b0),
      .push_span_rest (1'b0),
      .push_span_drop (),
      .host_base      (host_q_base[64+:32]),
      .host_size      (host_q_size[64+:32]),
      .host_read_idx  (host_q_read_idx[64+:32]),
      .host_enable    (host_q_enable[2]),
      .host_clear     (host_q_clear[2]),
      .q_write_idx    (dma_q_write_idx[64+:32]),
      .q_halted       (dma_q_halted[2]),
      .q_bresp        (dma_q_bresp[4+:2]),
      .q_drop_count   (dma_q_drop_count[64+:32]),
      .q_done         (dma_q_done[2]),
      .q_error        (queue_error[2]),
      .burst_offer    (offer[2]),
      .burst_pending  (),
      .burst_addr     (offer_addr[2]),
      .burst_len      (offer_len[2]),
      .burst_last     (offer_last[2]),
      .burst_next_idx (offer_next_idx[2]),
      .burst_start_ptr(acq_start_ptr),
      .burst_next_ptr (acq_next_ptr),
      .burst_take     (take[2]),
      .rd_en          (rd_en[2]),
      .rd_ptr         (fetch_ptr[ACQ_PTR_W-1:0]),
      .rd_word        (rd_word[2]),
      .b_valid        (b_route[2]),
      .b_resp         (m_axi_bresp),
      .b_last         (oq_last[oq_head]),
      .b_next_idx     (oq_next_idx[oq_head]),
      .b_next_ptr     (oq_next_ptr[oq_head][ACQ_PTR_W-1:0])
  );

  /* verilator lint_on PINCONNECTEMPTY */

  assign offer_addr[3] = 32'd0;
  assign offer_len[3] = 5'd0;
  assign offer_last[3] = 1'b0;
  assign offer_next_idx[3] = {RING_IDX_W{1'b0}};
  assign offer_start_ptr[3] = {PTR_W{1'b0}};
  assign offer_next_ptr[3] = {PTR_W{1'b0}};
  assign rd_word[3] = 64'd0;
  assign offer_start_ptr[0] = {{(PTR_W - MEAS_PTR_W) {1'b0}}, meas_start_ptr};
  assign offer_next_ptr[0] = {{(PTR_W - MEAS_PTR_W) {1'b0}}, meas_next_ptr};
  assign offer_start_ptr[1] = {{(PTR_W - SYM_PTR_W) {1'b0}}, sym_start_ptr};
  assign offer_next_ptr[1] = {{(PTR_W - SYM_PTR_W) {1'b0}}, sym_next_ptr};
  assign offer_start_ptr[2] = {{(PTR_W - ACQ_PTR_W) {1'b0}}, acq_start_ptr};
  assign offer_next_ptr[2] = {{(PTR_W - ACQ_PTR_W) {1'b0}}, acq_next_ptr};

  // Address channel
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid_q <= 1'b0;
      aw_addr_q  <= 32'd0;
      aw_len_q   <= 8'd0;
      bready_q   <= 1'b0;
    end else begin
      bready_q <= 1'b1;
      if (grant) begin
        aw_valid_q <= 1'b1;
        aw_addr_q  <= offer_addr[grant_queue];
        aw_len_q   <= {3'b000, offer_len[grant_queue] - 5'd1};
      end else if (m_axi_awready) begin
        aw_valid_q <= 1'b0;
      end
    end
  end

  assign m_axi_awid    = 4'd0;
  assign m_axi_awaddr  = aw_addr_q;
  assign m_axi_awlen   = aw_len_q;
  assign m_axi_awsize  = AWSIZE_64;
  assign m_axi_awburst = AWBURST_INCR;
  assign m_axi_awcache = AWCACHE_VALUE;
  assign m_axi_awprot  = 3'b000;
  assign m_axi_awvalid = aw_valid_q;

  // Beat fetch from the granted queue
  reg  [2:0] beat_level;
  reg        rd_valid_q;
  reg  [1:0] rd_queue_q;
  reg        rd_last_q;
  wire [2:0] beat_claimed = beat_level + {2'b00, rd_valid_q};
  wire       fetch_go = (fetch_left != 5'd0) && (beat_claimed < BEAT_DEPTH[2:0]);

  assign rd_en[0] = fetch_go && (fetch_queue == Q_MEAS_ID);
  assign rd_en[1] = fetch_go && (fetch_queue == Q_SYM_ID);
  assign rd_en[2] = fetch_go && (fetch_queue == Q_ACQ_ID);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_queue <= Q_MEAS_ID;
      fetch_ptr   <= {PTR_W{1'b0}};
      fetch_left  <= 5'd0;
      rd_valid_q  <= 1'b0;
      rd_queue_q  <= Q_MEAS_ID;
      rd_last_q   <= 1'b0;
    end else begin
      rd_valid_q <= fetch_go;
      if (fetch_go) begin
        rd_queue_q <= fetch_queue;
        rd_last_q  <= (fetch_left == 5'd1);
        fetch_ptr  <= fetch_ptr + {{(PTR_W - 1) {1'b0}}, 1'b1};
        fetch_left <= fetch_left - 5'd1;
      end else if (grant) begin
        fetch_queue <= grant_queue;
        fetch_ptr   <= offer_start_ptr[grant_queue];
        fetch_left  <= offer_len[grant_queue];
      end
    end
  end

  // Beat FIFO in front of the W channel
  reg  [63:0] beat_data                              [0:BEAT_DEPTH-1];
  reg         beat_last                              [0:BEAT_DEPTH-1];
  reg  [ 1:0] beat_head;
  reg  [ 1:0] beat_tail;
  wire        beat_push = rd_valid_q;
  wire        beat_empty = (beat_level == 3'd0);
  wire        beat_pop = !beat_empty && m_axi_wready;
  wire [63:0] fetched_word = rd_word[rd_queue_q];

  always @(posedge clk) begin
    if (beat_push) begin
      beat_data[beat_tail] <= fetched_word;
      beat_last[beat_tail] <= rd_last_q;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_head  <= 2'd0;
      beat_tail  <= 2'd0;
      beat_level <= 3'd0;
    end else begin
      if (beat_push) begin
        beat_tail <= beat_tail + 2'd1;
      end
      if (beat_pop) begin
        beat_head <= beat_head + 2'd1;
      end
      case ({
        beat_push, beat_pop
      })
        2'b10:   beat_level <= beat_level + 3'd1;
        2'b01:   beat_level <= beat_level - 3'd1;
        default: beat_level <= beat_level;
      endcase
    end
  end

  assign m_axi_wvalid = !beat_empty;
  assign m_axi_wdata  = beat_data[beat_head];
  assign m_axi_wlast  = beat_last[beat_head];
  assign m_axi_wstrb  = 8'hFF;

  // Outstanding bursts, answered in order
  integer entry;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      oq_head  <= {OQ_AW{1'b0}};
      oq_tail  <= {OQ_AW{1'b0}};
      oq_count <= {OUT_W{1'b0}};
      for (entry = 0; entry < MAX_OUTSTANDING; entry = entry + 1) begin
        oq_queue[entry]    <= Q_MEAS_ID;
        oq_last[entry]     <= 1'b0;
        oq_next_idx[entry] <= {RING_IDX_W{1'b0}};
        oq_next_ptr[entry] <= {PTR_W{1'b0}};
      end
    end else begin
      if (grant) begin
        oq_queue[oq_tail]    <= grant_queue;
        oq_last[oq_tail]     <= offer_last[grant_queue];
        oq_next_idx[oq_tail] <= offer_next_idx[grant_queue];
        oq_next_ptr[oq_tail] <= offer_next_ptr[grant_queue];
        oq_tail              <= oq_tail + {{(OQ_AW - 1) {1'b0}}, 1'b1};
      end
      if (b_accept) begin
        oq_head <= oq_head + {{(OQ_AW - 1) {1'b0}}, 1'b1};
      end
      case ({
        grant, b_accept
      })
        2'b10:   oq_count <= oq_count + {{(OUT_W - 1) {1'b0}}, 1'b1};
        2'b01:   oq_count <= oq_count - {{(OUT_W - 1) {1'b0}}, 1'b1};
        default: oq_count <= oq_count;
      endcase
    end
  end

  assign b_route[0] = b_accept && (oq_queue[oq_head] == Q_MEAS_ID);
  assign b_route[1] = b_accept && (oq_queue[oq_head] == Q_SYM_ID);
  assign b_route[2] = b_accept && (oq_queue[oq_head] == Q_ACQ_ID);
  assign m_axi_bready = bready_q;

  // Events
  assign dma_q_full_event = sym_drop || acq_drop;
  assign dma_axi_error = |queue_error;

endmodule
