// FFT pipeline checker, bound on jnd_acq_fft_dif and jnd_acq_fft_dit. It
// counts input points and output points itself and checks the size rules,
// flush placement, output framing and the index sequence against its counts.
module jnd_acq_fft_chk #(
    parameter int LOG2N_MAX   = 15,
    parameter int BIT_REVERSE = 1
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [          3:0] fft_log2n,
    input logic                 fft_in_valid,
    input logic                 fft_flush,
    input logic                 fft_out_valid,
    input logic [LOG2N_MAX-1:0] fft_out_index,
    input logic                 fft_out_first,
    input logic                 fft_out_last,
    input logic                 fft_busy
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  localparam int LOG2N_MIN = 12;

  int unsigned in_count;
  int unsigned out_count;
  logic out_open;
  int unsigned size;
  int unsigned out_pos;
  logic [LOG2N_MAX-1:0] expected_index;

  assign size = 32'd1 << fft_log2n;
  assign out_pos = fft_out_first ? 0 : out_count;

  // Natural index of output position out_pos
  always_comb begin
    expected_index = '0;
    if (BIT_REVERSE != 0) begin
      for (int b = 0; b < LOG2N_MAX; b++) begin
        if (b < int'(fft_log2n)) begin
          expected_index[b] = out_pos[int'(fft_log2n)-1-b];
        end
      end
    end else begin
      expected_index = out_pos[LOG2N_MAX-1:0];
    end
  end

  // Own counts of input and output points
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_count  <= 0;
      out_count <= 0;
      out_open  <= 1'b0;
    end else begin
      if (fft_in_valid) begin
        in_count <= (in_count + 1 == size) ? 0 : in_count + 1;
      end
      if (fft_out_valid) begin
        out_count <= out_pos + 1;
        out_open  <= !fft_out_last;
      end
    end
  end

  // Size rules
  a_size_range :
  assert property (fft_in_valid |-> (int'(fft_log2n) >= LOG2N_MIN) && (int'(fft_log2n) <= LOG2N_MAX))
  else
    $error(
        "jnd_acq_fft_chk %m: frame size 2^%0d outside 2^%0d to 2^%0d",
        fft_log2n,
        LOG2N_MIN,
        LOG2N_MAX
    );

  a_size_stable :
  assert property (fft_busy |-> $stable(fft_log2n))
  else $error("jnd_acq_fft_chk %m: fft_log2n changed while busy");

  a_busy_with_frame :
  assert property (fft_in_valid |=> fft_busy)
  else $error("jnd_acq_fft_chk %m: busy low after a point was taken");

  // Flush only between frames and never with a point
  a_flush_between_frames :
  assert property (fft_flush |-> !fft_in_valid && (in_count == 0))
  else $error("jnd_acq_fft_chk %m: flush with a point or inside a frame (point %0d)", in_count);

  // Output framing and index sequence
  a_control_known :
  assert property (!$isunknown({fft_out_valid, fft_busy}))
  else $error("jnd_acq_fft_chk %m: output valid or busy unknown");

  a_output_known :
  assert property (fft_out_valid |-> !$isunknown({fft_out_first, fft_out_last, fft_out_index}))
  else $error("jnd_acq_fft_chk %m: output flags or index unknown");

  a_flags_with_valid :
  assert property (fft_out_first || fft_out_last |-> fft_out_valid)
  else $error("jnd_acq_fft_chk %m: first or last without valid");

  a_first_opens :
  assert property (fft_out_valid |-> (fft_out_first == !out_open))
  else
    $error(
        "jnd_acq_fft_chk %m: first flag %0d with a frame %0s",
        fft_out_first,
        out_open ? "open" : "closed"
    );

  a_index_sequence :
  assert property (fft_out_valid |-> fft_out_index == expected_index)
  else
    $error(
        "jnd_acq_fft_chk %m: index %0d at position %0d, expected %0d",
        fft_out_index,
        out_pos,
        expected_index
    );

  a_last_closes :
  assert property (fft_out_valid |-> (fft_out_last == (out_pos + 1 == size)))
  else
    $error("jnd_acq_fft_chk %m: last flag %0d at position %0d of %0d", fft_out_last, out_pos, size);

  a_busy_with_output :
  assert property (fft_out_valid |-> fft_busy)
  else $error("jnd_acq_fft_chk %m: output point while not busy");

  a_busy_falls_after_last :
  assert property ($fell(fft_busy) |-> $past(fft_out_last))
  else $error("jnd_acq_fft_chk %m: busy fell without a last output point");

  // Cover points
  c_gap_in_frame :
  cover property (!fft_in_valid && (in_count != 0));

  c_back_to_back :
  cover property (fft_in_valid && (in_count + 1 == size) ##1 fft_in_valid);

  c_flush_drains_frame :
  cover property (fft_flush && fft_out_valid);

  c_frame_out :
  cover property (fft_out_last);

endmodule
