// Checker bound into jnd_acq: the request FIFO and the flushed requests, the
// unit bus answers, the memory-code port, the handoff handshake, the result
// push and the one-port RAM schedules inside the engine.
module jnd_acq_chk #(
    parameter int NUM_INPUTS = 6
) (
    input logic         clk,
    input logic         rst_n,
    // Unit bus
    input logic         unit_req_valid,
    input logic [  1:0] unit_req_sel,
    input logic         acq_rsp_valid,
    input logic         acq_rsp_err,
    input logic [ 31:0] acq_rsp_rdata,
    // Request FIFO
    input logic [  2:0] regs_fifo_level,
    input logic         fifo_write,
    input logic         ctl_fifo_pop,
    input logic         ctl_busy,
    input logic [ 31:0] push_ho_ctrl,
    input logic [  2:0] push_input,
    input logic         push_done,
    input logic         push_ok,
    input logic [  2:0] req_input,
    input logic         snap_busy,
    // Abort
    input logic         ctl_abort_held,
    input logic         ctl_abort_now,
    input logic         ctl_rec_push,
    // Template writes
    input logic         tpl_host_write,
    input logic         tpl_write,
    input logic [  5:0] tpl_addr,
    // Flushed requests
    input logic         regs_flush,
    input logic [  3:0] flushed_count,
    input logic         ctl_flushed_take,
    // Memory-code port
    input logic         acq_mc_req_valid,
    input logic [ 11:0] acq_mc_req_addr,
    input logic         acq_mc_req_ready,
    input logic         acq_mc_rsp_valid,
    // Handoff unit
    input logic         ctl_ho_go,
    input logic         ctl_ho_abort,
    input logic         ho_abort_seen,
    input logic         ho_finish,
    input logic         ho_done,
    input logic [  2:0] ho_status,
    // Handoff load port
    input logic         acq_ho_valid,
    input logic [  5:0] acq_ho_ch,
    input logic [767:0] acq_ho_words,
    input logic         host_ho_done,
    // Result push
    input logic         acq_valid,
    input logic [255:0] acq_data,
    // Pipelines and RAM schedules
    input logic         feed_fft_valid,
    input logic         ctl_dif_flush,
    input logic         prod_fft_valid,
    input logic         ctl_dit_flush,
    input logic         snap_start,
    input logic         snap_add,
    input logic         snap_write,
    input logic         feed_rd_valid,
    input logic         cache_write,
    input logic         cache_read,
    input logic         sum_read,
    input logic         sum_write,
    input logic         mag_valid,
    input logic [ 14:0] mag_lag
);

  `include "jnd_defs.vh"

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Request FIFO
  a_fifo_level :
  assert property (int'(regs_fifo_level) <= ACQ_FIFO_DEPTH)
  else $error("acq %m: FIFO level %0d", regs_fifo_level);

  a_fifo_no_overflow :
  assert property (fifo_write |-> int'(regs_fifo_level) < ACQ_FIFO_DEPTH || ctl_fifo_pop)
  else $error("acq %m: push into a full FIFO");

  a_fifo_no_underflow :
  assert property (ctl_fifo_pop |-> regs_fifo_level != 0)
  else $error("acq %m: pop of an empty FIFO");

  // A flush leaves only a push of its own cycle in the FIFO, and moves the
  // other waiting requests but one popped to the flushed count, which falls
  // only by one taken for its record
  int level_next;
  int flushed_next;

  always_comb begin
    level_next = regs_flush ? int'(fifo_write) :
        int'(regs_fifo_level) + int'(fifo_write) - int'(ctl_fifo_pop);
    flushed_next = int'(flushed_count) - int'(ctl_flushed_take) +
        (regs_flush ? int'(regs_fifo_level) - int'(ctl_fifo_pop) : 0);
  end

  a_fifo_level_step :
  assert property (int'(regs_fifo_level) == $past(level_next))
  else $error("acq %m: FIFO level out of step with its pushes, pops and flushes");

  a_flushed_bound :
  assert property (int'(flushed_count) + int'(regs_fifo_level) <= ACQ_FLUSHED_DEPTH)
  else
    $error("acq %m: %0d flushed and %0d waiting, more than %0d", flushed_count, regs_fifo_level,
           ACQ_FLUSHED_DEPTH);

  a_flushed_step :
  assert property (int'(flushed_count) == $past(flushed_next))
  else $error("acq %m: flushed count %0d out of step with flushes and records", flushed_count);

  a_flushed_take :
  assert property (ctl_flushed_take |-> flushed_count != 0 && !ctl_fifo_pop)
  else $error("acq %m: flushed record taken with none waiting");

  a_flushed_first :
  assert property (ctl_fifo_pop |-> flushed_count == 0)
  else $error("acq %m: request popped ahead of %0d flushed ones", flushed_count);

  a_flushed_record :
  assert property (ctl_flushed_take |-> ##4 acq_valid &&
                   acq_data[AREC_STATUS_LSB+:ACQ_STATUS_W] == ACQ_ABORTED &&
                   acq_data[AREC_STAMP_LSB+:AREC_STAMP_W] == 0)
  else $error("acq %m: a flushed request did not get its aborted record");

  // Every accepted push ends in exactly one record, and the records come in
  // the order of the sequence numbers
  int accepted;
  int recorded;
  logic [ACQ_SEQ_W-1:0] record_seq;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted   <= 0;
      recorded   <= 0;
      record_seq <= '0;
    end else begin
      accepted <= accepted + int'(fifo_write);
      recorded <= recorded + int'(acq_valid);
      if (acq_valid) begin
        record_seq <= record_seq + 1'b1;
      end
    end
  end

  a_records_balance :
  assert property (accepted - recorded >= int'(regs_fifo_level) + int'(flushed_count) &&
                   accepted - recorded <= int'(regs_fifo_level) + int'(flushed_count) + 1)
  else
    $error(
        "acq %m: %0d pushes accepted, %0d records, %0d waiting, %0d flushed",
        accepted,
        recorded,
        regs_fifo_level,
        flushed_count
    );

  a_idle_balanced :
  assert property (!ctl_busy && !acq_valid |->
                   accepted - recorded == int'(regs_fifo_level) + int'(flushed_count))
  else $error("acq %m: idle with a request neither waiting, flushed nor recorded");

  a_records_in_order :
  assert property (acq_valid |-> acq_data[AREC_SEQ_LSB+:ACQ_SEQ_W] == record_seq)
  else
    $error("acq %m: record with sequence number %0d, expected %0d",
           acq_data[AREC_SEQ_LSB+:ACQ_SEQ_W], record_seq);

  // A held abort acts in the next cycle at the latest and is never dropped
  a_abort_held_acts :
  assert property (ctl_abort_held && !ctl_abort_now |=> ctl_abort_held && ctl_abort_now)
  else $error("acq %m: held abort dropped or still waiting");

  // The request that an abort acts on gives an aborted record, its only one
  logic abort_due;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_due <= 1'b0;
    end else if (ctl_abort_now) begin
      abort_due <= 1'b1;
    end else if (acq_valid) begin
      abort_due <= 1'b0;
    end
  end

  a_abort_record :
  assert property (acq_valid && abort_due |->
                   acq_data[AREC_STATUS_LSB+:ACQ_STATUS_W] == ACQ_ABORTED)
  else
    $error("acq %m: aborted request recorded with status %0d",
           acq_data[AREC_STATUS_LSB+:ACQ_STATUS_W]);

  a_abort_once :
  assert property (ctl_abort_now |-> !abort_due)
  else $error("acq %m: a second abort acted before the record of the first");

  a_abort_no_handoff :
  assert property (abort_due |-> !ctl_ho_go && !acq_ho_valid)
  else $error("acq %m: request aborted by the control went on to the handoff");

  // Handoff abort. The control passes an abort on to the handoff unit from
  // the go cycle on, while the unit is still idle in that cycle. An abort
  // seen up to the ratio test's result that ends the handoff, or before the
  // load request, must end the request as aborted, and a later one must leave
  // the outcome alone.
  logic ho_open;
  logic ho_abort_due;
  logic ho_rec_due;
  logic ho_rec_aborted;
  logic ho_window;

  assign ho_window = ctl_ho_go || (ho_open && !ho_finish && !acq_ho_valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ho_open        <= 1'b0;
      ho_abort_due   <= 1'b0;
      ho_rec_due     <= 1'b0;
      ho_rec_aborted <= 1'b0;
    end else begin
      if (ctl_ho_go) begin
        ho_open <= 1'b1;
      end else if (ho_finish) begin
        ho_open <= 1'b0;
      end
      if (ctl_ho_abort && ho_window) begin
        ho_abort_due <= 1'b1;
      end else if (ho_done) begin
        ho_abort_due <= 1'b0;
      end
      if (ho_done) begin
        ho_rec_due     <= 1'b1;
        ho_rec_aborted <= ho_abort_due;
      end else if (acq_valid) begin
        ho_rec_due <= 1'b0;
      end
    end
  end

  a_ho_abort_held :
  assert property (ctl_ho_abort && ho_window |=> ho_abort_seen)
  else $error("acq %m: abort passed to the handoff unit before its outcome was not held");

  a_ho_abort_no_load :
  assert property (acq_ho_valid |-> !ho_abort_due)
  else $error("acq %m: load request raised for an aborted handoff");

  a_ho_abort_status :
  assert property (ho_done && ho_abort_due |-> ho_status == ACQ_ABORTED)
  else $error("acq %m: aborted handoff finished with status %0d", ho_status);

  a_ho_abort_only :
  assert property (ho_done && !ho_abort_due |-> ho_status != ACQ_ABORTED)
  else $error("acq %m: handoff finished aborted with no abort before its outcome");

  a_ho_abort_record :
  assert property (acq_valid && ho_rec_due |->
                   (acq_data[AREC_STATUS_LSB+:ACQ_STATUS_W] == ACQ_ABORTED) == ho_rec_aborted)
  else
    $error("acq %m: handoff record with status %0d, abort before the outcome %0d",
           acq_data[AREC_STATUS_LSB+:ACQ_STATUS_W], ho_rec_aborted);

  // Template guard, kept apart from the register block: the handoff template
  // of every waiting request and of the request in progress until its record
  logic [2:0] guard_entry [ACQ_FIFO_DEPTH];
  logic [1:0] guard_rd;
  logic [1:0] guard_wr;
  logic [2:0] guard_running;
  logic [3:0] tpl_guarded;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      guard_rd      <= '0;
      guard_wr      <= '0;
      guard_running <= '0;
    end else begin
      if (fifo_write) begin
        guard_entry[guard_wr] <= {push_ho_ctrl[AHO_EN], push_ho_ctrl[AHO_TEMPLATE_LSB+:2]};
        guard_wr <= guard_wr + 2'd1;
      end
      if (regs_flush) begin
        guard_rd <= guard_wr;
      end else if (ctl_fifo_pop) begin
        guard_rd <= guard_rd + 2'd1;
      end
      if (ctl_fifo_pop) begin
        guard_running <= guard_entry[guard_rd];
      end else if (ctl_rec_push) begin
        guard_running <= '0;
      end
    end
  end

  always_comb begin
    tpl_guarded = '0;
    if (guard_running[2]) tpl_guarded[guard_running[1:0]] = 1'b1;
    for (int slot = 0; slot < ACQ_FIFO_DEPTH; slot++) begin
      if (slot < int'(regs_fifo_level) && guard_entry[2'(guard_rd+slot)][2]) begin
        tpl_guarded[guard_entry[2'(guard_rd+slot)][1:0]] = 1'b1;
      end
    end
  end

  a_tpl_guard_refused :
  assert property (tpl_host_write && tpl_guarded[tpl_addr[5:4]] |->
                   !tpl_write ##1 acq_rsp_valid && acq_rsp_err && $stable(tpl_addr))
  else $error("acq %m: write to guarded template %0d not refused cleanly", tpl_addr[5:4]);

  a_tpl_free_written :
  assert property (tpl_host_write && !tpl_guarded[tpl_addr[5:4]] |-> tpl_write)
  else $error("acq %m: write to template %0d refused with no request naming it", tpl_addr[5:4]);

  // Inputs: a push naming an absent input is refused, so neither the request
  // in progress (from the cycle after its pop to its record), the snapshot
  // nor any record, flushed ones included, names one
  logic pop_d1;
  logic req_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pop_d1   <= 1'b0;
      req_held <= 1'b0;
    end else begin
      pop_d1 <= ctl_fifo_pop;
      if (pop_d1) req_held <= 1'b1;
      else if (ctl_rec_push) req_held <= 1'b0;
    end
  end

  wire [2:0] record_input = {acq_data[AREC_INPUT_HI], acq_data[AREC_INPUT_LSB+:2]};

  a_push_absent :
  assert property (push_done && int'(push_input) >= NUM_INPUTS |-> !push_ok && !fifo_write)
  else $error("acq %m: push of absent input %0d accepted", push_input);

  a_push_absent_err :
  assert property (push_done && int'(push_input) >= NUM_INPUTS |=> acq_rsp_valid && acq_rsp_err)
  else $error("acq %m: push of absent input %0d not answered with an error", $past(push_input));

  a_queued_present :
  assert property (fifo_write |-> int'(push_input) < NUM_INPUTS)
  else $error("acq %m: request of absent input %0d queued", push_input);

  a_req_present :
  assert property (req_held |-> int'(req_input) < NUM_INPUTS)
  else $error("acq %m: request in progress names absent input %0d", req_input);

  a_snap_present :
  assert property (snap_busy |-> int'(req_input) < NUM_INPUTS)
  else $error("acq %m: snapshot of absent input %0d", req_input);

  a_rec_present :
  assert property (acq_valid |-> int'(record_input) < NUM_INPUTS)
  else $error("acq %m: record of absent input %0d", record_input);

  // Unit bus: one answer per request, within the bus bound
  localparam int RSP_MAX = 16;
  int waiting;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting <= 0;
    end else if (unit_req_valid && unit_req_sel == 2'd0) begin
      waiting <= 1;
    end else if (acq_rsp_valid) begin
      waiting <= 0;
    end else if (waiting != 0) begin
      waiting <= waiting + 1;
    end
  end

  a_rsp_asked :
  assert property (acq_rsp_valid |-> waiting != 0)
  else $error("acq %m: answer without a request");

  a_rsp_bound :
  assert property (waiting <= RSP_MAX)
  else $error("acq %m: no answer within %0d cycles", RSP_MAX);

  // Template words never written since reset read as 0, so every answer is known
  a_rsp_known :
  assert property (acq_rsp_valid |-> !$isunknown({acq_rsp_err, acq_rsp_rdata}))
  else $error("acq %m: answer with unknown bits");

  // Memory-code port: the request holds until granted, one fetch at a time
  a_mc_hold :
  assert property (acq_mc_req_valid && !acq_mc_req_ready |=> acq_mc_req_valid &&
                   $stable(acq_mc_req_addr))
  else $error("acq %m: memory-code request dropped or changed before its grant");

  int fetches;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetches <= 0;
    end else begin
      fetches <= fetches + int'(acq_mc_req_valid && acq_mc_req_ready) - int'(acq_mc_rsp_valid);
    end
  end

  a_mc_one_fetch :
  assert property (fetches <= 1 && fetches >= 0)
  else $error("acq %m: %0d memory-code fetches outstanding", fetches);

  // Handoff load port: held with its payload until the host decides
  a_ho_hold :
  assert property (acq_ho_valid && !host_ho_done |=> acq_ho_valid && $stable(acq_ho_ch) &&
                   $stable(acq_ho_words))
  else $error("acq %m: handoff request dropped or changed before the decision");

  a_ho_done_asked :
  assert property (host_ho_done |-> acq_ho_valid)
  else $error("acq %m: handoff decision without a request");

  a_ho_released :
  assert property (host_ho_done |=> !acq_ho_valid)
  else $error("acq %m: handoff request held after its decision");

  a_ho_known :
  assert property (acq_ho_valid |-> !$isunknown({acq_ho_ch, acq_ho_words}))
  else $error("acq %m: handoff request with unknown bits");

  // Result push: one-cycle records of the acquisition type and a known status
  a_rec_pulse :
  assert property (acq_valid |=> !acq_valid)
  else $error("acq %m: records in consecutive cycles");

  a_rec_type :
  assert property (acq_valid |-> acq_data[7:0] == REC_TYPE_ACQ && acq_data[10:8] <= ACQ_INVALID)
  else $error("acq %m: record type %02h status %0d", acq_data[7:0], acq_data[10:8]);

  a_rec_known :
  assert property (acq_valid |-> !$isunknown(acq_data))
  else $error("acq %m: record with unknown bits");

  // Flush steps only between points
  a_dif_flush :
  assert property (ctl_dif_flush |-> !feed_fft_valid)
  else $error("acq %m: forward flush with a point");

  a_dit_flush :
  assert property (ctl_dit_flush |-> !prod_fft_valid)
  else $error("acq %m: inverse flush with a point");

  // The resampler adds to its point sums only after a start since reset,
  // which clears them, so the sums' reset value is never read
  logic snap_started;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) snap_started <= 1'b0;
    else if (snap_start) snap_started <= 1'b1;
  end

  a_sums_after_start :
  assert property (snap_add |-> snap_started)
  else $error("acq %m: sample added to the point sums before any start");

  // A snapshot starts only on an idle resampler, and no request is popped
  // while one is busy. The resampler copies the rate only at the start and
  // reads the other request fields throughout, so they must all hold.
  a_snap_start_idle :
  assert property (snap_start |-> !snap_busy && !snap_add && !snap_write)
  else $error("acq %m: snapshot started while the resampler is busy");

  a_snap_no_pop :
  assert property (snap_busy |-> !ctl_fifo_pop)
  else $error("acq %m: request popped while a snapshot is busy");

  // One-port RAMs: never a read and a write in one cycle
  a_snap_port :
  assert property (!(snap_write && feed_rd_valid))
  else $error("acq %m: snapshot written and read in one cycle");

  a_cache_port :
  assert property (!(cache_write && cache_read))
  else $error("acq %m: cache written and read in one cycle");

  a_sum_port :
  assert property (!(sum_read && sum_write))
  else $error("acq %m: surface buffer read and written in one cycle");

  // The read and write parities of the surface buffer rely on lags arriving
  // one per cycle through the first half of every frame
  a_mag_contiguous :
  assert property (mag_valid && mag_lag != 0 |-> $past(
      mag_valid
  ) && $past(
      mag_lag
  ) == mag_lag - 1)
  else $error("acq %m: lag %0d not in the cycle after lag %0d", mag_lag, mag_lag - 1);

endmodule
