// Input of the forward FFT. For a code transform we pass the replica points
// on as they come. For a search we walk the cells (fine index outer, coarse
// index inner) and the segments of each cell, and stream every segment's N
// snapshot points, one per cycle and back to back, through the fine NCO mixer.
// Each frame's descriptor is pushed as its first point enters our pipeline.
module jnd_acq_feed #(
    parameter integer LOG2N_MAX = 15
) (
    input wire clk,
    input wire rst_n,

    // Control; the transform input is held for the whole replica frame
    input  wire        ctl_feed_transform,
    input  wire        ctl_feed_search,
    input  wire        ctl_feed_rerun,
    input  wire        ctl_feed_abort,
    input  wire [ 3:0] ctl_feed_log2n,
    input  wire [ 5:0] ctl_feed_segments,
    input  wire [ 7:0] ctl_feed_fine_count,
    input  wire [ 7:0] ctl_feed_coarse_count,
    input  wire [31:0] ctl_feed_fine_start,
    input  wire [31:0] ctl_feed_fine_step,
    input  wire [15:0] ctl_feed_coarse_start,
    input  wire [15:0] ctl_feed_coarse_step,
    input  wire [ 7:0] ctl_feed_rerun_fine,
    output wire        feed_busy,

    // Replica points
    input wire code_point_valid,
    input wire code_point_neg,
    input wire code_point_zero,

    // Snapshot reads
    output reg         feed_rd_valid,
    output reg  [14:0] feed_rd_addr,
    input  wire [31:0] snap_rd_data,

    // Frame descriptors
    output reg         feed_desc_valid,
    output reg  [63:0] feed_desc,

    // Forward FFT input
    output reg       feed_fft_valid,
    output reg [9:0] feed_fft_re,
    output reg [9:0] feed_fft_im
);

  `include "jnd_defs.vh"

  localparam integer POINT_W = LOG2N_MAX;
  localparam integer WORD_W = 15;
  localparam signed [ACQ_FWD_IN_W-1:0] REPLICA_PLUS = ACQ_REPLICA_AMP[ACQ_FWD_IN_W-1:0];
  localparam signed [ACQ_FWD_IN_W-1:0] REPLICA_MINUS = -REPLICA_PLUS;

  // Search walk
  reg                  walk;
  reg                  walk_zero;
  reg                  walk_rerun;
  reg  [  POINT_W-1:0] walk_point;
  reg  [          5:0] walk_segment;
  reg  [          7:0] walk_fine;
  reg  [          7:0] walk_coarse;
  reg  [         31:0] walk_freq;
  reg  [         15:0] walk_shift;
  reg  [   WORD_W-1:0] walk_segment_base;
  reg  [         15:0] walk_theta_low;
  reg                  walk_theta_carry;
  reg  [         15:0] theta_high_s1;
  wire                 transform = ctl_feed_transform;

  // Walk settings, taken at the start of a search or rerun
  reg  [          7:0] walk_fine_count;
  reg  [          7:0] walk_coarse_count;
  reg  [         31:0] walk_fine_step;
  reg  [         15:0] walk_coarse_start;
  reg  [         15:0] walk_coarse_step;

  always @(posedge clk) begin
    if (ctl_feed_search || ctl_feed_rerun) begin
      walk_fine_count   <= ctl_feed_fine_count;
      walk_coarse_count <= ctl_feed_coarse_count;
      walk_fine_step    <= ctl_feed_fine_step;
      walk_coarse_start <= ctl_feed_coarse_start;
      walk_coarse_step  <= ctl_feed_coarse_step;
    end
  end

  wire [  POINT_W-1:0] point_last = ({{(POINT_W - 1) {1'b0}}, 1'b1} << ctl_feed_log2n) - 1'b1;
  wire [   WORD_W-1:0] segment_words = {{(WORD_W - 1) {1'b0}}, 1'b1} << (ctl_feed_log2n - 4'd3);
  wire                 frame_end = (walk_point == point_last);
  wire                 segment_end = (walk_segment == ctl_feed_segments - 6'd1);
  wire                 coarse_end = (walk_coarse == walk_coarse_count - 8'd1);
  wire                 fine_end = walk_rerun || (walk_fine == walk_fine_count - 8'd1);
  wire                 walk_done = frame_end &&
      (walk_zero || ctl_feed_abort || (segment_end && coarse_end && fine_end));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk       <= 1'b0;
      walk_zero  <= 1'b0;
      walk_rerun <= 1'b0;
    end else begin
      if (ctl_feed_search || ctl_feed_rerun) begin
        walk       <= 1'b1;
        walk_zero  <= 1'b0;
        walk_rerun <= ctl_feed_rerun;
      end else if (walk && walk_done) begin
        walk      <= 1'b0;
        walk_zero <= 1'b0;
      end else if (ctl_feed_abort) begin
        // The frame under way ends with zero points, so the pipelines keep whole frames
        walk_zero <= 1'b1;
      end
    end
  end

  // The next fine frequency is added ahead, since the walk takes it at least
  // a frame after the last change. Its 32-bit add beside the walk's choices
  // had too little time to spare.
  reg [31:0] walk_freq_next;

  always @(posedge clk) begin
    walk_freq_next <= walk_freq + walk_fine_step;
  end

  always @(posedge clk) begin
    if (ctl_feed_search || ctl_feed_rerun) begin
      walk_point        <= {POINT_W{1'b0}};
      walk_segment      <= 6'd0;
      walk_fine         <= ctl_feed_rerun ? ctl_feed_rerun_fine : 8'd0;
      walk_coarse       <= 8'd0;
      walk_freq         <= ctl_feed_fine_start;
      walk_shift        <= ctl_feed_coarse_start;
      walk_segment_base <= {WORD_W{1'b0}};
      walk_theta_low    <= 16'd0;
      walk_theta_carry  <= 1'b0;
    end else if (walk) begin
      walk_point <= walk_point + 1'b1;
      if (frame_end) begin
        {walk_theta_carry, walk_theta_low} <= 17'd0;
      end else begin
        {walk_theta_carry, walk_theta_low} <= {1'b0, walk_theta_low} + {1'b0, walk_freq[15:0]};
      end
      if (frame_end) begin
        walk_point <= {POINT_W{1'b0}};
        if (!segment_end) begin
          walk_segment      <= walk_segment + 6'd1;
          walk_segment_base <= walk_segment_base + segment_words;
        end else begin
          walk_segment      <= 6'd0;
          walk_segment_base <= {WORD_W{1'b0}};
          if (!coarse_end) begin
            walk_coarse <= walk_coarse + 8'd1;
            walk_shift  <= walk_shift + walk_coarse_step;
          end else begin
            walk_coarse <= 8'd0;
            walk_shift  <= walk_coarse_start;
            walk_fine   <= walk_fine + 8'd1;
            walk_freq   <= walk_freq_next;
          end
        end
      end
    end
  end

  // The NCO phase is m times the frequency from the first point of each
  // frame. Its high half follows the low half one cycle later with the low
  // half's carry, because a 32-bit accumulator missed the clock. Only the
  // top five bits are used, for the oscillator table.
  always @(posedge clk) begin
    if (walk && walk_point == {POINT_W{1'b0}}) begin
      theta_high_s1 <= 16'd0;
    end else if (walk) begin
      theta_high_s1 <= theta_high_s1 + walk_freq[31:16] + {15'd0, walk_theta_carry};
    end
  end

  // Snapshot word of four points, read at every fourth point
  wire walk_read = walk && !walk_zero && (walk_point[1:0] == 2'b00);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feed_rd_valid <= 1'b0;
    end else begin
      feed_rd_valid <= walk_read;
    end
  end

  always @(posedge clk) begin
    if (walk_read) begin
      feed_rd_addr <= walk_segment_base + {{(WORD_W - POINT_W + 2) {1'b0}}, walk_point[POINT_W-1:2]};
    end
  end

  // Descriptor of the frame that starts
  wire walk_first = walk && (walk_point == {POINT_W{1'b0}});
  wire transform_first;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feed_desc_valid <= 1'b0;
    end else begin
      feed_desc_valid <= (walk_first && !walk_zero) || transform_first;
    end
  end

  always @(posedge clk) begin
    feed_desc <= 64'd0;
    if (transform_first) begin
      feed_desc[ADESC_PASS_LSB+:ACQ_PASS_W] <= ACQ_PASS_TRANSFORM;
    end else begin
      feed_desc[ADESC_PASS_LSB+:ACQ_PASS_W] <= walk_rerun ? ACQ_PASS_RERUN : ACQ_PASS_MAIN;
      feed_desc[ADESC_SEG_FIRST] <= (walk_segment == 6'd0);
      feed_desc[ADESC_SEG_LAST] <= segment_end;
      feed_desc[ADESC_CELL_LAST] <= coarse_end && fine_end;
      feed_desc[ADESC_FINE_LSB+:8] <= walk_fine;
      feed_desc[ADESC_COARSE_LSB+:16] <= walk_shift;
      feed_desc[ADESC_FREQ_LSB+:32] <= walk_freq;
    end
  end

  // Replica frame: its first point opens the frame
  reg transform_started;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      transform_started <= 1'b0;
    end else if (!transform) begin
      transform_started <= 1'b0;
    end else if (transform && code_point_valid) begin
      transform_started <= 1'b1;
    end
  end

  assign transform_first = transform && code_point_valid && !transform_started;

  // Point pipeline: s1 address out, s2 RAM, s3 word in, s4 point and
  // oscillator, then the mix
  reg       point_s1;
  reg       point_s2;
  reg       point_s3;
  reg       point_s4;
  reg       zero_s1;
  reg       zero_s2;
  reg       zero_s3;
  reg       zero_s4;
  reg [1:0] lane_s1;
  reg [1:0] lane_s2;
  reg [1:0] lane_s3;
  reg [4:0] phase_s2;
  reg [4:0] phase_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      point_s1 <= 1'b0;
      point_s2 <= 1'b0;
      point_s3 <= 1'b0;
      point_s4 <= 1'b0;
    end else begin
      point_s1 <= walk;
      point_s2 <= point_s1;
      point_s3 <= point_s2;
      point_s4 <= point_s3;
    end
  end

  always @(posedge clk) begin
    zero_s1  <= walk_zero;
    lane_s1  <= walk_point[1:0];
    zero_s2  <= zero_s1;
    lane_s2  <= lane_s1;
    phase_s2 <= theta_high_s1[15:11];
    zero_s3  <= zero_s2;
    lane_s3  <= lane_s2;
    phase_s3 <= phase_s2;
  end

  // Oscillator table, shared with the conditioning and the engines
  wire [4:0] lo_cos;
  wire [4:0] lo_sin;

  jnd_engine_lo u_lo (
      .lo_index(phase_s3),
      .lo_cos  (lo_cos),
      .lo_sin  (lo_sin)
  );

  reg signed [3:0] point_i_s4;
  reg signed [3:0] point_q_s4;
  reg signed [4:0] lo_cos_s4;
  reg signed [4:0] lo_sin_s4;
  wire [7:0] lane_byte = snap_rd_data[8*lane_s3+:8];

  always @(posedge clk) begin
    zero_s4    <= zero_s3;
    point_i_s4 <= lane_byte[3:0];
    point_q_s4 <= lane_byte[7:4];
    lo_cos_s4  <= lo_cos;
    lo_sin_s4  <= lo_sin;
  end

  // Mix with the conjugate oscillator: (i + jq)(C - jS)
  wire signed [ACQ_FWD_IN_W-1:0] mix_re = point_i_s4 * lo_cos_s4 + point_q_s4 * lo_sin_s4;
  wire signed [ACQ_FWD_IN_W-1:0] mix_im = point_q_s4 * lo_cos_s4 - point_i_s4 * lo_sin_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feed_fft_valid <= 1'b0;
    end else begin
      feed_fft_valid <= point_s4 || (transform && code_point_valid);
    end
  end

  always @(posedge clk) begin
    if (transform) begin
      feed_fft_re <= code_point_zero ? 10'd0 : (code_point_neg ? REPLICA_MINUS : REPLICA_PLUS);
      feed_fft_im <= 10'd0;
    end else if (zero_s4) begin
      feed_fft_re <= 10'd0;
      feed_fft_im <= 10'd0;
    end else begin
      feed_fft_re <= mix_re;
      feed_fft_im <= mix_im;
    end
  end

  assign feed_busy = walk || point_s1 || point_s2 || point_s3 || point_s4 || feed_fft_valid;

endmodule
