// Conditioning bench: strobes, DC removal, mixing and AGC against a sample model
`timescale 1ns / 1ps
module tb_cond;

  // INPUT -1 runs jnd_cond alone. INPUT 0 to NUM_INPUTS-1 runs that input of
  // the whole front end, beside the other inputs, with the blankers and notches
  // at their reset settings, so its samples arrive after the chain's 132 samples.
  parameter int INPUT = -1;
  parameter int NUM_INPUTS = 6;

  localparam int WATCHDOG_CYCLES = 200000;
  localparam int FE_DELAY = (INPUT < 0) ? 4 : 132;
  localparam int MAX_INPUTS = 6;

  logic         clk = 1'b0;
  logic         rst_n = 1'b0;
  logic         tb_tick;
  logic  [ 2:0] tb_phase;
  logic         fe_strobe = 1'b0;
  logic  [ 3:0] fe_i = '0;
  logic  [ 3:0] fe_q = '0;
  logic  [31:0] host_cond_ctrl = '0;
  logic         host_cond_ctrl_wr = 1'b0;
  logic  [31:0] host_nco_rate = '0;
  logic  [ 4:0] host_hist_addr = '0;
  logic  [ 5:0] cond_i;
  logic  [ 5:0] cond_q;
  logic         cond_blank;
  logic  [ 2:0] cond_strobe_phase;
  logic         cond_strobe_seen;
  logic  [15:0] cond_miss_count;
  logic  [15:0] cond_double_count;
  logic  [23:0] cond_dc_i;
  logic  [23:0] cond_dc_q;
  logic  [31:0] cond_agc_sum_i;
  logic  [31:0] cond_agc_sum_q;
  logic  [31:0] cond_agc_seq;
  logic  [31:0] cond_hist_data;
  logic         cond_ev_phase;
  logic         cond_ev_miss;
  logic         cond_ev_double;

  int           errors = 0;
  int           cycles = 0;

  // With +cond_dump=FILE the stimulus, settings and outputs are written out
  // for the comparison against the project model
  int           dump_file = 0;
  string        dump_path;

  initial begin
    if ($value$plusargs("cond_dump=%s", dump_path)) begin
      dump_file = $fopen(dump_path, "w");
      if (dump_file == 0) $fatal(1, "cannot open %s", dump_path);
    end
  end

  always #1.11 clk = ~clk;

  // Sample grid as the time base gives it: cycle 0 is the first after reset
  longint grid_cycle = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grid_cycle <= 0;
    end else begin
      grid_cycle <= grid_cycle + 1;
    end
  end

  assign tb_phase = 3'(grid_cycle % 8);
  assign tb_tick  = (tb_phase == 3'd0);

  // Unit register bus of the front end
  logic        unit_req_valid = 1'b0;
  logic [ 1:0] unit_req_sel = 2'd0;
  logic        unit_req_write = 1'b0;
  logic [ 7:0] unit_req_addr = '0;
  logic [31:0] unit_req_wdata = '0;
  logic        front_rsp_valid;
  logic        front_rsp_err;
  logic [31:0] front_rsp_rdata;

  if (INPUT < 0) begin : g_cond
    jnd_cond u_dut (
        .clk              (clk),
        .rst_n            (rst_n),
        .tb_tick          (tb_tick),
        .tb_phase         (tb_phase),
        .fe_strobe        (fe_strobe),
        .fe_i             (fe_i),
        .fe_q             (fe_q),
        .host_cond_ctrl   (host_cond_ctrl),
        .host_cond_ctrl_wr(host_cond_ctrl_wr),
        .host_nco_rate    (host_nco_rate),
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


    assign front_rsp_valid = 1'b0;
    assign front_rsp_err   = 1'b0;
    assign front_rsp_rdata = '0;
  end else begin : g_front
    logic [   NUM_INPUTS-1:0] all_strobe;
    logic [ 4*NUM_INPUTS-1:0] all_fe_i;
    logic [ 4*NUM_INPUTS-1:0] all_fe_q;
    logic [MAX_INPUTS*32-1:0] all_ctrl;
    logic [   MAX_INPUTS-1:0] all_ctrl_wr;
    logic [MAX_INPUTS*32-1:0] all_rate;
    logic [ MAX_INPUTS*5-1:0] all_hist_addr;
    logic [ MAX_INPUTS*3-1:0] all_phase;
    logic [   MAX_INPUTS-1:0] all_seen;
    logic [MAX_INPUTS*16-1:0] all_miss;
    logic [MAX_INPUTS*16-1:0] all_double;
    logic [MAX_INPUTS*24-1:0] all_dc_i;
    logic [MAX_INPUTS*24-1:0] all_dc_q;
    logic [MAX_INPUTS*32-1:0] all_sum_i;
    logic [MAX_INPUTS*32-1:0] all_sum_q;
    logic [MAX_INPUTS*32-1:0] all_seq;
    logic [MAX_INPUTS*32-1:0] all_hist;
    logic [   MAX_INPUTS-1:0] all_ev_phase;
    logic [   MAX_INPUTS-1:0] all_ev_miss;
    logic [   MAX_INPUTS-1:0] all_ev_double;
    logic [   MAX_INPUTS-1:0] all_ev_sat;
    logic [ MAX_INPUTS*6-1:0] all_blank_i;
    logic [ MAX_INPUTS*6-1:0] all_blank_q;
    logic [   MAX_INPUTS-1:0] all_blank_flag;
    logic [ MAX_INPUTS*6-1:0] all_front_i;
    logic [ MAX_INPUTS*6-1:0] all_front_q;
    logic [   MAX_INPUTS-1:0] all_front_blank;

    // The other inputs strobe at their own phases, with a few missing strobes
    logic [   NUM_INPUTS-1:0] other_strobe = '0;
    logic [ 4*NUM_INPUTS-1:0] other_value = '0;

    always @(posedge clk) begin
      #0.2;
      for (int k = 0; k < NUM_INPUTS; k++) begin
        other_strobe[k] <= rst_n && grid_cycle % 8 == (3 * k + 1) % 8 && $urandom_range(99) >= 3;
        other_value[4*k+:4] <= 4'($urandom);
      end
    end

    always_comb begin
      all_strobe = other_strobe;
      all_fe_i = other_value;
      all_fe_q = ~other_value;
      all_strobe[INPUT] = fe_strobe;
      all_fe_i[4*INPUT+:4] = fe_i;
      all_fe_q[4*INPUT+:4] = fe_q;
      all_ctrl = '0;
      all_ctrl[32*INPUT+:32] = host_cond_ctrl;
      all_ctrl_wr = '0;
      all_ctrl_wr[INPUT] = host_cond_ctrl_wr;
      all_rate = '0;
      all_rate[32*INPUT+:32] = host_nco_rate;
      all_hist_addr = '0;
      all_hist_addr[5*INPUT+:5] = host_hist_addr;
    end

    jnd_front #(
        .NUM_INPUTS(NUM_INPUTS),
        .NOTCH_EN  (1)
    ) u_front (
        .clk              (clk),
        .rst_n            (rst_n),
        .tb_tick          (tb_tick),
        .tb_phase         (tb_phase),
        .fe_strobe        (all_strobe),
        .fe_i             (all_fe_i),
        .fe_q             (all_fe_q),
        .host_cond_ctrl   (all_ctrl),
        .host_cond_ctrl_wr(all_ctrl_wr),
        .host_nco_rate    (all_rate),
        .host_hist_addr   (all_hist_addr),
        .cond_strobe_phase(all_phase),
        .cond_strobe_seen (all_seen),
        .cond_miss_count  (all_miss),
        .cond_double_count(all_double),
        .cond_dc_i        (all_dc_i),
        .cond_dc_q        (all_dc_q),
        .cond_agc_sum_i   (all_sum_i),
        .cond_agc_sum_q   (all_sum_q),
        .cond_agc_seq     (all_seq),
        .cond_hist_data   (all_hist),
        .cond_ev_phase    (all_ev_phase),
        .cond_ev_miss     (all_ev_miss),
        .cond_ev_double   (all_ev_double),
        .unit_req_valid   (unit_req_valid),
        .unit_req_sel     (unit_req_sel),
        .unit_req_write   (unit_req_write),
        .unit_req_addr    (unit_req_addr),
        .unit_req_wdata   (unit_req_wdata),
        .front_rsp_valid  (front_rsp_valid),
        .front_rsp_err    (front_rsp_err),
        .front_rsp_rdata  (front_rsp_rdata),
        .blank_ev_sat     (all_ev_sat),
        .blank_out_i      (all_blank_i),
        .blank_out_q      (all_blank_q),
        .blank_out_flag   (all_blank_flag),
        .front_i          (all_front_i),
        .front_q          (all_front_q),
        .front_blank      (all_front_blank)
    );

    jnd_front_chk #(
        .NUM_INPUTS(NUM_INPUTS),
        .NOTCH_EN  (1)
    ) u_front_chk (
        .clk              (clk),
        .rst_n            (rst_n),
        .tb_tick          (tb_tick),
        .fe_strobe        (all_strobe),
        .cond_strobe_phase(all_phase),
        .cond_strobe_seen (all_seen),
        .cond_miss_count  (all_miss),
        .cond_double_count(all_double),
        .cond_dc_i        (all_dc_i),
        .cond_dc_q        (all_dc_q),
        .cond_agc_sum_i   (all_sum_i),
        .cond_agc_sum_q   (all_sum_q),
        .cond_agc_seq     (all_seq),
        .cond_hist_data   (all_hist),
        .cond_ev_phase    (all_ev_phase),
        .cond_ev_miss     (all_ev_miss),
        .cond_ev_double   (all_ev_double),
        .blank_ev_sat     (all_ev_sat),
        .blank_out_i      (all_blank_i),
        .blank_out_q      (all_blank_q),
        .blank_out_flag   (all_blank_flag),
        .front_i          (all_front_i),
        .front_q          (all_front_q),
        .front_blank      (all_front_blank)
    );

    assign cond_i            = all_front_i[6*INPUT+:6];
    assign cond_q            = all_front_q[6*INPUT+:6];
    assign cond_blank        = all_front_blank[INPUT];
    assign cond_strobe_phase = all_phase[3*INPUT+:3];
    assign cond_strobe_seen  = all_seen[INPUT];
    assign cond_miss_count   = all_miss[16*INPUT+:16];
    assign cond_double_count = all_double[16*INPUT+:16];
    assign cond_dc_i         = all_dc_i[24*INPUT+:24];
    assign cond_dc_q         = all_dc_q[24*INPUT+:24];
    assign cond_agc_sum_i    = all_sum_i[32*INPUT+:32];
    assign cond_agc_sum_q    = all_sum_q[32*INPUT+:32];
    assign cond_agc_seq      = all_seq[32*INPUT+:32];
    assign cond_hist_data    = all_hist[32*INPUT+:32];
    assign cond_ev_phase     = all_ev_phase[INPUT];
    assign cond_ev_miss      = all_ev_miss[INPUT];
    assign cond_ev_double    = all_ev_double[INPUT];
  end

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

  // Sample model, written from the conditioning section of the interface spec
  int lo_cos[32];
  int lo_sin[32];

  initial begin
    for (int k = 0; k < 32; k++) begin
      lo_cos[k] = int'(15.0 * $cos(2.0 * 3.14159265358979 * (k + 0.5) / 32.0));
      lo_sin[k] = int'(15.0 * $sin(2.0 * 3.14159265358979 * (k + 0.5) / 32.0));
    end
  end

  typedef struct {
    int phase;
    int xi;
    int xq;
  } strobe_t;

  // Settings as written, and as in force for the model
  logic [31:0] ctrl_written = '0;
  logic [31:0] rate_written = '0;
  bit          restart_pending = 1'b0;

  // Model state
  int acc_i, acc_q;
  bit [31:0] theta;
  bit        seen;
  int        phase_reg;
  int miss_count, double_count, phase_events;
  int window_count;
  int window_sum_i, window_sum_q;
  int window_bins[32];
  int last_sum_i, last_sum_q, agc_seq;
  int last_bins[32];
  int exp_i    [longint];
  int exp_q    [longint];
  bit exp_blank[longint];
  int exp_dc_i, exp_dc_q;
  int dut_phase_events, dut_miss_events, dut_double_events;
  int samples_checked, windows_checked, bins_checked;
  int saturated_high, saturated_low;

  function automatic int to_signed4(input logic [3:0] value);
    return int'(signed'(value));
  endfunction

  function automatic int saturate(input int value, input int low, input int high);
    return (value < low) ? low : (value > high) ? high : value;
  endfunction

  task automatic model_reset();
    acc_i = 0;
    acc_q = 0;
    theta = 0;
    seen = 0;
    phase_reg = 0;
    miss_count = 0;
    double_count = 0;
    phase_events = 0;
    window_count = 0;
    window_sum_i = 0;
    window_sum_q = 0;
    last_sum_i = 0;
    last_sum_q = 0;
    agc_seq = 0;
    foreach (window_bins[k]) window_bins[k] = 0;
    foreach (last_bins[k]) last_bins[k] = 0;
    exp_i.delete();
    exp_q.delete();
    exp_blank.delete();
    exp_dc_i = 0;
    exp_dc_q = 0;
    restart_pending = 0;
    dut_phase_events = 0;
    dut_miss_events = 0;
    dut_double_events = 0;
  endtask

  // Strobe bookkeeping at the edge that samples each strobe
  int period_count = 0;

  always @(posedge clk or negedge rst_n) begin
    if (rst_n) begin
      if (tb_tick) begin
        if (period_count == 0 && seen) miss_count++;
        period_count = 0;
      end
      if (fe_strobe) begin
        if (period_count > 0) double_count++;
        period_count++;
        if (seen && int'(tb_phase) != phase_reg) phase_events++;
        seen = 1;
        phase_reg = int'(tb_phase);
      end
    end else begin
      period_count = 0;
    end
  end

  // One sample period, processed with the settings in force at its hand-over
  task automatic model_sample(input longint sample, input strobe_t strobes[$]);
    int dc_en, mix_en, shift, window_log2;
    int xi, xq, yi, yq, out_i, out_q, mi, mq, k;
    bit valid;

    dc_en = ctrl_written[0];
    mix_en = ctrl_written[1];
    shift = ctrl_written[7:4];
    window_log2 = ctrl_written[12:8];
    if (window_log2 < 8 || window_log2 > 24) window_log2 = 24;

    valid = strobes.size() > 0;
    if (dump_file != 0) begin
      if (!valid) begin
        $fdisplay(dump_file, "P %0d M 0 0", sample);
      end else begin
        $fdisplay(dump_file, "P %0d %s %0d %0d", sample, (strobes.size() > 1) ? "D" : "N",
                  strobes[$].xi, strobes[$].xq);
      end
    end

    // DC removal
    xi = valid ? strobes[$].xi : 0;
    xq = valid ? strobes[$].xq : 0;
    if (!dc_en) begin
      acc_i = 0;
      acc_q = 0;
      yi = 2 * xi;
      yq = 2 * xq;
    end else begin
      yi = 2 * xi - (acc_i >>> shift);
      yq = 2 * xq - (acc_q >>> shift);
      if (valid) begin
        acc_i += yi;
        acc_q += yq;
      end
    end
    if (yi > 31 || yq > 31) saturated_high++;
    if (yi < -32 || yq < -32) saturated_low++;
    yi = saturate(yi, -32, 31);
    yq = saturate(yq, -32, 31);
    exp_dc_i = acc_i >>> shift;
    exp_dc_q = acc_q >>> shift;

    // Frequency translation
    if (mix_en) begin
      k = theta[31:27];
      mi = yi * lo_cos[k] + yq * lo_sin[k];
      mq = yq * lo_cos[k] - yi * lo_sin[k];
      out_i = (mi + 16) >>> 5;
      out_q = (mq + 16) >>> 5;
      theta += rate_written;
    end else begin
      out_i = yi;
      out_q = yq;
    end
    exp_i[sample+FE_DELAY] = valid ? out_i : 0;
    exp_q[sample+FE_DELAY] = valid ? out_q : 0;
    exp_blank[sample+FE_DELAY] = !valid;

    // AGC window
    if (restart_pending) begin
      window_count = 0;
      window_sum_i = 0;
      window_sum_q = 0;
      foreach (window_bins[b]) window_bins[b] = 0;
      restart_pending = 0;
    end
    if (valid) begin
      window_sum_i += (xi < 0) ? -xi : xi;
      window_sum_q += (xq < 0) ? -xq : xq;
      window_bins[xi+8]++;
      window_bins[16+xq+8]++;
    end
    window_count++;
    if (window_count == (1 << window_log2)) begin
      last_sum_i = window_sum_i;
      last_sum_q = window_sum_q;
      last_bins  = window_bins;
      agc_seq++;
      window_count = 0;
      window_sum_i = 0;
      window_sum_q = 0;
      foreach (window_bins[b]) window_bins[b] = 0;
    end
  endtask

  // Output and statistics checks, in the middle of each cycle
  always @(negedge clk) begin
    if (rst_n) begin
      longint sample;
      int want_i, want_q;
      bit want_blank;
      sample = grid_cycle / 8;
      if (sample < FE_DELAY) begin
        want_i = 0;
        want_q = 0;
        want_blank = 1;
      end else if (exp_blank.exists(sample)) begin
        want_i = exp_i[sample];
        want_q = exp_q[sample];
        want_blank = exp_blank[sample];
      end else begin
        fail($sformatf("no model output for sample %0d", sample));
        want_i = 0;
        want_q = 0;
        want_blank = 1;
      end
      if (cond_i !== 6'(want_i) || cond_q !== 6'(want_q) || cond_blank !== want_blank) begin
        fail($sformatf(
             "sample %0d phase %0d: got %0d,%0d blank %b, expected %0d,%0d blank %b",
             sample,
             grid_cycle % 8,
             $signed(
                 cond_i
             ),
             $signed(
                 cond_q
             ),
             cond_blank,
             want_i,
             want_q,
             want_blank
             ));
      end
      if (grid_cycle % 8 == 7) begin
        samples_checked++;
        if (dump_file != 0) begin
          $fdisplay(dump_file, "O %0d %0d %0d %0d", sample, $signed(cond_i), $signed(cond_q),
                    cond_blank);
        end
      end

      // DC and window results once the sample before has been processed
      if (grid_cycle % 8 == 7 && sample > 0) begin
        if (cond_dc_i !== 24'(exp_dc_i) || cond_dc_q !== 24'(exp_dc_q)) begin
          fail($sformatf(
               "DC %0d,%0d at sample %0d, expected %0d,%0d",
               $signed(
                   cond_dc_i
               ),
               $signed(
                   cond_dc_q
               ),
               sample,
               exp_dc_i,
               exp_dc_q
               ));
        end
        if (cond_agc_sum_i !== 32'(last_sum_i) || cond_agc_sum_q !== 32'(last_sum_q) ||
            cond_agc_seq !== 32'(agc_seq)) begin
          fail($sformatf(
               "AGC %0d,%0d seq %0d at sample %0d, expected %0d,%0d seq %0d",
               cond_agc_sum_i,
               cond_agc_sum_q,
               cond_agc_seq,
               sample,
               last_sum_i,
               last_sum_q,
               agc_seq
               ));
        end
      end
      if (cond_strobe_seen !== seen || (seen && cond_strobe_phase !== 3'(phase_reg))) begin
        fail($sformatf(
             "strobe register %b/%0d, expected %b/%0d",
             cond_strobe_seen,
             cond_strobe_phase,
             seen,
             phase_reg
             ));
      end
      dut_phase_events += cond_ev_phase;
      dut_miss_events += cond_ev_miss;
      dut_double_events += cond_ev_double;
    end
  end

  // Histogram sweep over the readable bank, one address every two cycles
  task automatic check_histogram();
    for (int bin = 0; bin < 32; bin++) begin
      drive_cycle();
      host_hist_addr = 5'(bin);
      drive_cycle();
      if (cond_hist_data !== 32'(last_bins[bin])) begin
        fail($sformatf("histogram bin %0d: %0d, expected %0d", bin, cond_hist_data, last_bins[bin]
             ));
      end
      bins_checked++;
    end
  endtask

  // Stimulus: every period gets its strobes from the current plan
  int      strobe_phase = 0;
  int      miss_percent = 0;
  int      double_percent = 0;
  int      value_bias = 0;
  strobe_t period_strobes     [$];
  int      period_plan        [8];

  task automatic plan_period();
    int second;
    foreach (period_plan[p]) period_plan[p] = 0;
    if ($urandom_range(99) < miss_percent) return;
    period_plan[strobe_phase] = 1;
    if ($urandom_range(99) < double_percent) begin
      second = $urandom_range(7);
      if (second == strobe_phase) second = (second + 3) % 8;
      period_plan[second] = 1;
    end
  endtask

  function automatic int draw_value();
    int value;
    value = int'($urandom_range(15)) - 8 + value_bias;
    return saturate(value, -8, 7);
  endfunction

  // Writes wait here until the model reaches their sample period: a value
  // shown during sample s applies from period s + 2 on
  typedef struct {
    longint sample;
    bit is_ctrl;
    logic [31:0] value;
  } write_t;
  write_t writes[$];

  // Move to the given phase of the current sample, or to a random later one
  task automatic move_in_sample(input int phase);
    int target;
    target = (phase < 0) ? $urandom_range(int'(grid_cycle % 8), 7) : phase;
    while (grid_cycle % 8 < target) drive_cycle();
  endtask

  task automatic dump_setting(input longint sample);
    if (dump_file != 0) begin
      $fdisplay(dump_file, "S %0d %0d %0d", sample, host_cond_ctrl, host_nco_rate);
    end
  endtask

  // Host writes as the register block does them, held and pulsed in one cycle
  task automatic write_ctrl(input logic [31:0] value, input int phase = -1);
    write_t entry;
    move_in_sample(phase);
    host_cond_ctrl = value;
    host_cond_ctrl_wr = 1'b1;
    entry.sample = grid_cycle / 8;
    entry.is_ctrl = 1'b1;
    entry.value = value;
    writes.push_back(entry);
    dump_setting(entry.sample);
  endtask

  task automatic write_rate(input logic [31:0] value);
    write_t entry;
    move_in_sample(-1);
    host_nco_rate = value;
    entry.sample  = grid_cycle / 8;
    entry.is_ctrl = 1'b0;
    entry.value   = value;
    writes.push_back(entry);
    dump_setting(entry.sample);
  endtask

  task automatic apply_writes(input longint period);
    while (writes.size() > 0 && writes[0].sample + 2 <= period) begin
      if (writes[0].is_ctrl) begin
        ctrl_written = writes[0].value;
        restart_pending = 1'b1;
      end else begin
        rate_written = writes[0].value;
      end
      void'(writes.pop_front());
    end
  endtask

  // Drive the current cycle: on the tick, hand the closed period to the model
  // with the settings in force for it, then place this cycle's strobe
  task automatic drive_now();
    longint cycle;
    int phase;
    host_cond_ctrl_wr = 1'b0;
    cycle = grid_cycle;
    phase = int'(cycle % 8);
    if (phase == 0) begin
      if (cycle >= 8) begin
        apply_writes(cycle / 8 - 1);
        model_sample(cycle / 8 - 1, period_strobes);
      end
      period_strobes.delete();
      plan_period();
    end
    fe_strobe = period_plan[phase] != 0;
    if (fe_strobe) begin
      strobe_t entry;
      fe_i = 4'(draw_value());
      fe_q = 4'(draw_value());
      entry.phase = phase;
      entry.xi = to_signed4(fe_i);
      entry.xq = to_signed4(fe_q);
      period_strobes.push_back(entry);
    end else begin
      fe_i = 4'($urandom);
      fe_q = 4'($urandom);
    end
  endtask

  task automatic drive_cycle();
    @(posedge clk);
    #0.2;
    drive_now();
  endtask

  task automatic run_samples(input int samples);
    repeat (samples * 8) drive_cycle();
  endtask

  task automatic apply_reset();
    #0.3;
    rst_n = 1'b0;
    fe_strobe = 1'b0;
    host_cond_ctrl = '0;
    host_nco_rate = '0;
    ctrl_written = '0;
    rate_written = '0;
    writes.delete();
    period_strobes.delete();
    foreach (period_plan[p]) period_plan[p] = 0;
    model_reset();
    if (dump_file != 0) $fdisplay(dump_file, "R");
    repeat (3) @(posedge clk);
    #0.2;
    rst_n = 1'b1;
    #0.1;
    drive_now();
  endtask

  // Counts and events seen so far, after this cycle's events are in
  task automatic check_counters(input string where);
    @(negedge clk);
    if (cond_miss_count !== 16'(miss_count) || cond_double_count !== 16'(double_count)) begin
      fail($sformatf(
           "%s: counts %0d missing %0d double, expected %0d and %0d",
           where,
           cond_miss_count,
           cond_double_count,
           miss_count,
           double_count
           ));
    end
    if (dut_phase_events != phase_events || dut_miss_events != miss_count ||
        dut_double_events != double_count) begin
      fail($sformatf(
           "%s: events %0d phase %0d miss %0d double, expected %0d %0d %0d",
           where,
           dut_phase_events,
           dut_miss_events,
           dut_double_events,
           phase_events,
           miss_count,
           double_count
           ));
    end
  endtask

  // Rewrite the control word so that its restart lands on the period that
  // would have closed the window, two periods after the one just handed over
  task automatic restart_on_window_end(input logic [31:0] value);
    int window_log2;
    window_log2 = ctrl_written[12:8];
    do begin
      drive_cycle();
    end while (!(grid_cycle % 8 == 0 && window_count == (1 << window_log2) - 3));
    write_ctrl(value, 7);
  endtask

  function automatic logic [31:0] ctrl_word(input bit dc, input bit mix, input int shift,
                                            input int window);
    return {19'd0, 5'(window), 4'(shift), 2'b00, mix, dc};
  endfunction

  // Blanker and notch windows of the front end: slices 0 to NUM_INPUTS-1
  // answer OKAY, every other slice SLVERR with data 0, and the other unit
  // selects get no answer from the front end
  int window_accesses = 0;

  task automatic check_windows();
    int answers, errors_seen;
    logic [31:0] data_seen;
    for (int select = 0; select < 4; select++) begin
      for (int slice = 0; slice < 8; slice++) begin
        for (int write = 0; write < 2; write++) begin
          drive_cycle();
          unit_req_valid = 1'b1;
          unit_req_sel = 2'(select);
          unit_req_write = write[0];
          unit_req_addr = 8'(32 * slice);
          unit_req_wdata = '0;
          answers = 0;
          errors_seen = 0;
          data_seen = '0;
          for (int wait_cycle = 0; wait_cycle < 20; wait_cycle++) begin
            drive_cycle();
            unit_req_valid = 1'b0;
            @(negedge clk);
            if (front_rsp_valid) begin
              answers++;
              errors_seen += front_rsp_err;
              if (front_rsp_err) data_seen |= front_rsp_rdata;
            end
          end
          if (select == 1 || select == 2) begin
            if (answers != 1 || errors_seen != ((slice >= NUM_INPUTS) ? 1 : 0) ||
                data_seen != 0) begin
              fail($sformatf(
                   "window select %0d slice %0d write %0d: %0d answers, %0d SLVERR, data %h",
                   select,
                   slice,
                   write,
                   answers,
                   errors_seen,
                   data_seen
                   ));
            end
          end else if (answers != 0) begin
            fail($sformatf("unit select %0d slice %0d: the front end answered", select, slice));
          end
          window_accesses++;
        end
      end
    end
  endtask

  int seq_before_restart;

  initial begin
    // Every strobe phase from reset, with DC removal and mixing on
    for (int phase = 0; phase < 8; phase++) begin
      apply_reset();
      strobe_phase = phase;
      value_bias   = phase - 4;
      write_ctrl(ctrl_word(1, 1, phase + 1, 8));
      write_rate(32'($urandom));
      run_samples(60);
      check_counters($sformatf("phase %0d", phase));
      if (cond_strobe_phase !== 3'(phase) || !cond_strobe_seen) begin
        fail($sformatf("strobe phase register %0d, expected %0d", cond_strobe_phase, phase));
      end
    end

    if (INPUT >= 0) check_windows();

    // Phase changes, then missing and double strobes
    apply_reset();
    strobe_phase = 3;
    write_ctrl(ctrl_word(1, 0, 2, 8));
    run_samples(20);
    strobe_phase = 6;
    run_samples(10);
    strobe_phase = 1;
    run_samples(10);
    check_counters("phase changes");
    miss_percent   = 20;
    double_percent = 20;
    write_rate(32'h0812_3456);
    write_ctrl(ctrl_word(1, 1, 4, 8));
    run_samples(400);
    miss_percent   = 0;
    double_percent = 0;
    check_counters("missing and double strobes");
    if (miss_count < 20 || double_count < 20) begin
      fail($sformatf("only %0d missing and %0d double strobes drawn", miss_count, double_count));
    end

    // DC removal with a large offset, then a smaller shift that saturates y
    value_bias = 5;
    write_ctrl(ctrl_word(1, 0, 6, 8));
    run_samples(600);
    write_ctrl(ctrl_word(1, 0, 0, 8));
    run_samples(20);
    write_ctrl(ctrl_word(0, 0, 3, 8));
    run_samples(20);
    write_ctrl(ctrl_word(1, 0, 15, 8));
    run_samples(100);

    // The same with a negative offset, which saturates y at the top
    value_bias = -5;
    write_ctrl(ctrl_word(1, 0, 6, 8));
    run_samples(600);
    write_ctrl(ctrl_word(1, 0, 0, 8));
    run_samples(20);

    // Mixing at several rates, with the window restarted by each write
    value_bias = 0;
    write_ctrl(ctrl_word(0, 1, 0, 8));
    write_rate(32'h1000_0000);
    run_samples(100);
    write_rate(-32'sd123456789);
    run_samples(300);
    write_ctrl(ctrl_word(1, 1, 5, 9));
    write_rate(32'($urandom));
    run_samples(700);
    check_histogram();
    run_samples(10);
    if (agc_seq < 1) fail("no AGC window closed");

    // Histogram after a fresh window, a restart on the last sample of a
    // window, and an out-of-range window size
    write_ctrl(ctrl_word(1, 1, 5, 8));
    run_samples(300);
    check_histogram();
    seq_before_restart = agc_seq;
    restart_on_window_end(ctrl_word(1, 1, 5, 8));
    run_samples(20);
    if (agc_seq != seq_before_restart) fail("window closed on the restarted sample");
    run_samples(250);
    check_histogram();
    write_ctrl(ctrl_word(1, 1, 5, 31));
    run_samples(50);
    check_counters("end");

    // Reset in mid-traffic with a strobe in the first cycle after reset
    strobe_phase = 0;
    miss_percent = 5;
    run_samples(5);
    apply_reset();
    write_ctrl(ctrl_word(1, 1, 3, 8));
    write_rate(32'h0400_0000);
    run_samples(300);
    check_counters("after reset");
    check_histogram();

    if (saturated_high == 0 || saturated_low == 0) begin
      fail($sformatf(
           "y saturated %0d times at the top and %0d at the bottom, expected both",
           saturated_high,
           saturated_low
           ));
    end
    if (INPUT >= 0 && window_accesses != 64) begin
      fail($sformatf("%0d window accesses checked, expected 64", window_accesses));
    end
    if (errors == 0 && samples_checked > 3000 && agc_seq >= 1 && bins_checked == 128) begin
      $display("cond: %0d samples, %0d bins checked, %0d missing, %0d double, y saturated %0d/%0d",
               samples_checked, bins_checked, miss_count, double_count, saturated_high,
               saturated_low);
      if (INPUT >= 0) begin
        $display("cond: input %0d of a %0d-input front end, %0d window accesses checked", INPUT,
                 NUM_INPUTS, window_accesses);
      end
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED: %0d errors, %0d samples, %0d bins checked", errors, samples_checked,
             bins_checked);
    end
    if (dump_file != 0) $fclose(dump_file);
    $finish;
  end

endmodule
