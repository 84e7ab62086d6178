// Unchanged DMA queues against the mutant whose stopping flag has no reset,
// in the measurement, symbol and acquisition shapes of the block
module M072 (
    input logic clk,
    input logic rst_in_n,
    input logic meas_push_valid,
    input logic [63:0] meas_push_data,
    input logic [31:0] meas_host_base,
    input logic [31:0] meas_host_size,
    input logic [31:0] meas_host_read_idx,
    input logic meas_host_enable,
    input logic meas_host_clear,
    input logic meas_burst_take,
    input logic meas_rd_en,
    input logic [9:0] meas_rd_ptr,
    input logic meas_b_valid,
    input logic [1:0] meas_b_resp,
    input logic meas_b_last,
    input logic [24:0] meas_b_next_idx,
    input logic [9:0] meas_b_next_ptr,
    input logic sym_push_valid,
    input logic [127:0] sym_push_data,
    input logic [31:0] sym_host_base,
    input logic [31:0] sym_host_size,
    input logic [31:0] sym_host_read_idx,
    input logic sym_host_enable,
    input logic sym_host_clear,
    input logic sym_burst_take,
    input logic sym_rd_en,
    input logic [7:0] sym_rd_ptr,
    input logic sym_b_valid,
    input logic [1:0] sym_b_resp,
    input logic sym_b_last,
    input logic [24:0] sym_b_next_idx,
    input logic [7:0] sym_b_next_ptr,
    input logic acq_push_valid,
    input logic [255:0] acq_push_data,
    input logic [31:0] acq_host_base,
    input logic [31:0] acq_host_size,
    input logic [31:0] acq_host_read_idx,
    input logic acq_host_enable,
    input logic acq_host_clear,
    input logic acq_burst_take,
    input logic acq_rd_en,
    input logic [5:0] acq_rd_ptr,
    input logic acq_b_valid,
    input logic [1:0] acq_b_resp,
    input logic acq_b_last,
    input logic [24:0] acq_b_next_idx,
    input logic [5:0] acq_b_next_ptr
);

  `include "jnd_defs.vh"
  `include "jnd_regs.vh"

  // Reset in the first cycle, and again whenever the input asks
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  wire rst_n = started && rst_in_n;

  // Cycles out of reset before this one, up to 7
  logic [2:0] settled = 3'd0;
  always_ff @(posedge clk) begin
    if (!rst_n) settled <= 3'd0;
    else if (settled != 3'd7) settled <= settled + 3'd1;
  end

  logic ref_meas_push_ready;
  logic ref_meas_push_drop;
  logic [31:0] ref_meas_q_write_idx;
  logic ref_meas_q_halted;
  logic [1:0] ref_meas_q_bresp;
  logic [31:0] ref_meas_q_drop_count;
  logic ref_meas_q_done;
  logic ref_meas_q_error;
  logic ref_meas_burst_offer;
  logic [31:0] ref_meas_burst_addr;
  logic [4:0] ref_meas_burst_len;
  logic ref_meas_burst_last;
  logic [24:0] ref_meas_burst_next_idx;
  logic [9:0] ref_meas_burst_start_ptr;
  logic [9:0] ref_meas_burst_next_ptr;
  logic [63:0] ref_meas_rd_word;
  logic mut_meas_push_ready;
  logic mut_meas_push_drop;
  logic [31:0] mut_meas_q_write_idx;
  logic mut_meas_q_halted;
  logic [1:0] mut_meas_q_bresp;
  logic [31:0] mut_meas_q_drop_count;
  logic mut_meas_q_done;
  logic mut_meas_q_error;
  logic mut_meas_burst_offer;
  logic [31:0] mut_meas_burst_addr;
  logic [4:0] mut_meas_burst_len;
  logic mut_meas_burst_last;
  logic [24:0] mut_meas_burst_next_idx;
  logic [9:0] mut_meas_burst_start_ptr;
  logic [9:0] mut_meas_burst_next_ptr;
  logic [63:0] mut_meas_rd_word;

  jnd_dma_queue #(
      .ENTRY_WORDS(1),
      .DEPTH(512),
      .REC_WORDS(260),
      .STREAM(1),
      .STORAGE(1),
      .OUT_W(4),
      .PTR_W(10),
      .IDX_W(RING_IDX_W)
  ) u_ref_meas (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(meas_push_valid),
      .push_data(meas_push_data),
      .push_span_start(1'b0),
      .push_span_rest(1'b0),
      .host_base(meas_host_base),
      .host_size(meas_host_size),
      .host_read_idx(meas_host_read_idx),
      .host_enable(meas_host_enable),
      .host_clear(meas_host_clear),
      .burst_take(meas_burst_take),
      .rd_en(meas_rd_en),
      .rd_ptr(meas_rd_ptr),
      .b_valid(meas_b_valid),
      .b_resp(meas_b_resp),
      .b_last(meas_b_last),
      .b_next_idx(meas_b_next_idx),
      .b_next_ptr(meas_b_next_ptr),
      .push_ready(ref_meas_push_ready),
      .push_drop(ref_meas_push_drop),
      .q_write_idx(ref_meas_q_write_idx),
      .q_halted(ref_meas_q_halted),
      .q_bresp(ref_meas_q_bresp),
      .q_drop_count(ref_meas_q_drop_count),
      .q_done(ref_meas_q_done),
      .q_error(ref_meas_q_error),
      .burst_offer(ref_meas_burst_offer),
      .burst_addr(ref_meas_burst_addr),
      .burst_len(ref_meas_burst_len),
      .burst_last(ref_meas_burst_last),
      .burst_next_idx(ref_meas_burst_next_idx),
      .burst_start_ptr(ref_meas_burst_start_ptr),
      .burst_next_ptr(ref_meas_burst_next_ptr),
      .rd_word(ref_meas_rd_word)
  );

  jnd_dma_queue_mutant #(
      .ENTRY_WORDS(1),
      .DEPTH(512),
      .REC_WORDS(260),
      .STREAM(1),
      .STORAGE(1),
      .OUT_W(4),
      .PTR_W(10),
      .IDX_W(RING_IDX_W)
  ) u_mut_meas (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(meas_push_valid),
      .push_data(meas_push_data),
      .push_span_start(1'b0),
      .push_span_rest(1'b0),
      .host_base(meas_host_base),
      .host_size(meas_host_size),
      .host_read_idx(meas_host_read_idx),
      .host_enable(meas_host_enable),
      .host_clear(meas_host_clear),
      .burst_take(meas_burst_take),
      .rd_en(meas_rd_en),
      .rd_ptr(meas_rd_ptr),
      .b_valid(meas_b_valid),
      .b_resp(meas_b_resp),
      .b_last(meas_b_last),
      .b_next_idx(meas_b_next_idx),
      .b_next_ptr(meas_b_next_ptr),
      .push_ready(mut_meas_push_ready),
      .push_drop(mut_meas_push_drop),
      .q_write_idx(mut_meas_q_write_idx),
      .q_halted(mut_meas_q_halted),
      .q_bresp(mut_meas_q_bresp),
      .q_drop_count(mut_meas_q_drop_count),
      .q_done(mut_meas_q_done),
      .q_error(mut_meas_q_error),
      .burst_offer(mut_meas_burst_offer),
      .burst_addr(mut_meas_burst_addr),
      .burst_len(mut_meas_burst_len),
      .burst_last(mut_meas_burst_last),
      .burst_next_idx(mut_meas_burst_next_idx),
      .burst_start_ptr(mut_meas_burst_start_ptr),
      .burst_next_ptr(mut_meas_burst_next_ptr),
      .rd_word(mut_meas_rd_word)
  );

  logic ref_sym_push_ready;
  logic ref_sym_push_drop;
  logic [31:0] ref_sym_q_write_idx;
  logic ref_sym_q_halted;
  logic [1:0] ref_sym_q_bresp;
  logic [31:0] ref_sym_q_drop_count;
  logic ref_sym_q_done;
  logic ref_sym_q_error;
  logic ref_sym_burst_offer;
  logic [31:0] ref_sym_burst_addr;
  logic [4:0] ref_sym_burst_len;
  logic ref_sym_burst_last;
  logic [24:0] ref_sym_burst_next_idx;
  logic [7:0] ref_sym_burst_start_ptr;
  logic [7:0] ref_sym_burst_next_ptr;
  logic [63:0] ref_sym_rd_word;
  logic mut_sym_push_ready;
  logic mut_sym_push_drop;
  logic [31:0] mut_sym_q_write_idx;
  logic mut_sym_q_halted;
  logic [1:0] mut_sym_q_bresp;
  logic [31:0] mut_sym_q_drop_count;
  logic mut_sym_q_done;
  logic mut_sym_q_error;
  logic mut_sym_burst_offer;
  logic [31:0] mut_sym_burst_addr;
  logic [4:0] mut_sym_burst_len;
  logic mut_sym_burst_last;
  logic [24:0] mut_sym_burst_next_idx;
  logic [7:0] mut_sym_burst_start_ptr;
  logic [7:0] mut_sym_burst_next_ptr;
  logic [63:0] mut_sym_rd_word;

  jnd_dma_queue #(
      .ENTRY_WORDS(2),
      .DEPTH(64),
      .REC_WORDS(2),
      .STREAM(0),
      .STORAGE(1),
      .OUT_W(4),
      .PTR_W(8),
      .IDX_W(RING_IDX_W)
  ) u_ref_sym (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(sym_push_valid),
      .push_data(sym_push_data),
      .push_span_start(1'b0),
      .push_span_rest(1'b0),
      .host_base(sym_host_base),
      .host_size(sym_host_size),
      .host_read_idx(sym_host_read_idx),
      .host_enable(sym_host_enable),
      .host_clear(sym_host_clear),
      .burst_take(sym_burst_take),
      .rd_en(sym_rd_en),
      .rd_ptr(sym_rd_ptr),
      .b_valid(sym_b_valid),
      .b_resp(sym_b_resp),
      .b_last(sym_b_last),
      .b_next_idx(sym_b_next_idx),
      .b_next_ptr(sym_b_next_ptr),
      .push_ready(ref_sym_push_ready),
      .push_drop(ref_sym_push_drop),
      .q_write_idx(ref_sym_q_write_idx),
      .q_halted(ref_sym_q_halted),
      .q_bresp(ref_sym_q_bresp),
      .q_drop_count(ref_sym_q_drop_count),
      .q_done(ref_sym_q_done),
      .q_error(ref_sym_q_error),
      .burst_offer(ref_sym_burst_offer),
      .burst_addr(ref_sym_burst_addr),
      .burst_len(ref_sym_burst_len),
      .burst_last(ref_sym_burst_last),
      .burst_next_idx(ref_sym_burst_next_idx),
      .burst_start_ptr(ref_sym_burst_start_ptr),
      .burst_next_ptr(ref_sym_burst_next_ptr),
      .rd_word(ref_sym_rd_word)
  );

  jnd_dma_queue_mutant #(
      .ENTRY_WORDS(2),
      .DEPTH(64),
      .REC_WORDS(2),
      .STREAM(0),
      .STORAGE(1),
      .OUT_W(4),
      .PTR_W(8),
      .IDX_W(RING_IDX_W)
  ) u_mut_sym (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(sym_push_valid),
      .push_data(sym_push_data),
      .push_span_start(1'b0),
      .push_span_rest(1'b0),
      .host_base(sym_host_base),
      .host_size(sym_host_size),
      .host_read_idx(sym_host_read_idx),
      .host_enable(sym_host_enable),
      .host_clear(sym_host_clear),
      .burst_take(sym_burst_take),
      .rd_en(sym_rd_en),
      .rd_ptr(sym_rd_ptr),
      .b_valid(sym_b_valid),
      .b_resp(sym_b_resp),
      .b_last(sym_b_last),
      .b_next_idx(sym_b_next_idx),
      .b_next_ptr(sym_b_next_ptr),
      .push_ready(mut_sym_push_ready),
      .push_drop(mut_sym_push_drop),
      .q_write_idx(mut_sym_q_write_idx),
      .q_halted(mut_sym_q_halted),
      .q_bresp(mut_sym_q_bresp),
      .q_drop_count(mut_sym_q_drop_count),
      .q_done(mut_sym_q_done),
      .q_error(mut_sym_q_error),
      .burst_offer(mut_sym_burst_offer),
      .burst_addr(mut_sym_burst_addr),
      .burst_len(mut_sym_burst_len),
      .burst_last(mut_sym_burst_last),
      .burst_next_idx(mut_sym_burst_next_idx),
      .burst_start_ptr(mut_sym_burst_start_ptr),
      .burst_next_ptr(mut_sym_burst_next_ptr),
      .rd_word(mut_sym_rd_word)
  );

  logic ref_acq_push_ready;
  logic ref_acq_push_drop;
  logic [31:0] ref_acq_q_write_idx;
  logic ref_acq_q_halted;
  logic [1:0] ref_acq_q_bresp;
  logic [31:0] ref_acq_q_drop_count;
  logic ref_acq_q_done;
  logic ref_acq_q_error;
  logic ref_acq_burst_offer;
  logic [31:0] ref_acq_burst_addr;
  logic [4:0] ref_acq_burst_len;
  logic ref_acq_burst_last;
  logic [24:0] ref_acq_burst_next_idx;
  logic [5:0] ref_acq_burst_start_ptr;
  logic [5:0] ref_acq_burst_next_ptr;
  logic [63:0] ref_acq_rd_word;
  logic mut_acq_push_ready;
  logic mut_acq_push_drop;
  logic [31:0] mut_acq_q_write_idx;
  logic mut_acq_q_halted;
  logic [1:0] mut_acq_q_bresp;
  logic [31:0] mut_acq_q_drop_count;
  logic mut_acq_q_done;
  logic mut_acq_q_error;
  logic mut_acq_burst_offer;
  logic [31:0] mut_acq_burst_addr;
  logic [4:0] mut_acq_burst_len;
  logic mut_acq_burst_last;
  logic [24:0] mut_acq_burst_next_idx;
  logic [5:0] mut_acq_burst_start_ptr;
  logic [5:0] mut_acq_burst_next_ptr;
  logic [63:0] mut_acq_rd_word;

  jnd_dma_queue #(
      .ENTRY_WORDS(4),
      .DEPTH(8),
      .REC_WORDS(4),
      .STREAM(0),
      .STORAGE(0),
      .OUT_W(4),
      .PTR_W(6),
      .IDX_W(RING_IDX_W)
  ) u_ref_acq (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(acq_push_valid),
      .push_data(acq_push_data),
      .push_span_start(1'b0),
      .push_span_rest(1'b0),
      .host_base(acq_host_base),
      .host_size(acq_host_size),
      .host_read_idx(acq_host_read_idx),
      .host_enable(acq_host_enable),
      .host_clear(acq_host_clear),
      .burst_take(acq_burst_take),
      .rd_en(acq_rd_en),
      .rd_ptr(acq_rd_ptr),
      .b_valid(acq_b_valid),
      .b_resp(acq_b_resp),
      .b_last(acq_b_last),
      .b_next_idx(acq_b_next_idx),
      .b_next_ptr(acq_b_next_ptr),
      .push_ready(ref_acq_push_ready),
      .push_drop(ref_acq_push_drop),
      .q_write_idx(ref_acq_q_write_idx),
      .q_halted(ref_acq_q_halted),
      .q_bresp(ref_acq_q_bresp),
      .q_drop_count(ref_acq_q_drop_count),
      .q_done(ref_acq_q_done),
      .q_error(ref_acq_q_error),
      .burst_offer(ref_acq_burst_offer),
      .burst_addr(ref_acq_burst_addr),
      .burst_len(ref_acq_burst_len),
      .burst_last(ref_acq_burst_last),
      .burst_next_idx(ref_acq_burst_next_idx),
      .burst_start_ptr(ref_acq_burst_start_ptr),
      .burst_next_ptr(ref_acq_burst_next_ptr),
      .rd_word(ref_acq_rd_word)
  );

  jnd_dma_queue_mutant #(
      .ENTRY_WORDS(4),
      .DEPTH(8),
      .REC_WORDS(4),
      .STREAM(0),
      .STORAGE(0),
      .OUT_W(4),
      .PTR_W(6),
      .IDX_W(RING_IDX_W)
  ) u_mut_acq (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(acq_push_valid),
      .push_data(acq_push_data),
      .push_span_start(1'b0),
      .push_span_rest(1'b0),
      .host_base(acq_host_base),
      .host_size(acq_host_size),
      .host_read_idx(acq_host_read_idx),
      .host_enable(acq_host_enable),
      .host_clear(acq_host_clear),
      .burst_take(acq_burst_take),
      .rd_en(acq_rd_en),
      .rd_ptr(acq_rd_ptr),
      .b_valid(acq_b_valid),
      .b_resp(acq_b_resp),
      .b_last(acq_b_last),
      .b_next_idx(acq_b_next_idx),
      .b_next_ptr(acq_b_next_ptr),
      .push_ready(mut_acq_push_ready),
      .push_drop(mut_acq_push_drop),
      .q_write_idx(mut_acq_q_write_idx),
      .q_halted(mut_acq_q_halted),
      .q_bresp(mut_acq_q_bresp),
      .q_drop_count(mut_acq_q_drop_count),
      .q_done(mut_acq_q_done),
      .q_error(mut_acq_q_error),
      .burst_offer(mut_acq_burst_offer),
      .burst_addr(mut_acq_burst_addr),
      .burst_len(mut_acq_burst_len),
      .burst_last(mut_acq_burst_last),
      .burst_next_idx(mut_acq_burst_next_idx),
      .burst_start_ptr(mut_acq_burst_start_ptr),
      .burst_next_ptr(mut_acq_burst_next_ptr),
      .rd_word(mut_acq_rd_word)
  );

  // Queue FIFOs: both copies read the same free word, so their ports must agree
  always_comb begin
    // The reader leaves a register that only its reset writes undriven (the
    // drop count of the streaming queue), so its two free copies are tied
    assume (u_ref_meas.drop_count == u_mut_meas.drop_count);
    assume (u_ref_meas.g_word_addr.u_ram.ram_rd_data == u_mut_meas.g_word_addr.u_ram.ram_rd_data);
    assume (u_ref_sym.g_wide_addr.u_ram.ram_rd_data == u_mut_sym.g_wide_addr.u_ram.ram_rd_data);
    if (started) begin
      assert (u_ref_meas.g_word_addr.u_ram.ram_wr_en == u_mut_meas.g_word_addr.u_ram.ram_wr_en);
      assert (u_ref_meas.g_word_addr.u_ram.ram_rd_en == u_mut_meas.g_word_addr.u_ram.ram_rd_en);
      if (u_ref_meas.g_word_addr.u_ram.ram_wr_en) begin
        assert (u_ref_meas.g_word_addr.u_ram.ram_wr_addr == u_mut_meas.g_word_addr.u_ram.ram_wr_addr);
        assert (u_ref_meas.g_word_addr.u_ram.ram_wr_data == u_mut_meas.g_word_addr.u_ram.ram_wr_data);
      end
      if (u_ref_meas.g_word_addr.u_ram.ram_rd_en) begin
        assert (u_ref_meas.g_word_addr.u_ram.ram_rd_addr == u_mut_meas.g_word_addr.u_ram.ram_rd_addr);
      end
      assert (u_ref_sym.g_wide_addr.u_ram.ram_wr_en == u_mut_sym.g_wide_addr.u_ram.ram_wr_en);
      assert (u_ref_sym.g_wide_addr.u_ram.ram_rd_en == u_mut_sym.g_wide_addr.u_ram.ram_rd_en);
      if (u_ref_sym.g_wide_addr.u_ram.ram_wr_en) begin
        assert (u_ref_sym.g_wide_addr.u_ram.ram_wr_addr == u_mut_sym.g_wide_addr.u_ram.ram_wr_addr);
        assert (u_ref_sym.g_wide_addr.u_ram.ram_wr_data == u_mut_sym.g_wide_addr.u_ram.ram_wr_data);
      end
      if (u_ref_sym.g_wide_addr.u_ram.ram_rd_en) begin
        assert (u_ref_sym.g_wide_addr.u_ram.ram_rd_addr == u_mut_sym.g_wide_addr.u_ram.ram_rd_addr);
      end
    end
  end

  // Outputs
  always_comb begin
    if (started) begin
      assert (ref_meas_push_ready == mut_meas_push_ready);
      assert (ref_meas_push_drop == mut_meas_push_drop);
      assert (ref_meas_q_write_idx == mut_meas_q_write_idx);
      assert (ref_meas_q_halted == mut_meas_q_halted);
      assert (ref_meas_q_bresp == mut_meas_q_bresp);
      assert (ref_meas_q_drop_count == mut_meas_q_drop_count);
      assert (ref_meas_q_done == mut_meas_q_done);
      assert (ref_meas_q_error == mut_meas_q_error);
      assert (ref_meas_burst_offer == mut_meas_burst_offer);
      assert (ref_meas_burst_addr == mut_meas_burst_addr);
      assert (ref_meas_burst_len == mut_meas_burst_len);
      assert (ref_meas_burst_last == mut_meas_burst_last);
      assert (ref_meas_burst_next_idx == mut_meas_burst_next_idx);
      assert (ref_meas_burst_start_ptr == mut_meas_burst_start_ptr);
      assert (ref_meas_burst_next_ptr == mut_meas_burst_next_ptr);
      assert (ref_meas_rd_word == mut_meas_rd_word);
      assert (ref_sym_push_ready == mut_sym_push_ready);
      assert (ref_sym_push_drop == mut_sym_push_drop);
      assert (ref_sym_q_write_idx == mut_sym_q_write_idx);
      assert (ref_sym_q_halted == mut_sym_q_halted);
      assert (ref_sym_q_bresp == mut_sym_q_bresp);
      assert (ref_sym_q_drop_count == mut_sym_q_drop_count);
      assert (ref_sym_q_done == mut_sym_q_done);
      assert (ref_sym_q_error == mut_sym_q_error);
      assert (ref_sym_burst_offer == mut_sym_burst_offer);
      assert (ref_sym_burst_addr == mut_sym_burst_addr);
      assert (ref_sym_burst_len == mut_sym_burst_len);
      assert (ref_sym_burst_last == mut_sym_burst_last);
      assert (ref_sym_burst_next_idx == mut_sym_burst_next_idx);
      assert (ref_sym_burst_start_ptr == mut_sym_burst_start_ptr);
      assert (ref_sym_burst_next_ptr == mut_sym_burst_next_ptr);
      assert (ref_sym_rd_word == mut_sym_rd_word);
      assert (ref_acq_push_ready == mut_acq_push_ready);
      assert (ref_acq_push_drop == mut_acq_push_drop);
      assert (ref_acq_q_write_idx == mut_acq_q_write_idx);
      assert (ref_acq_q_halted == mut_acq_q_halted);
      assert (ref_acq_q_bresp == mut_acq_q_bresp);
      assert (ref_acq_q_drop_count == mut_acq_q_drop_count);
      assert (ref_acq_q_done == mut_acq_q_done);
      assert (ref_acq_q_error == mut_acq_q_error);
      assert (ref_acq_burst_offer == mut_acq_burst_offer);
      assert (ref_acq_burst_addr == mut_acq_burst_addr);
      assert (ref_acq_burst_len == mut_acq_burst_len);
      assert (ref_acq_burst_last == mut_acq_burst_last);
      assert (ref_acq_burst_next_idx == mut_acq_burst_next_idx);
      assert (ref_acq_burst_start_ptr == mut_acq_burst_start_ptr);
      assert (ref_acq_burst_next_ptr == mut_acq_burst_next_ptr);
      assert (ref_acq_rd_word == mut_acq_rd_word);
    end
  end

  // Register pairs, all but the stopping flag
  always_comb begin
    if (started) begin
      assert (u_ref_meas.wr_ptr == u_mut_meas.wr_ptr);
      assert (u_ref_meas.push_drop == u_mut_meas.push_drop);
      assert (u_ref_meas.drop_count == u_mut_meas.drop_count);
      assert (u_ref_meas.g_plain.fifo_full == u_mut_meas.g_plain.fifo_full);
      assert (u_ref_meas.data_ready == u_mut_meas.data_ready);
      assert (u_ref_meas.send_ptr == u_mut_meas.send_ptr);
      assert (u_ref_meas.commit_ptr == u_mut_meas.commit_ptr);
      assert (u_ref_meas.running == u_mut_meas.running);
      assert (u_ref_meas.halted == u_mut_meas.halted);
      assert (u_ref_meas.clear_pending == u_mut_meas.clear_pending);
      assert (u_ref_meas.bresp_q == u_mut_meas.bresp_q);
      assert (u_ref_meas.base_q == u_mut_meas.base_q);
      assert (u_ref_meas.size_q == u_mut_meas.size_q);
      assert (u_ref_meas.issue_idx == u_mut_meas.issue_idx);
      assert (u_ref_meas.write_idx == u_mut_meas.write_idx);
      assert (u_ref_meas.rec_left == u_mut_meas.rec_left);
      assert (u_ref_meas.out_count == u_mut_meas.out_count);
      assert (u_ref_meas.prep_count == u_mut_meas.prep_count);
      assert (u_ref_meas.q_done == u_mut_meas.q_done);
      assert (u_ref_meas.q_error == u_mut_meas.q_error);
      assert (u_ref_meas.desc_addr_s1 == u_mut_meas.desc_addr_s1);
      assert (u_ref_meas.desc_to_end_s1 == u_mut_meas.desc_to_end_s1);
      assert (u_ref_meas.desc_rem_s1 == u_mut_meas.desc_rem_s1);
      assert (u_ref_meas.desc_addr_s2 == u_mut_meas.desc_addr_s2);
      assert (u_ref_meas.desc_rem_lim_s2 == u_mut_meas.desc_rem_lim_s2);
      assert (u_ref_meas.desc_to_4k_lim_s2 == u_mut_meas.desc_to_4k_lim_s2);
      assert (u_ref_meas.desc_to_end_lim_s2 == u_mut_meas.desc_to_end_lim_s2);
      assert (u_ref_meas.desc_to_end_far_s2 == u_mut_meas.desc_to_end_far_s2);
      assert (u_ref_meas.desc_rem_s2 == u_mut_meas.desc_rem_s2);
      assert (u_ref_meas.desc_addr_s3 == u_mut_meas.desc_addr_s3);
      assert (u_ref_meas.desc_len_s3 == u_mut_meas.desc_len_s3);
      assert (u_ref_meas.desc_last_s3 == u_mut_meas.desc_last_s3);
      assert (u_ref_meas.desc_next_idx_s3 == u_mut_meas.desc_next_idx_s3);
      assert (u_ref_meas.desc_rem_s3 == u_mut_meas.desc_rem_s3);
      assert (u_ref_sym.wr_ptr == u_mut_sym.wr_ptr);
      assert (u_ref_sym.push_drop == u_mut_sym.push_drop);
      assert (u_ref_sym.drop_count == u_mut_sym.drop_count);
      assert (u_ref_sym.g_plain.fifo_full == u_mut_sym.g_plain.fifo_full);
      assert (u_ref_sym.data_ready == u_mut_sym.data_ready);
      assert (u_ref_sym.send_ptr == u_mut_sym.send_ptr);
      assert (u_ref_sym.commit_ptr == u_mut_sym.commit_ptr);
      assert (u_ref_sym.running == u_mut_sym.running);
      assert (u_ref_sym.halted == u_mut_sym.halted);
      assert (u_ref_sym.clear_pending == u_mut_sym.clear_pending);
      assert (u_ref_sym.bresp_q == u_mut_sym.bresp_q);
      assert (u_ref_sym.base_q == u_mut_sym.base_q);
      assert (u_ref_sym.size_q == u_mut_sym.size_q);
      assert (u_ref_sym.issue_idx == u_mut_sym.issue_idx);
      assert (u_ref_sym.write_idx == u_mut_sym.write_idx);
      assert (u_ref_sym.rec_left == u_mut_sym.rec_left);
      assert (u_ref_sym.out_count == u_mut_sym.out_count);
      assert (u_ref_sym.prep_count == u_mut_sym.prep_count);
      assert (u_ref_sym.q_done == u_mut_sym.q_done);
      assert (u_ref_sym.q_error == u_mut_sym.q_error);
      assert (u_ref_sym.desc_addr_s1 == u_mut_sym.desc_addr_s1);
      assert (u_ref_sym.desc_to_end_s1 == u_mut_sym.desc_to_end_s1);
      assert (u_ref_sym.desc_rem_s1 == u_mut_sym.desc_rem_s1);
      assert (u_ref_sym.desc_addr_s2 == u_mut_sym.desc_addr_s2);
      assert (u_ref_sym.desc_rem_lim_s2 == u_mut_sym.desc_rem_lim_s2);
      assert (u_ref_sym.desc_to_4k_lim_s2 == u_mut_sym.desc_to_4k_lim_s2);
      assert (u_ref_sym.desc_to_end_lim_s2 == u_mut_sym.desc_to_end_lim_s2);
      assert (u_ref_sym.desc_to_end_far_s2 == u_mut_sym.desc_to_end_far_s2);
      assert (u_ref_sym.desc_rem_s2 == u_mut_sym.desc_rem_s2);
      assert (u_ref_sym.desc_addr_s3 == u_mut_sym.desc_addr_s3);
      assert (u_ref_sym.desc_len_s3 == u_mut_sym.desc_len_s3);
      assert (u_ref_sym.desc_last_s3 == u_mut_sym.desc_last_s3);
      assert (u_ref_sym.desc_next_idx_s3 == u_mut_sym.desc_next_idx_s3);
      assert (u_ref_sym.desc_rem_s3 == u_mut_sym.desc_rem_s3);
      assert (u_ref_acq.wr_ptr == u_mut_acq.wr_ptr);
      assert (u_ref_acq.push_drop == u_mut_acq.push_drop);
      assert (u_ref_acq.drop_count == u_mut_acq.drop_count);
      assert (u_ref_acq.g_plain.fifo_full == u_mut_acq.g_plain.fifo_full);
      assert (u_ref_acq.data_ready == u_mut_acq.data_ready);
      assert (u_ref_acq.send_ptr == u_mut_acq.send_ptr);
      assert (u_ref_acq.commit_ptr == u_mut_acq.commit_ptr);
      assert (u_ref_acq.running == u_mut_acq.running);
      assert (u_ref_acq.halted == u_mut_acq.halted);
      assert (u_ref_acq.clear_pending == u_mut_acq.clear_pending);
      assert (u_ref_acq.bresp_q == u_mut_acq.bresp_q);
      assert (u_ref_acq.base_q == u_mut_acq.base_q);
      assert (u_ref_acq.size_q == u_mut_acq.size_q);
      assert (u_ref_acq.issue_idx == u_mut_acq.issue_idx);
      assert (u_ref_acq.write_idx == u_mut_acq.write_idx);
      assert (u_ref_acq.rec_left == u_mut_acq.rec_left);
      assert (u_ref_acq.out_count == u_mut_acq.out_count);
      assert (u_ref_acq.prep_count == u_mut_acq.prep_count);
      assert (u_ref_acq.q_done == u_mut_acq.q_done);
      assert (u_ref_acq.q_error == u_mut_acq.q_error);
      assert (u_ref_acq.desc_addr_s1 == u_mut_acq.desc_addr_s1);
      assert (u_ref_acq.desc_to_end_s1 == u_mut_acq.desc_to_end_s1);
      assert (u_ref_acq.desc_rem_s1 == u_mut_acq.desc_rem_s1);
      assert (u_ref_acq.desc_addr_s2 == u_mut_acq.desc_addr_s2);
      assert (u_ref_acq.desc_rem_lim_s2 == u_mut_acq.desc_rem_lim_s2);
      assert (u_ref_acq.desc_to_4k_lim_s2 == u_mut_acq.desc_to_4k_lim_s2);
      assert (u_ref_acq.desc_to_end_lim_s2 == u_mut_acq.desc_to_end_lim_s2);
      assert (u_ref_acq.desc_to_end_far_s2 == u_mut_acq.desc_to_end_far_s2);
      assert (u_ref_acq.desc_rem_s2 == u_mut_acq.desc_rem_s2);
      assert (u_ref_acq.desc_addr_s3 == u_mut_acq.desc_addr_s3);
      assert (u_ref_acq.desc_len_s3 == u_mut_acq.desc_len_s3);
      assert (u_ref_acq.desc_last_s3 == u_mut_acq.desc_last_s3);
      assert (u_ref_acq.desc_next_idx_s3 == u_mut_acq.desc_next_idx_s3);
      assert (u_ref_acq.desc_rem_s3 == u_mut_acq.desc_rem_s3);
      assert (u_ref_sym.g_wide_addr.rd_select_q == u_mut_sym.g_wide_addr.rd_select_q);
    end
  end

  // The flag is loaded in every cycle out of reset from the running flag, which
  // reset clears, so the two agree from the first cycle after a reset on. Until
  // then neither queue runs, and every read of the flag is gated by running or
  // by a disable, which holds from reset until the first enable.
  always_comb begin
    if (started) begin
      if (!rst_n || settled == 3'd0) begin
        assert (!u_ref_meas.running && !u_ref_sym.running && !u_ref_acq.running);
      end
      if (rst_n && settled >= 3'd1) begin
        assert (u_ref_meas.stopping == u_mut_meas.stopping);
        assert (u_ref_sym.stopping == u_mut_sym.stopping);
        assert (u_ref_acq.stopping == u_mut_acq.stopping);
      end
      assert (u_ref_meas.fit_diff_s1 == u_mut_meas.fit_diff_s1);
      assert (u_ref_meas.fit_sum_s2 == u_mut_meas.fit_sum_s2);
      assert (u_ref_meas.fit_wrapped_s2 == u_mut_meas.fit_wrapped_s2);
      assert (u_ref_meas.fit_ok_s3 == u_mut_meas.fit_ok_s3);
      assert (u_ref_sym.fit_diff_s1 == u_mut_sym.fit_diff_s1);
      assert (u_ref_sym.fit_sum_s2 == u_mut_sym.fit_sum_s2);
      assert (u_ref_sym.fit_wrapped_s2 == u_mut_sym.fit_wrapped_s2);
      assert (u_ref_sym.fit_ok_s3 == u_mut_sym.fit_ok_s3);
      assert (u_ref_acq.fit_diff_s1 == u_mut_acq.fit_diff_s1);
      assert (u_ref_acq.fit_sum_s2 == u_mut_acq.fit_sum_s2);
      assert (u_ref_acq.fit_wrapped_s2 == u_mut_acq.fit_wrapped_s2);
      assert (u_ref_acq.fit_ok_s3 == u_mut_acq.fit_ok_s3);
    end
  end

endmodule

// Cut-out: the queue FIFOs, read data left free
module jnd_ram_1r1w #(
    parameter integer WIDTH = 32,
    parameter integer DEPTH = 256
) (
    input  logic                     clk,
    input  logic                     ram_rd_en,
    input  logic [$clog2(DEPTH)-1:0] ram_rd_addr,
    output logic [        WIDTH-1:0] ram_rd_data,
    input  logic                     ram_wr_en,
    input  logic [$clog2(DEPTH)-1:0] ram_wr_addr,
    input  logic [        WIDTH-1:0] ram_wr_data
);
endmodule
