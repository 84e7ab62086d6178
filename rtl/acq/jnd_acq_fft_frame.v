// Framing at both ends of an FFT pipeline. We count the points of each input
// frame, tag its first point as a frame start and turn a flush request into a
// zero step without a start. At the far end a start tag opens an output frame
// of N points, which we number (bit-reversed for the forward pipeline) and mark
// first and last. A frame is in flight from its first input point to its last
// output point, and the frame size is only taken while no frame is.
module jnd_acq_fft_frame #(
    parameter integer LOG2N_MAX = 15,
    parameter integer IN_W = 10,
    parameter integer DATA_W = 16,
    parameter integer BIT_REVERSE = 1
) (
    input  wire                 clk,
    input  wire                 rst_n,
    input  wire [          3:0] fft_log2n,
    input  wire                 fft_in_valid,
    input  wire [     IN_W-1:0] fft_in_re,
    input  wire [     IN_W-1:0] fft_in_im,
    input  wire                 fft_flush,
    output wire [          3:0] frame_log2n,
    output reg                  frame_valid,
    output reg                  frame_start,
    output reg  [   DATA_W-1:0] frame_re,
    output reg  [   DATA_W-1:0] frame_im,
    input  wire                 chain_valid,
    input  wire                 chain_start,
    input  wire [   DATA_W-1:0] chain_re,
    input  wire [   DATA_W-1:0] chain_im,
    output reg                  fft_out_valid,
    output reg  [   DATA_W-1:0] fft_out_re,
    output reg  [   DATA_W-1:0] fft_out_im,
    output reg  [LOG2N_MAX-1:0] fft_out_index,
    output reg                  fft_out_first,
    output reg                  fft_out_last,
    output reg                  fft_busy
);

  localparam integer LOG2N_MIN = 12;
  localparam integer FLIGHT_W = 3;
  localparam [3:0] SIZE_MIN = LOG2N_MIN[3:0];
  localparam [3:0] SIZE_MAX = LOG2N_MAX[3:0];
  localparam [LOG2N_MAX-1:0] POS_ZERO = {LOG2N_MAX{1'b0}};
  localparam [LOG2N_MAX-1:0] POS_ONE = {{(LOG2N_MAX - 1) {1'b0}}, 1'b1};
  localparam [FLIGHT_W-1:0] FLIGHT_ONE = {{(FLIGHT_W - 1) {1'b0}}, 1'b1};

  reg  [          3:0] frame_log2n_q;
  reg  [LOG2N_MAX-1:0] frame_in_count_q;
  reg  [LOG2N_MAX-1:0] frame_out_count_q;
  reg                  frame_out_active_q;
  reg  [ FLIGHT_W-1:0] frame_flight_q;

  // Frame size, clamped to the supported range
  wire [          3:0] frame_log2n_clamped;
  assign frame_log2n_clamped = (fft_log2n < SIZE_MIN) ? SIZE_MIN :
      (fft_log2n >= SIZE_MAX) ? SIZE_MAX : fft_log2n;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_log2n_q <= SIZE_MAX;
    end else if (!fft_busy) begin
      frame_log2n_q <= frame_log2n_clamped;
    end
  end

  assign frame_log2n = frame_log2n_q;

  // Index bits of this frame size
  reg [LOG2N_MAX-1:0] frame_mask;
  integer bit_index;

  always @(*) begin
    for (bit_index = 0; bit_index < LOG2N_MAX; bit_index = bit_index + 1) begin
      frame_mask[bit_index] = (bit_index < frame_log2n_q);
    end
  end

  // Input side
  wire frame_in_first = (frame_in_count_q == POS_ZERO);
  wire frame_in_last = ((frame_in_count_q | ~frame_mask) == {LOG2N_MAX{1'b1}});
  wire frame_begin = fft_in_valid && frame_in_first;

  // A flush inside a frame, or with a point, is ignored
  wire frame_flush_step = fft_flush && !fft_in_valid && frame_in_first;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_in_count_q <= POS_ZERO;
      frame_valid      <= 1'b0;
      frame_start      <= 1'b0;
    end else begin
      if (fft_in_valid) begin
        frame_in_count_q <= frame_in_last ? POS_ZERO : frame_in_count_q + POS_ONE;
      end
      frame_valid <= fft_in_valid || frame_flush_step;
      frame_start <= frame_begin;
    end
  end

  always @(posedge clk) begin
    if (fft_in_valid) begin
      frame_re <= {{(DATA_W - IN_W) {fft_in_re[IN_W-1]}}, fft_in_re};
      frame_im <= {{(DATA_W - IN_W) {fft_in_im[IN_W-1]}}, fft_in_im};
    end else if (frame_flush_step) begin
      frame_re <= {DATA_W{1'b0}};
      frame_im <= {DATA_W{1'b0}};
    end
  end

  // Output side
  wire [LOG2N_MAX-1:0] frame_out_pos = chain_start ? POS_ZERO : frame_out_count_q;
  wire frame_out_point = chain_valid && (chain_start || frame_out_active_q);
  wire frame_out_end = ((frame_out_pos | ~frame_mask) == {LOG2N_MAX{1'b1}});
  wire frame_end = frame_out_point && frame_out_end;

  // Natural index of the output point
  reg [LOG2N_MAX-1:0] frame_out_reversed;
  reg [LOG2N_MAX-1:0] frame_out_index;

  always @(*) begin
    for (bit_index = 0; bit_index < LOG2N_MAX; bit_index = bit_index + 1) begin
      frame_out_reversed[bit_index] = frame_out_pos[LOG2N_MAX-1-bit_index];
    end
    if (BIT_REVERSE != 0) begin
      frame_out_index = frame_out_reversed >> (SIZE_MAX - frame_log2n_q);
    end else begin
      frame_out_index = frame_out_pos;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_out_count_q  <= POS_ZERO;
      frame_out_active_q <= 1'b0;
      fft_out_valid      <= 1'b0;
      fft_out_first      <= 1'b0;
      fft_out_last       <= 1'b0;
    end else begin
      if (frame_out_point) begin
        frame_out_count_q  <= frame_out_pos + POS_ONE;
        frame_out_active_q <= !frame_out_end;
      end
      fft_out_valid <= frame_out_point;
      fft_out_first <= frame_out_point && chain_start;
      fft_out_last  <= frame_end;
    end
  end

  always @(posedge clk) begin
    if (frame_out_point) begin
      fft_out_re    <= chain_re;
      fft_out_im    <= chain_im;
      fft_out_index <= frame_out_index;
    end
  end

  // Frames in flight; busy stays up while the last point is on the output
  wire [FLIGHT_W-1:0] frame_flight_next = frame_flight_q + (frame_begin ? FLIGHT_ONE : {FLIGHT_W{1'b0}})
      - (frame_end ? FLIGHT_ONE : {FLIGHT_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_flight_q <= {FLIGHT_W{1'b0}};
      fft_busy       <= 1'b0;
    end else begin
      frame_flight_q <= frame_flight_next;
      fft_busy       <= (frame_flight_next != {FLIGHT_W{1'b0}}) || frame_end;
    end
  end

endmodule
