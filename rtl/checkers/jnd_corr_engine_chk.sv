// Bound checker of jnd_corr_engine
module jnd_corr_engine_chk (
    input logic clk,
    input logic rst_n,
    input logic [2:0] eng_phase,
    input logic proc_valid,
    input logic proc_epoch,
    input logic [63:0] proc_sample,
    input logic [2:0] rd_slot,
    input logic [1:0] rd_state,
    input logic s0_active,
    input logic s0_start,
    input logic s0_pilot_dump,
    input logic r_commit_apply,
    input logic r_restart_apply,
    input logic r_stage_apply,
    input logic cg_op_valid,
    input logic [2:0] cg_op_slot,
    input logic cg_op_first,
    input logic [1:0] cg_op_advance,
    input logic cg_out_valid,
    input logic [2:0] cg_out_slot,
    input logic [24:0] cg_chip,
    input logic s4_active,
    input logic [2:0] s4_slot,
    input logic s5_active,
    input logic [2:0] s5_slot,
    input logic s5_blank,
    input logic s5_pilot_done,
    input logic [20:0] s5_blank_count,
    input logic [20:0] s5_blank_base,
    input logic cap_wr_valid,
    input logic [2:0] cap_wr_slot,
    input logic cg_load_valid,
    input logic [2:0] cg_load_slot,
    input logic [24:0] cg_load_code_len,
    input logic [7:0] cg_ready,
    input logic eng_mbox_overrun,
    input logic ctx_wr_valid,
    input logic ctx_rd_valid,
    input logic [2:0] cmd_state
);

  // Slot rotation: one slot per cycle, slot 0 in phase 3
  property p_rotation;
    @(posedge clk) disable iff (!rst_n) proc_valid |-> (rd_slot == 3'(eng_phase - 3'd3));
  endproperty
  a_rotation :
  assert property (p_rotation)
  else $error("engine: slot %0d read in phase %0d", rd_slot, eng_phase);

  // Every active slot is accumulated exactly once per sample: stage 5 follows
  // stage 0 by five cycles, for the same slot
  property p_once;
    @(posedge clk) disable iff (!rst_n) (proc_valid && s0_active) |-> ##5 (s5_active && s5_slot == $past(
        rd_slot, 5
    ));
  endproperty
  a_once :
  assert property (p_once)
  else $error("engine: an active slot lost its sample in the pipeline");

  property p_no_extra;
    @(posedge clk) disable iff (!rst_n) s5_active |-> $past(
        proc_valid && s0_active, 5
    );
  endproperty
  a_no_extra :
  assert property (p_no_extra)
  else $error("engine: an accumulation without a stage 0 read");

  // A blanked sample is counted in the integration it enters
  property p_blank_counted;
    @(posedge clk) disable iff (!rst_n) (s5_active && s5_blank && (s5_blank_base != 21'h1FFFFF)) |->
        (s5_blank_count == s5_blank_base + 21'd1);
  endproperty
  a_blank_counted :
  assert property (p_blank_counted)
  else $error("engine: blanked sample not counted");

  // The code generator answers for the slot of the operation
  property p_cg_echo;
    @(posedge clk) disable iff (!rst_n) s4_active |-> (cg_out_valid && cg_out_slot == s4_slot);
  endproperty
  a_cg_echo :
  assert property (p_cg_echo)
  else $error("engine: code generator answered slot %0d for %0d", cg_out_slot, s4_slot);

  // Code phase is continuous: the prompt chip moves by exactly the advance,
  // wrapping at the code length, whatever the carrier and code NCOs do
  logic [24:0] code_len[8];
  logic [24:0] last_chip[8];
  logic [1:0] last_advance[8];
  logic seen[8];
  logic [1:0] op_advance_q[2];
  logic [25:0] chip_expected;
  logic op_first_q[2];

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
      if (s4_active) begin
        if (op_first_q[1]) begin
          assert (cg_chip == 25'd0)
          else $error("engine: slot %0d started at chip %0d", s4_slot, cg_chip);
        end else if (seen[s4_slot]) begin
          chip_expected = {1'b0, last_chip[s4_slot]} + 26'(last_advance[s4_slot]);
          if (chip_expected >= {1'b0, code_len[s4_slot]})
            chip_expected = chip_expected - code_len[s4_slot];
          assert (cg_chip == chip_expected[24:0])
          else
            $error(
                "engine: slot %0d chip %0d after %0d + %0d",
                s4_slot,
                cg_chip,
                last_chip[s4_slot],
                last_advance[s4_slot]
            );
        end
        last_chip[s4_slot] <= cg_chip;
        last_advance[s4_slot] <= op_advance_q[1];
        seen[s4_slot] <= 1'b1;
      end
    end
  end

  // Captures of one epoch: eight writes, slots in order, all from one latched sample
  logic [ 3:0] capture_count;
  logic [63:0] capture_sample;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_count <= 4'd0;
    end else if (cap_wr_valid) begin
      assert (cap_wr_slot == capture_count[2:0])
      else $error("engine: capture of slot %0d out of order", cap_wr_slot);
      capture_count <= (capture_count == 4'd7) ? 4'd0 : capture_count + 4'd1;
    end
  end

  property p_capture_one_sample;
    @(posedge clk) disable iff (!rst_n) (proc_valid && proc_epoch && rd_slot == 3'd0) |->
        ##5 (cap_wr_valid && cap_wr_slot == 3'd0) ##1 (cap_wr_valid [* 7]);
  endproperty
  a_capture_one_sample :
  assert property (p_capture_one_sample)
  else $error("engine: an epoch's captures are not eight consecutive slots of one sample");

  // Shadow contexts apply only on pilot dump samples
  property p_apply_at_dump;
    @(posedge clk) disable iff (!rst_n) (r_commit_apply || r_restart_apply || r_stage_apply) |->
        s0_pilot_dump;
  endproperty
  a_apply_at_dump :
  assert property (p_apply_at_dump)
  else $error("engine: context or stage apply off a dump sample");

  // A start finds its slot's code ready
  property p_ready_at_start;
    @(posedge clk) disable iff (!rst_n) (proc_valid && s0_start) |-> cg_ready[rd_slot];
  endproperty
  a_ready_at_start :
  assert property (p_ready_at_start)
  else $error("engine: slot %0d started before its code was ready", rd_slot);

  // The loop reads a mailbox long before the next dump of its slot
  a_no_overrun :
  assert property (@(posedge clk) disable iff (!rst_n) !eng_mbox_overrun)
  else $error("engine: a dump overwrote an unread mailbox");

  // The host serializes its accesses, so they never meet a command's shadow reads
  a_host_serial :
  assert property (@(posedge clk) disable iff (!rst_n) (ctx_wr_valid || ctx_rd_valid) |-> (cmd_state == 3'd0))
  else $error("engine: shadow access during a command");

  // Cover points
  c_commit_apply :
  cover property (@(posedge clk) r_commit_apply);
  c_restart_apply :
  cover property (@(posedge clk) r_restart_apply);
  c_stage_apply :
  cover property (@(posedge clk) r_stage_apply);
  c_two_chip_advance :
  cover property (@(posedge clk) cg_op_valid && cg_op_advance == 2'd2);
  c_epoch_capture :
  cover property (@(posedge clk) cap_wr_valid && cap_wr_slot == 3'd7);

endmodule
