// Bound checker of jnd_corr_engine
module jnd_corr_engine_chk #(
    parameter int NUM_INPUTS = 6,
    parameter int TAP_WIDTH  = 199
) (
    input logic clk,
    input logic rst_n,
    input logic [2:0] eng_phase,
    input logic eng_valid_s0,
    input logic eng_proc_epoch,
    input logic [63:0] eng_proc_sample,
    input logic [2:0] eng_slot_s0,
    input logic [1:0] eng_state_s0,
    input logic eng_active_s0,
    input logic [31:0] eng_cfg_s0,
    input logic [2:0] eng_input_s0,
    input logic eng_start_s0,
    input logic eng_pilot_dump_s0,
    input logic eng_commit_apply_s0,
    input logic eng_restart_apply_s0,
    input logic eng_stage_apply_s0,
    input logic cg_op_valid,
    input logic [2:0] cg_op_slot,
    input logic cg_op_first,
    input logic [1:0] cg_op_advance,
    input logic cg_out_valid,
    input logic [2:0] cg_out_slot,
    input logic [24:0] cg_chip,
    input logic eng_active_s4,
    input logic [2:0] eng_slot_s4,
    input logic eng_active_s5,
    input logic [2:0] eng_slot_s5,
    input logic eng_blank_s5,
    input logic eng_pilot_done_s5,
    input logic [20:0] eng_blank_count_s5,
    input logic [20:0] eng_blank_base_s5,
    input logic eng_cap_wr_valid,
    input logic [2:0] eng_cap_wr_slot,
    input logic cg_load_valid,
    input logic [2:0] cg_load_slot,
    input logic [24:0] cg_load_code_len,
    input logic [7:0] cg_ready,
    input logic eng_mbox_overrun,
    input logic ctx_wr_valid,
    input logic ctx_rd_valid,
    input logic [2:0] eng_cmd_state,
    input logic [2:0] eng_cmd_kind,
    input logic [31:0] eng_shadow_cfg,
    input logic eng_cmd_done,
    input logic eng_cmd_refused,
    input logic eng_hold_valid,
    input logic eng_tap_valid,
    input logic [2:0] eng_tap_slot,
    input logic [TAP_WIDTH-1:0] eng_tap_data,
    input logic eng_spacing,
    input logic eng_mbox_wr_valid,
    input logic eng_mbox_wr_pilot_done,
    input logic eng_mbox_wr_first
);

  `include "jnd_defs.vh"

  // Slot rotation: one slot per cycle, slot 0 in phase 3
  property p_rotation;
    @(posedge clk) disable iff (!rst_n) eng_valid_s0 |-> (eng_slot_s0 == eng_phase - 3'd3);
  endproperty
  a_rotation :
  assert property (p_rotation)
  else $error("engine: slot %0d read in phase %0d", eng_slot_s0, eng_phase);

  // Every slot comes back to stage 0 exactly eight cycles after its last
  // visit, with exactly one sample latch in between, so a context swap neither
  // skips nor repeats a sample
  localparam logic [2:0] LATCH_PHASE = 3'd2;

  logic [3:0] since_visit  [8];
  logic [1:0] latches_since[8];
  logic [7:0] visited;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      visited <= '0;
      for (int s = 0; s < 8; s++) begin
        since_visit[s]   <= '0;
        latches_since[s] <= '0;
      end
    end else begin
      for (int s = 0; s < 8; s++) begin
        if (eng_valid_s0 && eng_slot_s0 == 3'(s)) begin
          visited[s] <= 1'b1;
          since_visit[s] <= '0;
          latches_since[s] <= '0;
        end else begin
          if (since_visit[s] != 4'd15) since_visit[s] <= since_visit[s] + 4'd1;
          if (eng_phase == LATCH_PHASE && latches_since[s] != 2'd3) begin
            latches_since[s] <= latches_since[s] + 2'd1;
          end
        end
      end
    end
  end

  property p_slot_each_sample;
    @(posedge clk) disable iff (!rst_n) (eng_valid_s0 && visited[eng_slot_s0]) |->
        since_visit[eng_slot_s0] == 4'd7 &&
        (latches_since[eng_slot_s0] == 2'd1 ||
         (latches_since[eng_slot_s0] == 2'd0 && eng_phase == LATCH_PHASE));
  endproperty
  a_slot_each_sample :
  assert property (p_slot_each_sample)
  else $error("engine: slot %0d back in stage 0 off its sample", eng_slot_s0);

  // Slot state read in stage 0 is one of idle, armed and active
  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n) eng_valid_s0 |-> eng_state_s0 inside {CH_IDLE, CH_ARMED, CH_ACTIVE})
  else $error("engine: slot %0d read with state %b", eng_slot_s0, eng_state_s0);

  // Every active slot issues one code generator operation per sample, two
  // cycles after its stage 0 read, and no other slot does
  property p_op_per_read;
    @(posedge clk) disable iff (!rst_n) (eng_valid_s0 && eng_active_s0) |-> ##2 (cg_op_valid && cg_op_slot == $past(
        eng_slot_s0, 2
    ));
  endproperty
  a_op_per_read :
  assert property (p_op_per_read)
  else $error("engine: active slot without its code generator operation");

  property p_op_only_active;
    @(posedge clk) disable iff (!rst_n) cg_op_valid |-> $past(
        eng_valid_s0 && eng_active_s0, 2
    );
  endproperty
  a_op_only_active :
  assert property (p_op_only_active)
  else $error("engine: code generator operation for slot %0d without an active read", cg_op_slot);

  // Every active slot is accumulated exactly once per sample: stage 5 follows
  // stage 0 by five cycles, for the same slot
  property p_once;
    @(posedge clk) disable iff (!rst_n) (eng_valid_s0 && eng_active_s0) |-> ##5 (eng_active_s5 && eng_slot_s5 == $past(
        eng_slot_s0, 5
    ));
  endproperty
  a_once :
  assert property (p_once)
  else $error("engine: an active slot lost its sample in the pipeline");

  property p_no_extra;
    @(posedge clk) disable iff (!rst_n) eng_active_s5 |-> $past(
        eng_valid_s0 && eng_active_s0, 5
    );
  endproperty
  a_no_extra :
  assert property (p_no_extra)
  else $error("engine: an accumulation without a stage 0 read");

  // Pilot blank count, modelled per slot. The count carries from one sample
  // to the next while the slot stays active and its pilot integration runs
  // on, and starts from zero after a pilot dump or when the slot starts.
  logic [20:0] blank_model[8];
  logic blank_carry[8];
  logic visit_valid_q[5];
  logic [2:0] visit_slot_q[5];
  logic [20:0] blank_base_expected;
  logic [20:0] blank_count_expected;

  always_comb begin
    blank_base_expected  = blank_carry[eng_slot_s5] ? blank_model[eng_slot_s5] : 21'd0;
    blank_count_expected = blank_base_expected;
    if (eng_blank_s5 && blank_base_expected != 21'h1FFFFF) begin
      blank_count_expected = blank_base_expected + 21'd1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < 8; s++) blank_carry[s] <= 1'b0;
      for (int d = 0; d < 5; d++) visit_valid_q[d] <= 1'b0;
    end else begin
      visit_valid_q[0] <= eng_valid_s0;
      visit_slot_q[0]  <= eng_slot_s0;
      for (int d = 1; d < 5; d++) begin
        visit_valid_q[d] <= visit_valid_q[d-1];
        visit_slot_q[d]  <= visit_slot_q[d-1];
      end
      if (visit_valid_q[4]) begin
        blank_carry[visit_slot_q[4]] <= eng_active_s5 && !eng_pilot_done_s5;
      end
      if (eng_active_s5) begin
        blank_model[eng_slot_s5] <= blank_count_expected;
      end
    end
  end

  property p_blank_base;
    @(posedge clk) disable iff (!rst_n) eng_active_s5 |-> (eng_blank_base_s5 == blank_base_expected);
  endproperty
  a_blank_base :
  assert property (p_blank_base)
  else
    $error(
        "engine: slot %0d blank count starts from %0d, not %0d",
        eng_slot_s5,
        eng_blank_base_s5,
        blank_base_expected
    );

  property p_blank_counted;
    @(posedge clk) disable iff (!rst_n) eng_active_s5 |-> (eng_blank_count_s5 == blank_count_expected);
  endproperty
  a_blank_counted :
  assert property (p_blank_counted)
  else
    $error(
        "engine: slot %0d blank count %0d, not %0d",
        eng_slot_s5,
        eng_blank_count_s5,
        blank_count_expected
    );

  // The code generator answers for the slot of the operation
  property p_cg_echo;
    @(posedge clk) disable iff (!rst_n) eng_active_s4 |-> (cg_out_valid && cg_out_slot == eng_slot_s4);
  endproperty
  a_cg_echo :
  assert property (p_cg_echo)
  else $error("engine: code generator answered slot %0d for %0d", cg_out_slot, eng_slot_s4);

  // Code phase is continuous: the prompt chip moves by exactly the advance,
  // wrapping at the code length, whatever the carrier and code NCOs do
  logic [24:0] code_len[8];
  logic [24:0] last_chip[8];
  logic [1:0] last_advance[8];
  logic seen[8];
  logic [1:0] op_advance_q[2];
  logic [25:0] chip_sum;
  logic [24:0] chip_expected;
  logic op_first_q[2];

  always_comb begin
    chip_sum = {1'b0, last_chip[eng_slot_s4]} + 26'(last_advance[eng_slot_s4]);
    chip_expected = (chip_sum >= {1'b0, code_len[eng_slot_s4]}) ? 25'(chip_sum - {1'b0, code_len[eng_slot_s4]}) :
        chip_sum[24:0];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < 8; s++) seen[s] <= 1'b0;
    end else begin
      op_advance_q[0] <= cg_op_advance;
      op_advance_q[1] <= op_advance_q[0];
      op_first_q[0]   <= cg_op_first;
      op_first_q[1]   <= op_first_q[0];
      if (cg_load_valid) begin
        code_len[cg_load_slot] <= (cg_load_code_len < 25'd2) ? 25'd2 : cg_load_code_len;
        seen[cg_load_slot] <= 1'b0;
      end
      if (eng_active_s4) begin
        if (op_first_q[1]) begin
          assert (cg_chip == 25'd0)
          else $error("engine: slot %0d started at chip %0d", eng_slot_s4, cg_chip);
        end else if (seen[eng_slot_s4]) begin
          assert (cg_chip == chip_expected)
          else
            $error(
                "engine: slot %0d chip %0d after %0d + %0d",
                eng_slot_s4,
                cg_chip,
                last_chip[eng_slot_s4],
                last_advance[eng_slot_s4]
            );
        end
        last_chip[eng_slot_s4] <= cg_chip;
        last_advance[eng_slot_s4] <= op_advance_q[1];
        seen[eng_slot_s4] <= 1'b1;
      end
    end
  end

  // Captures of one epoch: eight writes, slots in order, all from one latched
  // sample. A capture write follows its slot's stage 0 read by five cycles, so
  // the sample it comes from is the latched sample five cycles back.
  logic [ 3:0] capture_count;
  logic [63:0] read_sample_q  [5];
  logic [63:0] capture_sample;
  logic [63:0] epoch_sample_q;

  assign capture_sample = read_sample_q[4];

  always @(posedge clk) begin
    read_sample_q[0] <= eng_proc_sample;
    for (int d = 1; d < 5; d++) read_sample_q[d] <= read_sample_q[d-1];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_count <= 4'd0;
    end else if (eng_cap_wr_valid) begin
      assert (eng_cap_wr_slot == capture_count[2:0])
      else $error("engine: capture of slot %0d out of order", eng_cap_wr_slot);
      if (capture_count == 4'd0) begin
        epoch_sample_q <= capture_sample;
      end else begin
        assert (capture_sample == epoch_sample_q)
        else
          $error(
              "engine: slot %0d captured sample %0d, slot 0 sample %0d",
              eng_cap_wr_slot,
              capture_sample,
              epoch_sample_q
          );
      end
      capture_count <= (capture_count == 4'd7) ? 4'd0 : capture_count + 4'd1;
    end
  end

  property p_capture_one_sample;
    @(posedge clk) disable iff (!rst_n) (eng_valid_s0 && eng_proc_epoch && eng_slot_s0 == 3'd0) |->
        ##5 (eng_cap_wr_valid && eng_cap_wr_slot == 3'd0) ##1 (eng_cap_wr_valid [* 7]);
  endproperty
  a_capture_one_sample :
  assert property (p_capture_one_sample)
  else $error("engine: an epoch's captures are not eight consecutive slots of one sample");

  // Shadow contexts apply only on pilot dump samples
  property p_apply_at_dump;
    @(posedge clk) disable iff (!rst_n) (eng_commit_apply_s0 || eng_restart_apply_s0 || eng_stage_apply_s0) |->
        eng_pilot_dump_s0;
  endproperty
  a_apply_at_dump :
  assert property (p_apply_at_dump)
  else $error("engine: context or stage apply off a dump sample");

  // A start finds its slot's code ready
  property p_ready_at_start;
    @(posedge clk) disable iff (!rst_n) (eng_valid_s0 && eng_start_s0) |-> cg_ready[eng_slot_s0];
  endproperty
  a_ready_at_start :
  assert property (p_ready_at_start)
  else $error("engine: slot %0d started before its code was ready", eng_slot_s0);

  // The loop reads a mailbox long before the next dump of its slot
  a_no_overrun :
  assert property (@(posedge clk) disable iff (!rst_n) !eng_mbox_overrun)
  else $error("engine: a dump overwrote an unread mailbox");

  // The host serializes its accesses, so they never meet a command's shadow reads
  a_host_serial :
  assert property (@(posedge clk) disable iff (!rst_n) (ctx_wr_valid || ctx_rd_valid) |-> (eng_cmd_state == 3'd0))
  else $error("engine: shadow access during a command");

  // Codeless tap: every slot of every latched sample, five cycles after its
  // stage 0 read, so slot s comes in phase s
  property p_tap_per_read;
    @(posedge clk) disable iff (!rst_n) eng_valid_s0 |-> ##5 (eng_tap_valid && eng_tap_slot == $past(
        eng_slot_s0, 5
    ));
  endproperty
  a_tap_per_read :
  assert property (p_tap_per_read)
  else $error("engine: slot read without its tap");

  a_tap_only_read :
  assert property (@(posedge clk) disable iff (!rst_n) eng_tap_valid |-> $past(eng_valid_s0, 5))
  else $error("engine: tap of slot %0d without a stage 0 read", eng_tap_slot);

  a_tap_phase :
  assert property (@(posedge clk) disable iff (!rst_n) eng_tap_valid |-> eng_tap_slot == eng_phase)
  else $error("engine: tap of slot %0d in phase %0d", eng_tap_slot, eng_phase);

  // A slot that is not active shows only state and generation, and an active
  // slot begins an epoch at chip 0 or 1, since one sample advances at most two chips
  wire tap_active = (eng_tap_data[TAP_STATE_LSB+:CH_STATE_W] == CH_ACTIVE);

  a_tap_inactive_zero :
  assert property (@(posedge clk) disable iff (!rst_n) (eng_tap_valid && !tap_active) |->
      (eng_tap_data[TAP_STATE_LSB-1:0] == '0) && (eng_tap_data[TAP_W-1:TAP_INPUT_LSB] == '0))
  else $error("engine: tap of inactive slot %0d carries NCO fields", eng_tap_slot);

  a_tap_epoch_chip :
  assert property (@(posedge clk) disable iff (!rst_n)
      (eng_tap_valid && tap_active && eng_tap_data[TAP_EPOCH_LSB]) |-> (eng_tap_data[TAP_CHIP_LSB+:CHIP_W] < 25'd2))
  else
    $error(
        "engine: slot %0d begins an epoch at chip %0d",
        eng_tap_slot,
        eng_tap_data[TAP_CHIP_LSB+:CHIP_W]
    );

  // A spacing event comes with a posted pilot dump that is not the first
  a_spacing_posted :
  assert property (@(posedge clk) disable iff (!rst_n) eng_spacing |->
      (eng_mbox_wr_valid && eng_mbox_wr_pilot_done && !eng_mbox_wr_first))
  else $error("engine: spacing event without a counted pilot dump");

  // A dump record is posted only for an active stage 5, two cycles earlier, so
  // the blank count of an inactive slot's sample never reaches the mailbox
  a_post_active :
  assert property (@(posedge clk) disable iff (!rst_n) eng_mbox_wr_valid |-> $past(
      eng_active_s5, 2
  ))
  else $error("engine: dump record posted without an active stage 5");

  // Inputs: the select is {CFG[21], CFG[1:0]}, and no active slot ever selects
  // an input that the build does not have
  wire [INPUT_SEL_W-1:0] slot_cfg_input = {
    eng_cfg_s0[CFG_INPUT_HI], eng_cfg_s0[CFG_INPUT_LSB+:INPUT_SEL_W-1]
  };
  wire [INPUT_SEL_W-1:0] shadow_cfg_input = {
    eng_shadow_cfg[CFG_INPUT_HI], eng_shadow_cfg[CFG_INPUT_LSB+:INPUT_SEL_W-1]
  };
  wire [INPUT_SEL_W-1:0] tap_input = eng_tap_data[TAP_INPUT_LSB+:INPUT_SEL_W];

  a_input_select :
  assert property (@(posedge clk) disable iff (!rst_n) (eng_valid_s0 && eng_active_s0) |->
      eng_input_s0 == slot_cfg_input)
  else $error("engine: slot %0d selects another input than its CFG", $sampled(eng_slot_s0));

  a_active_input_present :
  assert property (@(posedge clk) disable iff (!rst_n) (eng_valid_s0 && eng_active_s0) |->
      int'(eng_input_s0) < NUM_INPUTS)
  else $error("engine: active slot %0d on an absent input", $sampled(eng_slot_s0));

  a_tap_input_present :
  assert property (@(posedge clk) disable iff (!rst_n) (eng_tap_valid && tap_active) |->
      int'(tap_input) < NUM_INPUTS)
  else $error("engine: tap of slot %0d names an absent input", $sampled(eng_tap_slot));

  // START, COMMIT and RESTART on an absent input are refused and leave the
  // hold register empty, the only path from a command into the slots
  localparam logic [2:0] CS_DECIDE = 3'd6;
  wire cmd_reads_shadow = (eng_cmd_kind == CMD_START) || (eng_cmd_kind == CMD_COMMIT) ||
      (eng_cmd_kind == CMD_RESTART);
  wire cmd_absent_decide = (eng_cmd_state == CS_DECIDE) && cmd_reads_shadow &&
      (int'(shadow_cfg_input) >= NUM_INPUTS);

  a_absent_input_refused :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_absent_decide |=>
      (eng_cmd_done && eng_cmd_refused && !eng_hold_valid))
  else $error("engine: a command on an absent input was not refused");

  // Cover points
  c_absent_refused :
  cover property (@(posedge clk) cmd_absent_decide);
  c_commit_apply :
  cover property (@(posedge clk) eng_commit_apply_s0);
  c_restart_apply :
  cover property (@(posedge clk) eng_restart_apply_s0);
  c_stage_apply :
  cover property (@(posedge clk) eng_stage_apply_s0);
  c_two_chip_advance :
  cover property (@(posedge clk) cg_op_valid && cg_op_advance == 2'd2);
  c_epoch_capture :
  cover property (@(posedge clk) eng_cap_wr_valid && eng_cap_wr_slot == 3'd7);
  c_spacing :
  cover property (@(posedge clk) eng_spacing);
  c_tap_epoch :
  cover property (@(posedge clk) eng_tap_valid && tap_active && eng_tap_data[TAP_EPOCH_LSB]);

endmodule
