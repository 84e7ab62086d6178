// Top-level invariants across the engines
module jnd_top_chk #(
    parameter integer NUM_ENGINES = 8
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire [NUM_ENGINES-1:0] eng_mbox_overrun,
    input wire [NUM_ENGINES-1:0] eng_late,
    input wire                   tb_epoch_tick,
    input wire [           63:0] tb_sample_count
);

  localparam int SLOTS = 8;
  localparam int CAPTURE_WINDOW = 24;

  // Loop timing
  no_mbox_overrun :
  assert property (@(posedge clk) disable iff (!rst_n) eng_mbox_overrun == '0)
  else $error("a dump overwrote a mailbox that the loop had not read");

  no_late_update :
  assert property (@(posedge clk) disable iff (!rst_n) eng_late == '0)
  else $error("a loop update arrived after its apply sample");

  // Every engine's captures of an epoch name the epoch sample of the time
  // base. The writes land 8 to 15 cycles after the epoch tick, and we give
  // them three sample periods. The engine checkers work out the sample of each
  // write, and we read it from them through the top.
  logic [NUM_ENGINES-1:0] capture_valid;
  logic [63:0] capture_sample[NUM_ENGINES];

  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_capture
    assign capture_valid[engine]  = g_engine[engine].u_engine.eng_cap_wr_valid;
    assign capture_sample[engine] = g_engine[engine].u_engine.u_engine_chk.capture_sample;
  end

  logic [63:0] epoch_sample_q;
  int window_left;
  int captures_seen[NUM_ENGINES];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_left <= 0;
      for (int engine = 0; engine < NUM_ENGINES; engine++) captures_seen[engine] <= 0;
    end else begin
      if (window_left == 1) begin
        for (int engine = 0; engine < NUM_ENGINES; engine++) begin
          a_epoch_captures :
          assert (captures_seen[engine] == SLOTS)
          else
            $error(
                "engine %0d made %0d captures of epoch sample %0d, not %0d",
                engine,
                captures_seen[engine],
                epoch_sample_q,
                SLOTS
            );
        end
      end
      if (window_left != 0) begin
        window_left <= window_left - 1;
      end

      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        if (capture_valid[engine]) begin
          a_capture_in_window :
          assert (window_left != 0)
          else $error("engine %0d captured with no epoch open", engine);
          a_capture_sample :
          assert (capture_sample[engine] == epoch_sample_q)
          else
            $error(
                "engine %0d captured sample %0d in the epoch of sample %0d",
                engine,
                capture_sample[engine],
                epoch_sample_q
            );
          captures_seen[engine] <= captures_seen[engine] + 1;
        end
      end

      if (tb_epoch_tick) begin
        a_epoch_apart :
        assert (window_left == 0)
        else $error("epoch tick while the captures of the last epoch are still open");
        epoch_sample_q <= tb_sample_count;
        window_left <= CAPTURE_WINDOW;
        for (int engine = 0; engine < NUM_ENGINES; engine++) captures_seen[engine] <= 0;
      end
    end
  end

  c_epoch_captured :
  cover property (@(posedge clk) disable iff (!rst_n) window_left == 1);

endmodule
