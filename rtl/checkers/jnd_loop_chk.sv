// Checker bound into jnd_loop
module jnd_loop_chk #(
    parameter int DR_WIDTH = 749
) (
    input logic                clk,
    input logic                rst_n,
    input logic [        63:0] mbox_full,
    input logic                mbox_rd_valid,
    input logic [         5:0] mbox_rd_ch,
    input logic [DR_WIDTH-1:0] mbox_rd_data,
    input logic                upd_valid,
    input logic [         5:0] upd_ch,
    input logic                sym_valid,
    input logic                loop_lock_loss,
    input logic                ram_en,
    input logic                ram_we,
    input logic                sched_issue,
    input logic                dp_wr_valid,
    input logic [         2:0] sched_phase,
    input logic                dbg_rd_valid,
    input logic                dbg_rd_done
);

  `include "jnd_defs.vh"

  localparam int ISSUE_BOUND = 8 * 64 + 16;
  localparam int UPDATE_BOUND = 110;
  localparam int UPDATE_LATENCY = 100;

  // Scheduler
  a_issue_full :
  assert property (@(posedge clk) disable iff (!rst_n) mbox_rd_valid |-> mbox_full[mbox_rd_ch])
  else $error("jnd_loop %m: issued channel %0d without a dump", mbox_rd_ch);

  a_issue_interval :
  assert property (@(posedge clk) disable iff (!rst_n) mbox_rd_valid |=> !mbox_rd_valid [* 7])
  else $error("jnd_loop %m: two issues closer than eight cycles");

  a_issue_phase :
  assert property (@(posedge clk) disable iff (!rst_n) mbox_rd_valid |-> sched_phase == 3'd0)
  else $error("jnd_loop %m: issue off frame phase 0");

  // Per-channel bookkeeping: wait since the dump, served flag, pending update
  int unsigned wait_cycles[64];
  int unsigned update_age[64];
  bit served[64];
  bit update_due[64];
  logic [63:0] full_q;
  logic issue_d1;
  logic issue_d2;
  logic [5:0] issue_ch_d1;
  logic [5:0] issue_ch_d2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      full_q   <= '0;
      issue_d1 <= 1'b0;
      issue_d2 <= 1'b0;
      for (int ch = 0; ch < 64; ch++) begin
        wait_cycles[ch] <= 0;
        update_age[ch] <= 0;
        served[ch] <= 1'b0;
        update_due[ch] <= 1'b0;
      end
    end else begin
      full_q <= mbox_full;
      issue_d1 <= mbox_rd_valid;
      issue_ch_d1 <= mbox_rd_ch;
      issue_d2 <= issue_d1;
      issue_ch_d2 <= issue_ch_d1;

      for (int ch = 0; ch < 64; ch++) begin
        // A new dump arms the channel again
        if (mbox_full[ch] && !full_q[ch]) begin
          served[ch] <= 1'b0;
          wait_cycles[ch] <= 0;
        end else if (mbox_full[ch] && !served[ch]) begin
          wait_cycles[ch] <= wait_cycles[ch] + 1;
        end
        if (update_due[ch]) begin
          update_age[ch] <= update_age[ch] + 1;
        end
      end

      if (mbox_rd_valid) begin
        a_issue_once :
        assert (!served[mbox_rd_ch])
        else $error("jnd_loop %m: channel %0d issued twice for one dump", mbox_rd_ch);
        served[mbox_rd_ch] <= 1'b1;
      end

      // Pilot dumps owe an update
      if (issue_d2 && mbox_rd_data[DR_PILOT_DONE]) begin
        update_due[issue_ch_d2] <= 1'b1;
        update_age[issue_ch_d2] <= 2;
      end
      if (upd_valid) begin
        a_update_expected :
        assert (update_due[upd_ch])
        else $error("jnd_loop %m: update for channel %0d without a pilot dump", upd_ch);
        update_due[upd_ch] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int ch = 0; ch < 64; ch++) begin
        a_served :
        assert (wait_cycles[ch] <= ISSUE_BOUND)
        else $error("jnd_loop %m: channel %0d not issued within %0d cycles", ch, ISSUE_BOUND);
        a_update_latency :
        assert (!update_due[ch] || update_age[ch] < UPDATE_BOUND)
        else
          $error(
              "jnd_loop %m: channel %0d update later than %0d cycles after its issue",
              ch,
              UPDATE_BOUND
          );
      end
    end
  end

  // Every pilot dump is answered by its update and state write exactly 100
  // cycles after the issue. The dump record is seen two cycles after the read.
  property p_update_exact;
    logic [5:0] channel;
    @(posedge clk) disable iff (!rst_n) (issue_d2 && mbox_rd_data[DR_PILOT_DONE],
    channel = issue_ch_d2
    ) |-> ##(UPDATE_LATENCY-2) (upd_valid && dp_wr_valid && upd_ch == channel);
  endproperty

  a_update_exact :
  assert property (p_update_exact)
  else $error("jnd_loop %m: no update %0d cycles after a pilot issue", UPDATE_LATENCY);

  // The scheduler bound again as a concurrent property, the form the proof uses
  for (genvar ch = 0; ch < 64; ch++) begin : g_served
    a_served_sva :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
        mbox_full[ch]
    ) |-> ##[0:ISSUE_BOUND] (mbox_rd_valid && mbox_rd_ch == ch))
    else $error("jnd_loop %m: channel %0d not issued within %0d cycles", ch, ISSUE_BOUND);
  end

  // Exactly once per dump, in the concurrent form
  a_issue_once_sva :
  assert property (@(posedge clk) disable iff (!rst_n) mbox_rd_valid |-> !served[mbox_rd_ch])
  else $error("jnd_loop %m: channel %0d issued twice for one dump", mbox_rd_ch);

  // State RAM port
  a_ram_one_owner :
  assert property (@(posedge clk) disable iff (!rst_n) !(sched_issue && dp_wr_valid))
  else $error("jnd_loop %m: issue read and state write in one cycle");

  a_ram_write_only_state :
  assert property (@(posedge clk) disable iff (!rst_n) ram_we |-> ram_en && dp_wr_valid && !sched_issue)
  else $error("jnd_loop %m: state RAM written outside a state write");

  a_state_write_reaches_ram :
  assert property (@(posedge clk) disable iff (!rst_n) dp_wr_valid |-> ram_en && ram_we)
  else $error("jnd_loop %m: state write lost at the RAM port");

  a_issue_reads_ram :
  assert property (@(posedge clk) disable iff (!rst_n) sched_issue |-> ram_en && !ram_we)
  else $error("jnd_loop %m: issue without a state RAM read");

  a_write_phase :
  assert property (@(posedge clk) disable iff (!rst_n) dp_wr_valid |-> sched_phase == 3'd4)
  else $error("jnd_loop %m: state write off frame phase 4");

  // Outputs known after reset
  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {upd_valid, sym_valid, loop_lock_loss, mbox_rd_valid, dbg_rd_done}
  ))
  else $error("jnd_loop %m: control output unknown");

  a_debug_answer :
  assert property (@(posedge clk) disable iff (!rst_n) dbg_rd_valid |-> ##[1:16] dbg_rd_done)
  else $error("jnd_loop %m: debug read not answered within 16 cycles");

  // Double-delta discriminator. These signals are reached by name inside the
  // datapath rather than through ports, so that every bind of this checker,
  // the benches' own included, watches them.
  function automatic logic [32:0] magnitude(input logic [31:0] value);
    return value[31] ? 33'd0 - {value[31], value} : {1'b0, value};
  endfunction

  wire        dd_div_valid = u_dp.u_disc.disc_valid[48];
  wire [31:0] dd_div_num = u_dp.u_disc.lp_div_num_s48;
  wire [31:0] dd_div_den = u_dp.u_disc.lp_div_den_s48;
  wire        dd_ratio_valid = u_dp.u_disc.disc_valid[43];
  wire [31:0] dd_num = u_dp.u_disc.lp_num_dd_s43;
  wire [31:0] dd_den = u_dp.u_disc.lp_den_dd_s43;
  wire        dd_sum_valid = u_dp.u_disc.disc_valid[42];
  wire [31:0] dd_outer_sum = u_dp.u_disc.lp_outer_sum_s42;
  wire        dd_choice_valid = u_dp.u_disc.disc_valid[46];
  wire [ 2:0] dd_gate = u_dp.u_disc.lp_dd_gate_s46;
  wire        dd_code_lock = u_dp.u_disc.disc_code_lock_s46;
  wire        dd_sel_valid = u_dp.u_disc.disc_valid[47];
  wire        dd_sel = u_dp.u_disc.disc_dd_sel_s47;
  wire [15:0] upd_status = u_dp.upd_data[UP_STATUS_LSB+:STATUS_W];
  wire [ 1:0] upd_ladder = upd_status[ST_LADDER_LSB+:LADDER_W];
  wire        wr_ddu = u_dp.dp_wr_data[LOOP_STATE_DDU];
  wire        dd_fallback = u_dp.loop_dd_fallback;
  wire [ 5:0] dd_fallback_ch = u_dp.loop_dd_fallback_ch;
  wire [32:0] dd_div_magnitude = magnitude(dd_div_num);
  wire [32:0] dd_magnitude = magnitude(dd_num);

  a_divider_input :
  assert property (@(posedge clk) disable iff (!rst_n) dd_div_valid |->
      dd_div_magnitude <= {1'b0, dd_div_den})
  else $error("jnd_loop %m: divider input |%0d| over %0d", $signed(dd_div_num), dd_div_den);

  a_dd_ratio_bound :
  assert property (@(posedge clk) disable iff (!rst_n) dd_ratio_valid |->
      dd_magnitude <= {1'b0, dd_den})
  else $error("jnd_loop %m: double-delta |%0d| over %0d", $signed(dd_num), dd_den);

  a_dd_only_locked :
  assert property (@(posedge clk) disable iff (!rst_n) dp_wr_valid && wr_ddu |->
      upd_ladder == LADDER_LOCKED)
  else $error("jnd_loop %m: double-delta in use outside the locked state");

  a_status_synced :
  assert property (@(posedge clk) disable iff (!rst_n) upd_valid |-> upd_status[ST_SYNCED] ==
      (upd_ladder == LADDER_SYNC || (upd_ladder == LADDER_LOCKED && !wr_ddu)))
  else $error("jnd_loop %m: status bit 7 does not match the ladder and DDU");

  a_fallback_with_update :
  assert property (@(posedge clk) disable iff (!rst_n) dd_fallback |->
      upd_valid && !wr_ddu && dd_fallback_ch == upd_ch)
  else $error("jnd_loop %m: fallback event without its update");

  // Cover points
  c_dd_chosen :
  cover property (@(posedge clk) disable iff (!rst_n) dd_sel_valid && dd_sel);

  c_eml_ladder :
  cover property (@(posedge clk) disable iff (!rst_n) dd_choice_valid && dd_gate[2] && !dd_gate[1]);

  c_eml_count :
  cover property (@(posedge clk) disable iff (!rst_n)
      dd_choice_valid && dd_gate[2] && dd_gate[1] && !dd_gate[0]);

  c_eml_code_lock :
  cover property (@(posedge clk) disable iff (!rst_n)
      dd_choice_valid && (&dd_gate) && !dd_code_lock);

  c_dd_den_zero :
  cover property (@(posedge clk) disable iff (!rst_n) dd_ratio_valid && dd_den == 32'd0);

  c_dd_saturating :
  cover property (@(posedge clk) disable iff (!rst_n)
      dd_ratio_valid && dd_den != 32'd0 && dd_magnitude == {1'b0, dd_den});

  c_code_lock_sum_zero :
  cover property (@(posedge clk) disable iff (!rst_n) dd_sum_valid && dd_outer_sum == 32'd0);

  c_fallback :
  cover property (@(posedge clk) disable iff (!rst_n) dd_fallback);

  c_fallback_with_loss :
  cover property (@(posedge clk) disable iff (!rst_n) dd_fallback && loop_lock_loss);

endmodule
