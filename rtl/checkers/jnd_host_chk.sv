// Checker bound into jnd_host: the unit register bus, the handoff load port and
// the context port that host accesses share with handoff loads
module jnd_host_chk #(
    parameter int NUM_INPUTS = 6,
    parameter int NUM_ENGINES = 8,
    parameter logic [3:0] UNIT_PRESENT = 4'd0
) (
    input logic         clk,
    input logic         rst_n,
    // Access service
    input logic         acc_start,
    input logic         acc_done,
    input logic         acc_error,
    input logic [ 15:0] acc_addr,
    input logic [  3:0] acc_wstrb,
    // Conditioning
    input logic [  5:0] host_cond_ctrl_wr,
    // Unit register bus
    input logic         unit_req_valid,
    input logic [  1:0] unit_req_sel,
    input logic         unit_req_write,
    input logic         unit_rsp_valid,
    // Handoff port
    input logic         acq_ho_valid,
    input logic [  5:0] acq_ho_ch,
    input logic [767:0] acq_ho_words,
    input logic         host_ho_done,
    input logic [  1:0] host_ho_result,
    // Context port
    input logic         ctx_wr_valid,
    input logic         ctx_rd_valid,
    input logic         cmd_valid,
    input logic         eng_ctx_wr_refused,
    input logic         ctx_grant_host,
    input logic         ctx_grant_ho,
    input logic         ctx_busy_q,
    input logic         ctx_loading,
    input logic         ctx_owner_host_q,
    input logic [  1:0] ctx_op_q,
    input logic         ctx_answer,
    input logic [  5:0] ctx_ho_ch_q,
    input logic [  1:0] seq_ctx_op,
    input logic [  5:0] seq_ctx_ch,
    // Loop events
    input logic         loop_lock_loss,
    input logic [  5:0] loop_lock_loss_ch,
    input logic         loop_dd_fallback,
    input logic [  5:0] loop_dd_fallback_ch,
    input logic [ 31:0] ev_lock_loss_count,
    input logic [  5:0] ev_lock_loss_channel,
    input logic [ 31:0] ev_dd_fallback_count,
    input logic [  5:0] ev_dd_fallback_channel,
    input logic [ 31:0] ev_int_status
);

  `include "jnd_defs.vh"
  `include "jnd_regs.vh"

  // Service of one access from its start to its answer: the execute cycle and
  // 256 cycles of waiting at most
  localparam int SERVICE_MAX = 258;
  // A load from the rise of acq_ho_valid to its decision
  localparam int HO_LOAD_MAX = 290;
  localparam int CH_LIMIT = 8 * NUM_ENGINES;
  localparam logic [1:0] OP_READ = 2'd1;
  localparam logic [1:0] OP_COMMAND = 2'd2;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Access service
  int   service_age;
  logic in_service;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_service  <= 1'b0;
      service_age <= 0;
    end else begin
      if (acc_start) begin
        in_service  <= 1'b1;
        service_age <= 1;
      end else if (acc_done) begin
        in_service <= 1'b0;
      end else if (in_service) begin
        service_age <= service_age + 1;
      end
    end
  end

  a_service_bound :
  assert property (in_service |-> service_age <= SERVICE_MAX)
  else $error("jnd_host %m: access not answered within %0d cycles of its start", SERVICE_MAX);

  // Unit register bus
  logic unit_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) unit_open <= 1'b0;
    else if (unit_req_valid) unit_open <= 1'b1;
    else if (unit_rsp_valid || acc_done) unit_open <= 1'b0;
  end

  a_unit_present :
  assert property (unit_req_valid |-> UNIT_PRESENT[unit_req_sel])
  else $error("jnd_host %m: request to the absent unit window %0d", unit_req_sel);

  a_unit_full_write :
  assert property (unit_req_valid && unit_req_write |-> acc_wstrb == 4'hF)
  else $error("jnd_host %m: partial write sent to a unit");

  a_unit_one_request :
  assert property (unit_req_valid |-> !unit_open)
  else $error("jnd_host %m: unit request while one is outstanding");

  a_unit_answer_requested :
  assert property (unit_rsp_valid |-> unit_open)
  else $error("jnd_host %m: unit answer without a request");

  a_unit_answer_in_time :
  assert property (unit_req_valid |-> ##[1:UNIT_RSP_MAX] unit_rsp_valid)
  else $error("jnd_host %m: unit did not answer within %0d cycles", UNIT_RSP_MAX);

  // Handoff port
  int load_age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) load_age <= 0;
    else if (host_ho_done || !acq_ho_valid) load_age <= 0;
    else load_age <= load_age + 1;
  end

  a_ho_held :
  assert property (acq_ho_valid && !host_ho_done |=> acq_ho_valid && $stable(
      acq_ho_ch
  ) && $stable(
      acq_ho_words
  ))
  else $error("jnd_host %m: handoff request dropped or changed before its decision");

  a_ho_done_requested :
  assert property (host_ho_done |-> acq_ho_valid)
  else $error("jnd_host %m: handoff decision without a request");

  a_ho_result_code :
  assert property (host_ho_done |-> host_ho_result inside {HO_STARTED, HO_BUSY, HO_REFUSED})
  else $error("jnd_host %m: handoff result %0d", host_ho_result);

  a_ho_absent_refused :
  assert property (host_ho_done && int'(acq_ho_ch) >= CH_LIMIT |-> host_ho_result == HO_REFUSED)
  else $error("jnd_host %m: handoff to channel %0d beyond the build not refused", acq_ho_ch);

  a_ho_load_bound :
  assert property (load_age < HO_LOAD_MAX)
  else $error("jnd_host %m: handoff not decided within %0d cycles", HO_LOAD_MAX);

  a_ho_write_accepted :
  assert property (ctx_answer && !ctx_owner_host_q && ctx_op_q == 2'd0 |-> !eng_ctx_wr_refused)
  else $error("jnd_host %m: the engine refused a shadow write of a handoff load");

  // Context port: one operation at a time, and no host write or command to a
  // loading channel, nor a host command during a load
  a_port_one_request :
  assert property ($onehot0({ctx_wr_valid, ctx_rd_valid, cmd_valid}))
  else $error("jnd_host %m: two context port requests in one cycle");

  a_port_request_granted :
  assert property (ctx_wr_valid || ctx_rd_valid || cmd_valid |-> $past(
      ctx_grant_host || ctx_grant_ho
  ))
  else $error("jnd_host %m: context port request without a grant");

  a_port_free_at_grant :
  assert property (ctx_grant_host || ctx_grant_ho |-> !ctx_busy_q)
  else $error("jnd_host %m: context port granted with an operation in flight");

  a_port_one_grant :
  assert property (!(ctx_grant_host && ctx_grant_ho))
  else $error("jnd_host %m: context port granted twice in one cycle");

  // A grant in the cycle of the answer would leave an operation that no access waits for
  a_grant_not_answered :
  assert property (!(ctx_grant_host && acc_done))
  else $error("jnd_host %m: context port granted to an access answered in the same cycle");

  a_load_protected :
  assert property (ctx_grant_host && ctx_loading |-> seq_ctx_op == OP_READ || seq_ctx_ch != ctx_ho_ch_q)
  else $error("jnd_host %m: host write or command reached the loading channel %0d", ctx_ho_ch_q);

  a_load_no_host_command :
  assert property (ctx_grant_host && ctx_loading |-> seq_ctx_op != OP_COMMAND)
  else $error("jnd_host %m: host command granted during a load");

  // Loop events
  logic [1:0] reset_age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_age <= 2'b00;
    else reset_age <= {reset_age[0], 1'b1};
  end

  function automatic logic [31:0] count_after(logic [31:0] count, logic event_seen);
    return (count == 32'hFFFF_FFFF) ? count : count + 32'(event_seen);
  endfunction

  // A pulse is registered before its counter adds it, so the count of a
  // cycle follows from the pulse two cycles earlier
  a_lock_loss_count :
  assert property (reset_age[1] |-> ev_lock_loss_count == count_after(
      $past(ev_lock_loss_count), $past(loop_lock_loss, 2)
  ))
  else $error("jnd_host %m: LOCK_LOSS_COUNT %0d does not follow its events", ev_lock_loss_count);

  a_dd_fallback_count :
  assert property (reset_age[1] |-> ev_dd_fallback_count == count_after(
      $past(ev_dd_fallback_count), $past(loop_dd_fallback, 2)
  ))
  else
    $error("jnd_host %m: DD_FALLBACK_COUNT %0d does not follow its events", ev_dd_fallback_count);

  a_lock_loss_channel :
  assert property (loop_lock_loss |=> ev_lock_loss_channel == $past(loop_lock_loss_ch))
  else $error("jnd_host %m: LOCK_LOSS_CHANNEL missed channel %0d", $past(loop_lock_loss_ch));

  a_dd_fallback_channel :
  assert property (loop_dd_fallback |=> ev_dd_fallback_channel == $past(loop_dd_fallback_ch))
  else $error("jnd_host %m: DD_FALLBACK_CHANNEL missed channel %0d", $past(loop_dd_fallback_ch));

  a_loop_event_status :
  assert property (loop_lock_loss || loop_dd_fallback |=> (!$past(
      loop_lock_loss
  ) || ev_int_status[INT_LOCK_LOSS]) && (!$past(
      loop_dd_fallback
  ) || ev_int_status[INT_DD_FALLBACK]))
  else $error("jnd_host %m: loop event without its INT_STATUS bit");

  c_loop_events_together :
  cover property (loop_lock_loss && loop_dd_fallback);

  c_ho_started :
  cover property (host_ho_done && host_ho_result == HO_STARTED);
  c_ho_busy :
  cover property (host_ho_done && host_ho_result == HO_BUSY);
  c_ho_refused :
  cover property (host_ho_done && host_ho_result == HO_REFUSED);
  c_host_read_in_load :
  cover property (ctx_grant_host && ctx_loading);

  // Conditioning blocks exist for present inputs only: the blocks of absent
  // inputs answer SLVERR and never write a control register
  localparam logic [MAX_INPUTS-1:0] ABSENT_INPUTS = ~MAX_INPUTS'((1 << NUM_INPUTS) - 1);
  wire cond_page = (acc_addr[15:9] == COND_BASE[15:9]);
  wire [INPUT_SEL_W-1:0] cond_input = acc_addr[8:6];

  a_cond_absent_error :
  assert property (@(posedge clk) disable iff (!rst_n)
      (acc_done && cond_page && int'(cond_input) >= NUM_INPUTS) |-> acc_error)
  else $error("host: access to 0x%04h, an absent input's block, answered OKAY", acc_addr);

  a_cond_absent_write :
  assert property (@(posedge clk) disable iff (!rst_n) (host_cond_ctrl_wr & ABSENT_INPUTS) == '0)
  else $error("host: control write to an absent input, 0x%02h", host_cond_ctrl_wr);

  c_cond_absent :
  cover property (@(posedge clk) acc_done && cond_page && int'(cond_input) >= NUM_INPUTS);

endmodule
