// DMA bench: three producers, an AXI4 memory with programmable latency,
// backpressure and error responses, and software consumers that read every
// record back from its ring and compare it with what was accepted. Monitor
// records share the symbol push and are admitted against the bench's own
// count of free and reserved places.
module tb_dma;

  localparam int MEAS_WORDS = 260;
  localparam int SYM_DEPTH = 64;
  localparam int ACQ_DEPTH = 8;
  localparam int WATCHDOG_CYCLES = 600000;
  localparam int EPOCH_TARGET_CYCLES = 9000;
  localparam int NUM_Q = 3;
  localparam int MON_ENTRIES = 26;

  localparam int REC_WORDS[NUM_Q] = '{MEAS_WORDS, 2, 4};
  localparam int RING_BASE[NUM_Q] = '{32'h0001_0E40, 32'h0004_0FF0, 32'h0008_0FE8};
  localparam int RING_SIZE[NUM_Q] = '{7240, 168, 176};
  localparam int FIFO_RECORDS[NUM_Q] = '{0, SYM_DEPTH, ACQ_DEPTH};

  logic clk = 1'b0;
  logic rst_n;
  bit reset_request = 1'b1;
  longint cycle = 0;
  int errors = 0;

  initial begin
    #2;
    forever #1 clk = ~clk;
  end

  // The producers act on the request, so they can drive a push on the very
  // edge at which the reset ends
  always @(posedge clk) rst_n <= !reset_request;

  initial begin
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
  end

  // DUT
  logic         meas_valid;
  logic [ 63:0] meas_data;
  logic         meas_last;
  logic         meas_ready;
  logic         sym_valid;
  logic [127:0] sym_data;
  logic         sym_mon_start;
  logic         sym_mon_rest;
  logic         dma_mon_drop;
  logic         acq_valid;
  logic [255:0] acq_data;
  logic [ 95:0] host_q_base;
  logic [ 95:0] host_q_size;
  logic [ 95:0] host_q_read_idx;
  logic [  2:0] host_q_enable;
  logic [  2:0] host_q_clear;
  logic [ 95:0] dma_q_write_idx;
  logic [  2:0] dma_q_halted;
  logic [  5:0] dma_q_bresp;
  logic [ 95:0] dma_q_drop_count;
  logic [  2:0] dma_q_done;
  logic         dma_q_full_event;
  logic         dma_axi_error;
  logic [  3:0] m_axi_awid;
  logic [ 31:0] m_axi_awaddr;
  logic [  7:0] m_axi_awlen;
  logic [  2:0] m_axi_awsize;
  logic [  1:0] m_axi_awburst;
  logic [  3:0] m_axi_awcache;
  logic [  2:0] m_axi_awprot;
  logic         m_axi_awvalid;
  logic         m_axi_awready;
  logic [ 63:0] m_axi_wdata;
  logic [  7:0] m_axi_wstrb;
  logic         m_axi_wlast;
  logic         m_axi_wvalid;
  logic         m_axi_wready;
  logic [  3:0] m_axi_bid;
  logic [  1:0] m_axi_bresp;
  logic         m_axi_bvalid;
  logic         m_axi_bready;

  jnd_dma u_dma (
      .clk             (clk),
      .rst_n           (rst_n),
      .meas_valid      (meas_valid),
      .meas_data       (meas_data),
      .meas_last       (meas_last),
      .meas_ready      (meas_ready),
      .sym_valid       (sym_valid),
      .sym_data        (sym_data),
      .sym_mon_start   (sym_mon_start),
      .sym_mon_rest    (sym_mon_rest),
      .dma_mon_drop    (dma_mon_drop),
      .acq_valid       (acq_valid),
      .acq_data        (acq_data),
      .host_q_base     (host_q_base),
      .host_q_size     (host_q_size),
      .host_q_read_idx (host_q_read_idx),
      .host_q_enable   (host_q_enable),
      .host_q_clear    (host_q_clear),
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
      .m_axi_awready   (m_axi_awready),
      .m_axi_wdata     (m_axi_wdata),
      .m_axi_wstrb     (m_axi_wstrb),
      .m_axi_wlast     (m_axi_wlast),
      .m_axi_wvalid    (m_axi_wvalid),
      .m_axi_wready    (m_axi_wready),
      .m_axi_bid       (m_axi_bid),
      .m_axi_bresp     (m_axi_bresp),
      .m_axi_bvalid    (m_axi_bvalid),
      .m_axi_bready    (m_axi_bready)
  );

  // Knobs, changed by the phases below
  int latency_min = 1;
  int latency_max = 40;
  int aw_stall_pct = 0;
  int w_stall_pct = 0;
  int b_stall_pct = 0;
  int error_pct = 0;
  int meas_gap_pct = 0;
  int sym_rate_pct = 0;
  int mon_rate_permille = 0;
  int acq_rate_pct = 0;
  bit meas_on = 1'b0;
  bit consumer_hold[NUM_Q] = '{1'b0, 1'b0, 1'b0};
  int consumer_delay_max = 20;
  int clear_delay_max = 200;

  function automatic bit chance(int pct);
    return ($urandom_range(99) < pct);
  endfunction

  // Software registers of the rings. While a queue moves to a new ring, the
  // ring it may still finish its records on is kept as the old one.
  logic [31:0] ring_base  [NUM_Q];
  int          ring_size  [NUM_Q];
  logic [31:0] read_idx   [NUM_Q];
  bit          enable     [NUM_Q];
  logic [31:0] old_base   [NUM_Q];
  int          old_size   [NUM_Q];
  bit          ring_switch[NUM_Q];

  always_comb begin
    for (int q = 0; q < NUM_Q; q++) begin
      host_q_base[32*q+:32] = ring_base[q];
      host_q_size[32*q+:32] = ring_size[q];
      host_q_read_idx[32*q+:32] = read_idx[q];
      host_q_enable[q] = enable[q];
    end
  end

  // Expected words per queue, in acceptance order
  logic [63:0] expected[NUM_Q][$];
  longint accepted_records[NUM_Q];
  longint committed_records[NUM_Q];
  longint consumed_records[NUM_Q];
  longint dropped_records[NUM_Q];
  int halts[NUM_Q];
  int error_bursts;
  int bursts_done;
  int max_outstanding_seen;

  // Measurement producer
  int meas_word;
  int meas_set;

  always @(posedge clk) begin
    if (reset_request) begin
      meas_valid <= 1'b0;
      meas_data  <= '0;
      meas_last  <= 1'b0;
      meas_word = 0;
    end else begin
      if (meas_valid && meas_ready) begin
        expected[0].push_back(meas_data);
        meas_word = meas_word + 1;
        if (meas_word == MEAS_WORDS) begin
          meas_word = 0;
          meas_set  = meas_set + 1;
        end
      end
      if (!meas_valid || meas_ready) begin
        if ((meas_on || meas_word != 0) && (first_after_reset || !chance(meas_gap_pct))) begin
          meas_valid <= 1'b1;
          meas_data  <= {8'h4D, meas_set[23:0], meas_word[15:0], 16'($urandom)};
          meas_last  <= (meas_word == MEAS_WORDS - 1);
        end else begin
          meas_valid <= 1'b0;
        end
      end
    end
  end

  // Symbol and acquisition producers. A push driven on one edge is sampled on
  // the next, where the bench notes how many records the FIFO held, and its
  // drop count shows one edge later.
  typedef enum int {
    KIND_PLAIN,
    KIND_START,
    KIND_REST
  } kind_t;
  typedef enum int {
    STEP_IDLE,
    STEP_SYMBOL,
    STEP_ENTRY
  } step_t;
  typedef struct {
    bit pushed;
    kind_t kind;
    logic [63:0] words[4];
    longint held;
    longint reserved;
    logic [31:0] drops;
  } push_t;
  push_t driven[NUM_Q];
  push_t sampled[NUM_Q];
  bit first_after_reset;
  bit restarting[NUM_Q];
  int acq_due;
  logic [31:0] write_idx_seen[NUM_Q];

  // Monitor records: the producer's next entry and sequence number, and the
  // bench's reservation for the record being pushed. A script of steps, when
  // present, replaces the random symbol and monitor producers.
  step_t script[$];
  int mon_index;
  logic [7:0] mon_seq = 8'd0;
  longint mon_reserved;
  int mon_left;
  bit mon_keep;
  longint mon_dropped;
  longint mon_whole_read;

  task automatic judge(int q, push_t push);
    logic [31:0] drops_now;
    drops_now = dma_q_drop_count[32*q+:32];
    if (!push.pushed) begin
      if (drops_now != push.drops) begin
        errors++;
        $error("queue %0d: drop count moved without a push", q);
      end
    end else if (drops_now == push.drops + 1) begin
      dropped_records[q]++;
      if (push.held != FIFO_RECORDS[q]) begin
        errors++;
        $error("queue %0d: record dropped with %0d of %0d records held", q, push.held,
               FIFO_RECORDS[q]);
      end
    end else if (drops_now == push.drops) begin
      if (push.held >= FIFO_RECORDS[q]) begin
        errors++;
        $error("queue %0d: record taken with %0d of %0d records held", q, push.held,
               FIFO_RECORDS[q]);
      end
      for (int word = 0; word < REC_WORDS[q]; word++) expected[q].push_back(push.words[word]);
      accepted_records[q]++;
    end else begin
      errors++;
      $error("queue %0d: drop count jumped from %0d to %0d", q, push.drops, drops_now);
    end
  endtask

  // Symbol queue: free places are those neither held nor reserved. A record
  // is admitted at entry 0 with room for all its entries, and its later
  // entries then take reserved places. Only entry 0 of a refused record and
  // symbols are counted as drops.
  task automatic judge_symbol(push_t push);
    logic [31:0] drops_now;
    longint free;
    bit take;
    bit counted;
    drops_now = dma_q_drop_count[63:32];
    free = SYM_DEPTH - push.held - push.reserved;
    take = 1'b0;
    counted = 1'b0;
    if (push.pushed) begin
      case (push.kind)
        KIND_PLAIN: begin
          take = (free >= 1);
          counted = !take;
        end
        KIND_START: begin
          take = (free >= MON_ENTRIES);
          counted = !take;
          mon_keep = take;
          mon_left = MON_ENTRIES - 1;
          mon_reserved = take ? MON_ENTRIES - 1 : 0;
          if (!take) mon_dropped++;
        end
        default: begin
          take = mon_keep && mon_left > 0;
          if (mon_left > 0) mon_left--;
          if (take) mon_reserved--;
        end
      endcase
    end
    if (drops_now != push.drops + counted) begin
      errors++;
      $error("queue 1: drop count went from %0d to %0d, %0d expected (kind %s, %0d free)",
             push.drops, drops_now, push.drops + counted, push.kind.name(), free);
    end
    if (dma_mon_drop != (push.pushed && push.kind == KIND_START && !take)) begin
      errors++;
      $error("queue 1: monitor drop pulse %0d on a %s push with %0d places free", dma_mon_drop,
             push.pushed ? push.kind.name() : "missing", free);
    end
    if (take) begin
      for (int word = 0; word < REC_WORDS[1]; word++) expected[1].push_back(push.words[word]);
      accepted_records[1]++;
    end else if (counted) begin
      dropped_records[1]++;
    end
  endtask

  always @(posedge clk) begin
    logic [63:0] words[4];
    step_t step;
    if (reset_request) begin
      sym_valid <= 1'b0;
      sym_mon_start <= 1'b0;
      sym_mon_rest <= 1'b0;
      acq_valid <= 1'b0;
      mon_index = 0;
      for (int q = 0; q < NUM_Q; q++) begin
        driven[q].pushed  = 1'b0;
        sampled[q].pushed = 1'b0;
        sampled[q].drops  = 32'd0;
        write_idx_seen[q] = 32'd0;
      end
    end else begin
      // Commits: the write index advances by one whole record on each done pulse
      for (int q = 0; q < NUM_Q && rst_n; q++) begin
        logic [31:0] now_idx;
        now_idx = dma_q_write_idx[32*q+:32];
        if (dma_q_done[q]) begin
          logic [31:0] step_new;
          logic [31:0] step_old;
          committed_records[q]++;
          step_new = (write_idx_seen[q] + REC_WORDS[q] * 8) % ring_size[q];
          step_old = ring_switch[q] ? (write_idx_seen[q] + REC_WORDS[q] * 8) % old_size[q] : step_new;
          if (now_idx != step_new && now_idx != step_old) begin
            errors++;
            $error("queue %0d: write index went from %0d to %0d on one record", q,
                   write_idx_seen[q], now_idx);
          end
        end else if (now_idx != write_idx_seen[q] && enable[q] && !(restarting[q] && now_idx == read_idx[q])) begin
          errors++;
          $error("queue %0d: write index moved to %0d without a done pulse", q, now_idx);
        end
        write_idx_seen[q] = now_idx;
      end

      for (int q = 1; q < NUM_Q; q++) begin
        if (rst_n) begin
          if (q == 1) judge_symbol(sampled[q]);
          else judge(q, sampled[q]);
        end
        sampled[q] = driven[q];
        sampled[q].held = accepted_records[q] - committed_records[q];
        sampled[q].reserved = mon_reserved;
        sampled[q].drops = dma_q_drop_count[32*q+:32];
      end

      // The loop's symbols go first, and a monitor record in progress sends
      // its next entry in every other cycle
      if (script.size() > 0) begin
        step = script.pop_front();
      end else if (first_after_reset || chance(sym_rate_pct)) begin
        step = STEP_SYMBOL;
      end else if (mon_index != 0 || $urandom_range(999) < mon_rate_permille) begin
        step = STEP_ENTRY;
      end else begin
        step = STEP_IDLE;
      end
      driven[1].pushed = (step != STEP_IDLE);
      driven[1].kind = KIND_PLAIN;
      if (acq_due > 0) begin
        driven[2].pushed = 1'b1;
        acq_due--;
      end else begin
        driven[2].pushed = first_after_reset || chance(acq_rate_pct);
      end
      for (int q = 1; q < NUM_Q; q++) begin
        for (int word = 0; word < 4; word++) begin
          driven[q].words[word] = {(q == 1) ? 8'h53 : 8'h41, 24'($urandom), 32'($urandom)};
        end
      end
      if (step == STEP_ENTRY) begin
        driven[1].kind = (mon_index == 0) ? KIND_START : KIND_REST;
        driven[1].words[0] = {8'h43, 8'(mon_index), 16'($urandom), 32'($urandom)};
        driven[1].words[1] = {mon_seq, 24'($urandom), 32'($urandom)};
        mon_index = (mon_index + 1) % MON_ENTRIES;
        if (mon_index == 0) mon_seq++;
      end
      sym_valid <= driven[1].pushed;
      sym_data  <= {driven[1].words[1], driven[1].words[0]};
      sym_mon_start <= driven[1].pushed && driven[1].kind == KIND_START;
      sym_mon_rest <= driven[1].pushed && driven[1].kind == KIND_REST;
      acq_valid <= driven[2].pushed;
      acq_data  <= {driven[2].words[3], driven[2].words[2], driven[2].words[1], driven[2].words[0]};
    end
  end

  // AXI4 memory
  logic [63:0] memory[longint];
  typedef struct {
    logic [31:0] addr;
    int beats;
  } aw_t;
  typedef struct {
    longint due;
    logic [1:0] resp;
  } b_t;
  aw_t aw_queue[$];
  logic [63:0] w_beats[$];
  int w_lens[$];
  int w_count;
  b_t b_queue[$];
  int outstanding;

  // B responses the memory may still give (all when negative), a burst of one
  // queue to answer with SLVERR, and the words landed per queue
  int b_credit = -1;
  int fail_queue = -1;
  int fail_countdown;
  longint landed_words[NUM_Q];
  longint landed_bursts[NUM_Q];
  longint landed_current[NUM_Q];

  function automatic bit in_old_ring(int q, logic [31:0] addr);
    return ring_switch[q] && addr >= old_base[q] && addr < old_base[q] + old_size[q];
  endfunction

  function automatic int ring_of(logic [31:0] addr);
    for (int q = 0; q < NUM_Q; q++) begin
      if (addr >= ring_base[q] && addr < ring_base[q] + ring_size[q]) return q;
      if (in_old_ring(q, addr)) return q;
    end
    return -1;
  endfunction

  function automatic bit unread(int q, longint offset);
    longint read_off = read_idx[q];
    longint write_off = dma_q_write_idx[32*q+:32];
    if (read_off <= write_off) return offset >= read_off && offset < write_off;
    return offset >= read_off || offset < write_off;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      m_axi_awready <= 1'b0;
      m_axi_wready <= 1'b0;
      m_axi_bvalid <= 1'b0;
      m_axi_bresp <= 2'b00;
      m_axi_bid <= 4'd0;
      aw_queue.delete();
      w_beats.delete();
      w_lens.delete();
      w_count = 0;
      b_queue.delete();
      outstanding = 0;
    end else begin
      if (m_axi_awvalid && m_axi_awready) begin
        aw_queue.push_back('{m_axi_awaddr, int'(m_axi_awlen) + 1});
        outstanding++;
        if (outstanding > max_outstanding_seen) max_outstanding_seen = outstanding;
      end
      if (m_axi_wvalid && m_axi_wready) begin
        w_beats.push_back(m_axi_wdata);
        w_count++;
        if (m_axi_wlast) begin
          w_lens.push_back(w_count);
          w_count = 0;
        end
      end

      // A burst lands when its address and all its data are in
      while (aw_queue.size() > 0 && w_lens.size() > 0) begin
        aw_t burst;
        logic [1:0] resp;
        int q;
        bit on_old;
        burst = aw_queue.pop_front();
        resp = chance(error_pct) ? 2'b10 : 2'b00;
        q = ring_of(burst.addr);
        on_old = (q >= 0) && in_old_ring(q, burst.addr);
        if (q >= 0) begin
          landed_words[q] += burst.beats;
          landed_bursts[q]++;
          if (!on_old) landed_current[q] += burst.beats;
          if (q == fail_queue) begin
            if (fail_countdown == 0) begin
              resp = 2'b10;
              fail_queue = -1;
            end else begin
              fail_countdown--;
            end
          end
        end
        if (q < 0 || burst.addr + 8 * burst.beats >
            (on_old ? old_base[q] + old_size[q] : ring_base[q] + ring_size[q])) begin
          errors++;
          $error("burst at %h of %0d beats is not inside one ring", burst.addr, burst.beats);
        end
        if (w_lens[0] != burst.beats) begin
          errors++;
          $error("burst at %h: %0d beats of data for %0d", burst.addr, w_lens[0], burst.beats);
        end
        for (int beat = 0; beat < w_lens[0]; beat++) begin
          logic [63:0] data;
          logic [31:0] addr;
          addr = burst.addr + 8 * beat;
          if (q >= 0 && !on_old && unread(q, addr - ring_base[q])) begin
            errors++;
            $error("queue %0d: write at ring offset %0d overwrites unread data", q,
                   addr - ring_base[q]);
          end
          // A failed burst leaves damaged data, so a record that is not written again shows up
          data = w_beats.pop_front();
          memory[addr>>3] = (resp == 2'b00) ? data : ~data;
        end
        void'(w_lens.pop_front());
        if (resp != 2'b00) error_bursts++;
        b_queue.push_back('{cycle + $urandom_range(latency_max, latency_min), resp});
      end

      // B channel, in order
      if (m_axi_bvalid && m_axi_bready) begin
        m_axi_bvalid <= 1'b0;
        outstanding--;
        bursts_done++;
      end
      if ((!m_axi_bvalid || m_axi_bready) && b_queue.size() > 0 && b_queue[0].due <= cycle &&
          b_credit != 0 && !chance(
              b_stall_pct
          )) begin
        b_t answer;
        answer = b_queue.pop_front();
        if (b_credit > 0) b_credit--;
        m_axi_bvalid <= 1'b1;
        m_axi_bresp  <= answer.resp;
      end

      m_axi_awready <= !chance(aw_stall_pct);
      m_axi_wready  <= !chance(w_stall_pct);
    end
  end

  // Software consumers. Monitor entries in the symbol ring must form whole
  // records: indices 0 to 25 in order, one sequence number each.
  int consumer_wait[NUM_Q];
  int mon_read_next;
  logic [7:0] mon_read_seq;

  task automatic check_monitor_entry(logic [63:0] word0, logic [63:0] word1);
    int index;
    if (word0[63:56] != 8'h43) return;
    index = int'(word0[55:48]);
    if (index != mon_read_next) begin
      errors++;
      $error("queue 1: monitor entry %0d read where entry %0d of a record is next", index,
             mon_read_next);
    end
    if (index == 0) begin
      mon_read_seq = word1[63:56];
    end else if (word1[63:56] != mon_read_seq) begin
      errors++;
      $error("queue 1: monitor entry %0d of record %0d inside record %0d", index, word1[63:56],
             mon_read_seq);
    end
    mon_read_next = (index + 1) % MON_ENTRIES;
    if (mon_read_next == 0) mon_whole_read++;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int q = 0; q < NUM_Q; q++) begin
        consumer_wait[q] = 0;
      end
      mon_read_next = 0;
    end else begin
      for (int q = 0; q < NUM_Q; q++) begin
        logic [31:0] write_off;
        longint held;
        write_off = dma_q_write_idx[32*q+:32];
        held = (longint'(write_off) - longint'(read_idx[q]) + ring_size[q]) % ring_size[q];
        if (held != 0 && held < REC_WORDS[q] * 8 && !restarting[q]) begin
          errors++;
          $error("queue %0d: %0d bytes committed, less than one record", q, held);
        end
        if (consumer_wait[q] > 0) begin
          consumer_wait[q]--;
        end else if (held != 0 && !consumer_hold[q] && !restarting[q]) begin
          logic [63:0] record[4];
          for (int word = 0; word < REC_WORDS[q]; word++) begin
            logic [31:0] addr;
            logic [63:0] seen;
            addr = ring_base[q] + (read_idx[q] + 8 * word) % ring_size[q];
            seen = memory.exists(addr >> 3) ? memory[addr>>3] : 64'hx;
            record[word] = seen;
            if (expected[q].size() == 0) begin
              errors++;
              $error("queue %0d: record word %0d in memory that nothing accounts for", q, word);
            end else begin
              if (seen !== expected[q][0]) begin
                errors++;
                $error("queue %0d: record %0d word %0d is %h, expected %h", q, consumed_records[q],
                       word, seen, expected[q][0]);
              end
              void'(expected[q].pop_front());
            end
          end
          if (q == 1) check_monitor_entry(record[0], record[1]);
          read_idx[q] <= (read_idx[q] + REC_WORDS[q] * 8) % ring_size[q];
          consumed_records[q]++;
          consumer_wait[q] = $urandom_range(consumer_delay_max);
        end
      end
    end
  end

  // Halts: check the status, then clear after a while
  int clear_wait[NUM_Q];
  bit halted_seen[NUM_Q];
  bit error_pulse_seen;
  bit clear_hold[NUM_Q];
  int clears_written[NUM_Q];

  always @(posedge clk) begin
    if (!rst_n) begin
      host_q_clear <= 3'd0;
      for (int q = 0; q < NUM_Q; q++) begin
        halted_seen[q] = 1'b0;
      end
      error_pulse_seen = 1'b0;
    end else begin
      host_q_clear <= 3'd0;
      if (dma_axi_error) error_pulse_seen = 1'b1;
      for (int q = 0; q < NUM_Q; q++) begin
        if (dma_q_halted[q] && !halted_seen[q]) begin
          halted_seen[q] = 1'b1;
          halts[q]++;
          clear_wait[q] = $urandom_range(clear_delay_max);
          if (dma_q_bresp[2*q+:2] != 2'b10) begin
            errors++;
            $error("queue %0d: halted with status response %b", q, dma_q_bresp[2*q+:2]);
          end
          if (!error_pulse_seen) begin
            errors++;
            $error("queue %0d: halted without an error pulse", q);
          end
          error_pulse_seen = 1'b0;
        end else if (halted_seen[q]) begin
          if (!dma_q_halted[q]) begin
            halted_seen[q] = 1'b0;
          end else if (clear_wait[q] > 0) begin
            clear_wait[q]--;
          end else if (!clear_hold[q]) begin
            host_q_clear[q] <= 1'b1;
            clears_written[q]++;
            clear_wait[q] = 50;
          end
        end
      end
    end
  end

  // Cycle count and watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no finish after %0d cycles", WATCHDOG_CYCLES);
    end
  end

  // Phases. Knobs change at the falling edge, away from the bench's own
  // clocked processes.
  task automatic reset_models();
    for (int q = 0; q < NUM_Q; q++) begin
      expected[q].delete();
      accepted_records[q] = 0;
      committed_records[q] = 0;
      consumed_records[q] = 0;
      dropped_records[q] = 0;
      read_idx[q] = 32'd0;
      enable[q] = 1'b0;
      ring_base[q] = RING_BASE[q];
      ring_size[q] = RING_SIZE[q];
      ring_switch[q] = 1'b0;
    end
    memory.delete();
    script.delete();
    mon_reserved = 0;
    mon_left = 0;
    mon_keep = 1'b0;
    mon_dropped = 0;
    mon_whole_read = 0;
  endtask

  task automatic idle(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic wait_drained(int limit);
    int waited = 0;
    int sym_rate = sym_rate_pct;
    int mon_rate = mon_rate_permille;
    int acq_rate = acq_rate_pct;
    sym_rate_pct = 0;
    mon_rate_permille = 0;
    acq_rate_pct = 0;
    while (waited < limit) begin
      @(negedge clk);
      waited++;
      if (expected[0].size() == 0 && expected[1].size() == 0 && expected[2].size() == 0 && meas_word == 0 &&
          !meas_valid && mon_index == 0 && script.size() == 0 && !sym_valid) begin
        sym_rate_pct = sym_rate;
        mon_rate_permille = mon_rate;
        acq_rate_pct = acq_rate;
        return;
      end
    end
    sym_rate_pct = sym_rate;
    mon_rate_permille = mon_rate;
    acq_rate_pct = acq_rate;
    errors++;
    $error("queues not drained after %0d cycles: %0d, %0d, %0d words left", limit,
           expected[0].size(), expected[1].size(), expected[2].size());
    $display(
        "symbol queue: running %0d halted %0d offer %0d prep %0d fit %0d left %0d len %0d issue %0d write %0d read %0d",
        u_dma.u_sym_queue.running, u_dma.u_sym_queue.halted, u_dma.u_sym_queue.burst_offer,
        u_dma.u_sym_queue.prep_count, u_dma.u_sym_queue.fit_ok_s3, u_dma.u_sym_queue.rec_left,
        u_dma.u_sym_queue.desc_len_s3, u_dma.u_sym_queue.issue_idx, u_dma.u_sym_queue.write_idx,
        read_idx[1]);
    $display(
        "dma: aw %0d fetch_left %0d outstanding %0d beats %0d; memory: aw %0d w bursts %0d beats %0d b %0d bvalid %0d",
        u_dma.aw_valid_q, u_dma.fetch_left, u_dma.oq_count, u_dma.beat_level, aw_queue.size(),
        w_lens.size(), w_beats.size(), b_queue.size(), m_axi_bvalid);
    if (b_queue.size() > 0)
      $display("b head due %0d now %0d bready %0d", b_queue[0].due, cycle, m_axi_bready);
  endtask

  task automatic check_counts(string phase);
    for (int q = 1; q < NUM_Q; q++) begin
      if (dma_q_drop_count[32*q+:32] != dropped_records[q]) begin
        errors++;
        $error("%s: queue %0d drop count %0d, bench saw %0d drops", phase, q,
               dma_q_drop_count[32*q+:32], dropped_records[q]);
      end
    end
    if (mon_index == 0 && mon_read_next != 0) begin
      errors++;
      $error("%s: the symbol ring ends inside a monitor record, at entry %0d", phase,
             mon_read_next);
    end
    $display(
        "%s: records consumed %0d/%0d/%0d, dropped %0d/%0d, halts %0d/%0d/%0d, error bursts %0d, bursts %0d",
        phase, consumed_records[0], consumed_records[1], consumed_records[2], dropped_records[1],
        dropped_records[2], halts[0], halts[1], halts[2], error_bursts, bursts_done);
    $display("%s: monitor records read whole %0d, dropped whole %0d", phase, mon_whole_read,
             mon_dropped);
  endtask

  // One monitor record against a symbol FIFO that runs out of free places
  // just before entry `position`. The ring is held so that nothing commits,
  // the FIFO is topped up to 25 + position free places, and one symbol goes
  // between each pair of entries. Position 0 refuses the record, and from
  // position 1 on the record goes in whole while the symbols from the one
  // before entry `position` on are dropped.
  task automatic monitor_at_position(int position);
    longint held;
    longint drops_before;
    longint mon_drops_before;
    longint expected_drops;
    int settle = 0;
    consumer_hold[1] = 1'b1;
    repeat (12) script.push_back(STEP_SYMBOL);
    do begin
      held = accepted_records[1] - committed_records[1];
      idle(200);
      settle++;
    end while (held != accepted_records[1] - committed_records[1] && settle < 50);
    held = accepted_records[1] - committed_records[1];
    if (SYM_DEPTH - held < MON_ENTRIES - 1 + position) begin
      errors++;
      $error("position %0d: %0d places held before the top-up", position, held);
      consumer_hold[1] = 1'b0;
      return;
    end
    repeat (SYM_DEPTH - held - (MON_ENTRIES - 1 + position)) script.push_back(STEP_SYMBOL);
    while (script.size() > 0) idle(1);
    idle(4);
    drops_before = dropped_records[1];
    mon_drops_before = mon_dropped;
    for (int entry = 0; entry < MON_ENTRIES; entry++) begin
      script.push_back(STEP_ENTRY);
      if (entry < MON_ENTRIES - 1) begin
        script.push_back(STEP_SYMBOL);
        repeat ($urandom_range(2)) script.push_back(STEP_IDLE);
      end
    end
    while (script.size() > 0) idle(1);
    idle(4);
    expected_drops = (position == 0) ? 1 : MON_ENTRIES - position;
    if (dropped_records[1] - drops_before != expected_drops ||
        mon_dropped - mon_drops_before != (position == 0)) begin
      errors++;
      $error("position %0d: %0d drops and %0d monitor records dropped, %0d and %0d expected",
             position, dropped_records[1] - drops_before, mon_dropped - mon_drops_before,
             expected_drops, position == 0);
    end
    consumer_hold[1] = 1'b0;
    wait_drained(20000);
  endtask

  // Queue disabled with records in flight, moved to another ring and enabled
  // again around its stop. The first records go on to the old ring (none if
  // the last B response halts the queue), and every later one goes to the new
  // ring from READ_IDX, in order. The B response that ends the stopping record
  // is held and given `offset` cycles after the enable (before it when
  // negative), or for a second disable `offset` cycles after that disable.
  typedef enum int {
    MOVE_PLAIN,
    MOVE_SECOND_DISABLE,
    MOVE_HALT_CLEAR_BEFORE,
    MOVE_HALT_CLEAR_AFTER
  } move_t;

  localparam int MOVE_OFFSET = 32'h0020_0000;
  localparam int MOVE_SIZE[NUM_Q] = '{6248, 120, 200};
  localparam int MOVE_PLAIN_OFFSETS[12] = '{-40, -3, -2, -1, 0, 1, 2, 3, 4, 5, 6, 10};
  localparam int MOVE_HALT_OFFSETS[3] = '{-3, 1, 3};

  int move_cases;
  longint stop_at[NUM_Q];
  longint enable_at[NUM_Q];
  bit enable_was[NUM_Q];
  bit stop_in_cycle[NUM_Q][2];

  function automatic bit queue_stops(int q);
    case (q)
      0: return u_dma.u_meas_queue.stop_ring;
      1: return u_dma.u_sym_queue.stop_ring;
      default: return u_dma.u_acq_queue.stop_ring;
    endcase
  endfunction

  // Where the enable fell against the stop, for the report only
  always @(posedge clk) begin
    for (int q = 0; q < NUM_Q; q++) begin
      if (queue_stops(q)) stop_at[q] = cycle;
      if (enable[q] && !enable_was[q]) enable_at[q] = cycle;
      enable_was[q] = enable[q];
    end
  end

  function automatic int records_started(int q);
    if (q == 0) return meas_set + (meas_word != 0);
    return int'(accepted_records[q] + dropped_records[q]);
  endfunction

  task automatic push_records(int q, int count);
    int target;
    int started;
    int waited = 0;
    target = records_started(q) + count;
    case (q)
      0: meas_on = 1'b1;
      1: repeat (count) script.push_back(STEP_SYMBOL);
      default: acq_due += count;
    endcase
    started = records_started(q);
    while (started < target && waited < 5000) begin
      idle(1);
      waited++;
      started = records_started(q);
    end
    meas_on = 1'b0;
    if (records_started(q) != target) begin
      errors++;
      $error("queue %0d: %0d records pushed of %0d", q, records_started(q) - target + count, count);
    end
  endtask

  // Give B responses one at a time until the one left is the last burst's
  task automatic hold_last_b(int q, longint words_due, bit halt);
    int waited = 0;
    int settle = 0;
    bit more;
    while (waited < 5000) begin
      idle(1);
      waited++;
      more = halt ? !dma_q_halted[q] : landed_words[q] < words_due;

      // Bursts taken before the halt still land after it
      if (halt && !more && settle < 30) begin
        settle++;
        continue;
      end
      if (b_credit != 0 || m_axi_bvalid) continue;
      if (!more && outstanding == 1 && b_queue.size() == 1) return;

      // The head of the B queue is the last burst's only when nothing more is due
      if (b_queue.size() > 1 || (b_queue.size() == 1 && more)) b_credit = 1;
    end
    errors++;
    $error("queue %0d: %0d bursts outstanding, %0d words landed of %0d, halted %0d", q,
           outstanding, landed_words[q], words_due, dma_q_halted[q]);
  endtask

  task automatic move_ring(int q, move_t kind, int offset);
    int in_flight;
    int old_records;
    int new_records;
    int later;
    logic [31:0] from_base;
    int from_size;
    logic [31:0] from_read;
    logic [31:0] to_read;
    logic [31:0] to_end;
    longint done_before;
    int clears_before;
    int waited;
    bit halt;

    wait_drained(20000);
    halt = (kind == MOVE_HALT_CLEAR_BEFORE || kind == MOVE_HALT_CLEAR_AFTER);
    in_flight = (q == 0) ? 1 : 2;
    old_records = halt ? 0 : in_flight;
    later = (q == 0) ? 1 : 2;
    from_base = ring_base[q];
    from_size = ring_size[q];
    from_read = read_idx[q];
    done_before = committed_records[q];
    consumer_hold[q] = 1'b1;
    restarting[q] = 1'b1;
    clear_hold[q] = (kind == MOVE_HALT_CLEAR_AFTER);
    landed_words[q] = 0;
    landed_bursts[q] = 0;
    b_credit = 0;
    if (halt) begin
      fail_queue = q;
      fail_countdown = (q == 0) ? 1 : 0;
    end

    // Records in flight, the measurement set only in part
    push_records(q, in_flight);
    waited = 0;
    while ((q == 0 ? landed_bursts[q] < 2 : landed_words[q] < in_flight * REC_WORDS[q]) &&
           waited < 5000) begin
      idle(1);
      waited++;
    end
    enable[q] = 1'b0;
    idle(2);

    // New ring, and one record while the queue stops
    old_base[q] = from_base;
    old_size[q] = from_size;
    ring_switch[q] = 1'b1;
    ring_base[q] = (from_base == RING_BASE[q]) ? RING_BASE[q] + MOVE_OFFSET : RING_BASE[q];
    ring_size[q] = (from_base == RING_BASE[q]) ? MOVE_SIZE[q] : RING_SIZE[q];
    to_read = 8 * ((move_cases * 7 + 3) % (ring_size[q] / 8));
    read_idx[q] = to_read;
    landed_current[q] = 0;
    push_records(q, 1);

    clears_before = clears_written[q];
    hold_last_b(q, longint'(in_flight) * REC_WORDS[q], halt);
    if (kind == MOVE_HALT_CLEAR_BEFORE) begin
      waited = 0;
      while (clears_written[q] == clears_before && waited < 1000) begin
        idle(1);
        waited++;
      end
    end
    stop_at[q] = -1;

    // Enable and the last B response, `offset` cycles apart
    if (kind == MOVE_SECOND_DISABLE) begin
      enable[q] = 1'b1;
      idle(3);
      enable[q] = 1'b0;
      idle(offset);
      b_credit = 1;
    end else if (offset < 0) begin
      enable[q] = 1'b1;
      idle(-offset);
      b_credit = 1;
    end else begin
      b_credit = 1;
      idle(offset);
      enable[q] = 1'b1;
    end
    while (b_credit != 0) idle(1);
    b_credit = -1;

    if (kind == MOVE_SECOND_DISABLE) begin
      idle(200);
      if (landed_current[q] != 0 || committed_records[q] - done_before != old_records ||
          dma_q_write_idx[32*q+:32] != (from_read + old_records * REC_WORDS[q] * 8) % from_size) begin
        errors++;
        $error(
            "queue %0d: disabled twice, %0d words on the new ring, %0d records committed, write index %0d",
            q, landed_current[q], committed_records[q] - done_before, dma_q_write_idx[32*q+:32]);
      end
      to_read = 8 * ((move_cases * 11 + 5) % (ring_size[q] / 8));
      read_idx[q] = to_read;
      enable[q] = 1'b1;
    end
    if (kind == MOVE_HALT_CLEAR_AFTER) begin
      idle(60);
      clear_hold[q] = 1'b0;
    end

    // Later records, then wait for all of them on the new ring
    push_records(q, later);
    new_records = in_flight - old_records + 1 + later;
    to_end = (to_read + new_records * REC_WORDS[q] * 8) % ring_size[q];
    waited = 0;
    while ((committed_records[q] - done_before != old_records + new_records ||
            dma_q_write_idx[32*q+:32] != to_end) && waited < 4000) begin
      idle(1);
      waited++;
    end
    $display("move %0d: queue %0d %s offset %0d, enable %0d cycles after the stop%s", move_cases,
             q, kind.name(), offset, enable_at[q] - stop_at[q],
             (stop_at[q] < 0) ? " (no stop seen)" : "");
    if (kind == MOVE_PLAIN && stop_at[q] >= 0 && enable_at[q] - stop_at[q] inside {[0 : 1]}) begin
      stop_in_cycle[q][enable_at[q]-stop_at[q]] = 1'b1;
    end
    move_cases++;

    // A queue left on a ring the bench no longer follows is reset, so that
    // one failed case does not flood the later ones
    if (waited == 4000) begin
      errors++;
      $error("queue %0d: %0d of %0d records committed, write index %0d where %0d is expected", q,
             committed_records[q] - done_before, old_records + new_records,
             dma_q_write_idx[32*q+:32], to_end);
      b_credit = -1;
      fail_queue = -1;
      reset_request = 1'b1;
      idle(1);
      reset_models();
      idle(4);
      reset_request = 1'b0;
      idle(1);
      for (int queue = 0; queue < NUM_Q; queue++) begin
        enable[queue] = 1'b1;
        restarting[queue] = 1'b0;
        consumer_hold[queue] = 1'b0;
        clear_hold[queue] = 1'b0;
      end
      idle(3);
      return;
    end

    // Old ring, read where its records were written
    for (int word = 0; word < old_records * REC_WORDS[q]; word++) begin
      logic [31:0] addr;
      logic [63:0] seen;
      addr = from_base + (from_read + 8 * word) % from_size;
      seen = memory.exists(addr >> 3) ? memory[addr>>3] : 64'hx;
      if (expected[q].size() == 0 || seen !== expected[q][0]) begin
        errors++;
        $error("queue %0d: old ring word %0d is %h, expected %h", q, word, seen,
               (expected[q].size() != 0) ? expected[q][0] : 64'hx);
      end
      if (expected[q].size() != 0) void'(expected[q].pop_front());
    end

    // The new ring goes to the consumer
    ring_switch[q] = 1'b0;
    restarting[q] = 1'b0;
    consumer_hold[q] = 1'b0;
    clear_hold[q] = 1'b0;
    fail_queue = -1;
    wait_drained(20000);
  endtask

  task automatic traffic(int cycles);
    meas_on = 1'b1;
    idle(cycles);
    meas_on = 1'b0;
  endtask

  initial begin
    int seed;
    longint first_word;
    longint epoch_cycles;
    if ($value$plusargs("seed=%d", seed)) $display("seed %0d", seed);
    reset_models();
    first_after_reset = 1'b0;
    idle(5);
    reset_request = 1'b0;
    idle(2);
    for (int q = 0; q < NUM_Q; q++) enable[q] = 1'b1;
    idle(5);

    // Epoch latency: one set at full rate, 200-cycle write latency
    latency_min = 200;
    latency_max = 200;
    meas_on = 1'b1;
    do @(posedge clk); while (!(meas_valid && meas_ready));
    first_word = cycle;
    @(negedge clk);
    meas_on = 1'b0;
    do @(posedge clk); while (!dma_q_done[0]);
    epoch_cycles = cycle - first_word;
    $display(
        "epoch latency: %0d cycles from the first word to the set's write index (target %0d), %0d bursts outstanding at most",
        epoch_cycles, EPOCH_TARGET_CYCLES, max_outstanding_seen);
    if (epoch_cycles > EPOCH_TARGET_CYCLES) begin
      errors++;
      $error("epoch latency %0d cycles is over the %0d-cycle target", epoch_cycles,
             EPOCH_TARGET_CYCLES);
    end
    if (max_outstanding_seen < 4) begin
      errors++;
      $error("only %0d bursts were outstanding at once", max_outstanding_seen);
    end
    wait_drained(20000);
    check_counts("latency");

    // Random backpressure on every channel
    latency_min  = 1;
    latency_max  = 60;
    aw_stall_pct = 30;
    w_stall_pct  = 30;
    b_stall_pct  = 30;
    meas_gap_pct = 60;
    sym_rate_pct = 8;
    mon_rate_permille = 2;
    acq_rate_pct = 3;
    traffic(40000);
    wait_drained(60000);
    check_counts("backpressure");

    // Error responses with halt and clear
    error_pct = 4;
    traffic(30000);
    error_pct = 0;
    wait_drained(80000);
    check_counts("errors");
    if (halts[0] == 0 || halts[1] == 0 || halts[2] == 0) begin
      errors++;
      $error("error phase halted queues %0d/%0d/%0d times, every queue must halt", halts[0],
             halts[1], halts[2]);
    end

    // Full rings, then full FIFOs, then release
    consumer_hold = '{1'b1, 1'b1, 1'b1};
    sym_rate_pct  = 20;
    acq_rate_pct  = 10;
    traffic(15000);
    if (dropped_records[1] == 0 || dropped_records[2] == 0) begin
      errors++;
      $error("full FIFOs dropped %0d symbol and %0d acquisition records, both must drop",
             dropped_records[1], dropped_records[2]);
    end
    if (mon_dropped == 0) begin
      errors++;
      $error("full FIFOs dropped no monitor record");
    end
    consumer_hold = '{1'b0, 1'b0, 1'b0};
    sym_rate_pct  = 8;
    acq_rate_pct  = 3;
    wait_drained(80000);
    check_counts("full");

    // A monitor record meeting a FIFO without free places at every entry
    // position, in quiet traffic
    begin
      automatic int sym_rate = sym_rate_pct;
      automatic int mon_rate = mon_rate_permille;
      automatic int acq_rate = acq_rate_pct;
      sym_rate_pct = 0;
      mon_rate_permille = 0;
      acq_rate_pct = 0;
      for (int position = 0; position < MON_ENTRIES; position++) monitor_at_position(position);
      sym_rate_pct = sym_rate;
      mon_rate_permille = mon_rate;
      acq_rate_pct = acq_rate;
    end
    check_counts("positions");

    // Monitor records in light symbol traffic without measurements, with
    // stalls, long write latency and error responses, so that most of them
    // are admitted
    begin
      automatic longint whole_before = mon_whole_read;
      automatic longint dropped_before = mon_dropped;
      automatic int sym_rate = sym_rate_pct;
      latency_min = 20;
      latency_max = 150;
      sym_rate_pct = 1;
      mon_rate_permille = 1;
      error_pct = 1;
      idle(30000);
      error_pct = 0;
      wait_drained(80000);
      check_counts("monitor");
      if (mon_whole_read - whole_before < 20) begin
        errors++;
        $error("monitor phase: only %0d records read whole (%0d dropped)",
               mon_whole_read - whole_before, mon_dropped - dropped_before);
      end
      sym_rate_pct = sym_rate;
      mon_rate_permille = 2;
      latency_min = 1;
      latency_max = 60;
    end

    // Disable the record queues in traffic, then enable them at a new read index
    for (int q = 1; q < NUM_Q; q++) enable[q] = 1'b0;
    meas_on = 1'b1;
    idle(800);
    for (int q = 1; q < NUM_Q; q++) begin
      int waited = 0;
      while (read_idx[q] != dma_q_write_idx[32*q+:32] && waited < 5000) begin
        idle(1);
        waited++;
      end
      if (read_idx[q] != dma_q_write_idx[32*q+:32]) begin
        errors++;
        $error("queue %0d: still writing after it was disabled", q);
      end
    end
    for (int q = 1; q < NUM_Q; q++) begin
      restarting[q] = 1'b1;
      read_idx[q] = 32'd48;
      enable[q] = 1'b1;
    end
    idle(4);
    for (int q = 1; q < NUM_Q; q++) begin
      restarting[q] = 1'b0;
      if (dma_q_write_idx[32*q+:32] != 32'd48 && !dma_q_done[q]) begin
        errors++;
        $error("queue %0d: write index %0d after enabling at read index 48", q,
               dma_q_write_idx[32*q+:32]);
      end
    end
    idle(8000);
    meas_on = 1'b0;
    wait_drained(60000);
    check_counts("restart");

    // Queues moved to a new ring while they stop, enabled again at each
    // cycle around the stop, disabled twice, and halted in the stopping record
    begin
      automatic int sym_rate = sym_rate_pct;
      automatic int mon_rate = mon_rate_permille;
      automatic int acq_rate = acq_rate_pct;
      automatic int gap = meas_gap_pct;
      sym_rate_pct = 0;
      mon_rate_permille = 0;
      acq_rate_pct = 0;
      meas_gap_pct = 0;
      latency_min = 2;
      latency_max = 2;
      aw_stall_pct = 0;
      w_stall_pct = 0;
      b_stall_pct = 0;
      for (int q = 0; q < NUM_Q; q++) begin
        foreach (MOVE_PLAIN_OFFSETS[k]) move_ring(q, MOVE_PLAIN, MOVE_PLAIN_OFFSETS[k]);
        move_ring(q, MOVE_SECOND_DISABLE, 0);
        move_ring(q, MOVE_SECOND_DISABLE, 3);
        foreach (MOVE_HALT_OFFSETS[k]) begin
          move_ring(q, MOVE_HALT_CLEAR_BEFORE, MOVE_HALT_OFFSETS[k]);
          move_ring(q, MOVE_HALT_CLEAR_AFTER, MOVE_HALT_OFFSETS[k]);
        end
        if (!stop_in_cycle[q][0] || !stop_in_cycle[q][1]) begin
          errors++;
          $error("queue %0d: no enable met the stop cycle (%0d) or the cycle after it (%0d)", q,
                 stop_in_cycle[q][0], stop_in_cycle[q][1]);
        end
      end
      sym_rate_pct = sym_rate;
      mon_rate_permille = mon_rate;
      acq_rate_pct = acq_rate;
      meas_gap_pct = gap;
      latency_min = 1;
      latency_max = 60;
      aw_stall_pct = 30;
      w_stall_pct = 30;
      b_stall_pct = 30;
    end
    check_counts("move");

    // Reset in mid-traffic, with pushes in the first cycle after it
    latency_min = 100;
    latency_max = 200;
    meas_on = 1'b1;
    idle(3000 + $urandom_range(500));
    reset_request = 1'b1;
    meas_on = 1'b0;
    idle(1);
    reset_models();
    idle(4);
    first_after_reset = 1'b1;
    meas_on = 1'b1;
    reset_request = 1'b0;
    idle(1);
    first_after_reset = 1'b0;
    for (int q = 0; q < NUM_Q; q++) enable[q] = 1'b1;
    idle(3);
    if (expected[0].size() == 0 || accepted_records[1] == 0 || accepted_records[2] == 0) begin
      errors++;
      $error(
          "pushes in the first cycle after reset: %0d measurement words, %0d symbol and %0d acquisition records taken",
          expected[0].size(), accepted_records[1], accepted_records[2]);
    end
    traffic(15000);
    wait_drained(60000);
    check_counts("reset");

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
