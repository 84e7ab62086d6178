// Checker bound into jnd_codeless
module jnd_codeless_chk #(
    parameter int NUM_INPUTS = 6
) (
    input logic         clk,
    input logic         rst_n,
    input logic [ 31:0] tb_sample_count,
    input logic         unit_req_valid,
    input logic [  1:0] unit_req_sel,
    input logic         mon_rsp_valid,
    input logic         mon_sym_valid,
    input logic [127:0] mon_sym_data,
    input logic         mon_sym_first,
    input logic         mon_sym_ready,
    input logic         dma_mon_drop,
    input logic [ 31:0] mon_drop_count,
    input logic         mon_ev_alarm,
    input logic         mon_tap_snapshot,
    input logic         mon_tap_pick,
    input logic         mon_running,
    input logic         mon_break_event,
    input logic         bank_dump_done,
    input logic         loop_busy,
    input logic         loop_done,
    input logic         rec_busy,
    input logic         mon_upd_valid,
    input logic [ 31:0] mon_upd_apply,
    input logic         mon_rsp_err,
    input logic         mon_run_write,
    input logic [ 31:0] mon_reg_aid,
    input logic         aid_refused,
    input logic [ 31:0] refused_count,
    input logic [  2:0] mon_step,
    input logic         mon_sample_used,
    input logic [  2:0] mon_input
);

  `include "jnd_defs.vh"
  `include "jnd_regs.vh"

  localparam int LOOP_BOUND = 1500;

  wire [7:0] entry_type = mon_sym_data[MON_TYPE_LSB+:8];
  wire [7:0] entry_index = mon_sym_data[MON_INDEX_LSB+:8];
  wire [7:0] entry_seq = mon_sym_data[64+MON_SEQ_LSB+:8];
  wire entry_taken = mon_sym_valid && mon_sym_ready;

  // Unit register bus: every request of the window answered two cycles later
  a_rsp_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      unit_req_valid && (unit_req_sel == 2'd3) |-> ##2 mon_rsp_valid)
  else $error("jnd_codeless %m: request not answered two cycles later");

  a_rsp_requested :
  assert property (@(posedge clk) disable iff (!rst_n) mon_rsp_valid |-> $past(
      unit_req_valid && (unit_req_sel == 2'd3), 2
  ))
  else $error("jnd_codeless %m: answer without a request");

  // Record entries: typed, held while waiting, in index order, one record at a time
  a_entry_type :
  assert property (@(posedge clk) disable iff (!rst_n) mon_sym_valid |-> entry_type == REC_TYPE_MONITOR)
  else $error("jnd_codeless %m: entry of type %02h", entry_type);

  a_entry_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      mon_sym_valid && !mon_sym_ready |=> mon_sym_valid && $stable(
      mon_sym_data
  ))
  else $error("jnd_codeless %m: entry dropped or changed while waiting");

  a_entry_index :
  assert property (@(posedge clk) disable iff (!rst_n) mon_sym_valid |-> int'(entry_index) < MON_ENTRIES)
  else $error("jnd_codeless %m: entry index %0d", entry_index);

  a_entry_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      entry_taken && (int'(entry_index) < MON_ENTRIES - 1) |=>
      mon_sym_valid && (entry_index == $past(
      entry_index
  ) + 8'd1) && (entry_seq == $past(
      entry_seq
  )))
  else $error("jnd_codeless %m: entry after index %0d missing or out of order", $past(entry_index));

  a_record_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      entry_taken && (int'(entry_index) == MON_ENTRIES - 1) |=> !mon_sym_valid || (entry_index == 8'd0))
  else $error("jnd_codeless %m: record does not start with entry 0");

  // Records dropped whole: entry 0 is marked as the first, a refusal only
  // follows the cycle that took an entry 0, and the count follows the refusals
  a_entry_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      mon_sym_valid |-> mon_sym_first == (entry_index == 8'd0))
  else $error("jnd_codeless %m: first-entry mark %0d on entry %0d", mon_sym_first, entry_index);

  a_drop_entry0 :
  assert property (@(posedge clk) disable iff (!rst_n) dma_mon_drop |-> $past(
      entry_taken && (entry_index == 8'd0)
  ))
  else $error("jnd_codeless %m: record refused without an entry 0 taken");

  a_drop_count :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 mon_drop_count == $past(
      mon_drop_count
  ) + (($past(
      dma_mon_drop
  ) && ($past(
      mon_drop_count
  ) != 32'hFFFF_FFFF)) ? 32'd1 : 32'd0))
  else $error("jnd_codeless %m: drop count %0d does not follow the refusals", mon_drop_count);

  a_alarm_entry0 :
  assert property (@(posedge clk) disable iff (!rst_n) mon_ev_alarm |-> $past(
      entry_taken && (entry_index == 8'd0)
  ))
  else $error("jnd_codeless %m: alarm not after an entry 0");

  // One tap of the aiding channel in every sample that a run keeps, starts
  // or breaks on, checked once the sample is decided (three cycles after its
  // snapshot). A tap picked in the snapshot cycle belongs to the next sample.
  // The sample on which a write abandons the run is picked from the new
  // channel and is not checked.
  int picks;
  int sample_picks;
  logic [2:0] snapshot_age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      picks        <= 0;
      sample_picks <= 0;
      snapshot_age <= 3'd0;
    end else begin
      snapshot_age <= {snapshot_age[1:0], mon_tap_snapshot};
      if (mon_tap_snapshot) begin
        picks        <= mon_tap_pick ? 1 : 0;
        sample_picks <= picks;
      end else if (mon_tap_pick) begin
        picks <= picks + 1;
      end
    end
  end

  a_tap_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      snapshot_age[2] && (mon_running || mon_break_event) |-> sample_picks == 1)
  else
    $error("jnd_codeless %m: %0d taps of the aiding channel in one sample of a run", sample_picks);

  // Inputs: the register never holds an absent input of its own, a refused
  // write changes nothing and is counted, and no sample that a run keeps or
  // starts on comes from an absent input
  wire [2:0] aid_input = mon_reg_aid[MON_AID_INPUT_LSB+:3];

  a_aid_present :
  assert property (@(posedge clk) disable iff (!rst_n)
      mon_reg_aid[MON_AID_OWN_INPUT] |-> int'(aid_input) < NUM_INPUTS)
  else $error("jnd_codeless %m: MON_AID holds absent input %0d", aid_input);

  a_aid_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      aid_refused |=> mon_rsp_valid && mon_rsp_err && $stable(
      mon_reg_aid
  ) && !mon_run_write)
  else $error("jnd_codeless %m: refused MON_AID write answered or applied");

  a_refused_count :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 refused_count == $past(
      refused_count
  ) + (($past(
      aid_refused
  ) && ($past(
      refused_count
  ) != 32'hFFFF_FFFF)) ? 32'd1 : 32'd0))
  else $error("jnd_codeless %m: refused count %0d does not follow the refusals", refused_count);

  // The sample decided in step 2 was taken at the snapshot two cycles before
  a_sample_present :
  assert property (@(posedge clk) disable iff (!rst_n)
      mon_step == 3'd2 && mon_sample_used |-> int'($past(
      mon_input, 2
  )) < NUM_INPUTS)
  else $error("jnd_codeless %m: run sample from absent input %0d", $past(mon_input, 2));

  // One loop update per integration, finished within its bound
  int update_age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_age <= 0;
    end else if (bank_dump_done) begin
      update_age <= 1;
    end else if (update_age != 0 && !loop_done) begin
      update_age <= update_age + 1;
    end else begin
      update_age <= 0;
    end
  end

  a_update_free :
  assert property (@(posedge clk) disable iff (!rst_n) bank_dump_done |-> !loop_busy && !rec_busy)
  else $error("jnd_codeless %m: integration ended while the last update or record is in progress");

  a_update_once :
  assert property (@(posedge clk) disable iff (!rst_n) loop_done |-> update_age != 0)
  else $error("jnd_codeless %m: loop update without an integration end");

  a_update_bound :
  assert property (@(posedge clk) disable iff (!rst_n) update_age <= LOOP_BOUND)
  else $error("jnd_codeless %m: loop update takes more than %0d cycles", LOOP_BOUND);

  a_update_with_done :
  assert property (@(posedge clk) disable iff (!rst_n) mon_upd_valid == loop_done)
  else $error("jnd_codeless %m: update and loop done apart");

  a_update_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) mon_upd_valid |-> $signed(
      mon_upd_apply - tb_sample_count
  ) > 2)
  else $error("jnd_codeless %m: update for sample %0d is too late", mon_upd_apply);

endmodule
