// Synchronizer and reset synchronizer bench
module tb_sync;

  localparam int WIDTH = 4;
  localparam logic [WIDTH-1:0] SET_VALUE = 4'b1011;
  localparam int SYNC_RESETS = 100;
  localparam int RESETS = 200;
  localparam int WATCHDOG_CYCLES = 40000;

  logic             clk = 1'b0;
  logic             rst_n = 1'b0;
  logic [WIDTH-1:0] sync_d = '0;
  logic [WIDTH-1:0] sync_zero_q;
  logic [WIDTH-1:0] sync_set_q;
  logic             sync_bit_q;
  logic             rst_n_in = 1'b0;
  logic             rst_n_out;
  int               errors = 0;
  int               sync_checks = 0;
  int               reset_checks = 0;
  int               cycles = 0;
  bit               sync_done = 1'b0;

  always #5 clk = ~clk;

  // Default reset value, a mixed one and the single bit that reads high
  jnd_sync #(
      .WIDTH(WIDTH)
  ) u_sync_zero (
      .clk   (clk),
      .rst_n (rst_n),
      .sync_d(sync_d),
      .sync_q(sync_zero_q)
  );

  jnd_sync #(
      .WIDTH      (WIDTH),
      .RESET_VALUE(SET_VALUE)
  ) u_sync_set (
      .clk   (clk),
      .rst_n (rst_n),
      .sync_d(sync_d),
      .sync_q(sync_set_q)
  );

  jnd_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_sync_bit (
      .clk   (clk),
      .rst_n (rst_n),
      .sync_d(sync_d[0]),
      .sync_q(sync_bit_q)
  );

  jnd_reset_sync u_reset_sync (
      .clk      (clk),
      .rst_n_in (rst_n_in),
      .rst_n_out(rst_n_out)
  );

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no finish after %0d cycles", WATCHDOG_CYCLES);
    end
  end

  // Synchronizer model
  // The output reads the reset value while rst_n is low and until the first
  // edge after it rises. From then on it is the input as sampled two edges
  // before, and those samples are taken in reset too.
  int               edges_out_of_reset = 0;
  int               edges_in_reset = 0;
  int               first_cycle_checks = 0;
  int               first_cycle_zero_differs = 0;
  int               first_cycle_set_differs = 0;
  int               first_cycle_bit_differs = 0;
  int               long_resets = 0;
  logic [WIDTH-1:0] sampled                      [2];

  always @(posedge clk) begin
    sampled[1] = sampled[0];
    sampled[0] = sync_d;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edges_out_of_reset = 0;
    end else if (edges_out_of_reset < 2) begin
      edges_out_of_reset++;
    end
  end

  always @(negedge rst_n) begin
    edges_in_reset = 0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      edges_in_reset++;
      if (edges_in_reset == 2) begin
        long_resets++;
      end
    end
  end

  task automatic check_sync(input logic [WIDTH-1:0] got, input logic [WIDTH-1:0] expected,
                            input string name);
    if (got !== expected) begin
      errors++;
      $error("%s %b, expected %b (rst_n %b, edges out of reset %0d)", name, got, expected, rst_n,
             edges_out_of_reset);
    end
  endtask

  always @(negedge clk) begin
    if (!rst_n || edges_out_of_reset == 0) begin
      check_sync(sync_zero_q, '0, "sync_zero_q");
      check_sync(sync_set_q, SET_VALUE, "sync_set_q");
      check_sync(WIDTH'(sync_bit_q), WIDTH'(1'b1), "sync_bit_q");
    end else begin
      check_sync(sync_zero_q, sampled[1], "sync_zero_q");
      check_sync(sync_set_q, sampled[1], "sync_set_q");
      check_sync(WIDTH'(sync_bit_q), WIDTH'(sampled[1][0]), "sync_bit_q");
    end
    sync_checks++;

    // First cycle after a reset that spanned an edge, where a first flop held
    // in reset would still give the reset value
    if (rst_n && edges_out_of_reset == 1 && edges_in_reset > 0) begin
      first_cycle_checks++;
      if (sampled[1] != '0) first_cycle_zero_differs++;
      if (sampled[1] != SET_VALUE) first_cycle_set_differs++;
      if (!sampled[1][0]) first_cycle_bit_differs++;
    end
  end

  // Input changes every cycle, away from the clock edge
  initial begin
    forever begin
      @(negedge clk);
      #2;
      sync_d = WIDTH'($urandom);
    end
  end

  // Synchronizer reset pulses in mid-traffic, held for 0 to 6 edges. Their
  // edges fall on half nanoseconds, so they never meet a clock edge or the
  // check.
  initial begin
    #1;
    repeat (3) @(posedge clk);
    #3.5 rst_n = 1'b1;
    repeat (SYNC_RESETS) begin
      repeat ($urandom_range(3, 40)) @(posedge clk);
      #($urandom_range(1, 8) + 0.5);
      rst_n = 1'b0;
      #0.2;
      check_sync(sync_zero_q, '0, "sync_zero_q at reset");
      check_sync(sync_set_q, SET_VALUE, "sync_set_q at reset");
      check_sync(WIDTH'(sync_bit_q), WIDTH'(1'b1), "sync_bit_q at reset");
      sync_checks++;
      repeat ($urandom_range(0, 6)) @(posedge clk);
      #($urandom_range(1, 8) + 0.5);
      rst_n = 1'b1;
    end
    repeat (20) @(posedge clk);
    sync_done = 1'b1;
  end

  // Reset synchronizer: low at once, high after exactly two rising edges
  task automatic check_reset_out(input logic expected, input string when);
    reset_checks++;
    if (rst_n_out !== expected) begin
      errors++;
      $error("rst_n_out %b %s, expected %b", rst_n_out, when, expected);
    end
  endtask

  initial begin
    repeat (5) @(posedge clk);
    check_reset_out(1'b0, "during power-up reset");
    for (int pulse = 0; pulse < RESETS; pulse++) begin
      #($urandom_range(1, 9));
      rst_n_in = 1'b1;
      #0.1;
      check_reset_out(1'b0, "just after release");
      @(posedge clk);
      #0.1;
      check_reset_out(1'b0, "after the first edge");
      @(posedge clk);
      #0.1;
      check_reset_out(1'b1, "after the second edge");
      repeat ($urandom_range(0, 20)) @(posedge clk);
      #($urandom_range(1, 9));
      rst_n_in = 1'b0;
      #0.1;
      check_reset_out(1'b0, "just after assertion");
      repeat ($urandom_range(0, 3)) @(posedge clk);
    end
    repeat (200) @(posedge clk);
    wait (sync_done);
    $display("sync: %0d checks, %0d in the first cycle after reset (%0d, %0d and %0d away from",
             sync_checks, first_cycle_checks, first_cycle_zero_differs, first_cycle_set_differs,
             first_cycle_bit_differs);
    $display("the reset values), %0d resets over two or more edges; reset sync: %0d checks",
             long_resets, reset_checks);
    if (errors == 0 && first_cycle_zero_differs > 0 && first_cycle_set_differs > 0 &&
        first_cycle_bit_differs > 0 && long_resets > 0 && reset_checks == 4 * RESETS + 1) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED: %0d errors, %0d reset checks", errors, reset_checks);
    end
    $finish;
  end

endmodule
