// Behavioral front end: NUM_INPUTS strobed 4-bit inputs and the time-mark pin
module tb_fe #(
    parameter int NUM_INPUTS = 6
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  longint                    cycle,
    input  longint                    abs_cycle,
    output logic   [  NUM_INPUTS-1:0] fe_strobe,
    output logic   [4*NUM_INPUTS-1:0] fe_i,
    output logic   [4*NUM_INPUTS-1:0] fe_q,
    output logic                      time_mark,
    output int                        errors
);

  timeunit 1ps; timeprecision 1ps;
  import tb_pkg::*;

  // Inputs 4 and 5 draw their idle-cycle values from a stream of their own, so
  // the pins of inputs 0 to 3 are the same in both builds
  localparam int LowInputs = 4;

  int          files           [NUM_INPUTS];
  int          phase           [NUM_INPUTS];
  byte         kind            [NUM_INPUTS];
  int          sample_i        [NUM_INPUTS] [2];
  int          sample_q        [NUM_INPUTS] [2];
  longint      lines_read;
  int unsigned junk_state;
  int unsigned junk_state_high;
  real         mark_times      [         $];
  longint      mark_width;
  real         release_marks   [         $];
  real         reset_marks     [         $];
  int          resets_begun;
  int          period;

  initial begin
    fe_strobe = '0;
    fe_i = '0;
    fe_q = '0;
    time_mark = 1'b0;
    errors = 0;
    lines_read = 0;
    #1ps;
    for (int k = 0; k < NUM_INPUTS; k++) begin
      phase[k] = int'(param_int($sformatf("phase%0d", k), 0)) & 7;
      files[k] = $fopen(case_path($sformatf("fe%0d.txt", k)), "r");
      if (files[k] == 0) begin
        $fatal(1, "cannot open fe%0d.txt", k);
      end
      kind[k] = "M";
    end
    junk_state = seed_state(param_int("seed", 1), 7);
    junk_state_high = seed_state(param_int("seed", 1), 11);
    param_real_list("time_mark", mark_times);
    mark_width = param_int("time_mark_width", 40);
    param_real_list("time_mark_release", release_marks);
    param_real_list("time_mark_reset", reset_marks);
    if (release_marks.size() % 3 != 0 || reset_marks.size() % 3 != 0) begin
      $fatal(1, "params.txt: time_mark_release and time_mark_reset take groups of three numbers");
    end
  end

  // One line of each input file per front-end period of eight cycles
  task automatic read_period();
    string line;
    string tokens[$];
    for (int k = 0; k < NUM_INPUTS; k++) begin
      if ($fgets(line, files[k]) <= 0) begin
        errors++;
        $error("fe%0d.txt ended after %0d periods", k, lines_read);
        kind[k] = "M";
        continue;
      end
      split(line, tokens);
      if (tokens.size() < 1 || tokens[0].len() != 1) begin
        errors++;
        $error("fe%0d.txt line %0d unreadable: %s", k, lines_read + 1, line);
        kind[k] = "M";
        continue;
      end
      kind[k] = tokens[0][0];
      for (int pair = 0; pair < 2; pair++) begin
        sample_i[k][pair] = 0;
        sample_q[k][pair] = 0;
        if (tokens.size() >= 3 + 2 * pair) begin
          void'($sscanf(tokens[1+2*pair], "%d", sample_i[k][pair]));
          void'($sscanf(tokens[2+2*pair], "%d", sample_q[k][pair]));
        end
      end
      if (!(kind[k] inside {"N", "M", "D"}) || (kind[k] == "D" && tokens.size() < 5) ||
          (kind[k] != "M" && tokens.size() < 3)) begin
        errors++;
        $error("fe%0d.txt line %0d bad: %s", k, lines_read + 1, line);
        kind[k] = "M";
      end
    end
    lines_read++;
  endtask

  // Drive the pins for the cycle that is running at this falling edge
  always @(negedge clk) begin
    int   divider;
    int   pair;
    logic strobe;
    if (abs_cycle >= 0) begin
      divider = int'(abs_cycle % 8);
      if (divider == 0) begin
        read_period();
      end
      for (int k = 0; k < NUM_INPUTS; k++) begin
        strobe = 1'b0;
        pair   = 0;
        if (kind[k] == "N" && divider == phase[k]) begin
          strobe = 1'b1;
        end else if (kind[k] == "D") begin
          // The extra strobe sits four cycles from the regular one, inside the same period
          if (divider == (phase[k] < (phase[k] ^ 4) ? phase[k] : phase[k] ^ 4)) begin
            strobe = 1'b1;
            pair   = 0;
          end else if (divider == (phase[k] > (phase[k] ^ 4) ? phase[k] : phase[k] ^ 4)) begin
            strobe = 1'b1;
            pair   = 1;
          end
        end
        fe_strobe[k] <= strobe;
        if (strobe) begin
          fe_i[4*k+:4] <= sample_i[k][pair][3:0];
          fe_q[4*k+:4] <= sample_q[k][pair][3:0];
        end else if (k < LowInputs) begin
          fe_i[4*k+:4] <= next_random(junk_state) % 16;
          fe_q[4*k+:4] <= next_random(junk_state) % 16;
        end else begin
          fe_i[4*k+:4] <= next_random(junk_state_high) % 16;
          fe_q[4*k+:4] <= next_random(junk_state_high) % 16;
        end
      end
    end else begin
      fe_strobe <= '0;
    end
  end

  // Time marks: a rising edge at a fractional cycle of the front-end timeline
  initial begin
    #2ps;
    foreach (mark_times[index]) begin
      longint whole;
      real fraction;
      whole = longint'($floor(mark_times[index]));
      fraction = mark_times[index] - real'(whole);
      // abs_cycle changes on the edge, so look just after it
      do begin
        @(posedge clk);
        #1ps;
      end while (abs_cycle < whole);
      #(fraction * CLK_PERIOD - 1ps);
      time_mark = 1'b1;
      repeat (mark_width) @(posedge clk);
      #(CLK_HALF / 2);
      time_mark = 1'b0;
    end
  end

  // Reset periods: period r runs from the r-th release, and its cycle -1 follows edge 0
  initial begin
    resets_begun = 0;
    period = -1;
  end

  always @(negedge rst_n) resets_begun++;

  always @(cycle) begin
    if (cycle == -1) period++;
  end

  // Marks on a period's own cycle count (PERIOD CYCLE WIDTH), in order: each rises at a fractional
  // cycle from -1 on and falls a quarter cycle after its WIDTH-th rising edge. One process runs
  // each list, because Verilator hands processes forked in a loop the arguments of the last pass.
  initial begin
    #2ps;
    for (int index = 0; index < release_marks.size(); index += 3) begin
      int     mark_period;
      longint whole;
      real    fraction;
      mark_period = int'(release_marks[index]);
      whole = longint'($floor(release_marks[index+1]));
      fraction = release_marks[index+1] - real'(whole);
      wait (period > mark_period || (period == mark_period && cycle >= whole));
      #(fraction * CLK_PERIOD);
      if (period != mark_period || cycle != whole) begin
        errors++;
        $error("time mark of period %0d meant for cycle %0d rose in cycle %0d of period %0d",
               mark_period, whole, cycle, period);
      end
      time_mark = 1'b1;
      repeat (longint'(release_marks[index+2])) @(posedge clk);
      #(CLK_HALF / 2);
      time_mark = 1'b0;
    end
  end

  // Marks held through a reset (RESET DELAY FALL), in order: each rises DELAY cycles after rst_n
  // falls for reset RESET (0 is the first) and falls in cycle FALL of the period that follows
  initial begin
    #2ps;
    for (int index = 0; index < reset_marks.size(); index += 3) begin
      int reset;
      reset = int'(reset_marks[index]);
      wait (resets_begun > reset);
      repeat (longint'(reset_marks[index+1])) @(posedge clk);
      #(CLK_HALF / 2);
      if (rst_n !== 1'b0 || resets_begun != reset + 1) begin
        errors++;
        $error("time mark meant to rise in reset %0d rose outside it", reset);
      end
      time_mark = 1'b1;
      wait (period > reset || (period == reset && cycle >= longint'(reset_marks[index+2])));
      #(CLK_HALF / 2);
      time_mark = 1'b0;
    end
  end

endmodule
