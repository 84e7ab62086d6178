// Single-port RAM wrapper bench over flop and tiled shapes
module tb_ram_sp;

  localparam int SHAPES = 9;
  localparam int WATCHDOG_CYCLES = 40000;

  logic              clk = 1'b0;
  logic              start = 1'b0;
  logic [SHAPES-1:0] done;
  int                errors       [SHAPES];
  int                checks       [SHAPES];
  int                cycles = 0;

  always #1 clk = ~clk;

  // Shapes: flops, fakeram7_64x256, fakeram7_128x64, fakeram_256x64 and fakeram7_2048x39 tiles
  ram_sp_exerciser #(
      .WIDTH(16),
      .DEPTH(32)
  ) u_flops_small (
      .clk(clk),
      .start(start),
      .done(done[0]),
      .errors(errors[0]),
      .checks(checks[0])
  );
  ram_sp_exerciser #(
      .WIDTH(40),
      .DEPTH(100)
  ) u_flops_odd (
      .clk(clk),
      .start(start),
      .done(done[1]),
      .errors(errors[1]),
      .checks(checks[1])
  );
  ram_sp_exerciser #(
      .WIDTH(100),
      .DEPTH(64)
  ) u_64x256_pad (
      .clk(clk),
      .start(start),
      .done(done[2]),
      .errors(errors[2]),
      .checks(checks[2])
  );
  ram_sp_exerciser #(
      .WIDTH(768),
      .DEPTH(64)
  ) u_64x256_wide (
      .clk(clk),
      .start(start),
      .done(done[3]),
      .errors(errors[3]),
      .checks(checks[3])
  );
  ram_sp_exerciser #(
      .WIDTH(70),
      .DEPTH(96)
  ) u_128x64_pad (
      .clk(clk),
      .start(start),
      .done(done[4]),
      .errors(errors[4]),
      .checks(checks[4])
  );
  ram_sp_exerciser #(
      .WIDTH(64),
      .DEPTH(128)
  ) u_128x64 (
      .clk(clk),
      .start(start),
      .done(done[5]),
      .errors(errors[5]),
      .checks(checks[5])
  );
  ram_sp_exerciser #(
      .WIDTH(64),
      .DEPTH(1024)
  ) u_256x64_deep (
      .clk(clk),
      .start(start),
      .done(done[6]),
      .errors(errors[6]),
      .checks(checks[6])
  );
  ram_sp_exerciser #(
      .WIDTH(72),
      .DEPTH(600)
  ) u_256x64_pad (
      .clk(clk),
      .start(start),
      .done(done[7]),
      .errors(errors[7]),
      .checks(checks[7])
  );
  ram_sp_exerciser #(
      .WIDTH(40),
      .DEPTH(4096)
  ) u_2048x39 (
      .clk(clk),
      .start(start),
      .done(done[8]),
      .errors(errors[8]),
      .checks(checks[8])
  );

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no finish after %0d cycles", WATCHDOG_CYCLES);
    end
  end

  initial begin
    int total_errors;
    int seed;
    if ($value$plusargs("seed=%d", seed)) begin
      $display("seed %0d", seed);
    end
    repeat (4) @(posedge clk);
    start <= 1'b1;
    wait (&done);
    @(posedge clk);
    total_errors = 0;
    for (int shape = 0; shape < SHAPES; shape++) begin
      total_errors += errors[shape];
      if (checks[shape] == 0) begin
        total_errors++;
        $error("shape %0d made no checks", shape);
      end
    end
    if (total_errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED: %0d errors", total_errors);
    end
    $finish;
  end

endmodule
