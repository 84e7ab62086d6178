// DMA queue checker, bound on every jnd_dma_queue. Besides the FIFO
// accounting it keeps its own count of words accepted, sent, fetched and
// committed and its own ring offsets, and checks every push, burst, read, B
// response and commit against them. Long records are admitted or refused
// against its own count of reserved places.
module jnd_dma_chk #(
    parameter int ENTRY_WORDS = 1,
    parameter int DEPTH_WORDS = 512,
    parameter int REC_WORDS = 260,
    parameter int REC_BYTES = 2080,
    parameter int STREAM = 1,
    parameter int STORAGE = 1,
    parameter int SPAN_ENTRIES = 1,
    parameter int PTR_W = 10,
    parameter int IDX_W = 25,
    parameter int OUT_W = 4
) (
    input logic             clk,
    input logic             rst_n,
    input logic             push_valid,
    input logic             push_ready,
    input logic             push_drop,
    input logic             push_span_start,
    input logic             push_span_rest,
    input logic             push_span_drop,
    input logic [     31:0] host_base,
    input logic [     31:0] host_size,
    input logic             host_enable,
    input logic [PTR_W-1:0] wr_ptr,
    input logic [PTR_W-1:0] send_ptr,
    input logic [PTR_W-1:0] commit_ptr,
    input logic             running,
    input logic             halted,
    input logic [IDX_W-1:0] size_q,
    input logic [IDX_W-1:0] issue_idx,
    input logic [IDX_W-1:0] write_idx,
    input logic [IDX_W-1:0] host_read_idx,
    input logic             at_record_start,
    input logic [OUT_W-1:0] out_count,
    input logic             burst_offer,
    input logic             burst_take,
    input logic [     31:0] burst_addr,
    input logic [      4:0] burst_len,
    input logic             burst_last,
    input logic [IDX_W-1:0] burst_next_idx,
    input logic [PTR_W-1:0] burst_start_ptr,
    input logic [PTR_W-1:0] burst_next_ptr,
    input logic             rd_en,
    input logic [PTR_W-1:0] rd_ptr,
    input logic             b_valid,
    input logic [      1:0] b_resp,
    input logic             q_done
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  localparam logic [1:0] OKAY = 2'b00;
  localparam int FLIGHT = 1 << OUT_W;
  localparam longint ENTRY_SPAN = longint'(ENTRY_WORDS);
  localparam longint DEPTH_SPAN = longint'(DEPTH_WORDS);
  localparam longint REC_SPAN = longint'(REC_WORDS);
  localparam longint REC_STEP = longint'(REC_BYTES);

  logic   [PTR_W-1:0] used;
  logic   [PTR_W-1:0] unsent;
  logic   [PTR_W-1:0] sent;
  longint             free_before;

  assign used   = wr_ptr - commit_ptr;
  assign unsent = wr_ptr - send_ptr;
  assign sent   = send_ptr - commit_ptr;

  // The FIFO never holds more than its depth, and sent words lie between
  // the committed and the written ones
  a_fifo_depth :
  assert property (int'(used) <= DEPTH_WORDS)
  else $error("jnd_dma_chk %m: %0d words held in a FIFO of %0d", used, DEPTH_WORDS);

  a_send_inside :
  assert property (int'(sent) + int'(unsent) == int'(used))
  else $error("jnd_dma_chk %m: send pointer outside the held words");

  // Offers and takes
  a_take_offered :
  assert property (burst_take |-> burst_offer)
  else $error("jnd_dma_chk %m: burst taken without an offer");

  a_halted_quiet :
  assert property (halted |-> !burst_offer)
  else $error("jnd_dma_chk %m: halted queue offers a burst");

  a_take_data :
  assert property (burst_take |-> int'(unsent) >= int'(burst_len) && burst_len != 0)
  else $error("jnd_dma_chk %m: burst of %0d beats with %0d words present", burst_len, unsent);

  a_b_counted :
  assert property (b_valid |-> out_count != 0)
  else $error("jnd_dma_chk %m: B response routed to a queue with nothing outstanding");

  // Ring indices stay inside the ring
  a_issue_inside :
  assert property (running && size_q != 0 |-> issue_idx < size_q)
  else $error("jnd_dma_chk %m: issue index %0d outside ring of %0d", issue_idx, size_q);

  a_write_inside :
  assert property (running && size_q != 0 |-> write_idx < size_q)
  else $error("jnd_dma_chk %m: write index %0d outside ring of %0d", write_idx, size_q);

  // A record starts only where it cannot reach data that software has not read
  always_comb begin
    longint used_bytes;
    used_bytes = longint'(issue_idx) - longint'(host_read_idx);
    if (used_bytes < 0) used_bytes += longint'(size_q);
    free_before = longint'(size_q) - used_bytes;
  end

  a_record_fits :
  assert property (burst_take && at_record_start |-> free_before > longint'(REC_BYTES))
  else
    $error(
        "jnd_dma_chk %m: record of %0d bytes started with %0d bytes free", REC_BYTES, free_before
    );

  // Reference counts in words since reset. A halt that is cleared sends
  // again from the first uncommitted word, so the sent and fetched counts
  // fall back to the committed one when the halt ends.
  longint accepted;
  longint committed;
  longint sent_words;
  longint fetched_words;
  logic   halted_q;
  logic   resync;
  logic   has_space;
  logic   push_taken;
  longint send_now;
  longint fetch_now;

  // Long records: places reserved for the one being pushed, its entries
  // still to come, and whether it was admitted
  localparam longint SPAN_SPAN = longint'(SPAN_ENTRIES) * ENTRY_SPAN;
  longint reserved;
  int     span_left;
  logic   span_keep;
  logic   push_plain;
  logic   span_start;
  logic   span_rest;
  logic   span_room;
  logic   span_refused;
  logic   span_drop_due;
  longint free_words;

  assign push_plain = push_valid && !push_span_start && !push_span_rest;
  assign span_start = push_valid && push_span_start;
  assign span_rest = push_valid && push_span_rest;
  assign free_words = DEPTH_SPAN - (accepted - committed) - reserved;
  assign span_room = free_words >= SPAN_SPAN;
  assign span_refused = span_start && !span_room;

  assign resync = halted_q && !halted;
  assign has_space = (STORAGE != 0) && (free_words >= ENTRY_SPAN);
  assign push_taken = (push_plain && has_space) || (span_start && span_room) ||
      (span_rest && span_keep && span_left != 0);
  assign send_now = resync ? committed : sent_words;
  assign fetch_now = resync ? committed : fetched_words;

  // Reference ring: base and size taken at the start, the next issue offset,
  // the position inside the current record, and the committed offset
  logic   [31:0] ring_base;
  longint        ring_size;
  longint        issue_off;
  longint        record_pos;
  longint        commit_off;
  logic          ring_start;
  longint        issue_now;
  longint        record_now;
  longint        burst_end;
  longint        burst_next;
  logic          burst_ends_record;
  longint        commit_sum;

  assign ring_start = host_enable && !running;
  assign issue_now = resync ? commit_off : issue_off;
  assign record_now = resync ? 0 : record_pos;
  assign burst_end = issue_now + 8 * longint'(burst_len);
  assign burst_next = (burst_end == ring_size) ? 0 : burst_end;
  assign burst_ends_record = (record_now + longint'(burst_len) == REC_SPAN);
  assign commit_sum = commit_off + REC_STEP;

  // Bursts waiting for their B response, oldest first, each with whether it
  // ends its record
  logic flight_last[FLIGHT];
  int flight_head;
  int flight_tail;
  int flight_count;
  logic commit_expected;
  logic commit_due;
  logic drop_due;
  logic fail_due;

  assign commit_expected = b_valid && !halted && b_resp == OKAY && flight_count != 0 &&
      flight_last[flight_head];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted <= 0;
      committed <= 0;
      sent_words <= 0;
      fetched_words <= 0;
      halted_q <= 1'b0;
      ring_base <= '0;
      ring_size <= 0;
      issue_off <= 0;
      record_pos <= 0;
      commit_off <= 0;
      flight_head <= 0;
      flight_tail <= 0;
      flight_count <= 0;
      commit_due <= 1'b0;
      drop_due <= 1'b0;
      fail_due <= 1'b0;
      reserved <= 0;
      span_left <= 0;
      span_keep <= 1'b0;
      span_drop_due <= 1'b0;
    end else begin
      halted_q <= halted;
      commit_due <= commit_expected;
      drop_due <= ((push_plain && !has_space) || span_refused) && STREAM == 0;
      span_drop_due <= span_refused;

      if (span_start) begin
        span_left <= SPAN_ENTRIES - 1;
        span_keep <= span_room;
        reserved  <= span_room ? SPAN_SPAN - ENTRY_SPAN : 0;
      end else if (span_rest && span_left != 0) begin
        span_left <= span_left - 1;
        if (span_keep) reserved <= reserved - ENTRY_SPAN;
      end
      fail_due <= b_valid && !halted && b_resp != OKAY;

      if (push_taken) accepted <= accepted + ENTRY_SPAN;
      if (commit_expected) committed <= committed + REC_SPAN;
      sent_words <= send_now + (burst_take ? longint'(burst_len) : 0);
      fetched_words <= fetch_now + (rd_en ? 1 : 0);

      // Ring offsets
      if (ring_start) begin
        ring_base  <= {host_base[31:3], 3'b000};
        ring_size  <= longint'({host_size[IDX_W-1:3], 3'b000});
        issue_off  <= longint'({host_read_idx[IDX_W-1:3], 3'b000});
        record_pos <= 0;
      end else if (burst_take) begin
        issue_off  <= burst_next;
        record_pos <= burst_ends_record ? 0 : record_now + longint'(burst_len);
      end else begin
        issue_off  <= issue_now;
        record_pos <= record_now;
      end
      if (ring_start) begin
        commit_off <= longint'({host_read_idx[IDX_W-1:3], 3'b000});
      end else if (commit_expected) begin
        commit_off <= (commit_sum >= ring_size) ? commit_sum - ring_size : commit_sum;
      end

      // Bursts in flight
      if (burst_take) begin
        flight_last[flight_tail] <= burst_ends_record;
        flight_tail <= (flight_tail + 1) % FLIGHT;
      end
      if (b_valid && flight_count != 0) begin
        flight_head <= (flight_head + 1) % FLIGHT;
      end
      flight_count <= flight_count + (burst_take ? 1 : 0) - ((b_valid && flight_count != 0) ? 1 : 0);
    end
  end

  // Each queue has either a ready or a drop to check, and rings ignore the
  // low address bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_inputs = push_ready ^ push_drop ^ drop_due ^ (^host_base[2:0]) ^ (^host_size);
  /* verilator lint_on UNUSEDSIGNAL */

  // Long records: only where the queue has them, one at a time and with
  // exactly SPAN_ENTRIES entries, and never more reserved than is free
  generate
    if (SPAN_ENTRIES < 2 || STREAM != 0) begin : g_no_span
      a_span_allowed :
      assert property (!push_span_start && !push_span_rest)
      else $error("jnd_dma_chk %m: long-record entry on a queue without long records");
    end
  endgenerate

  a_span_one_kind :
  assert property (!(push_span_start && push_span_rest))
  else $error("jnd_dma_chk %m: entry marked both first and later of a long record");

  a_span_first :
  assert property (span_start |-> span_left == 0)
  else
    $error("jnd_dma_chk %m: long record started with %0d entries of the last still due", span_left);

  a_span_later :
  assert property (span_rest |-> span_left != 0)
  else $error("jnd_dma_chk %m: long-record entry after the record was complete");

  a_reserve_room :
  assert property (free_words >= 0)
  else
    $error(
        "jnd_dma_chk %m: %0d words reserved with %0d of %0d held",
        reserved,
        accepted - committed,
        DEPTH_WORDS
    );

  // An admitted record's entries all enter the FIFO, and no entry of a
  // refused record does
  logic [PTR_W-1:0] span_wr_expected;

  always_ff @(posedge clk) begin
    span_wr_expected <= wr_ptr + (push_taken ? PTR_W'(ENTRY_WORDS) : PTR_W'(0));
  end

  a_span_enter :
  assert property (span_start || span_rest |=> wr_ptr == span_wr_expected)
  else
    $error(
        "jnd_dma_chk %m: write pointer %0d after a long-record entry, %0d expected",
        $sampled(
            wr_ptr
        ),
        $sampled(
            span_wr_expected
        )
    );

  a_span_drop :
  assert property (push_span_drop == span_drop_due)
  else
    $error("jnd_dma_chk %m: long-record drop %0d where %0d is due", push_span_drop, span_drop_due);

  c_span_refused :
  cover property (span_refused);
  c_span_plain_on_reserve :
  cover property (push_plain && !has_space && free_words + reserved >= ENTRY_SPAN);

  // Push side
  generate
    if (STREAM != 0) begin : g_stream
      // The ready is gated by the reset itself, so the reset is sampled here
      // as well to skip the edge on which it is released
      a_ready_space :
      assert property (rst_n |-> push_ready == has_space)
      else
        $error(
            "jnd_dma_chk %m: ready %0d with %0d of %0d words held",
            push_ready,
            accepted - committed,
            DEPTH_WORDS
        );
    end else begin : g_record
      a_drop_full :
      assert property (push_drop == drop_due)
      else
        $error(
            "jnd_dma_chk %m: drop %0d with %0d of %0d words held",
            push_drop,
            accepted - committed,
            DEPTH_WORDS
        );
    end
  endgenerate

  // Nothing lost or duplicated: each accepted word goes to the next write
  // position, and each commit frees exactly one record
  a_write_position :
  assert property (wr_ptr == PTR_W'(accepted))
  else $error("jnd_dma_chk %m: write pointer %0d after %0d words accepted", wr_ptr, accepted);

  a_commit_position :
  assert property (commit_ptr == PTR_W'(committed))
  else
    $error("jnd_dma_chk %m: commit pointer %0d after %0d words committed", commit_ptr, committed);

  // Records leave in order
  a_take_in_order :
  assert property (burst_take |->
      burst_start_ptr == PTR_W'(send_now) &&
      burst_next_ptr == PTR_W'(send_now + longint'(burst_len)))
  else
    $error(
        "jnd_dma_chk %m: burst from word %0d to %0d where word %0d is next",
        burst_start_ptr,
        burst_next_ptr,
        send_now
    );

  a_take_accepted :
  assert property (burst_take |-> send_now + longint'(burst_len) <= accepted)
  else
    $error(
        "jnd_dma_chk %m: burst of %0d from word %0d with %0d accepted",
        burst_len,
        send_now,
        accepted
    );

  a_read_in_order :
  assert property (rd_en |-> rd_ptr == PTR_W'(fetch_now) && fetch_now < send_now)
  else
    $error(
        "jnd_dma_chk %m: read of word %0d where word %0d of %0d sent is next",
        rd_ptr,
        fetch_now,
        send_now
    );

  // Each burst lands at the ring offset that follows the previous one, stays
  // inside the ring and its record, and knows whether it ends the record
  a_burst_place :
  assert property (burst_take |-> burst_addr == ring_base + 32'(issue_now))
  else $error("jnd_dma_chk %m: burst at %h where ring offset %0d is next", burst_addr, issue_now);

  a_burst_in_ring :
  assert property (burst_take |-> burst_end <= ring_size && burst_next_idx == IDX_W'(burst_next))
  else
    $error(
        "jnd_dma_chk %m: burst from offset %0d to %0d next %0d in a ring of %0d",
        issue_now,
        burst_end,
        burst_next_idx,
        ring_size
    );

  a_burst_in_record :
  assert property (burst_take |-> record_now + longint'(burst_len) <= REC_SPAN &&
      burst_last == burst_ends_record)
  else
    $error(
        "jnd_dma_chk %m: burst of %0d at record word %0d marked last %0d",
        burst_len,
        record_now,
        burst_last
    );

  // B responses and commits. A record is committed exactly once, in the
  // cycle after the good B response of its last burst, after all its words
  // were read, and the write index moves on by one record in that cycle.
  a_b_in_flight :
  assert property (b_valid |-> flight_count != 0)
  else $error("jnd_dma_chk %m: B response with no burst of this queue in flight");

  a_commit_once :
  assert property (q_done == commit_due)
  else $error("jnd_dma_chk %m: commit pulse %0d where %0d is due", q_done, commit_due);

  a_commit_read :
  assert property (commit_expected |-> committed + REC_SPAN <= fetch_now)
  else
    $error(
        "jnd_dma_chk %m: record ending at word %0d committed with %0d words read",
        committed + REC_SPAN,
        fetch_now
    );

  a_write_index :
  assert property (longint'(write_idx) == commit_off)
  else
    $error("jnd_dma_chk %m: write index %0d where offset %0d is committed", write_idx, commit_off);

  // An error response halts the queue, and the halt ends only with nothing
  // in flight
  a_error_halts :
  assert property ((halted && !halted_q) == fail_due)
  else $error("jnd_dma_chk %m: halt %0d after error response %0d", halted, fail_due);

  a_resume_drained :
  assert property (resync |-> flight_count == 0)
  else $error("jnd_dma_chk %m: halt ended with %0d bursts in flight", flight_count);

  // A disable holds until the queue stops at a record boundary, even if the
  // queue is enabled again first, and no record begins in between
  logic disabled_seen;
  logic stop_due;

  assign stop_due = !host_enable || disabled_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      disabled_seen <= 1'b0;
    end else begin
      disabled_seen <= running && stop_due;
    end
  end

  a_stop_at_boundary :
  assert property (running && stop_due && at_record_start && out_count == '0 |=> !running)
  else $error("jnd_dma_chk %m: disabled queue still running at a record boundary");

  a_no_record_after_disable :
  assert property (burst_take && at_record_start |-> !stop_due)
  else $error("jnd_dma_chk %m: record begun after a disable, before the queue stopped");

  c_enable_before_stop :
  cover property (running && disabled_seen && host_enable && at_record_start && out_count == '0);

  c_done :
  cover property (q_done);
  c_halted :
  cover property (halted);
  c_ring_full :
  cover property (running && at_record_start && !halted && free_before <= longint'(REC_BYTES));
  c_fifo_full :
  cover property (int'(used) == DEPTH_WORDS);
  c_ring_wrap :
  cover property (burst_take && burst_end == ring_size);
  c_resume :
  cover property (resync);

endmodule
