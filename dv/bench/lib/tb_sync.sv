// Synchronizer and reset synchronizer bench
module tb_sync;

  localparam int WIDTH = 4;
  localparam int RESETS = 200;
  localparam int WATCHDOG_CYCLES = 40000;

  logic             clk = 1'b0;
  logic             rst_n = 1'b0;
  logic [WIDTH-1:0] sync_d = '0;
  logic [WIDTH-1:0] sync_q;
  logic             rst_n_in = 1'b0;
  logic             rst_n_out;
  int               errors = 0;
  int               sync_checks = 0;
  int               reset_checks = 0;
  int               cycles = 0;

  always #5 clk = ~clk;

  jnd_sync #(
      .WIDTH(WIDTH)
  ) u_sync (
      .clk   (clk),
      .rst_n (rst_n),
      .sync_d(sync_d),
      .sync_q(sync_q)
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

  // Synchronizer: the output is the input of two edges ago, and zero while a
  // reset is held or has not yet been followed by two edges
  logic [WIDTH-1:0] history               [2];
  int               edges_since_reset = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edges_since_reset = 0;
    end else begin
      history[1] = history[0];
      history[0] = sync_d;
      edges_since_reset++;
    end
  end

  always @(negedge clk) begin
    logic [WIDTH-1:0] expected;
    expected = (edges_since_reset >= 2 && rst_n) ? history[1] : '0;
    sync_checks++;
    if (sync_q !== expected) begin
      errors++;
      $error("sync_q %b, expected %b", sync_q, expected);
    end
  end

  // Input changes away from the clock edge
  initial begin
    forever begin
      @(negedge clk);
      #2;
      sync_d = WIDTH'($urandom);
    end
  end

  // Synchronizer reset pulses in mid-traffic. Their edges fall on half
  // nanoseconds, so they never meet a clock edge or the check.
  initial begin
    #1;
    repeat (3) @(posedge clk);
    #3.5 rst_n = 1'b1;
    repeat (40) begin
      repeat ($urandom_range(3, 40)) @(posedge clk);
      #($urandom_range(1, 8) + 0.5);
      rst_n = 1'b0;
      #0.2;
      if (sync_q !== '0) begin
        errors++;
        $error("sync_q %b not cleared at once by rst_n", sync_q);
      end
      repeat ($urandom_range(0, 3)) @(posedge clk);
      #($urandom_range(1, 8) + 0.5);
      rst_n = 1'b1;
    end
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
    if (errors == 0 && sync_checks > 0 && reset_checks == 4 * RESETS + 1) begin
      $display("sync: %0d checks, reset sync: %0d checks", sync_checks, reset_checks);
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED: %0d errors, %0d sync checks, %0d reset checks", errors, sync_checks,
             reset_checks);
    end
    $finish;
  end

endmodule
