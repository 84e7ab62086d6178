// Behavioral front end: NUM_INPUTS strobed 4-bit inputs and the time-mark pin
module tb_fe #(
    parameter int NUM_INPUTS = 6
) (
    input  logic                      clk,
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

endmodule
