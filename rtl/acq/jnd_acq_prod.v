// Between the two FFTs. A replica frame leaving the forward FFT is written,
// conjugated, into its cache slot. A search frame is multiplied point by point
// with the cached transform read at the bin less the coarse shift, and the
// products, rounded to the inverse input, go on to the inverse FFT. Frame
// descriptors wait in a queue until their frame leaves the forward FFT.
module jnd_acq_prod #(
    parameter integer LOG2N_MAX = 15,
    parameter integer INV_IN_W  = 20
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
    output reg                 prod_fft_valid,
    output reg  [INV_IN_W-1:0] prod_fft_re,
    output reg  [INV_IN_W-1:0] prod_fft_im,
    output reg                 prod_desc_valid,
    output reg  [        63:0] prod_desc,
    output wire                prod_busy
);

  `include "jnd_defs.vh"

  localparam integer IN_W = ACQ_FWD_OUT_W;
  localparam integer OUT_W = INV_IN_W;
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
  reg        search_s9;
  reg        search_s10;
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
      search_s9           <= 1'b0;
      search_s10          <= 1'b0;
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
      search_s9           <= search_s8;
      search_s10          <= search_s9;
      prod_fft_valid      <= search_s10;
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

  // Complex product with the stored conjugate. Each real product is built
  // from four 8 x 8 byte products, because a 16 x 16 product, and even a
  // 16 x 8 one, missed the clock. Each product first takes its own copy of its
  // operands, because the code's sign bit alone fed 34 inputs.
  wire signed [IN_W-1:0] code_re = cache_rd_data[IN_W-1:0];
  wire signed [IN_W-1:0] code_im = cache_rd_data[2*IN_W-1:IN_W];
  reg [IN_W-1:0] data_s4 [0:3];
  reg [IN_W-1:0] code_s4 [0:3];

  // Products 0 to 3: re x re, im x im, re x im, im x re
  always @(posedge clk) begin
    data_s4[0] <= point_re_s3;
    code_s4[0] <= code_re;
    data_s4[1] <= point_im_s3;
    code_s4[1] <= code_im;
    data_s4[2] <= point_re_s3;
    code_s4[2] <= code_im;
    data_s4[3] <= point_im_s3;
    code_s4[3] <= code_re;
  end

  // Byte products: the high bytes are signed, the low ones unsigned
  reg signed [15:0] high_high_s5 [0:3];
  reg signed [17:0] high_low_s5  [0:3];
  reg signed [17:0] low_high_s5  [0:3];
  reg        [15:0] low_low_s5   [0:3];
  integer product;

  always @(posedge clk) begin
    for (product = 0; product < 4; product = product + 1) begin
      high_high_s5[product] <= $signed(data_s4[product][15:8]) * $signed(code_s4[product][15:8]);
      high_low_s5[product]  <= $signed(data_s4[product][15:8]) * $signed({1'b0, code_s4[product][7:0]});
      low_high_s5[product]  <= $signed({1'b0, data_s4[product][7:0]}) * $signed(code_s4[product][15:8]);
      low_low_s5[product]   <= data_s4[product][7:0] * code_s4[product][7:0];
    end
  end

  // Cross terms, then the whole products
  reg signed [18:0] cross_s6 [0:3];
  reg        [31:0] outer_s6 [0:3];
  reg signed [2*IN_W-1:0] product_s7 [0:3];

  always @(posedge clk) begin
    for (product = 0; product < 4; product = product + 1) begin
      cross_s6[product]   <= {high_low_s5[product][17], high_low_s5[product]} +
          {low_high_s5[product][17], low_high_s5[product]};
      outer_s6[product]   <= {high_high_s5[product], low_low_s5[product]};
      product_s7[product] <= outer_s6[product] + {{5{cross_s6[product][18]}}, cross_s6[product], 8'd0};
    end
  end

  wire signed [2*IN_W-1:0] product_rr_s7 = product_s7[0];
  wire signed [2*IN_W-1:0] product_ii_s7 = product_s7[1];
  wire signed [2*IN_W-1:0] product_ri_s7 = product_s7[2];
  wire signed [2*IN_W-1:0] product_ir_s7 = product_s7[3];

  // Sums with the rounding half, then the shift and the saturation to the
  // inverse input. A product of spectra that the feed and the cache can give
  // stays below 2^26.5, so the saturation never acts on them. The sum and the
  // rounding half are added in two halves of 16 bits, because a 33-bit add
  // missed the clock.
  localparam [15:0] ROUND_HALF = 16'd1 << (ACQ_PROD_SHIFT - 1);

  // Low halves with the rounding half, and the subtraction's carry in
  reg [17:0] re_low_s8;
  reg [17:0] im_low_s8;
  reg [16:0] re_a_high_s8;
  reg [16:0] re_b_high_s8;
  reg [16:0] im_a_high_s8;
  reg [16:0] im_b_high_s8;

  always @(posedge clk) begin
    re_low_s8    <= {2'b00, product_rr_s7[15:0]} + {2'b00, ~product_ii_s7[15:0]} +
        {2'b00, ROUND_HALF} + 18'd1;
    im_low_s8    <= {2'b00, product_ri_s7[15:0]} + {2'b00, product_ir_s7[15:0]} +
        {2'b00, ROUND_HALF};
    re_a_high_s8 <= {product_rr_s7[2*IN_W-1], product_rr_s7[2*IN_W-1:16]};
    re_b_high_s8 <= ~{product_ii_s7[2*IN_W-1], product_ii_s7[2*IN_W-1:16]};
    im_a_high_s8 <= {product_ri_s7[2*IN_W-1], product_ri_s7[2*IN_W-1:16]};
    im_b_high_s8 <= {product_ir_s7[2*IN_W-1], product_ir_s7[2*IN_W-1:16]};
  end

  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [PROD_W-1:0] rounded_re_s9;
  reg signed [PROD_W-1:0] rounded_im_s9;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    rounded_re_s9 <= {re_a_high_s8 + re_b_high_s8 + {15'd0, re_low_s8[17:16]}, re_low_s8[15:0]};
    rounded_im_s9 <= {im_a_high_s8 + im_b_high_s8 + {15'd0, im_low_s8[17:16]}, im_low_s8[15:0]};
  end

  localparam integer SHIFTED_W = PROD_W - ACQ_PROD_SHIFT;

  function [OUT_W-1:0] clip;
    input signed [SHIFTED_W-1:0] value;
    begin
      if (value > $signed({{(SHIFTED_W - OUT_W + 1) {1'b0}}, {(OUT_W - 1) {1'b1}}})) begin
        clip = {1'b0, {(OUT_W - 1) {1'b1}}};
      end else if (value < $signed({{(SHIFTED_W - OUT_W + 1) {1'b1}}, {(OUT_W - 1) {1'b0}}})) begin
        clip = {1'b1, {(OUT_W - 1) {1'b0}}};
      end else begin
        clip = value[OUT_W-1:0];
      end
    end
  endfunction

  // The low bits only carried the rounding
  reg signed [SHIFTED_W-1:0] shifted_re_s10;
  reg signed [SHIFTED_W-1:0] shifted_im_s10;

  always @(posedge clk) begin
    shifted_re_s10 <= rounded_re_s9[PROD_W-1:ACQ_PROD_SHIFT];
    shifted_im_s10 <= rounded_im_s9[PROD_W-1:ACQ_PROD_SHIFT];
    prod_fft_re    <= clip(shifted_re_s10);
    prod_fft_im    <= clip(shifted_im_s10);
  end

  assign prod_busy = dif_out_valid || search_s1 || search_s2 || search_s3 || search_s4 || search_s5 ||
      search_s6 || search_s7 || search_s8 || search_s9 || search_s10 || prod_fft_valid ||
      prod_cache_wr_valid;

endmodule
