// Measurement bench: record sets under backpressure, drops and resets
`timescale 1ns / 1ps
module tb_meas;

  `include "jnd_defs.vh"

  localparam int WATCHDOG_CYCLES = 300000;
  localparam int CAPTURE_SETTLE = 12;
  localparam int SET_WORDS = MEAS_SET_WORDS;

  logic            clk = 1'b0;
  logic            rst_n = 1'b1;
  logic            tb_epoch_tick = 1'b0;
  logic [    63:0] tb_sample_count = '0;
  logic [    63:0] tb_cycle_count = '0;
  logic [    63:0] tb_tmark_cycle = '0;
  logic [    31:0] tb_tmark_count = '0;
  logic [    17:0] cond_strobe_phase = '0;
  logic            cap_rd_valid;
  logic [     5:0] cap_rd_ch;
  logic [MC_W-1:0] cap_rd_data;
  logic            meas_valid;
  logic [    63:0] meas_data;
  logic            meas_last;
  logic            meas_ready = 1'b0;
  logic            meas_drop;

  int              errors = 0;
  int              cycles = 0;

  always #1.11 clk = ~clk;

  jnd_meas u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .tb_epoch_tick    (tb_epoch_tick),
      .tb_sample_count  (tb_sample_count),
      .tb_cycle_count   (tb_cycle_count),
      .tb_tmark_cycle   (tb_tmark_cycle),
      .tb_tmark_count   (tb_tmark_count),
      .cond_strobe_phase(cond_strobe_phase),
      .cap_rd_valid     (cap_rd_valid),
      .cap_rd_ch        (cap_rd_ch),
      .cap_rd_data      (cap_rd_data),
      .meas_valid       (meas_valid),
      .meas_data        (meas_data),
      .meas_last        (meas_last),
      .meas_ready       (meas_ready),
      .meas_drop        (meas_drop)
  );

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no finish after %0d cycles", WATCHDOG_CYCLES);
    end
  end

  task automatic fail(input string message);
    errors++;
    $error("%s", message);
  endtask

  // Engine captures: new values are written a few cycles into the epoch
  // sample, and a read returns data two cycles after its request
  logic [MC_W-1:0] capture_mem           [NUM_CHANNELS];
  logic [MC_W-1:0] capture_next          [NUM_CHANNELS];
  logic [MC_W-1:0] read_stage            [           2];
  int              capture_write_in = -1;

  always @(posedge clk) begin
    read_stage[0] <= cap_rd_valid ? capture_mem[cap_rd_ch] : {MC_W{1'bx}};
    read_stage[1] <= read_stage[0];
    if (capture_write_in == 0) begin
      capture_mem <= capture_next;
    end
    if (capture_write_in >= 0) begin
      capture_write_in <= capture_write_in - 1;
    end
  end

  assign cap_rd_data = read_stage[1];

  // Expected words of accepted sets, in order
  logic   [63:0] expect_words      [$];
  int            sets_open = 0;
  int            sets_done = 0;
  int            sets_dropped = 0;
  int            epochs = 0;
  int            words_taken = 0;
  int            word_in_set = 0;
  int            drop_due = 0;
  longint        tick_cycle = 0;
  longint        now_cycle = 0;
  longint        latency_max = 0;
  int            ticks_on_last = 0;

  // Input k of 0 to 3 in [18+3k:16+3k], input 4 in [10:8], input 5 in [13:11]
  function automatic logic [63:0] header_word0(input int sequence_number, input bit seen,
                                               input logic [17:0] phases);
    logic [63:0] word;
    word = '0;
    word[7:0] = 8'h4D;
    for (int k = 0; k < 4; k++) word[16+3*k+:3] = phases[3*k+:3];
    word[10:8] = phases[14:12];
    word[13:11] = phases[17:15];
    word[28] = seen;
    word[63:32] = 32'(sequence_number);
    return word;
  endfunction

  task automatic expect_set(input int sequence_number);
    logic [MC_W-1:0] capture;
    logic [63:0] word;
    expect_words.push_back(header_word0(sequence_number, tb_tmark_count != 0, cond_strobe_phase));
    expect_words.push_back(tb_sample_count);
    expect_words.push_back(tb_cycle_count);
    expect_words.push_back(tb_tmark_cycle);
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      capture = capture_next[channel];
      word = '0;
      word[31:0] = capture[MC_FRAC_LSB+:32];
      word[56:32] = capture[MC_CHIP_LSB+:25];
      word[63:57] = capture[MC_POS_LSB+:7];
      expect_words.push_back(word);
      word = '0;
      word[47:0] = capture[MC_PHASE_LSB+:48];
      word[55:48] = capture[MC_GEN_LSB+:8];
      word[61:56] = 6'(channel);
      word[63:62] = capture[MC_STATE_LSB+:2];
      expect_words.push_back(word);
      word = '0;
      word[31:0] = capture[MC_CYCLES_LSB+:32];
      word[63:32] = capture[MC_CODE_RATE_LSB+:32];
      expect_words.push_back(word);
      word = '0;
      word[47:0] = capture[MC_CARR_RATE_LSB+:48];
      word[63:48] = capture[MC_STATUS_LSB+:16];
      expect_words.push_back(word);
    end
  endtask

  // Stream and drop checks, once per cycle with the inputs settled
  always @(negedge clk) begin
    if (rst_n) begin
      bit done_now;
      now_cycle++;
      done_now = 1'b0;
      if (meas_valid && meas_ready) begin
        words_taken++;
        if (expect_words.size() == 0) begin
          fail($sformatf("word %0d taken with no set expected", word_in_set));
        end else begin
          if (meas_data !== expect_words[0]) begin
            fail($sformatf("set word %0d: %h, expected %h", word_in_set, meas_data, expect_words[0]
                 ));
          end
          void'(expect_words.pop_front());
        end
        if (meas_last !== (word_in_set == SET_WORDS - 1)) begin
          fail($sformatf("last flag %b on word %0d", meas_last, word_in_set));
        end
        word_in_set++;
        if (meas_last) begin
          word_in_set = 0;
          sets_open--;
          sets_done++;
          done_now = 1'b1;
          if (now_cycle - tick_cycle > latency_max) latency_max = now_cycle - tick_cycle;
        end
      end
      if (meas_drop !== (drop_due == 1)) begin
        fail($sformatf("meas_drop %b, expected %b", meas_drop, drop_due == 1));
      end
      drop_due = 0;
      if (tb_epoch_tick) begin
        ticks_on_last += done_now;
        if (sets_open == 0) begin
          expect_set(epochs);
          sets_open++;
          tick_cycle = now_cycle;
        end else begin
          sets_dropped++;
          drop_due = 1;
        end
        epochs++;
      end
    end
  end

  // Backpressure: ready high with the given chance in percent, in bursts
  int ready_percent = 100;

  always @(posedge clk) begin
    #0.2;
    meas_ready = ($urandom_range(99) < ready_percent);
  end

  // One epoch tick, with fresh captures and header inputs
  task automatic epoch(input int sample_step);
    @(posedge clk);
    #0.3;
    tb_sample_count = tb_sample_count + 64'(sample_step);
    tb_cycle_count = tb_sample_count * 8;
    cond_strobe_phase = 18'($urandom);
    if ($urandom_range(3) == 0) begin
      tb_tmark_count = tb_tmark_count + 1;
      tb_tmark_cycle = tb_cycle_count - 64'($urandom_range(1, 5000));
    end
    foreach (capture_next[channel]) begin
      for (int piece = 0; piece < MC_W; piece += 32) begin
        capture_next[channel][piece+:32] = $urandom;
      end
    end
    capture_write_in = CAPTURE_SETTLE;
    tb_epoch_tick = 1'b1;
    @(posedge clk);
    #0.3;
    tb_epoch_tick = 1'b0;
  endtask

  task automatic epochs_every(input int count, input int gap_cycles);
    repeat (count) begin
      epoch(gap_cycles / 8);
      repeat (gap_cycles - 1) @(posedge clk);
    end
  endtask

  task automatic wait_idle(input int limit);
    for (int cycle = 0; cycle < limit && sets_open != 0; cycle++) @(posedge clk);
    if (sets_open != 0) fail($sformatf("set still open after %0d cycles", limit));
  endtask

  task automatic apply_reset();
    #0.3;
    rst_n = 1'b0;
    #0.1;
    if (meas_valid !== 1'b0 || cap_rd_valid !== 1'b0) fail("outputs not cleared at once by reset");
    expect_words.delete();
    sets_open = 0;
    word_in_set = 0;
    drop_due = 0;
    epochs = 0;
    tb_tmark_count = '0;
    repeat (3) @(posedge clk);
    #0.2;
    rst_n = 1'b1;
  endtask

  int strengths[4] = '{70, 40, 10, 3};

  initial begin
    int drops_before;

    apply_reset();
    @(posedge clk);

    // Free stream, then latency with no backpressure
    ready_percent = 100;
    epochs_every(3, 600);
    wait_idle(1000);
    $display("latency from epoch tick to last word without backpressure: %0d cycles", latency_max);
    if (latency_max > SET_WORDS + 100) fail($sformatf("latency %0d cycles", latency_max));

    // Backpressure of every strength, with epochs close enough to drop some
    foreach (strengths[strength]) begin
      ready_percent = strengths[strength];
      epochs_every(8, 500);
      wait_idle(40000);
    end
    if (sets_dropped == 0) fail("no epoch was dropped under backpressure");

    // Epoch on the cycle the last word is taken
    ready_percent = 100;
    epoch(100);
    for (
        int cycle = 0; cycle < 2000 && !(meas_valid && word_in_set == SET_WORDS - 2); cycle++
    ) begin
      @(posedge clk);
    end
    drops_before = sets_dropped;
    @(posedge clk);
    #0.3;
    tb_epoch_tick = 1'b1;
    tb_sample_count += 70;
    tb_cycle_count = tb_sample_count * 8;
    foreach (capture_next[channel]) capture_next[channel] = MC_W'({8{$urandom}});
    capture_write_in = CAPTURE_SETTLE;
    @(posedge clk);
    #0.3;
    tb_epoch_tick = 1'b0;
    wait_idle(2000);
    if (ticks_on_last != 1 || sets_dropped != drops_before) begin
      fail($sformatf(
           "epoch on the last word: %0d such ticks, %0d drops",
           ticks_on_last,
           sets_dropped - drops_before
           ));
    end

    // Reset in mid-stream, then an epoch in the first cycle after reset
    ready_percent = 50;
    epoch(100);
    repeat (150) @(posedge clk);
    apply_reset();
    tb_epoch_tick = 1'b1;
    foreach (capture_next[channel]) capture_next[channel] = MC_W'({8{$urandom}});
    capture_write_in = CAPTURE_SETTLE;
    @(posedge clk);
    #0.3;
    tb_epoch_tick = 1'b0;
    wait_idle(5000);
    epochs_every(2, 700);
    wait_idle(5000);

    if (errors == 0 && sets_done >= 20 && sets_dropped >= 1 && expect_words.size() == 0) begin
      $display("meas: %0d sets, %0d dropped, %0d words", sets_done, sets_dropped, words_taken);
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED: %0d errors, %0d sets, %0d dropped", errors, sets_done, sets_dropped);
    end
    $finish;
  end

endmodule
