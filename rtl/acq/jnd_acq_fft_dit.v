// Inverse FFT: a radix-2^2 single-path delay feedback pipeline of LOG2N_MAX
// radix-2 stages in decimation in time, bit-reversed order in and natural
// order out, with conjugate twiddles and +j rotations. Stage i delays by 2^i
// for every frame size, so for the smaller sizes the trailing stages pass
// points straight through. A twiddle multiplier sits before every pair of
// stages but the first. The first OUT_W - IN_W stages keep every bit, and
// every later stage halves its outputs.
module jnd_acq_fft_dit #(
    parameter integer LOG2N_MAX = 15,
    parameter integer IN_W = 20,
    parameter integer OUT_W = 29
) (
    input  wire                 clk,
    input  wire                 rst_n,
    input  wire [          3:0] fft_log2n,
    input  wire                 fft_in_valid,
    input  wire [     IN_W-1:0] fft_in_re,
    input  wire [     IN_W-1:0] fft_in_im,
    input  wire                 fft_flush,
    output wire                 fft_out_valid,
    output wire [    OUT_W-1:0] fft_out_re,
    output wire [    OUT_W-1:0] fft_out_im,
    output wire [LOG2N_MAX-1:0] fft_out_index,
    output wire                 fft_out_first,
    output wire                 fft_out_last,
    output wire                 fft_busy
);

  localparam integer DATA_W = OUT_W;
  localparam integer STAGES = LOG2N_MAX;
  localparam integer GROW_STAGES = OUT_W - IN_W;

  wire [       3:0] frame_log2n;
  wire [  STAGES:0] link_valid;
  wire [  STAGES:0] link_start;
  wire [DATA_W-1:0] link_re     [0:STAGES];
  wire [DATA_W-1:0] link_im     [0:STAGES];

  generate
    if (LOG2N_MAX < 12 || LOG2N_MAX > 15) begin : g_bad_size
      $error("jnd_acq_fft_dit: LOG2N_MAX %0d is outside 12 to 15", LOG2N_MAX);
    end
    if (IN_W < 2 || GROW_STAGES < 0 || GROW_STAGES > 12) begin : g_bad_width
      $error("jnd_acq_fft_dit: IN_W %0d and OUT_W %0d need 0 to 12 growth stages", IN_W, OUT_W);
    end
  endgenerate

  // Framing
  jnd_acq_fft_frame #(
      .LOG2N_MAX  (LOG2N_MAX),
      .IN_W       (IN_W),
      .DATA_W     (DATA_W),
      .BIT_REVERSE(0)
  ) u_frame (
      .clk          (clk),
      .rst_n        (rst_n),
      .fft_log2n    (fft_log2n),
      .fft_in_valid (fft_in_valid),
      .fft_in_re    (fft_in_re),
      .fft_in_im    (fft_in_im),
      .fft_flush    (fft_flush),
      .frame_log2n  (frame_log2n),
      .frame_valid  (link_valid[0]),
      .frame_start  (link_start[0]),
      .frame_re     (link_re[0]),
      .frame_im     (link_im[0]),
      .chain_valid  (link_valid[STAGES]),
      .chain_start  (link_start[STAGES]),
      .chain_re     (link_re[STAGES]),
      .chain_im     (link_im[STAGES]),
      .fft_out_valid(fft_out_valid),
      .fft_out_re   (fft_out_re),
      .fft_out_im   (fft_out_im),
      .fft_out_index(fft_out_index),
      .fft_out_first(fft_out_first),
      .fft_out_last (fft_out_last),
      .fft_busy     (fft_busy)
  );

  // Stages, each pair after the first with a twiddle multiplier in front
  genvar stage;
  generate
    for (stage = 0; stage < STAGES; stage = stage + 1) begin : g_stage
      wire              bf_valid;
      wire              bf_start;
      wire [DATA_W-1:0] bf_re;
      wire [DATA_W-1:0] bf_im;

      if ((stage % 2 == 0) && (stage >= 2)) begin : g_twiddle
        jnd_acq_fft_tw #(
            .LOG2N_MAX(LOG2N_MAX),
            .DATA_W   (DATA_W),
            .FORWARD  (0),
            .PAIR     (stage / 2)
        ) u_tw (
            .clk         (clk),
            .rst_n       (rst_n),
            .tw_log2n    (frame_log2n),
            .tw_in_valid (link_valid[stage]),
            .tw_in_start (link_start[stage]),
            .tw_in_re    (link_re[stage]),
            .tw_in_im    (link_im[stage]),
            .tw_out_valid(bf_valid),
            .tw_out_start(bf_start),
            .tw_out_re   (bf_re),
            .tw_out_im   (bf_im)
        );
      end else begin : g_direct
        assign bf_valid = link_valid[stage];
        assign bf_start = link_start[stage];
        assign bf_re    = link_re[stage];
        assign bf_im    = link_im[stage];
      end

      jnd_acq_fft_bf #(
          .LOG2N_MAX(LOG2N_MAX),
          .DATA_W   (DATA_W),
          .FORWARD  (0),
          .STAGE    (stage),
          .SCALE    ((stage >= GROW_STAGES) ? 1 : 0)
      ) u_bf (
          .clk         (clk),
          .rst_n       (rst_n),
          .bf_log2n    (frame_log2n),
          .bf_in_valid (bf_valid),
          .bf_in_start (bf_start),
          .bf_in_re    (bf_re),
          .bf_in_im    (bf_im),
          .bf_out_valid(link_valid[stage+1]),
          .bf_out_start(link_start[stage+1]),
          .bf_out_re   (link_re[stage+1]),
          .bf_out_im   (link_im[stage+1])
      );
    end
  endgenerate

endmodule
