// Time base bench: grid, epochs, PPS and time marks against our own counters
`timescale 1ns / 1ps
module tb_timebase;

  localparam int WATCHDOG_CYCLES = 600000;
  localparam longint EPOCH_PERIOD_MIN = 4096;
  localparam longint PPS_PERIOD_MIN = 8;
  localparam longint ARM_GUARD = 24;
  localparam int TMARK_VISIBLE = 4;
  localparam int MARK_RESET_CYCLES = 4;

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  logic        time_mark = 1'b0;
  logic        pps;
  logic [63:0] host_epoch_start = '0;
  logic [31:0] host_epoch_period = '0;
  logic        host_epoch_enable = 1'b0;
  logic        host_epoch_arm = 1'b0;
  logic [ 1:0] host_pps_next_wr = '0;
  logic [31:0] host_pps_wdata = '0;
  logic [31:0] host_pps_period = '0;
  logic [31:0] host_pps_width = '0;
  logic        host_pps_enable = 1'b0;
  logic        tb_tick;
  logic [ 2:0] tb_phase;
  logic [63:0] tb_sample_count;
  logic [63:0] tb_cycle_count;
  logic        tb_epoch;
  logic        tb_epoch_tick;
  logic [63:0] tb_tmark_cycle;
  logic [31:0] tb_tmark_count;
  logic        tb_tmark_event;
  logic [63:0] tb_pps_next;

  int          errors = 0;
  int          cycles = 0;

  always #1.11 clk = ~clk;

  jnd_timebase u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .time_mark        (time_mark),
      .pps              (pps),
      .host_epoch_start (host_epoch_start),
      .host_epoch_period(host_epoch_period),
      .host_epoch_enable(host_epoch_enable),
      .host_epoch_arm   (host_epoch_arm),
      .host_pps_next_wr (host_pps_next_wr),
      .host_pps_wdata   (host_pps_wdata),
      .host_pps_period  (host_pps_period),
      .host_pps_width   (host_pps_width),
      .host_pps_enable  (host_pps_enable),
      .tb_tick          (tb_tick),
      .tb_phase         (tb_phase),
      .tb_sample_count  (tb_sample_count),
      .tb_cycle_count   (tb_cycle_count),
      .tb_epoch         (tb_epoch),
      .tb_epoch_tick    (tb_epoch_tick),
      .tb_tmark_cycle   (tb_tmark_cycle),
      .tb_tmark_count   (tb_tmark_count),
      .tb_tmark_event   (tb_tmark_event),
      .tb_pps_next      (tb_pps_next)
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

  // Our cycle count: 0 in the first cycle after reset
  longint ref_cycle = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_cycle <= 0;
    end else begin
      ref_cycle <= ref_cycle + 1;
    end
  end

  // Grid
  int grid_checks = 0;

  always @(negedge clk) begin
    if (rst_n) begin
      grid_checks++;
      if (tb_cycle_count !== 64'(ref_cycle) || tb_sample_count !== 64'(ref_cycle / 8) ||
          tb_phase !== 3'(ref_cycle % 8) || tb_tick !== (ref_cycle % 8 == 0)) begin
        fail($sformatf(
             "grid at cycle %0d: count %0d, sample %0d, phase %0d, tick %b",
             ref_cycle,
             tb_cycle_count,
             tb_sample_count,
             tb_phase,
             tb_tick
             ));
      end
    end
  end

  // Epochs: the expected next epoch sample, set on each arm
  bit     epoch_expect_armed = 1'b0;
  longint epoch_expect_next = 0;
  int     epochs_seen = 0;
  longint epoch_log                 [$];

  function automatic longint period_eff(input logic [31:0] period);
    return (longint'(period) < EPOCH_PERIOD_MIN) ? EPOCH_PERIOD_MIN : longint'(period);
  endfunction

  always @(negedge clk) begin
    if (rst_n) begin
      bit expected_tick;
      expected_tick = epoch_expect_armed && host_epoch_enable && (ref_cycle % 8 == 0) &&
          (ref_cycle / 8 == epoch_expect_next);
      if (tb_epoch_tick !== expected_tick) begin
        fail($sformatf(
             "epoch tick %b at sample %0d phase %0d, expected %b (next %0d)",
             tb_epoch_tick,
             ref_cycle / 8,
             ref_cycle % 8,
             expected_tick,
             epoch_expect_next
             ));
      end
      if (expected_tick) begin
        epochs_seen++;
        epoch_log.push_back(ref_cycle / 8);
        epoch_expect_next += period_eff(host_epoch_period);
      end
      if (tb_epoch !== (epoch_log.size() > 0 && epoch_log[$] == ref_cycle / 8)) begin
        fail($sformatf("epoch level %b at sample %0d", tb_epoch, ref_cycle / 8));
      end
    end
  end

  task automatic wait_epoch(input longint max_samples);
    int seen_at_start;
    seen_at_start = epochs_seen;
    for (longint cycle = 0; cycle < max_samples * 8 && epochs_seen == seen_at_start; cycle++) begin
      @(posedge clk);
    end
    if (epochs_seen == seen_at_start) begin
      fail($sformatf(
           "no epoch within %0d samples (next expected %0d)", max_samples, epoch_expect_next));
    end
  endtask

  // Arm as the host does, in one cycle, and note what we expect
  task automatic epoch_arm(input longint start, input logic [31:0] period, input bit enable,
                           input bit relative = 1'b0);
    longint sample_at_arm;
    longint target;
    longint period_used;
    @(posedge clk);
    #0.2;
    if (relative) start += ref_cycle / 8;
    host_epoch_start   = 64'(start);
    host_epoch_period  = period;
    host_epoch_enable  = enable;
    host_epoch_arm     = 1'b1;
    sample_at_arm      = ref_cycle / 8;
    period_used        = period_eff(period);
    epoch_expect_armed = enable;
    if (start >= sample_at_arm + 2) begin
      epoch_expect_next = start;
    end else begin
      target = sample_at_arm + ARM_GUARD;
      epoch_expect_next = start + ((target - start) / period_used + 1) * period_used;
    end
    @(posedge clk);
    #0.2;
    host_epoch_arm = 1'b0;
  endtask

  task automatic wait_samples(input longint samples);
    repeat (samples * 8) @(posedge clk);
  endtask

  // PPS: expected level from the programmed schedule
  longint pps_first = 0;
  longint pps_period_now = 0;
  longint pps_width_now = 0;
  bit     pps_expect_on = 1'b0;
  int     pps_high_cycles = 0;
  int     pps_edges = 0;

  function automatic bit pps_expected(input longint cycle);
    longint since;
    if (!pps_expect_on || cycle <= pps_first) begin
      return 1'b0;
    end
    since = (cycle - pps_first - 1) % pps_period_now;
    return since < pps_width_now;
  endfunction

  always @(negedge clk) begin
    if (rst_n) begin
      bit expected;
      expected = pps_expected(ref_cycle);
      if (pps !== expected) begin
        fail($sformatf("pps %b at cycle %0d, expected %b", pps, ref_cycle, expected));
      end
      pps_high_cycles += pps ? 1 : 0;
    end
  end

  always @(posedge pps) pps_edges++;

  // The level follows a disable two cycles later
  task automatic pps_disable();
    @(posedge clk);
    #0.2;
    host_pps_enable = 1'b0;
    repeat (2) @(posedge clk);
    #0.2;
    pps_expect_on = 1'b0;
  endtask

  task automatic pps_program(input longint next, input longint period, input longint width);
    pps_disable();
    host_pps_period  = 32'(period);
    host_pps_width   = 32'(width);
    host_pps_wdata   = next[31:0];
    host_pps_next_wr = 2'b01;
    @(posedge clk);
    #0.2;
    host_pps_wdata   = next[63:32];
    host_pps_next_wr = 2'b10;
    @(posedge clk);
    #0.2;
    host_pps_next_wr = 2'b00;
    host_pps_enable  = 1'b1;
    pps_first        = next;
    pps_period_now   = (period < PPS_PERIOD_MIN) ? PPS_PERIOD_MIN : period;
    pps_width_now    = (width == 0) ? 1 : width;
    pps_expect_on    = 1'b1;
  endtask


  // Time marks: the expected value is our count in the cycle that ends at the
  // first edge that samples the input high. Reset ends at the last edge with
  // rst_n low, and the sample taken there is the first one a mark may rise
  // from, so a mark that rises in cycle 0 counts and one already high at that
  // edge does not.
  longint tmark_expect           [$];
  longint tmark_due              [$];
  bit     time_mark_last = 1'b0;
  int     tmarks_checked = 0;
  int     tmark_count_expect = 0;
  int     tmark_events = 0;

  always @(posedge clk) begin
    if (rst_n && time_mark && !time_mark_last) begin
      tmark_expect.push_back(ref_cycle);
      tmark_due.push_back(ref_cycle + TMARK_VISIBLE);
    end
    time_mark_last <= time_mark;
  end

  always @(negedge clk) begin
    if (rst_n) begin
      bit due;
      due = tmark_due.size() > 0 && tmark_due[0] == ref_cycle;
      if (tb_tmark_event !== due) begin
        fail($sformatf(
             "time-mark event %b at cycle %0d, expected %b", tb_tmark_event, ref_cycle, due));
      end
      if (tb_tmark_event === 1'b1) tmark_events++;
      if (due) begin
        tmark_count_expect++;
        tmarks_checked++;
        if (tb_tmark_cycle !== 64'(tmark_expect[0])) begin
          fail($sformatf("TMARK %0d, expected %0d", tb_tmark_cycle, tmark_expect[0]));
        end
        void'(tmark_expect.pop_front());
        void'(tmark_due.pop_front());
      end
      if (tb_tmark_count !== 32'(tmark_count_expect)) begin
        fail($sformatf("TMARK_COUNT %0d, expected %0d", tb_tmark_count, tmark_count_expect));
      end
    end
  end

  task automatic time_mark_pulse(input int high_cycles);
    #($urandom_range(10, 2200) * 0.001);
    time_mark = 1'b1;
    repeat (high_cycles) @(posedge clk);
    #($urandom_range(10, 2200) * 0.001);
    time_mark = 1'b0;
  endtask

  // Reset with every expectation cleared, released just after an edge
  task automatic apply_reset(input int low_cycles);
    #0.3;
    rst_n              = 1'b0;
    host_epoch_enable  = 1'b0;
    host_pps_enable    = 1'b0;
    epoch_expect_armed = 1'b0;
    pps_expect_on      = 1'b0;
    tmark_expect.delete();
    tmark_due.delete();
    tmark_count_expect = 0;
    tmark_events       = 0;
    epoch_log.delete();
    repeat (low_cycles) @(posedge clk);
    #0.2;
    rst_n = 1'b1;
  endtask

  // Reset with one mark that rises in cycle rise_cycle, counted from cycle 0,
  // the first after reset, at rise_delay after the edge that begins it
  task automatic reset_with_mark(input int rise_cycle, input real rise_delay);
    fork
      apply_reset(MARK_RESET_CYCLES);
      begin
        #0.3;
        repeat (MARK_RESET_CYCLES + rise_cycle) @(posedge clk);
        #(rise_delay);
        time_mark = 1'b1;
        repeat (4) @(posedge clk);
        #0.5;
        time_mark = 1'b0;
      end
    join
    repeat (20) @(posedge clk);
    #0.2;
    if (rise_cycle < 0) begin
      if (tb_tmark_count !== 32'd0 || tmark_events != 0) begin
        fail($sformatf(
             "mark rising in cycle %0d: TMARK_COUNT %0d and %0d events, expected none",
             rise_cycle,
             tb_tmark_count,
             tmark_events
             ));
      end
    end else if (tb_tmark_count !== 32'd1 || tmark_events != 1 ||
                 tb_tmark_cycle !== 64'(rise_cycle)) begin
      fail($sformatf(
           "mark rising in cycle %0d: TMARK_COUNT %0d, %0d events, TMARK %0d, expected 1, 1, %0d",
           rise_cycle,
           tb_tmark_count,
           tmark_events,
           tb_tmark_cycle,
           rise_cycle
           ));
    end
  endtask

  // Move our count and the design's to a new value on a tick, with the
  // step check of the checker off across the jump
  task automatic deposit_cycle(input longint value);
    @(posedge clk);
    while (ref_cycle % 8 != 0) @(posedge clk);
    #0.2;
    $assertoff(0, tb_timebase.u_dut.u_timebase_chk);
    epoch_log.delete();
    ref_cycle = value;
    u_dut.cycle_low_q = value[31:0];
    u_dut.cycle_high_q = value[63:32];
    u_dut.cycle_low_full_q = (value[31:0] == 32'hFFFF_FFFF);
    repeat (2) @(posedge clk);
    #0.2;
    $asserton(0, tb_timebase.u_dut.u_timebase_chk);
  endtask

  task automatic check_next_epoch(input string where);
    repeat (150) @(posedge clk);
    if (u_dut.epoch_next_q !== 64'(epoch_expect_next)) begin
      fail($sformatf(
           "%s: next epoch %0d, expected %0d", where, u_dut.epoch_next_q, epoch_expect_next));
    end
  endtask

  task automatic far_counts();
    epoch_arm(0, 32'd4096, 1'b0);
    deposit_cycle((longint'(1) << 35) - 8 * 30);
    wait_samples(2);
    epoch_arm(25, 32'd4096, 1'b1, 1'b1);
    wait_epoch(40);
    wait_epoch(4100);

    epoch_arm(0, 32'd4096, 1'b0);
    deposit_cycle((longint'(1) << 35) - 8 * 30);
    wait_samples(2);
    epoch_arm(longint'(1) << 32, 32'd4096, 1'b1);
    wait_epoch(40);
    epoch_arm(0, 32'd4096, 1'b0);
    deposit_cycle((longint'(1) << 35) - 8 * 30);
    wait_samples(2);
    epoch_arm(-100, 32'd4096, 1'b1, 1'b1);
    check_next_epoch("low word carry");
    wait_epoch(4100);

    epoch_arm(0, 32'd4096, 1'b0);
    deposit_cycle((longint'(1) << 36) - 16);
    repeat (13) @(posedge clk);
    for (int mark = 0; mark < 3; mark++) begin
      #0.5;
      time_mark = 1'b1;
      repeat (3) @(posedge clk);
      #0.5;
      time_mark = 1'b0;
      @(posedge clk);
      deposit_cycle((longint'(1) << 36) + (longint'(mark + 1) << 32) - 16);
      repeat (12 + mark) @(posedge clk);
    end
    repeat (10) @(posedge clk);

    deposit_cycle(longint'(1) << 60);
    wait_samples(2);
    epoch_arm(12345, 32'($urandom_range(4097, 5000)), 1'b1);
    check_next_epoch("long remainder");
    wait_epoch(5100);
    epoch_arm(-5, 32'hFFFF_FFF0, 1'b1, 1'b1);
    check_next_epoch("period near 2^32");
    epoch_arm(1, 32'hFFFF_FFFF, 1'b1, 1'b1);
    check_next_epoch("span of 2^32");
    epoch_arm(0, 32'd4096, 1'b0);
  endtask

  // Sequence
  initial begin
    longint now;
    int     epochs_before;
    longint rewrite_at;
    int     marks_before;

    apply_reset(3);

    // Future start, and a period below the minimum
    epoch_arm(300, 32'd5000, 1'b1);
    wait_epoch(310);
    wait_epoch(5010);
    epoch_arm(ref_cycle / 8 + 40, 32'd100, 1'b1);
    wait_epoch(50);
    wait_epoch(4100);

    // Past starts, including the two-sample boundary and a start at 0
    epoch_arm(0, 32'd4096, 1'b1);
    wait_epoch(4200);
    epoch_arm(1, 32'd4096, 1'b1, 1'b1);
    wait_epoch(4200);
    epoch_arm(2, 32'd4500, 1'b1, 1'b1);
    wait_epoch(10);
    epoch_arm(0, 32'd4099, 1'b1, 1'b1);
    wait_epoch(4200);

    // Grid points on either side of the arm guard
    epoch_arm(24 - 4096, 32'd4096, 1'b1, 1'b1);
    wait_epoch(4200);
    epoch_arm(25 - 4096, 32'd4096, 1'b1, 1'b1);
    wait_epoch(30);
    for (int trial = 0; trial < 4; trial++) begin
      now = ref_cycle / 8;
      epoch_arm(now - $urandom_range(0, (now < 30000) ? int'(now) : 30000), 32'($urandom_range(
                4096, 6000)), 1'b1);
      wait_epoch(6100);
    end
    epochs_before = epochs_seen;

    // Disable, and a re-arm over a pending epoch
    epoch_arm(ref_cycle / 8 + 50, 32'd4096, 1'b0);
    wait_samples(200);
    if (epochs_seen != epochs_before) fail("epoch fired while disabled");
    epoch_arm(ref_cycle / 8 + 60, 32'd4096, 1'b1);
    wait_samples(30);
    epoch_arm(ref_cycle / 8 + 100, 32'd4096, 1'b1);
    wait_samples(110);
    if (epochs_seen != epochs_before + 1) fail("re-arm did not move the pending epoch");

    // Counts far from reset, moved there by a deposit: carries of the split
    // adds, the time-mark borrow and a long remainder
    far_counts();

    // PPS, with a minimum width and period, and a rewrite in mid-run
    now = ref_cycle;
    pps_program(now + 300, 1000, 10);
    repeat (3500) @(posedge clk);
    pps_program(ref_cycle + 50, 3, 0);
    repeat (100) @(posedge clk);
    pps_program(ref_cycle + 20, 40, 39);
    repeat (300) @(posedge clk);

    // A PPS_NEXT write in the cycle after an edge replaces the advance
    pps_program(ref_cycle + 30, 100, 1);
    @(posedge pps);
    #0.2;
    rewrite_at = ref_cycle + 77;
    host_pps_wdata = rewrite_at[31:0];
    host_pps_next_wr = 2'b01;
    @(posedge clk);
    #0.2;
    host_pps_next_wr = 2'b00;
    pps_first = rewrite_at;
    repeat (300) @(posedge clk);
    pps_disable();
    repeat (50) @(posedge clk);
    if (pps_edges < 10) fail($sformatf("only %0d PPS edges", pps_edges));

    // Time marks at random offsets in the cycle
    marks_before = tmarks_checked;
    repeat (20) begin
      time_mark_pulse($urandom_range(1, 6));
      repeat ($urandom_range(3, 40)) @(posedge clk);
    end
    repeat (20) @(posedge clk);
    if (tmarks_checked - marks_before != 20) begin
      fail($sformatf("%0d time marks checked, expected 20", tmarks_checked - marks_before));
    end

    // Reset in mid-traffic, with the time mark held high through it, then
    // an arm and a PPS write in the first cycle after reset
    pps_program(ref_cycle + 100, 200, 20);
    epoch_arm(ref_cycle / 8 + 30, 32'd4096, 1'b1);
    repeat (150) @(posedge clk);
    time_mark = 1'b1;
    apply_reset(4);
    host_epoch_start  = 64'd20;
    host_epoch_period = 32'd4096;
    host_epoch_enable = 1'b1;
    host_epoch_arm    = 1'b1;
    epoch_expect_armed = 1'b1;
    epoch_expect_next = 20;
    host_pps_wdata    = 32'd60;
    host_pps_next_wr  = 2'b01;
    host_pps_period   = 32'd500;
    host_pps_width    = 32'd5;
    @(posedge clk);
    #0.2;
    host_epoch_arm   = 1'b0;
    host_pps_next_wr = 2'b00;
    host_pps_enable  = 1'b1;
    pps_first        = 60;
    pps_period_now   = 500;
    pps_width_now    = 5;
    pps_expect_on    = 1'b1;
    repeat (40) @(posedge clk);
    time_mark = 1'b0;
    repeat (20) @(posedge clk);
    if (tb_tmark_count !== 32'd0 || tmark_events != 0) begin
      fail($sformatf(
           "mark held through reset: TMARK_COUNT %0d and %0d events, expected none",
           tb_tmark_count,
           tmark_events
           ));
    end
    time_mark_pulse(4);
    wait_samples(60);
    if (epoch_log.size() != 1)
      fail($sformatf("%0d epochs after reset, expected 1", epoch_log.size()));
    if (tb_tmark_count != 1)
      fail($sformatf("TMARK_COUNT %0d after reset, expected 1", tb_tmark_count));
    pps_disable();
    repeat (20) @(posedge clk);

    // Marks around the end of reset: rising two cycles and one cycle before
    // it, in cycle 0 before and after rst_n rises, and in cycle 1
    marks_before = tmarks_checked;
    reset_with_mark(-2, $urandom_range(10, 2200) * 0.001);
    reset_with_mark(-1, $urandom_range(10, 2200) * 0.001);
    reset_with_mark(0, 0.1);
    reset_with_mark(0, $urandom_range(300, 2200) * 0.001);
    reset_with_mark(1, $urandom_range(10, 2200) * 0.001);
    if (tmarks_checked - marks_before != 3) begin
      fail($sformatf(
           "%0d time marks checked around reset, expected 3", tmarks_checked - marks_before));
    end

    if (errors == 0 && epochs_seen >= 21 && tmarks_checked >= 27 && grid_checks > 200000) begin
      $display("timebase: %0d epochs, %0d PPS edges, %0d time marks, %0d grid checks", epochs_seen,
               pps_edges, tmarks_checked, grid_checks);
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED: %0d errors, %0d epochs, %0d time marks, %0d grid checks", errors,
             epochs_seen, tmarks_checked, grid_checks);
    end
    $finish;
  end

endmodule
