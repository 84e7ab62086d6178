// FFT bench: plays a cycle-by-cycle stimulus into one FFT pipeline and logs
// every output point. Stimulus lines, one cycle each unless noted:
//   P re im    a point           F    a flush step         I    an idle cycle
//   R          reset this cycle  L n  frame size (no cycle) D    flush until idle
//   E          end
// The log holds S (input step: P point or F flush), O (output point), X (reset)
// and B (busy fell) lines, each with its cycle. Defines: FFT_FORWARD, FFT_LOG2N_MAX, FFT_IN_W, FFT_OUT_W.
// Plusargs: +FFT_STIM=FILE, +FFT_LOG=FILE and +FFT_MAX_CYCLES=N.
`timescale 1ns / 1ps
module tb_fft;

  localparam integer FORWARD = `FFT_FORWARD;
  localparam integer LOG2N_MAX = `FFT_LOG2N_MAX;
  localparam integer IN_W = `FFT_IN_W;
  localparam integer OUT_W = `FFT_OUT_W;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1 clk = ~clk;

  reg [3:0] fft_log2n = 4'd12;
  reg fft_in_valid = 1'b0;
  reg [IN_W-1:0] fft_in_re = '0;
  reg [IN_W-1:0] fft_in_im = '0;
  reg fft_flush = 1'b0;
  wire fft_out_valid;
  wire [OUT_W-1:0] fft_out_re;
  wire [OUT_W-1:0] fft_out_im;
  wire [LOG2N_MAX-1:0] fft_out_index;
  wire fft_out_first;
  wire fft_out_last;
  wire fft_busy;

  generate
    if (FORWARD != 0) begin : g_dif
      jnd_acq_fft_dif #(
          .LOG2N_MAX(LOG2N_MAX),
          .IN_W     (IN_W),
          .OUT_W    (OUT_W)
      ) dut (
          .clk          (clk),
          .rst_n        (rst_n),
          .fft_log2n    (fft_log2n),
          .fft_in_valid (fft_in_valid),
          .fft_in_re    (fft_in_re),
          .fft_in_im    (fft_in_im),
          .fft_flush    (fft_flush),
          .fft_out_valid(fft_out_valid),
          .fft_out_re   (fft_out_re),
          .fft_out_im   (fft_out_im),
          .fft_out_index(fft_out_index),
          .fft_out_first(fft_out_first),
          .fft_out_last (fft_out_last),
          .fft_busy     (fft_busy)
      );
    end else begin : g_dit
      jnd_acq_fft_dit #(
          .LOG2N_MAX(LOG2N_MAX),
          .IN_W     (IN_W),
          .OUT_W    (OUT_W)
      ) dut (
          .clk          (clk),
          .rst_n        (rst_n),
          .fft_log2n    (fft_log2n),
          .fft_in_valid (fft_in_valid),
          .fft_in_re    (fft_in_re),
          .fft_in_im    (fft_in_im),
          .fft_flush    (fft_flush),
          .fft_out_valid(fft_out_valid),
          .fft_out_re   (fft_out_re),
          .fft_out_im   (fft_out_im),
          .fft_out_index(fft_out_index),
          .fft_out_first(fft_out_first),
          .fft_out_last (fft_out_last),
          .fft_busy     (fft_busy)
      );
    end
  endgenerate

  longint cycle = 0;
  longint max_cycles;
  string stim_path;
  string log_path;
  integer log_fd;
  integer stim_fd;
  reg busy_seen = 1'b0;

  always @(posedge clk) cycle <= cycle + 1;

  // Cycle watchdog
  always @(posedge clk) begin
    if (cycle > max_cycles) begin
      $error("tb_fft: watchdog expired at cycle %0d", cycle);
      $fatal(1, "watchdog");
    end
  end

  // Step and output log
  always @(posedge clk) begin
    if (rst_n && (fft_in_valid || fft_flush)) begin
      $fwrite(log_fd, "S %0d %s\n", cycle, fft_in_valid ? "P" : "F");
    end
    if (rst_n && fft_out_valid) begin
      $fwrite(log_fd, "O %0d %0d %0d %0d %0d %0d\n", cycle, fft_out_index, $signed(fft_out_re),
              $signed(fft_out_im), fft_out_first, fft_out_last);
    end
    if (rst_n && busy_seen && !fft_busy) begin
      $fwrite(log_fd, "B %0d\n", cycle);
    end
    busy_seen <= rst_n && fft_busy;
  end

  // Stimulus, driven and sampled at the falling edge. The loop reads fft_busy
  // and the cycle count there, because right after a rising edge a simulator
  // may give either their old or their new value.
  task automatic drive_idle;
    begin
      fft_in_valid = 1'b0;
      fft_flush = 1'b0;
    end
  endtask

  initial begin : stimulus
    string  command;
    integer re;
    integer im;
    integer value;
    integer scanned;
    longint drain_start;

    if (!$value$plusargs("FFT_STIM=%s", stim_path)) $fatal(1, "tb_fft: give +FFT_STIM=FILE");
    if (!$value$plusargs("FFT_LOG=%s", log_path)) $fatal(1, "tb_fft: give +FFT_LOG=FILE");
    if (!$value$plusargs("FFT_MAX_CYCLES=%d", max_cycles)) $fatal(1, "tb_fft: give +FFT_MAX_CYCLES=N");

    log_fd  = $fopen(log_path, "w");
    stim_fd = $fopen(stim_path, "r");
    if (log_fd == 0 || stim_fd == 0) begin
      $fatal(1, "tb_fft: cannot open the stimulus or the log");
    end

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    forever begin
      scanned = $fscanf(stim_fd, "%s", command);
      if (scanned != 1) begin
        $fatal(1, "tb_fft: stimulus ends without E");
      end
      if (command == "P") begin
        scanned = $fscanf(stim_fd, "%d %d", re, im);
        fft_in_valid = 1'b1;
        fft_flush = 1'b0;
        fft_in_re = re[IN_W-1:0];
        fft_in_im = im[IN_W-1:0];
        @(negedge clk);
      end else if (command == "F") begin
        fft_in_valid = 1'b0;
        fft_flush = 1'b1;
        @(negedge clk);
      end else if (command == "I") begin
        drive_idle();
        @(negedge clk);
      end else if (command == "L") begin
        scanned   = $fscanf(stim_fd, "%d", value);
        fft_log2n = value[3:0];
      end else if (command == "R") begin
        // The point or flush of the next line is taken at the first rising edge after reset
        drive_idle();
        rst_n = 1'b0;
        $fwrite(log_fd, "X %0d\n", cycle);
        @(negedge clk);
        rst_n = 1'b1;
      end else if (command == "D") begin
        drain_start = cycle;
        fft_in_valid = 1'b0;
        fft_flush = 1'b1;
        @(negedge clk);
        while (fft_busy) begin
          @(negedge clk);
        end
        drive_idle();
        $fwrite(log_fd, "D %0d %0d\n", drain_start, cycle);
      end else if (command == "E") begin
        drive_idle();
        repeat (20) @(negedge clk);
        $fwrite(log_fd, "E %0d\n", cycle);
        $fclose(log_fd);
        $display("tb_fft: stimulus done at cycle %0d", cycle);
        $finish;
      end else begin
        $fatal(1, "tb_fft: unknown stimulus command %s", command);
      end
    end
  end

endmodule
