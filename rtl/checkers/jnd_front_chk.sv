// Checker bound into jnd_top: the samples that the front-end chain hands the
// engines, the fixed latency of every present input and the constant slices
// of absent inputs
module jnd_front_chk #(
    parameter int NUM_INPUTS = 6,
    parameter int NOTCH_EN   = 1
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  tb_tick,
    input logic [NUM_INPUTS-1:0] fe_strobe,
    input logic [          17:0] cond_strobe_phase,
    input logic [           5:0] cond_strobe_seen,
    input logic [          95:0] cond_miss_count,
    input logic [          95:0] cond_double_count,
    input logic [         143:0] cond_dc_i,
    input logic [         143:0] cond_dc_q,
    input logic [         191:0] cond_agc_sum_i,
    input logic [         191:0] cond_agc_sum_q,
    input logic [         191:0] cond_agc_seq,
    input logic [         191:0] cond_hist_data,
    input logic [           5:0] cond_ev_phase,
    input logic [           5:0] cond_ev_miss,
    input logic [           5:0] cond_ev_double,
    input logic [           5:0] blank_ev_sat,
    input logic [          35:0] blank_out_i,
    input logic [          35:0] blank_out_q,
    input logic [           5:0] blank_out_flag,
    input logic [          35:0] front_i,
    input logic [          35:0] front_q,
    input logic [           5:0] front_blank
);

  `include "jnd_defs.vh"

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  for (genvar k = 0; k < NUM_INPUTS; k++) begin : g_chain
    logic [5:0] chain_i;
    logic [5:0] chain_q;
    logic       chain_blank;

    assign chain_i     = front_i[6*k+:6];
    assign chain_q     = front_q[6*k+:6];
    assign chain_blank = front_blank[k];

    // One sample per tick and input, zero when blanked. The first property
    // names the port slices, not the nets above, because Verilator took $stable
    // of those nets as changed in the cycle after each tick.
    a_sample_on_tick :
    assert property ($past(
        rst_n
    ) && !tb_tick |-> $stable(
        {front_i[6*k+:6], front_q[6*k+:6], front_blank[k]}
    ))
    else $error("front end %0d: sample to the engines changed away from the tick", k);

    a_blank_is_zero :
    assert property (chain_blank |-> chain_i == 6'd0 && chain_q == 6'd0)
    else $error("front end %0d: blanked sample %0d,%0d is not zero", k, chain_i, chain_q);

    a_sample_known :
    assert property (!$isunknown({chain_i, chain_q, chain_blank}))
    else $error("front end %0d: sample to the engines unknown", k);

    // The blanker's sample reaches the engines two ticks later: unchanged
    // without notches, and with its flag unchanged through the notch sections
    logic [12:0] history[2];
    logic [ 1:0] seen;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        seen <= 2'b00;
      end else if (tb_tick) begin
        history[0] <= {blank_out_flag[k], blank_out_i[6*k+:6], blank_out_q[6*k+:6]};
        history[1] <= history[0];
        seen <= {seen[0], 1'b1};
      end
    end

    a_flag_delay :
    assert property (tb_tick && seen[1] |-> chain_blank == history[1][12])
    else $error("front end %0d: blanked flag is not the blanker's of two ticks before", k);

    if (NOTCH_EN == 0) begin : g_delay
      a_delay_exact :
      assert property (tb_tick && seen[1] |-> {chain_blank, chain_i, chain_q} == history[1])
      else
        $error("front end %0d: sample to the engines is not the blanker's of two ticks before", k);
    end

    // Whole-chain latency. A sample period without a strobe gives a blanked
    // sample, and every stage keeps a flag set upstream, so the sample of a
    // period without a strobe reaches the engines exactly FE_DELAY ticks
    // later with its flag set. strobe_line[j] holds, on the tick, whether the
    // period of j + 2 ticks before had a strobe.
    logic                strobe_in_period;
    logic [FE_DELAY-1:0] strobe_line;
    int                  periods_seen;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        strobe_in_period <= 1'b0;
        strobe_line <= '0;
        periods_seen <= 0;
      end else if (tb_tick) begin
        strobe_in_period <= fe_strobe[k];
        strobe_line <= {strobe_line[FE_DELAY-2:0], strobe_in_period};
        if (periods_seen < FE_DELAY + 2) periods_seen <= periods_seen + 1;
      end else if (fe_strobe[k]) begin
        strobe_in_period <= 1'b1;
      end
    end

    a_latency_fixed :
    assert property (tb_tick && periods_seen >= FE_DELAY + 1 && !strobe_line[FE_DELAY-2] |->
                     chain_blank)
    else
      $error(
          "front end %0d: the period without a strobe %0d ticks back reached the engines unflagged",
          k,
          FE_DELAY
      );

    c_missing_strobe_arrives :
    cover property (tb_tick && periods_seen >= FE_DELAY + 1 && !strobe_line[FE_DELAY-2] &&
                    strobe_line[FE_DELAY-3] && chain_blank);
  end

  // Absent inputs: a blanked zero sample, no strobe and zero statistics
  for (genvar k = NUM_INPUTS; k < MAX_INPUTS; k++) begin : g_absent
    a_absent_sample :
    assert property (front_i[6*k+:6] == 6'd0 && front_q[6*k+:6] == 6'd0 && front_blank[k] &&
                     blank_out_i[6*k+:6] == 6'd0 && blank_out_q[6*k+:6] == 6'd0 &&
                     blank_out_flag[k])
    else $error("front end %0d: absent input presents a sample that is not a blanked zero", k);

    a_absent_strobe :
    assert property (cond_strobe_phase[3*k+:3] == 3'd0 && !cond_strobe_seen[k] &&
                     cond_miss_count[16*k+:16] == 16'd0 && cond_double_count[16*k+:16] == 16'd0)
    else $error("front end %0d: absent input reports a strobe", k);

    a_absent_statistics :
    assert property (cond_dc_i[24*k+:24] == 24'd0 && cond_dc_q[24*k+:24] == 24'd0 &&
                     cond_agc_sum_i[32*k+:32] == 32'd0 && cond_agc_sum_q[32*k+:32] == 32'd0 &&
                     cond_agc_seq[32*k+:32] == 32'd0 && cond_hist_data[32*k+:32] == 32'd0)
    else $error("front end %0d: absent input reports statistics", k);

    a_absent_events :
    assert property (!cond_ev_phase[k] && !cond_ev_miss[k] && !cond_ev_double[k] &&
                     !blank_ev_sat[k])
    else $error("front end %0d: absent input raises an event", k);
  end

  // Only the slices of absent inputs are read above
  logic unused_statistics;
  assign unused_statistics = ^{cond_strobe_phase, cond_strobe_seen, cond_miss_count,
                               cond_double_count, cond_dc_i, cond_dc_q, cond_agc_sum_i,
                               cond_agc_sum_q, cond_agc_seq, cond_hist_data, cond_ev_phase,
                               cond_ev_miss, cond_ev_double, blank_ev_sat};

endmodule
