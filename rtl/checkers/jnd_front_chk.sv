// Checker bound into jnd_top: the samples that the front-end chain hands the
// engines
module jnd_front_chk #(
    parameter int NOTCH_EN = 1
) (
    input logic        clk,
    input logic        rst_n,
    input logic        tb_tick,
    input logic [23:0] blank_out_i,
    input logic [23:0] blank_out_q,
    input logic [ 3:0] blank_out_flag,
    input logic [23:0] front_i,
    input logic [23:0] front_q,
    input logic [ 3:0] front_blank
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  for (genvar k = 0; k < 4; k++) begin : g_chain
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
  end

endmodule
