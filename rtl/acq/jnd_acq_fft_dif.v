// Forward FFT: a radix-2^2 single-path delay feedback pipeline of LOG2N_MAX
// radix-2 stages in decimation in frequency, natural order in and bit-reversed
// order out. Stage i delays by N/2^(i+1), so the delays follow the frame size
// and the trailing stages pass points straight through for the smaller sizes.
// A twiddle multiplier follows every pair of stages. The first OUT_W - IN_W
// stages keep every bit, and every later stage halves its outputs.
module jnd_acq_fft_dif #(
    parameter integer LOG2N_MAX = 15,
    parameter integer IN_W = 10,
    parameter integer OUT_W = 16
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
      $error("jnd_acq_fft_dif: LOG2N_MAX %0d is outside 12 to 15", LOG2N_MAX);
    end
    if (IN_W < 2 || GROW_STAGES < 0 || GROW_STAGES > 12) begin : g_bad_width
      $error("jnd_acq_fft_dif: IN_W %0d and OUT_W %0d need 0 to 12 growth stages", IN_W, OUT_W);
    end
  endgenerate

  // Framing
  jnd_acq_fft_frame #(
      .LOG2N_MAX  (LOG2N_MAX),
      .IN_W       (IN_W),
      .DATA_W     (DATA_W),
      .BIT_REVERSE(1)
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

  // Stages, with a twiddle multiplier after each pair that can have one
  genvar stage;
  generate
    for (stage = 0; stage < STAGES; stage = stage + 1) begin : g_stage
      wire              bf_valid;
      wire              bf_start;
      wire [DATA_W-1:0] bf_re;
      wire [DATA_W-1:0] bf_im;

      jnd_acq_fft_bf #(
          .LOG2N_MAX(LOG2N_MAX),
          .DATA_W   (DATA_W),
          .FORWARD  (1),
          .STAGE    (stage),
          .SCALE    ((stage >= GROW_STAGES) ? 1 : 0)
      ) u_bf (
          .clk         (clk),
          .rst_n       (rst_n),
          .bf_log2n    (frame_log2n),
          .bf_in_valid (link_valid[stage]),
          .bf_in_start (link_start[stage]),
          .bf_in_re    (link_re[stage]),
          .bf_in_im    (link_im[stage]),
          .bf_out_valid(bf_valid),
          .bf_out_start(bf_start),
          .bf_out_re   (bf_re),
          .bf_out_im   (bf_im)
      );

      if ((stage % 2 == 1) && (LOG2N_MAX - stage + 1 >= 3)) begin : g_twiddle
        jnd_acq_fft_tw #(
            .LOG2N_MAX(LOG2N_MAX),
            .DATA_W   (DATA_W),
            .FORWARD  (1),
            .PAIR     (stage / 2)
        ) u_tw (
            .clk         (clk),
            .rst_n       (rst_n),
            .tw_log2n    (frame_log2n),
            .tw_in_valid (bf_valid),
            .tw_in_start (bf_start),
            .tw_in_re    (bf_re),
            .tw_in_im    (bf_im),
            .tw_out_valid(link_valid[stage+1]),
            .tw_out_start(link_start[stage+1]),
            .tw_out_re   (link_re[stage+1]),
            .tw_out_im   (link_im[stage+1])
        );
      end else begin : g_direct
        assign link_valid[stage+1] = bf_valid;
        assign link_start[stage+1] = bf_start;
        assign link_re[stage+1]    = bf_re;
        assign link_im[stage+1]    = bf_im;
      end
    end
  endgenerate

endmodule
