// Between the two FFTs. A replica frame leaving the forward FFT is written,
// conjugated, into its cache slot. A search frame is multiplied point by point
// with the cached transform read at the bin less the coarse shift, and the
// products, rounded to the inverse input, go on to the inverse FFT. Frame descriptors wait in a queue until
// their frame leaves the forward FFT.
module jnd_acq_prod #(
    parameter integer LOG2N_MAX = 15
) (
    input wire clk,
    input wire rst_n,

    // Control
    input wire [3:0] ctl_log2n,
    // Reduced builds have fewer cache regions and leave the upper bits unread
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [2:0] ctl_cache_region,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire       ctl_discard,

    // Descriptors from the feed
    input wire        feed_desc_valid,
    input wire [63:0] feed_desc,

    // Forward FFT output
    input wire                 dif_out_valid,
    input wire [         15:0] dif_out_re,
    input wire [         15:0] dif_out_im,
    input wire [LOG2N_MAX-1:0] dif_out_index,
    input wire                 dif_out_first,

    // Cache RAM
    output reg                  prod_cache_wr_valid,
    output reg  [LOG2N_MAX-1:0] prod_cache_wr_addr,
    output reg  [         31:0] prod_cache_wr_data,
    output reg                  prod_cache_rd_valid,
    output reg  [LOG2N_MAX-1:0] prod_cache_rd_addr,
    input  wire [         31:0] cache_rd_data,

    // Inverse FFT input and the descriptors of its frames
    output reg         prod_fft_valid,
    output reg  [11:0] prod_fft_re,
    output reg  [11:0] prod_fft_im,
    output reg         prod_desc_valid,
    output reg  [63:0] prod_desc,
    output wire        prod_busy
);

  `include "jnd_defs.vh"

  localparam integer IN_W = ACQ_FWD_OUT_W;
  localparam integer OUT_W = ACQ_INV_IN_W;
  localparam integer PROD_W = 2 * IN_W + 1;
  localparam integer QUEUE_DEPTH = 4;
  localparam [IN_W-1:0] IN_MAX = {1'b0, {(IN_W - 1) {1'b1}}};
  localparam [IN_W-1:0] IN_MIN = {1'b1, {(IN_W - 1) {1'b0}}};

  // Descriptor queue
  reg  [ADESC_W-1:0] queue_entry[0:QUEUE_DEPTH-1];
  reg  [        1:0] queue_wr_ptr;
  reg  [        1:0] queue_rd_ptr;
  wire               queue_pop = dif_out_valid && dif_out_first;
  wire [ADESC_W-1:0] queue_head = queue_entry[queue_rd_ptr];
  reg  [ADESC_W-1:0] frame_desc;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_wr_ptr <= 2'd0;
      queue_rd_ptr <= 2'd0;
    end else begin
      if (feed_desc_valid) begin
        queue_wr_ptr <= queue_wr_ptr + 2'd1;
      end
      if (queue_pop) begin
        queue_rd_ptr <= queue_rd_ptr + 2'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (feed_desc_valid) begin
      queue_entry[queue_wr_ptr] <= feed_desc;
    end
    if (queue_pop) begin
      frame_desc <= queue_head;
    end
  end

  wire [ADESC_W-1:0] point_desc = dif_out_first ? queue_head : frame_desc;
  wire [ACQ_PASS_W-1:0] point_pass = point_desc[ADESC_PASS_LSB+:ACQ_PASS_W];
  wire point_transform = dif_out_valid && (point_pass == ACQ_PASS_TRANSFORM);
  wire point_search = dif_out_valid && (point_pass != ACQ_PASS_TRANSFORM);

  // Addresses: the slot base, and the bin less the shift modulo N
  wire [LOG2N_MAX-1:0] bin_mask = ({{(LOG2N_MAX - 1) {1'b0}}, 1'b1} << ctl_log2n) - 1'b1;
  wire [LOG2N_MAX-1:0] slot_base;
  wire [LOG2N_MAX-1:0] shift = point_desc[ADESC_COARSE_LSB+:LOG2N_MAX];

  generate
    if (LOG2N_MAX > ACQ_REGION_W) begin : g_regions
      assign slot_base = {ctl_cache_region[LOG2N_MAX-ACQ_REGION_W-1:0], {ACQ_REGION_W{1'b0}}};
    end else begin : g_one_region
      assign slot_base = {LOG2N_MAX{1'b0}};
    end
  endgenerate

  function [IN_W-1:0] negate;
    input [IN_W-1:0] value;
    begin
      negate = (value == IN_MIN) ? IN_MAX : (~value + 1'b1);
    end
  endfunction

  // Transform: conjugate and write
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prod_cache_wr_valid <= 1'b0;
    end else begin
      prod_cache_wr_valid <= point_transform && !ctl_discard;
    end
  end

  always @(posedge clk) begin
    if (point_transform) begin
      prod_cache_wr_addr <= slot_base | dif_out_index;
      prod_cache_wr_data <= {negate(dif_out_im), dif_out_re};
    end
  end

  // Search: read the cache, and carry the point along with the read
  reg        search_s1;
  reg        search_s2;
  reg        search_s3;
  reg        search_s4;
  reg        search_s5;
  reg        search_s6;
  reg        search_s7;
  reg        search_s8;
  reg [15:0] point_re_s1;
  reg [15:0] point_im_s1;
  reg [15:0] point_re_s2;
  reg [15:0] point_im_s2;
  reg [15:0] point_re_s3;
  reg [15:0] point_im_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prod_cache_rd_valid <= 1'b0;
      search_s1           <= 1'b0;
      search_s2           <= 1'b0;
      search_s3           <= 1'b0;
      search_s4           <= 1'b0;
      search_s5           <= 1'b0;
      search_s6           <= 1'b0;
      search_s7           <= 1'b0;
      search_s8           <= 1'b0;
      prod_fft_valid      <= 1'b0;
      prod_desc_valid     <= 1'b0;
    end else begin
      prod_cache_rd_valid <= point_search;
      search_s1           <= point_search;
      search_s2           <= search_s1;
      search_s3           <= search_s2;
      search_s4           <= search_s3;
      search_s5           <= search_s4;
      search_s6           <= search_s5;
      search_s7           <= search_s6;
      search_s8           <= search_s7;
      prod_fft_valid      <= search_s8;
      prod_desc_valid     <= point_search && dif_out_first;
    end
  end

  always @(posedge clk) begin
    if (point_search) begin
      prod_cache_rd_addr <= slot_base | ((dif_out_index - shift) & bin_mask);
    end
    if (point_search && dif_out_first) begin
      prod_desc <= point_desc;
    end
    point_re_s1 <= dif_out_re;
    point_im_s1 <= dif_out_im;
    point_re_s2 <= point_re_s1;
    point_im_s2 <= point_im_s1;
    point_re_s3 <= point_re_s2;
    point_im_s3 <= point_im_s2;
  end

  // Complex product with the stored conjugate. Each real product is made of
  // a 16 x 8 product with the low byte of the code, unsigned, and one with the
  // high byte, signed, because a whole 16 x 16 product missed the clock.
  wire signed [IN_W-1:0] code_re = cache_rd_data[IN_W-1:0];
  wire signed [IN_W-1:0] code_im = cache_rd_data[2*IN_W-1:IN_W];
  wire signed [IN_W-1:0] data_re = point_re_s3;
  wire signed [IN_W-1:0] data_im = point_im_s3;

  function signed [IN_W+8:0] times_low;
    input signed [IN_W-1:0] data;
    input [7:0] code_low;
    begin
      times_low = data * $signed({1'b0, code_low});
    end
  endfunction

  function signed [IN_W+7:0] times_high;
    input signed [IN_W-1:0] data;
    input signed [7:0] code_high;
    begin
      times_high = data * code_high;
    end
  endfunction

  reg signed [IN_W+8:0] rr_low_s4;
  reg signed [IN_W+7:0] rr_high_s4;
  reg signed [IN_W+8:0] ii_low_s4;
  reg signed [IN_W+7:0] ii_high_s4;
  reg signed [IN_W+8:0] ri_low_s4;
  reg signed [IN_W+7:0] ri_high_s4;
  reg signed [IN_W+8:0] ir_low_s4;
  reg signed [IN_W+7:0] ir_high_s4;

  always @(posedge clk) begin
    rr_low_s4  <= times_low(data_re, code_re[7:0]);
    rr_high_s4 <= times_high(data_re, code_re[15:8]);
    ii_low_s4  <= times_low(data_im, code_im[7:0]);
    ii_high_s4 <= times_high(data_im, code_im[15:8]);
    ri_low_s4  <= times_low(data_re, code_im[7:0]);
    ri_high_s4 <= times_high(data_re, code_im[15:8]);
    ir_low_s4  <= times_low(data_im, code_re[7:0]);
    ir_high_s4 <= times_high(data_im, code_re[15:8]);
  end

  function signed [2*IN_W-1:0] join_bytes;
    input signed [IN_W+8:0] low;
    input signed [IN_W+7:0] high;
    begin
      join_bytes = {{(IN_W - 9) {low[IN_W+8]}}, low} + {high, 8'd0};
    end
  endfunction

  reg signed [2*IN_W-1:0] product_rr_s5;
  reg signed [2*IN_W-1:0] product_ii_s5;
  reg signed [2*IN_W-1:0] product_ri_s5;
  reg signed [2*IN_W-1:0] product_ir_s5;

  always @(posedge clk) begin
    product_rr_s5 <= join_bytes(rr_low_s4, rr_high_s4);
    product_ii_s5 <= join_bytes(ii_low_s4, ii_high_s4);
    product_ri_s5 <= join_bytes(ri_low_s4, ri_high_s4);
    product_ir_s5 <= join_bytes(ir_low_s4, ir_high_s4);
  end

  // Sums, then rounded down and clipped to the inverse input. The shift
  // leaves noise-like products at 1/32 (up to 16,384 points) or 1/16 of full
  // scale, so that the coherent products of a strong signal, whose largest
  // bins reach about ten times the rms, are rarely clipped, while the inverse
  // output keeps some 14 levels of noise. The sum and the rounding half are
  // added in two halves of 16 bits, because a 33-bit add missed the clock.
  reg [2:0] round_shift;

  always @(*) begin
    case (ctl_log2n)
      4'd12:   round_shift = 3'd7;
      4'd13:   round_shift = 3'd6;
      4'd14:   round_shift = 3'd4;
      default: round_shift = 3'd3;
    endcase
  end

  wire [15:0] round_half = 16'd1 << (round_shift - 3'd1);

  // Low halves with the rounding half, and the subtraction's carry in
  reg [17:0] re_low_s6;
  reg [17:0] im_low_s6;
  reg [16:0] re_a_high_s6;
  reg [16:0] re_b_high_s6;
  reg [16:0] im_a_high_s6;
  reg [16:0] im_b_high_s6;

  always @(posedge clk) begin
    re_low_s6    <= {2'b00, product_rr_s5[15:0]} + {2'b00, ~product_ii_s5[15:0]} +
        {2'b00, round_half} + 18'd1;
    im_low_s6    <= {2'b00, product_ri_s5[15:0]} + {2'b00, product_ir_s5[15:0]} +
        {2'b00, round_half};
    re_a_high_s6 <= {product_rr_s5[2*IN_W-1], product_rr_s5[2*IN_W-1:16]};
    re_b_high_s6 <= ~{product_ii_s5[2*IN_W-1], product_ii_s5[2*IN_W-1:16]};
    im_a_high_s6 <= {product_ri_s5[2*IN_W-1], product_ri_s5[2*IN_W-1:16]};
    im_b_high_s6 <= {product_ir_s5[2*IN_W-1], product_ir_s5[2*IN_W-1:16]};
  end

  reg signed [PROD_W-1:0] rounded_re_s7;
  reg signed [PROD_W-1:0] rounded_im_s7;

  always @(posedge clk) begin
    rounded_re_s7 <= {re_a_high_s6 + re_b_high_s6 + {15'd0, re_low_s6[17:16]}, re_low_s6[15:0]};
    rounded_im_s7 <= {im_a_high_s6 + im_b_high_s6 + {15'd0, im_low_s6[17:16]}, im_low_s6[15:0]};
  end

  function [OUT_W-1:0] clip;
    input signed [PROD_W-1:0] value;
    begin
      if (value > $signed({{(PROD_W - OUT_W + 1) {1'b0}}, {(OUT_W - 1) {1'b1}}})) begin
        clip = {1'b0, {(OUT_W - 1) {1'b1}}};
      end else if (value < $signed({{(PROD_W - OUT_W + 1) {1'b1}}, {(OUT_W - 1) {1'b0}}})) begin
        clip = {1'b1, {(OUT_W - 1) {1'b0}}};
      end else begin
        clip = value[OUT_W-1:0];
      end
    end
  endfunction

  reg signed [PROD_W-1:0] shifted_re_s8;
  reg signed [PROD_W-1:0] shifted_im_s8;

  always @(posedge clk) begin
    shifted_re_s8 <= rounded_re_s7 >>> round_shift;
    shifted_im_s8 <= rounded_im_s7 >>> round_shift;
    prod_fft_re   <= clip(shifted_re_s8);
    prod_fft_im   <= clip(shifted_im_s8);
  end

  assign prod_busy = dif_out_valid || search_s1 || search_s2 || search_s3 || search_s4 || search_s5 ||
      search_s6 || search_s7 || search_s8 || prod_fft_valid ||
      prod_cache_wr_valid;

endmodule
