// One DMA queue: record FIFO, ring indices and the next-burst descriptor.
// Words stay in the FIFO until the B response of their record's last burst, so
// a halted queue can rewind and write the failed record again from its start.
// The descriptor and the ring-fit check are pipelined over three cycles after
// every change of the issue position, and the queue offers a burst only when
// both have settled. A queue with SPAN_ENTRIES above 1 also takes long records
// of that many entries, admitted whole against reserved places or dropped whole.
module jnd_dma_queue #(
    parameter integer ENTRY_WORDS = 1,
    parameter integer DEPTH = 512,
    parameter integer REC_WORDS = 260,
    parameter integer STREAM = 1,
    parameter integer STORAGE = 1,
    parameter integer SPAN_ENTRIES = 1,
    parameter integer OUT_W = 4,
    parameter integer PTR_W = 10,
    parameter integer IDX_W = 25
) (
    input wire clk,
    input wire rst_n,

    input  wire                      push_valid,
    input  wire [ENTRY_WORDS*64-1:0] push_data,
    output wire                      push_ready,
    output reg                       push_drop,
    input  wire                      push_span_start,
    input  wire                      push_span_rest,
    output wire                      push_span_drop,

    input wire [31:0] host_base,
    input wire [31:0] host_size,
    input wire [31:0] host_read_idx,
    input wire        host_enable,
    input wire        host_clear,

    output wire [31:0] q_write_idx,
    output wire        q_halted,
    output wire [ 1:0] q_bresp,
    output wire [31:0] q_drop_count,
    output reg         q_done,
    output reg         q_error,

    output wire             burst_offer,
    output wire             burst_pending,
    output wire [     31:0] burst_addr,
    output wire [      4:0] burst_len,
    output wire             burst_last,
    output wire [IDX_W-1:0] burst_next_idx,
    output wire [PTR_W-1:0] burst_start_ptr,
    output wire [PTR_W-1:0] burst_next_ptr,
    input  wire             burst_take,

    input  wire             rd_en,
    input  wire [PTR_W-1:0] rd_ptr,
    output wire [     63:0] rd_word,

    input wire             b_valid,
    input wire [      1:0] b_resp,
    input wire             b_last,
    input wire [IDX_W-1:0] b_next_idx,
    input wire [PTR_W-1:0] b_next_ptr
);

  `include "jnd_defs.vh"
  `include "jnd_regs.vh"

  localparam integer DEPTH_WORDS = DEPTH * ENTRY_WORDS;

  // The pointer carries one wrap bit over the word address and is at least
  // six bits wide so that burst lengths compare without truncation
  generate
    if (PTR_W != ((($clog2(
            DEPTH_WORDS
        ) + 1) < 6) ? 6 : ($clog2(
            DEPTH_WORDS
        ) + 1)) || IDX_W != RING_IDX_W) begin : g_bad_width
      $error("jnd_dma_queue: PTR_W %0d or IDX_W %0d does not match the queue shape", PTR_W, IDX_W);
    end
  endgenerate
  localparam integer ADDR_W = $clog2(DEPTH);
  localparam integer SEL_W = (ENTRY_WORDS > 1) ? $clog2(ENTRY_WORDS) : 1;
  localparam integer REC_W_MIN = $clog2(REC_WORDS + 1);
  localparam integer REC_W = (REC_W_MIN < 6) ? 6 : REC_W_MIN;
  localparam integer REC_BYTES = REC_WORDS * 8;
  localparam integer PREP_CYCLES = 3;
  localparam [PTR_W-1:0] FULL_LEVEL = DEPTH_WORDS[PTR_W-1:0];
  localparam [PTR_W-1:0] ENTRY_STEP = ENTRY_WORDS[PTR_W-1:0];
  localparam [REC_W-1:0] REC_LEN = REC_WORDS[REC_W-1:0];
  localparam [RING_IDX_W+1:0] REC_SPAN = REC_BYTES[RING_IDX_W+1:0];

  // FIFO pointers, in words. A queue without storage never takes a word.
  reg [PTR_W-1:0] wr_ptr;
  reg [PTR_W-1:0] send_ptr;
  reg [PTR_W-1:0] commit_ptr;
  reg data_ready;
  wire plain_room;
  wire span_admit;
  wire span_refuse;
  wire rest_keep;
  wire push_plain = push_valid && !push_span_start && !push_span_rest;
  wire no_space = !plain_room || (STORAGE == 0);
  wire push_accept = (push_plain && !no_space) || span_admit || rest_keep;
  wire push_refuse = (push_plain && no_space) || span_refuse;

  // Ring state
  reg [RING_IDX_W-1:0] desc_to_end_s1;
  reg running;
  reg stopping;
  reg halted;
  reg clear_pending;
  reg [1:0] bresp_q;
  reg [31:0] base_q;
  reg [RING_IDX_W-1:0] size_q;
  reg [RING_IDX_W-1:0] issue_idx;
  reg [RING_IDX_W-1:0] write_idx;
  reg [REC_W-1:0] rec_left;
  reg [OUT_W-1:0] out_count;
  reg [1:0] prep_count;
  reg [31:0] drop_count;
  wire at_record_start = (rec_left == {REC_W{1'b0}});
  wire drained = (out_count == {OUT_W{1'b0}});
  wire stop_wanted = !host_enable || stopping;
  wire start_ring = host_enable && !running;
  wire stop_ring = running && stop_wanted && at_record_start && drained;
  wire rewind = halted && drained && running;
  wire release_halt = halted && drained && clear_pending;
  wire prep_restart = start_ring || rewind || burst_take;
  wire b_ok = b_valid && !halted && (b_resp == RESP_OKAY);
  wire b_fail = b_valid && !halted && (b_resp != RESP_OKAY);

  // Rings work in 8-byte units up to 2^24 bytes, and the read pointer's wrap
  // bit does not address the RAM, so these bits are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_bits = (^host_base[2:0]) ^ (^host_size[31:RING_IDX_W]) ^ (^host_size[2:0]) ^
      (^host_read_idx[31:RING_IDX_W]) ^ rd_ptr[PTR_W-1] ^ (^desc_to_end_s1[2:0]);
  /* verilator lint_on UNUSEDSIGNAL */

  // Record storage
  wire [ENTRY_WORDS*64-1:0] ram_rd_data;

  generate
    if (STORAGE == 0) begin : g_no_storage
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_storage = (^push_data) ^ rd_en ^ (^rd_ptr) ^ (^ram_rd_data);
      /* verilator lint_on UNUSEDSIGNAL */

      assign ram_rd_data = {(ENTRY_WORDS * 64) {1'b0}};
      assign rd_word = 64'd0;
    end else if (ENTRY_WORDS > 1) begin : g_wide_addr
      reg [SEL_W-1:0] rd_select_q;

      jnd_ram_1r1w #(
          .WIDTH(ENTRY_WORDS * 64),
          .DEPTH(DEPTH)
      ) u_ram (
          .clk        (clk),
          .ram_rd_en  (rd_en),
          .ram_rd_addr(rd_ptr[SEL_W+:ADDR_W]),
          .ram_rd_data(ram_rd_data),
          .ram_wr_en  (push_accept),
          .ram_wr_addr(wr_ptr[SEL_W+:ADDR_W]),
          .ram_wr_data(push_data)
      );

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rd_select_q <= {SEL_W{1'b0}};
        end else if (rd_en) begin
          rd_select_q <= rd_ptr[SEL_W-1:0];
        end
      end

      assign rd_word = ram_rd_data[rd_select_q*64+:64];
    end else begin : g_word_addr
      jnd_ram_1r1w #(
          .WIDTH(64),
          .DEPTH(DEPTH)
      ) u_ram (
          .clk        (clk),
          .ram_rd_en  (rd_en),
          .ram_rd_addr(rd_ptr[ADDR_W-1:0]),
          .ram_rd_data(ram_rd_data),
          .ram_wr_en  (push_accept),
          .ram_wr_addr(wr_ptr[ADDR_W-1:0]),
          .ram_wr_data(push_data)
      );

      assign rd_word = ram_rd_data;
    end
  endgenerate

  // Push side. The reset gates the ready, so nothing is taken in reset.
  assign push_ready = rst_n && (STREAM != 0) && !no_space;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr <= {PTR_W{1'b0}};
      push_drop <= 1'b0;
      drop_count <= 32'd0;
    end else begin
      push_drop <= 1'b0;
      if (push_accept) begin
        wr_ptr <= wr_ptr + ENTRY_STEP;
      end
      if (push_refuse && STREAM == 0) begin
        push_drop <= 1'b1;
        if (drop_count != 32'hFFFF_FFFF) begin
          drop_count <= drop_count + 32'd1;
        end
      end
    end
  end

  // Ring-fit pipeline: used + record < size, with used = (issue - read) mod size
  reg signed [RING_IDX_W+1:0] fit_diff_s1;
  reg signed [RING_IDX_W+1:0] fit_sum_s2;
  reg                         fit_wrapped_s2;
  reg                         fit_ok_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fit_diff_s1 <= {(RING_IDX_W + 2) {1'b0}};
      fit_sum_s2 <= {(RING_IDX_W + 2) {1'b0}};
      fit_wrapped_s2 <= 1'b0;
      fit_ok_s3 <= 1'b0;
    end else begin
      fit_diff_s1 <= $signed({2'b00, issue_idx}) - $signed({2'b00, host_read_idx[RING_IDX_W-1:0]});
      fit_sum_s2 <= fit_diff_s1 + $signed(REC_SPAN);
      fit_wrapped_s2 <= fit_diff_s1[RING_IDX_W+1];
      if (fit_wrapped_s2) begin
        fit_ok_s3 <= fit_sum_s2[RING_IDX_W+1];
      end else begin
        fit_ok_s3 <= (fit_sum_s2 < $signed({2'b00, size_q}));
      end
    end
  end

  // Burst descriptor pipeline: address, then clamped limits, then length
  reg [31:0] desc_addr_s1;
  reg [REC_W-1:0] desc_rem_s1;
  reg [31:0] desc_addr_s2;
  reg [4:0] desc_rem_lim_s2;
  reg [4:0] desc_to_4k_lim_s2;
  reg [4:0] desc_to_end_lim_s2;
  reg desc_to_end_far_s2;
  reg [REC_W-1:0] desc_rem_s2;
  reg [31:0] desc_addr_s3;
  reg [4:0] desc_len_s3;
  reg desc_last_s3;
  reg [RING_IDX_W-1:0] desc_next_idx_s3;
  reg [REC_W-1:0] desc_rem_s3;
  wire [21:0] to_end_words = desc_to_end_s1[RING_IDX_W-1:3];
  wire [9:0] to_4k_words = 10'd512 - {1'b0, desc_addr_s1[11:3]};
  wire [4:0] len_a = (desc_rem_lim_s2 < desc_to_4k_lim_s2) ? desc_rem_lim_s2 : desc_to_4k_lim_s2;
  wire [4:0] len_b = (len_a < desc_to_end_lim_s2) ? len_a : desc_to_end_lim_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_addr_s1 <= 32'd0;
      desc_to_end_s1 <= {RING_IDX_W{1'b0}};
      desc_rem_s1 <= {REC_W{1'b0}};
      desc_addr_s2 <= 32'd0;
      desc_rem_lim_s2 <= 5'd0;
      desc_to_4k_lim_s2 <= 5'd0;
      desc_to_end_lim_s2 <= 5'd0;
      desc_to_end_far_s2 <= 1'b0;
      desc_rem_s2 <= {REC_W{1'b0}};
      desc_addr_s3 <= 32'd0;
      desc_len_s3 <= 5'd0;
      desc_last_s3 <= 1'b0;
      desc_next_idx_s3 <= {RING_IDX_W{1'b0}};
      desc_rem_s3 <= {REC_W{1'b0}};
    end else begin
      desc_addr_s1 <= base_q + {{(32 - RING_IDX_W) {1'b0}}, issue_idx};
      desc_to_end_s1 <= size_q - issue_idx;
      desc_rem_s1 <= at_record_start ? REC_LEN : rec_left;

      desc_addr_s2 <= desc_addr_s1;
      desc_rem_s2 <= desc_rem_s1;
      desc_rem_lim_s2 <= (|desc_rem_s1[REC_W-1:4]) ? 5'd16 : desc_rem_s1[4:0];
      desc_to_4k_lim_s2 <= (|to_4k_words[9:4]) ? 5'd16 : to_4k_words[4:0];
      desc_to_end_lim_s2 <= (|to_end_words[21:4]) ? 5'd16 : to_end_words[4:0];
      desc_to_end_far_s2 <= (|to_end_words[21:5]) || (to_end_words[4] && (|to_end_words[3:0]));

      desc_addr_s3 <= desc_addr_s2;
      desc_len_s3 <= len_b;
      desc_last_s3 <= ({{(REC_W - 5) {1'b0}}, len_b} == desc_rem_s2);
      desc_rem_s3 <= desc_rem_s2;
      if (!desc_to_end_far_s2 && len_b == desc_to_end_lim_s2) begin
        desc_next_idx_s3 <= {RING_IDX_W{1'b0}};
      end else begin
        desc_next_idx_s3 <= issue_idx + {{(RING_IDX_W - 8) {1'b0}}, len_b, 3'b000};
      end
    end
  end

  // Room and data-ready flags, registered from the next pointer values so
  // that neither the push ready nor the offer waits on a pointer subtract.
  // The data flag is compared with the next descriptor length and ignores a
  // take or rewind, because both restart the descriptor pipeline and the
  // offer waits for the flag to be recomputed.
  wire commit_now = !start_ring && b_ok && b_last;
  wire [PTR_W-1:0] wr_ptr_step = wr_ptr + ENTRY_STEP;
  wire [PTR_W-1:0] len_next_ptr = {{(PTR_W - 5) {1'b0}}, len_b};
  wire ready_hold = (wr_ptr - send_ptr >= len_next_ptr);
  wire ready_push = (wr_ptr_step - send_ptr >= len_next_ptr);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_ready <= 1'b0;
    end else begin
      data_ready <= push_accept ? ready_push : ready_hold;
    end
  end

  generate
    if (SPAN_ENTRIES > 1) begin : g_span
      // Long records. The claim pointer runs ahead of the write pointer by
      // the places reserved for the record being pushed, and both room flags
      // compare it with the commit pointer.
      localparam integer SPAN_W = $clog2(SPAN_ENTRIES);
      localparam integer SPAN_WORDS = SPAN_ENTRIES * ENTRY_WORDS;
      localparam integer LEVEL_W = PTR_W + 2;
      localparam integer SPAN_REST_INT = SPAN_ENTRIES - 1;
      localparam [SPAN_W-1:0] SPAN_REST = SPAN_REST_INT[SPAN_W-1:0];
      localparam [PTR_W-1:0] SPAN_STEP = SPAN_WORDS[PTR_W-1:0];
      localparam [LEVEL_W-1:0] DEPTH_LEVEL = DEPTH_WORDS[LEVEL_W-1:0];
      localparam integer ONE_HOLD_INT = ENTRY_WORDS;
      localparam integer ONE_PLAIN_INT = 2 * ENTRY_WORDS;
      localparam integer ONE_ADMIT_INT = ENTRY_WORDS + SPAN_WORDS;
      localparam integer SPAN_PLAIN_INT = SPAN_WORDS + ENTRY_WORDS;
      localparam integer SPAN_ADMIT_INT = 2 * SPAN_WORDS;
      localparam [LEVEL_W-1:0] ONE_HOLD = ONE_HOLD_INT[LEVEL_W-1:0];
      localparam [LEVEL_W-1:0] ONE_PLAIN = ONE_PLAIN_INT[LEVEL_W-1:0];
      localparam [LEVEL_W-1:0] ONE_ADMIT = ONE_ADMIT_INT[LEVEL_W-1:0];
      localparam [LEVEL_W-1:0] SPAN_HOLD = SPAN_WORDS[LEVEL_W-1:0];
      localparam [LEVEL_W-1:0] SPAN_PLAIN = SPAN_PLAIN_INT[LEVEL_W-1:0];
      localparam [LEVEL_W-1:0] SPAN_ADMIT = SPAN_ADMIT_INT[LEVEL_W-1:0];

      if (SPAN_WORDS > DEPTH_WORDS || STORAGE == 0 || STREAM != 0) begin : g_bad_span
        $error(
            "jnd_dma_queue: a span of %0d entries needs a record FIFO of at least that depth",
            SPAN_ENTRIES
        );
      end

      reg [PTR_W-1:0] claim_ptr;
      reg [SPAN_W-1:0] span_left;
      reg span_keep;
      reg room_one;
      reg room_span;
      reg span_drop_q;
      wire span_start = push_valid && push_span_start;
      wire span_rest = push_valid && push_span_rest && (span_left != {SPAN_W{1'b0}});
      wire plain_accept = push_plain && room_one;
      wire [PTR_W-1:0] level_hold = claim_ptr - commit_ptr;
      wire [PTR_W-1:0] level_commit = claim_ptr - b_next_ptr;
      wire [LEVEL_W-1:0] level = {2'b00, commit_now ? level_commit : level_hold};

      assign plain_room = room_one;
      assign span_admit = span_start && room_span;
      assign span_refuse = span_start && !room_span;
      assign rest_keep = span_rest && span_keep;
      assign push_span_drop = span_drop_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          claim_ptr <= {PTR_W{1'b0}};
          span_left <= {SPAN_W{1'b0}};
          span_keep <= 1'b0;
          room_one <= 1'b1;
          room_span <= 1'b1;
          span_drop_q <= 1'b0;
        end else begin
          span_drop_q <= span_refuse;

          // Places claimed: one per plain entry, a whole span on admission
          if (span_admit) begin
            claim_ptr <= claim_ptr + SPAN_STEP;
          end else if (plain_accept) begin
            claim_ptr <= claim_ptr + ENTRY_STEP;
          end

          // Entries of the span still to come, and whether they are kept
          if (span_start) begin
            span_left <= SPAN_REST;
            span_keep <= room_span;
          end else if (span_rest) begin
            span_left <= span_left - 1'b1;
          end

          if (span_admit) begin
            room_one  <= (level + ONE_ADMIT <= DEPTH_LEVEL);
            room_span <= (level + SPAN_ADMIT <= DEPTH_LEVEL);
          end else if (plain_accept) begin
            room_one  <= (level + ONE_PLAIN <= DEPTH_LEVEL);
            room_span <= (level + SPAN_PLAIN <= DEPTH_LEVEL);
          end else begin
            room_one  <= (level + ONE_HOLD <= DEPTH_LEVEL);
            room_span <= (level + SPAN_HOLD <= DEPTH_LEVEL);
          end
        end
      end
    end else begin : g_plain
      reg  fifo_full;
      wire full_hold = (wr_ptr - commit_ptr == FULL_LEVEL);
      wire full_push = (wr_ptr_step - commit_ptr == FULL_LEVEL);
      wire full_commit_hold = (wr_ptr - b_next_ptr == FULL_LEVEL);
      wire full_commit_push = (wr_ptr_step - b_next_ptr == FULL_LEVEL);

      assign plain_room = !fifo_full;
      assign span_admit = 1'b0;
      assign span_refuse = 1'b0;
      assign rest_keep = 1'b0;
      assign push_span_drop = 1'b0;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fifo_full <= 1'b0;
        end else begin
          case ({
            commit_now, push_accept
          })
            2'b00:   fifo_full <= full_hold;
            2'b01:   fifo_full <= full_push;
            2'b10:   fifo_full <= full_commit_hold;
            default: fifo_full <= full_commit_push;
          endcase
        end
      end
    end
  endgenerate

  // Offer
  wire [PTR_W-1:0] desc_len_ptr = {{(PTR_W - 5) {1'b0}}, desc_len_s3};
  wire desc_ready = (prep_count == PREP_CYCLES[1:0]);
  wire may_begin = !stop_wanted && fit_ok_s3;

  assign burst_offer = running && !halted && desc_ready && data_ready && (desc_len_s3 != 5'd0) &&
      (!at_record_start || may_begin);
  assign burst_addr = desc_addr_s3;

  // A queue that prepares its next burst with words waiting holds the lower
  // queues off, so that they cannot slip a burst into its preparation cycles
  assign burst_pending = running && !halted && !desc_ready && (wr_ptr != send_ptr);
  assign burst_len = desc_len_s3;
  assign burst_last = desc_last_s3;
  assign burst_next_idx = desc_next_idx_s3;
  assign burst_start_ptr = send_ptr;
  assign burst_next_ptr = send_ptr + desc_len_ptr;

  // Issue, commit, halt and rewind
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      send_ptr <= {PTR_W{1'b0}};
      commit_ptr <= {PTR_W{1'b0}};
      running <= 1'b0;
      stopping <= 1'b0;
      halted <= 1'b0;
      clear_pending <= 1'b0;
      bresp_q <= RESP_OKAY;
      base_q <= 32'd0;
      size_q <= {RING_IDX_W{1'b0}};
      issue_idx <= {RING_IDX_W{1'b0}};
      write_idx <= {RING_IDX_W{1'b0}};
      rec_left <= {REC_W{1'b0}};
      out_count <= {OUT_W{1'b0}};
      prep_count <= 2'd0;
      q_done <= 1'b0;
      q_error <= 1'b0;
    end else begin
      q_done  <= 1'b0;
      q_error <= 1'b0;

      if (prep_restart) begin
        prep_count <= 2'd0;
      end else if (prep_count != PREP_CYCLES[1:0]) begin
        prep_count <= prep_count + 2'd1;
      end

      // Issue position: a start wins over a rewind, and a take needs a running queue
      if (burst_take) begin
        send_ptr <= burst_next_ptr;
        issue_idx <= desc_next_idx_s3;
        rec_left <= desc_last_s3 ? {REC_W{1'b0}} : desc_rem_s3 - {{(REC_W - 5) {1'b0}}, desc_len_s3};
      end else if (start_ring) begin
        issue_idx <= {host_read_idx[RING_IDX_W-1:3], 3'b000};
      end else if (rewind) begin
        send_ptr  <= commit_ptr;
        issue_idx <= write_idx;
        rec_left  <= {REC_W{1'b0}};
      end

      if (start_ring) begin
        running <= 1'b1;
        base_q  <= {host_base[31:3], 3'b000};
        size_q  <= {host_size[RING_IDX_W-1:3], 3'b000};
      end else if (stop_ring) begin
        running <= 1'b0;
      end

      // A disable holds until the stop even if the queue is enabled again
      // first, so that the enable then loads the base and size written meanwhile
      stopping <= running && stop_wanted && !stop_ring;

      case ({
        burst_take, b_valid
      })
        2'b10:   out_count <= out_count + {{(OUT_W - 1) {1'b0}}, 1'b1};
        2'b01:   out_count <= out_count - {{(OUT_W - 1) {1'b0}}, 1'b1};
        default: out_count <= out_count;
      endcase

      if (start_ring) begin
        write_idx <= {host_read_idx[RING_IDX_W-1:3], 3'b000};
      end else if (b_ok && b_last) begin
        write_idx <= b_next_idx;
        commit_ptr <= b_next_ptr;
        q_done <= 1'b1;
      end

      if (b_fail) begin
        halted  <= 1'b1;
        bresp_q <= b_resp;
        q_error <= 1'b1;
      end else if (release_halt) begin
        halted <= 1'b0;
      end

      if (release_halt || !halted) begin
        clear_pending <= 1'b0;
      end
      if (host_clear && halted) begin
        clear_pending <= 1'b1;
      end
    end
  end

  // Status
  assign q_write_idx = {{(32 - RING_IDX_W) {1'b0}}, write_idx};
  assign q_halted = halted;
  assign q_bresp = bresp_q;
  assign q_drop_count = drop_count;

endmodule
