// Checker bound into every jnd_notch_section
module jnd_notch_chk (
    input logic        clk,
    input logic        rst_n,
    input logic [ 7:0] notch_step,
    input logic [ 5:0] sec_in_i,
    input logic [ 5:0] sec_in_q,
    input logic        sec_in_flag,
    input logic        sec_enable,
    input logic [ 3:0] sec_radius,
    input logic [ 5:0] sec_out_i,
    input logic [ 5:0] sec_out_q,
    input logic        sec_out_flag,
    input logic [28:0] drive_i,
    input logic [28:0] drive_q,
    input logic [24:0] grad_a_q,
    input logic [24:0] grad_b_q,
    input logic [ 4:0] sec_step,
    input logic        sec_freq_load,
    input logic [31:0] sec_freq_value,
    input logic [31:0] sec_freq
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // The output register loads at the end of phase 7, so it changes only in
  // the first cycle of a period
  a_step_onehot :
  assert property ($onehot(notch_step))
  else $error("jnd_notch %m: phase ring %b is not one-hot", notch_step);

  a_sample_on_tick :
  assert property ($past(rst_n) && !notch_step[0] |-> $stable({sec_out_i, sec_out_q, sec_out_flag}))
  else $error("jnd_notch %m: output changed away from the tick");

  a_blank_is_zero :
  assert property (sec_out_flag |-> sec_out_i == 6'd0 && sec_out_q == 6'd0)
  else $error("jnd_notch %m: blanked output %0d,%0d is not zero", sec_out_i, sec_out_q);

  // Every register of the gradient step is reset, so it is known from the
  // first cycle out of reset, not only once the first sample has filled it
  a_gradient_known :
  assert property (!$isunknown({grad_a_q, grad_b_q}))
  else $error("jnd_notch %m: gradient unknown");

  a_sample_known :
  assert property (!$isunknown({sec_out_i, sec_out_q, sec_out_flag}))
  else $error("jnd_notch %m: output unknown");

  a_radius_range :
  assert property (sec_radius >= 4'd2 && sec_radius <= 4'd8)
  else $error("jnd_notch %m: pole radius shift %0d out of range", sec_radius);

  // The frequency moves only at the end of phase 0, by the step in force in
  // the period before, or takes a loaded value at the end of phase 7
  logic [31:0] freq_last;
  logic [31:0] value_last;
  logic        load_last;
  logic        move_last;
  logic [ 4:0] step_now;
  logic [ 4:0] step_before;
  logic [ 1:0] history;
  logic [31:0] step_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history <= 2'd0;
    end else begin
      history     <= {history[0], 1'b1};
      freq_last   <= sec_freq;
      value_last  <= sec_freq_value;
      load_last   <= notch_step[7] && sec_freq_load;
      move_last   <= notch_step[0];
      step_now    <= sec_step;
      step_before <= step_now;
    end
  end

  assign step_last = 32'd1 << step_before;

  a_freq_moves :
  assert property (history[1] && sec_freq != freq_last |->
      (load_last && sec_freq == value_last) ||
      (move_last && (sec_freq - freq_last == step_last || freq_last - sec_freq == step_last)))
  else
    $error("jnd_notch %m: frequency moved from %h to %h", $sampled(freq_last), $sampled(sec_freq));

  // Every input sample is presented once, one period later, with its flag
  // unchanged, and a disabled section passes it unchanged
  logic [5:0] last_i;
  logic [5:0] last_q;
  logic       last_flag;
  logic       last_enable;
  logic       seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen <= 1'b0;
    end else if (notch_step[7]) begin
      last_i      <= sec_in_i;
      last_q      <= sec_in_q;
      last_flag   <= sec_in_flag;
      last_enable <= sec_enable;
      seen        <= 1'b1;
    end
  end

  a_flag_follows :
  assert property (notch_step[0] && seen |-> sec_out_flag == last_flag)
  else
    $error(
        "jnd_notch %m: output flag %b, input flag one period before %b", sec_out_flag, last_flag
    );

  a_disabled_passes :
  assert property (notch_step[0] && seen && !last_enable |->
      sec_out_i == last_i && sec_out_q == last_q)
  else $error("jnd_notch %m: a disabled section changed a sample");

  // The specification's bound keeps the state within 24 bits, so its
  // saturation never acts
  a_state_in_range :
  assert property (notch_step[3] && sec_enable && !sec_in_flag |-> $signed(
      drive_i
  ) >= -(1 <<< 23) && $signed(
      drive_i
  ) < (1 <<< 23) && $signed(
      drive_q
  ) >= -(1 <<< 23) && $signed(
      drive_q
  ) < (1 <<< 23))
  else
    $error("jnd_notch %m: state input %0d,%0d outside 24 bits", $signed(drive_i), $signed(drive_q));

endmodule
