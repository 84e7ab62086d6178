// Unchanged time base against the mutant whose next-epoch register has no reset
module M001 (
    input logic        clk,
    input logic        rst_in_n,
    input logic        time_mark,
    input logic [63:0] host_epoch_start,
    input logic [31:0] host_epoch_period,
    input logic        host_epoch_enable,
    input logic        host_epoch_arm,
    input logic [ 1:0] host_pps_next_wr,
    input logic [31:0] host_pps_wdata,
    input logic [31:0] host_pps_period,
    input logic [31:0] host_pps_width,
    input logic        host_pps_enable
);

  // Reset in the first cycle, and again whenever the input asks
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  wire         rst_n = started && rst_in_n;

  logic        ref_pps;
  logic        ref_tb_tick;
  logic [ 2:0] ref_tb_phase;
  logic [63:0] ref_tb_sample_count;
  logic [63:0] ref_tb_cycle_count;
  logic        ref_tb_epoch;
  logic        ref_tb_epoch_tick;
  logic [63:0] ref_tb_tmark_cycle;
  logic [31:0] ref_tb_tmark_count;
  logic        ref_tb_tmark_event;
  logic [63:0] ref_tb_pps_next;

  logic        mut_pps;
  logic        mut_tb_tick;
  logic [ 2:0] mut_tb_phase;
  logic [63:0] mut_tb_sample_count;
  logic [63:0] mut_tb_cycle_count;
  logic        mut_tb_epoch;
  logic        mut_tb_epoch_tick;
  logic [63:0] mut_tb_tmark_cycle;
  logic [31:0] mut_tb_tmark_count;
  logic        mut_tb_tmark_event;
  logic [63:0] mut_tb_pps_next;

  jnd_timebase u_ref (
      .clk              (clk),
      .rst_n            (rst_n),
      .time_mark        (time_mark),
      .pps              (ref_pps),
      .host_epoch_start (host_epoch_start),
      .host_epoch_period(host_epoch_period),
      .host_epoch_enable(host_epoch_enable),
      .host_epoch_arm   (host_epoch_arm),
      .host_pps_next_wr (host_pps_next_wr),
      .host_pps_wdata   (host_pps_wdata),
      .host_pps_period  (host_pps_period),
      .host_pps_width   (host_pps_width),
      .host_pps_enable  (host_pps_enable),
      .tb_tick          (ref_tb_tick),
      .tb_phase         (ref_tb_phase),
      .tb_sample_count  (ref_tb_sample_count),
      .tb_cycle_count   (ref_tb_cycle_count),
      .tb_epoch         (ref_tb_epoch),
      .tb_epoch_tick    (ref_tb_epoch_tick),
      .tb_tmark_cycle   (ref_tb_tmark_cycle),
      .tb_tmark_count   (ref_tb_tmark_count),
      .tb_tmark_event   (ref_tb_tmark_event),
      .tb_pps_next      (ref_tb_pps_next)
  );

  jnd_timebase_mutant u_mut (
      .clk              (clk),
      .rst_n            (rst_n),
      .time_mark        (time_mark),
      .pps              (mut_pps),
      .host_epoch_start (host_epoch_start),
      .host_epoch_period(host_epoch_period),
      .host_epoch_enable(host_epoch_enable),
      .host_epoch_arm   (host_epoch_arm),
      .host_pps_next_wr (host_pps_next_wr),
      .host_pps_wdata   (host_pps_wdata),
      .host_pps_period  (host_pps_period),
      .host_pps_width   (host_pps_width),
      .host_pps_enable  (host_pps_enable),
      .tb_tick          (mut_tb_tick),
      .tb_phase         (mut_tb_phase),
      .tb_sample_count  (mut_tb_sample_count),
      .tb_cycle_count   (mut_tb_cycle_count),
      .tb_epoch         (mut_tb_epoch),
      .tb_epoch_tick    (mut_tb_epoch_tick),
      .tb_tmark_cycle   (mut_tb_tmark_cycle),
      .tb_tmark_count   (mut_tb_tmark_count),
      .tb_tmark_event   (mut_tb_tmark_event),
      .tb_pps_next      (mut_tb_pps_next)
  );

  // Outputs
  always_comb begin
    if (started) begin
      assert (ref_pps == mut_pps);
      assert (ref_tb_tick == mut_tb_tick);
      assert (ref_tb_phase == mut_tb_phase);
      assert (ref_tb_sample_count == mut_tb_sample_count);
      assert (ref_tb_cycle_count == mut_tb_cycle_count);
      assert (ref_tb_epoch == mut_tb_epoch);
      assert (ref_tb_epoch_tick == mut_tb_epoch_tick);
      assert (ref_tb_tmark_cycle == mut_tb_tmark_cycle);
      assert (ref_tb_tmark_count == mut_tb_tmark_count);
      assert (ref_tb_tmark_event == mut_tb_tmark_event);
      assert (ref_tb_pps_next == mut_tb_pps_next);
    end
  end

  // Register pairs, all but the next epoch and the carry of its add
  always_comb begin
    if (started) begin
      assert (u_ref.cycle_low_q == u_mut.cycle_low_q);
      assert (u_ref.cycle_high_q == u_mut.cycle_high_q);
      assert (u_ref.cycle_low_full_q == u_mut.cycle_low_full_q);
      assert (u_ref.sample_next_q == u_mut.sample_next_q);
      assert (u_ref.sample_next_carry_q == u_mut.sample_next_carry_q);
      assert (u_ref.epoch_period_q == u_mut.epoch_period_q);
      assert (u_ref.epoch_armed_q == u_mut.epoch_armed_q);
      assert (u_ref.epoch_due_q == u_mut.epoch_due_q);
      assert (u_ref.epoch_q == u_mut.epoch_q);
      assert (u_ref.epoch_tick_q == u_mut.epoch_tick_q);
      assert (u_ref.epoch_add_q == u_mut.epoch_add_q);
      assert (u_ref.arm_state_q == u_mut.arm_state_q);
      assert (u_ref.arm_start_q == u_mut.arm_start_q);
      assert (u_ref.arm_period_q == u_mut.arm_period_q);
      assert (u_ref.arm_ref_q == u_mut.arm_ref_q);
      assert (u_ref.arm_work_q == u_mut.arm_work_q);
      assert (u_ref.arm_reach_q == u_mut.arm_reach_q);
      assert (u_ref.arm_rem_q == u_mut.arm_rem_q);
      assert (u_ref.arm_part_q == u_mut.arm_part_q);
      assert (u_ref.arm_span_q == u_mut.arm_span_q);
      assert (u_ref.arm_step_q == u_mut.arm_step_q);
      assert (u_ref.arm_carry_q == u_mut.arm_carry_q);
      assert (u_ref.arm_reach_carry_q == u_mut.arm_reach_carry_q);
      assert (u_ref.arm_low_nonzero_q == u_mut.arm_low_nonzero_q);
      assert (u_ref.pps_period_q == u_mut.pps_period_q);
      assert (u_ref.pps_width_q == u_mut.pps_width_q);
      assert (u_ref.pps_enable_q == u_mut.pps_enable_q);
      assert (u_ref.pps_write_q == u_mut.pps_write_q);
      assert (u_ref.pps_wdata_q == u_mut.pps_wdata_q);
      assert (u_ref.pps_next_q == u_mut.pps_next_q);
      assert (u_ref.pps_sum_low_q == u_mut.pps_sum_low_q);
      assert (u_ref.pps_sum_carry_q == u_mut.pps_sum_carry_q);
      assert (u_ref.pps_high_plus_q == u_mut.pps_high_plus_q);
      assert (u_ref.pps_advance_q == u_mut.pps_advance_q);
      assert (u_ref.pps_q == u_mut.pps_q);
      assert (u_ref.pps_count_q == u_mut.pps_count_q);
      assert (u_ref.u_tmark_sync.sync_meta_q == u_mut.u_tmark_sync.sync_meta_q);
      assert (u_ref.u_tmark_sync.sync_out_q == u_mut.u_tmark_sync.sync_out_q);
      assert (u_ref.tmark_prev_q == u_mut.tmark_prev_q);
      assert (u_ref.tmark_stage_q == u_mut.tmark_stage_q);
      assert (u_ref.tmark_stage_low_q == u_mut.tmark_stage_low_q);
      assert (u_ref.tmark_stage_high_q == u_mut.tmark_stage_high_q);
      assert (u_ref.tmark_stage_borrow_q == u_mut.tmark_stage_borrow_q);
      assert (u_ref.tmark_cycle_q == u_mut.tmark_cycle_q);
      assert (u_ref.tmark_count_q == u_mut.tmark_count_q);
      assert (u_ref.tmark_event_q == u_mut.tmark_event_q);
    end
  end

  // The next epoch is read only while an epoch is armed, and arming loads it
  always_comb begin
    if (started && u_ref.epoch_armed_q) begin
      assert (u_ref.epoch_next_q == u_mut.epoch_next_q);
    end
  end

  // The add's carry is read in its upper two steps only
  always_comb begin
    if (started && u_ref.epoch_armed_q && u_ref.epoch_add_q &&
        (u_ref.tb_phase == 3'd2 || u_ref.tb_phase == 3'd3)) begin
      assert (u_ref.epoch_add_carry_q == u_mut.epoch_add_carry_q);
    end
  end

  // Design facts the induction needs: the arm sequence is one-hot, and while
  // it runs no epoch is armed, due or being added, since the write that starts
  // it clears all three and only its last step arms
  always_comb begin
    if (started) begin
      assert ((u_ref.arm_state_q & (u_ref.arm_state_q - 1'b1)) == '0);
      if (u_ref.arm_state_q != '0) begin
        assert (!u_ref.epoch_armed_q && !u_ref.epoch_due_q && !u_ref.epoch_add_q);
      end
    end
  end

endmodule
