// Checker bound into every jnd_code_gen
module jnd_code_gen_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       cg_load_valid,
    input logic [2:0] cg_load_slot,
    input logic [7:0] cg_ready,
    input logic [7:0] cg_started,
    input logic [7:0] fetch_slot_busy,
    input logic       cg_op_valid,
    input logic [2:0] cg_op_slot,
    input logic       cg_op_first,
    input logic [1:0] cg_op_advance,
    input logic       cg_out_valid,
    input logic [2:0] cg_out_slot,
    input logic [1:0] mc_word_late,
    input logic [1:0] wb_fetch_valid_q,
    input logic [2:0] wb_fetch_slot_q,
    input logic       cg_load_valid_q,
    input logic [2:0] cg_load_slot_q,
    input logic [2:0] cg_slot_s1,
    input logic       cg_update_s1,
    input logic       cg_run_s0,
    input logic       cg_prep_s0,
    input logic       mc_fill_valid,
    input logic [3:0] mc_fill_stream,
    input logic       mc_fill_next,
    input logic       mc_req_valid,
    input logic [11:0] mc_req_addr,
    input logic [4:0] mc_req_tag,
    input logic       mc_req_ready,
    input logic       sc_req_valid,
    input logic [6:0] sc_req_addr,
    input logic [4:0] sc_req_tag,
    input logic       sc_req_ready
);

  `include "jnd_defs.vh"

  localparam int OUT_LATENCY = 2;
  localparam longint SLOT_PERIOD = 8;
  localparam longint WORD_TIME = 256;
  localparam longint START_LEAD_CYCLES = 512;

  if ($bits(mc_req_addr) != MCODE_ADDR_W) begin : g_bad_addr_w
    $error("jnd_code_gen_chk: mc_req_addr is %0d bits, MCODE_ADDR_W is %0d", $bits(mc_req_addr),
           MCODE_ADDR_W);
  end

  // Operations
  a_op_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(cg_op_valid))
  else $error("jnd_code_gen %m: cg_op_valid unknown");

  a_advance_range :
  assert property (@(posedge clk) disable iff (!rst_n) cg_op_valid |-> cg_op_advance <= 2'd2)
  else $error("jnd_code_gen %m: advance %0d", cg_op_advance);

  a_start_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      cg_op_valid && cg_op_first |-> cg_ready[cg_op_slot] && !cg_started[cg_op_slot])
  else $error("jnd_code_gen %m: start of slot %0d finds it unready or already running", cg_op_slot);

  // A start finds every word of its slot landed: no flag, request or grant left
  a_start_has_words :
  assert property (@(posedge clk) disable iff (!rst_n)
      cg_op_valid && cg_op_first |-> !fetch_slot_busy[cg_op_slot])
  else $error("jnd_code_gen %m: start of slot %0d with its fetches still outstanding", cg_op_slot);

  a_out_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      cg_op_valid |-> ##OUT_LATENCY cg_out_valid && cg_out_slot == $past(
      cg_op_slot, OUT_LATENCY
  ))
  else $error("jnd_code_gen %m: no output %0d cycles after an operation", OUT_LATENCY);

  a_out_only_after_op :
  assert property (@(posedge clk) disable iff (!rst_n) cg_out_valid |-> $past(
      cg_op_valid, OUT_LATENCY
  ))
  else $error("jnd_code_gen %m: output without an operation");

  // A slot comes back no sooner than eight cycles later
  longint last_op[8];
  longint cycle;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= 0;
      for (int slot = 0; slot < 8; slot++) begin
        last_op[slot] <= -SLOT_PERIOD;
      end
    end else begin
      cycle <= cycle + 1;
      if (cg_op_valid) begin
        last_op[cg_op_slot] <= cycle;
      end
    end
  end

  a_slot_period :
  assert property (@(posedge clk) disable iff (!rst_n)
      cg_op_valid |-> cycle - last_op[cg_op_slot] >= SLOT_PERIOD)
  else
    $error(
        "jnd_code_gen %m: slot %0d operated again after %0d cycles",
        cg_op_slot,
        cycle - last_op[cg_op_slot]
    );

  // No memory-code word is late
  a_no_late_word :
  assert property (@(posedge clk) disable iff (!rst_n) mc_word_late == 2'b00)
  else
    $error("jnd_code_gen %m: slot %0d needed a memory-code word that has not arrived", cg_slot_s1);

  // Requests hold their payload until taken
  a_mc_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      mc_req_valid && !mc_req_ready |=> mc_req_valid && $stable(
      {mc_req_addr, mc_req_tag}
  ))
  else $error("jnd_code_gen %m: memory-code request changed before its grant");

  a_sc_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      sc_req_valid && !sc_req_ready |=> sc_req_valid && $stable(
      {sc_req_addr, sc_req_tag}
  ))
  else $error("jnd_code_gen %m: secondary request changed before its grant");

  // Fetch waits: a next word from its request to its fill, a start from the load to ready
  longint next_since      [16];
  bit     next_open       [16];
  longint load_since      [ 8];
  bit     load_open       [ 8];
  longint worst_next_wait;
  longint worst_load_wait;
  longint ready_since     [ 8];
  bit     ready_open      [ 8];
  longint least_start_margin;
  longint least_load_to_start;
  longint starts;
  bit     next_closing;
  longint next_wait;

  assign next_closing = mc_fill_valid && mc_fill_next && next_open[mc_fill_stream];
  assign next_wait = cycle - next_since[mc_fill_stream];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      worst_next_wait <= 0;
      worst_load_wait <= 0;
      least_start_margin <= -1;
      least_load_to_start <= -1;
      starts <= 0;
      for (int stream = 0; stream < 16; stream++) begin
        next_open[stream] <= 1'b0;
      end
      for (int slot = 0; slot < 8; slot++) begin
        load_open[slot]  <= 1'b0;
        ready_open[slot] <= 1'b0;
      end
    end else begin
      if (next_closing) begin
        next_open[mc_fill_stream] <= 1'b0;
        if (next_wait > worst_next_wait) begin
          worst_next_wait <= next_wait;
        end
      end
      for (int code = 0; code < 2; code++) begin
        if (wb_fetch_valid_q[code]) begin
          next_open[{wb_fetch_slot_q, code[0]}]  <= 1'b1;
          next_since[{wb_fetch_slot_q, code[0]}] <= cycle;
        end
      end
      if (cg_load_valid_q) begin
        next_open[{cg_load_slot_q, 1'b0}] <= 1'b0;
        next_open[{cg_load_slot_q, 1'b1}] <= 1'b0;
      end
      for (int slot = 0; slot < 8; slot++) begin
        if (load_open[slot] && cg_ready[slot]) begin
          load_open[slot] <= 1'b0;
          ready_open[slot] <= 1'b1;
          ready_since[slot] <= cycle;
          if (cycle - load_since[slot] > worst_load_wait) begin
            worst_load_wait <= cycle - load_since[slot];
          end
        end
      end
      if (cg_op_valid && cg_op_first && ready_open[cg_op_slot]) begin
        ready_open[cg_op_slot] <= 1'b0;
        starts <= starts + 1;
        if (least_start_margin < 0 || cycle - ready_since[cg_op_slot] < least_start_margin) begin
          least_start_margin <= cycle - ready_since[cg_op_slot];
        end
        if (least_load_to_start < 0 || cycle - load_since[cg_op_slot] < least_load_to_start) begin
          least_load_to_start <= cycle - load_since[cg_op_slot];
        end
      end
      if (cg_load_valid) begin
        load_open[cg_load_slot]  <= 1'b1;
        load_since[cg_load_slot] <= cycle;
        ready_open[cg_load_slot] <= 1'b0;
      end
    end
  end

  a_next_within_word_time :
  assert property (@(posedge clk) disable iff (!rst_n) next_closing |-> next_wait < WORD_TIME)
  else $error("jnd_code_gen %m: a next-word fetch took %0d cycles", next_wait);

  for (genvar slot = 0; slot < 8; slot++) begin : g_load_wait
    a_load_within_lead :
    assert property (@(posedge clk) disable iff (!rst_n)
        load_open[slot] |-> cycle - load_since[slot] < START_LEAD_CYCLES)
    else
      $error(
          "jnd_code_gen %m: slot %0d not ready %0d cycles after its load", slot, START_LEAD_CYCLES
      );
  end

  // Grants of the generator's port ahead of a running stream's next-word
  // fetch, from the cycle after the fetch reaches the fetch logic to its own
  // grant. The fetch logic serves it after at most 15 others.
  localparam int NEXT_GRANTS_AHEAD_MAX = 15;
  int  grants_ahead      [16];
  bit  ahead_open        [16];
  int  worst_grants_ahead;
  wire mc_granted = mc_req_valid && mc_req_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      worst_grants_ahead <= 0;
      for (int stream = 0; stream < 16; stream++) begin
        ahead_open[stream]   <= 1'b0;
        grants_ahead[stream] <= 0;
      end
    end else begin
      for (int stream = 0; stream < 16; stream++) begin
        if (ahead_open[stream] && mc_granted) begin
          if (mc_req_tag == {stream[3:0], 1'b1}) begin
            ahead_open[stream] <= 1'b0;
            if (grants_ahead[stream] > worst_grants_ahead) begin
              worst_grants_ahead <= grants_ahead[stream];
            end
          end else begin
            grants_ahead[stream] <= grants_ahead[stream] + 1;
          end
        end
      end
      for (int code = 0; code < 2; code++) begin
        if (wb_fetch_valid_q[code]) begin
          ahead_open[{wb_fetch_slot_q, code[0]}]   <= 1'b1;
          grants_ahead[{wb_fetch_slot_q, code[0]}] <= 0;
        end
      end
      if (cg_load_valid_q) begin
        ahead_open[{cg_load_slot_q, 1'b0}] <= 1'b0;
        ahead_open[{cg_load_slot_q, 1'b1}] <= 1'b0;
      end
    end
  end

  for (genvar stream = 0; stream < 16; stream++) begin : g_ahead
    a_next_grants_ahead :
    assert property (@(posedge clk) disable iff (!rst_n)
        grants_ahead[stream] <= NEXT_GRANTS_AHEAD_MAX)
    else
      $error(
          "jnd_code_gen %m: stream %0d waited behind %0d grants", stream, grants_ahead[stream]
      );
  end

  // Stage 0 reads a slot's state while stage 1 may still be updating it, so
  // no operation that updates may follow an update of its slot directly
  a_no_stale_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      cg_update_s1 && cg_op_valid && cg_op_slot == cg_slot_s1 |-> !cg_run_s0 && !cg_prep_s0)
  else $error("jnd_code_gen %m: slot %0d updated from a stale copy", cg_op_slot);

  longint update_meets_op;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_meets_op <= 0;
    end else if (cg_update_s1 && cg_op_valid && cg_op_slot == cg_slot_s1) begin
      update_meets_op <= update_meets_op + 1;
    end
  end

  c_update_meets_op :
  cover property (@(posedge clk) disable iff (!rst_n)
      cg_update_s1 && cg_op_valid && cg_op_slot == cg_slot_s1);

  c_next_fetch :
  cover property (@(posedge clk) disable iff (!rst_n) mc_fill_valid && mc_fill_next);

  c_two_chip_start :
  cover property (@(posedge clk) disable iff (!rst_n)
      cg_op_valid && cg_op_first && cg_op_advance == 2'd2);

  final begin
    $display("jnd_code_gen %m: worst next-word wait %0d cycles, worst load to ready %0d cycles",
             worst_next_wait, worst_load_wait);
    $display("jnd_code_gen %m: %0d operations met an update of their slot", update_meets_op);
    $display("jnd_code_gen %m: %0d starts, least margin from ready to start %0d cycles", starts,
             least_start_margin);
    $display("jnd_code_gen %m: least load to start %0d cycles", least_load_to_start);
    $display("jnd_code_gen %m: at most %0d grants ahead of a next-word fetch", worst_grants_ahead);
  end

endmodule
