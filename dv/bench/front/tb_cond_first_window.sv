// First AGC window after reset, with COND_CTRL never written: the default window of 2^24 samples
module tb_cond_first_window;

  localparam int WINDOW_SAMPLES = 1 << 24;
  localparam longint WATCHDOG_CYCLES = 8 * (longint'(WINDOW_SAMPLES) + 4096);
  localparam int STROBE_PHASE = 3;

  // Raw values alternate per sample, so any run of 2^24 samples holds each one 2^23 times
  localparam logic [3:0] I_EVEN = 4'd3;
  localparam logic [3:0] I_ODD = 4'hE;  // -2
  localparam logic [3:0] Q_EVEN = 4'hB;  // -5
  localparam logic [3:0] Q_ODD = 4'd7;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  int errors = 0;
  int checks = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: no finish after %0d cycles", WATCHDOG_CYCLES);
  end

  // Sample grid and strobes
  logic [2:0] tb_phase = '0;
  longint sample = 0;
  always @(posedge clk) begin
    tb_phase <= tb_phase + 3'd1;
    if (tb_phase == 3'd7) sample <= sample + 1;
  end

  wire fe_strobe = rst_n && (tb_phase == 3'(STROBE_PHASE));
  wire [3:0] fe_i = sample[0] ? I_ODD : I_EVEN;
  wire [3:0] fe_q = sample[0] ? Q_ODD : Q_EVEN;

  logic [4:0] host_hist_addr = '0;
  wire [5:0] cond_i;
  wire [5:0] cond_q;
  wire cond_blank;
  wire [2:0] cond_strobe_phase;
  wire cond_strobe_seen;
  wire [15:0] cond_miss_count;
  wire [15:0] cond_double_count;
  wire [23:0] cond_dc_i;
  wire [23:0] cond_dc_q;
  wire [31:0] cond_agc_sum_i;
  wire [31:0] cond_agc_sum_q;
  wire [31:0] cond_agc_seq;
  wire [31:0] cond_hist_data;
  wire cond_ev_phase;
  wire cond_ev_miss;
  wire cond_ev_double;

  jnd_cond u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .tb_tick          (tb_phase == 3'd0),
      .tb_phase         (tb_phase),
      .fe_strobe        (fe_strobe),
      .fe_i             (fe_i),
      .fe_q             (fe_q),
      .host_cond_ctrl   (32'd0),
      .host_cond_ctrl_wr(1'b0),
      .host_nco_rate    (32'd0),
      .host_hist_addr   (host_hist_addr),
      .cond_i           (cond_i),
      .cond_q           (cond_q),
      .cond_blank       (cond_blank),
      .cond_strobe_phase(cond_strobe_phase),
      .cond_strobe_seen (cond_strobe_seen),
      .cond_miss_count  (cond_miss_count),
      .cond_double_count(cond_double_count),
      .cond_dc_i        (cond_dc_i),
      .cond_dc_q        (cond_dc_q),
      .cond_agc_sum_i   (cond_agc_sum_i),
      .cond_agc_sum_q   (cond_agc_sum_q),
      .cond_agc_seq     (cond_agc_seq),
      .cond_hist_data   (cond_hist_data),
      .cond_ev_phase    (cond_ev_phase),
      .cond_ev_miss     (cond_ev_miss),
      .cond_ev_double   (cond_ev_double)
  );

  function automatic int raw(input logic [3:0] value);
    return int'(signed'(value));
  endfunction

  function automatic int abs_value(input int value);
    return value < 0 ? -value : value;
  endfunction

  // Expected bin of one rail: bin x + 8 holds 2^23 for each of the two values
  function automatic longint expected_bin(input int bin, input logic [3:0] even,
                                          input logic [3:0] odd);
    longint count = 0;
    if (bin == raw(even) + 8) count += WINDOW_SAMPLES / 2;
    if (bin == raw(odd) + 8) count += WINDOW_SAMPLES / 2;
    return count;
  endfunction

  task automatic check(input string name, input longint seen, input longint expected);
    checks++;
    if (seen !== expected) begin
      errors++;
      $error("%s: %0d, expected %0d", name, seen, expected);
    end
  endtask

  initial begin
    repeat (10) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Wait for the first window to close
    while (cond_agc_seq == 32'd0) @(posedge clk);
    repeat (4) @(posedge clk);
    check("AGC_SEQ", cond_agc_seq, 1);
    check("AGC sum I", cond_agc_sum_i, longint'(WINDOW_SAMPLES / 2) * (abs_value(raw(I_EVEN)
          ) + abs_value(raw(I_ODD))));
    check("AGC sum Q", cond_agc_sum_q, longint'(WINDOW_SAMPLES / 2) * (abs_value(raw(Q_EVEN)
          ) + abs_value(raw(Q_ODD))));

    // Readable bank: addresses 0 to 15 the I rail, 16 to 31 the Q rail
    for (int address = 0; address < 32; address++) begin
      @(negedge clk);
      host_hist_addr = 5'(address);
      repeat (2) @(posedge clk);
      #0.1;
      if (address < 16)
        check($sformatf("I bin %0d", address), cond_hist_data, expected_bin(address, I_EVEN, I_ODD
              ));
      else
        check($sformatf("Q bin %0d", address - 16), cond_hist_data, expected_bin(
              address - 16, Q_EVEN, Q_ODD));
    end

    if (errors == 0 && checks == 35) $display("TEST PASSED: %0d checks", checks);
    else $error("TEST FAILED: %0d errors in %0d checks", errors, checks);
    $finish;
  end

endmodule
