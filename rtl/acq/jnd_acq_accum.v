// Noncoherent sums behind the inverse FFT. The first N/2 lags of every frame
// are squared and added into a buffer of two lags per word: the even lag reads
// its word, and the sum is written three cycles later, so reads fall on one
// parity of cycles and writes on the other. During a cell's last segment we
// keep the cell's peak, and the first cell in order with a larger peak wins.
// In the rerun of the winner the lags near its peak are left out, which gives
// the second peak.
module jnd_acq_accum #(
    parameter integer LOG2N_MAX = 15,
    parameter integer INV_OUT_W = 29
) (
    input wire clk,
    input wire rst_n,

    // Control
    input wire [ 3:0] ctl_log2n,
    input wire [13:0] ctl_zone,
    input wire        ctl_discard,
    input wire        ctl_accum_start,

    // Descriptors from the product
    input wire        prod_desc_valid,
    input wire [63:0] prod_desc,

    // Inverse FFT output
    input wire                 dit_out_valid,
    input wire [INV_OUT_W-1:0] dit_out_re,
    input wire [INV_OUT_W-1:0] dit_out_im,
    input wire [LOG2N_MAX-1:0] dit_out_index,
    input wire                 dit_out_first,

    // Results
    output reg  [39:0] accum_peak,
    output reg  [14:0] accum_lag,
    output reg  [ 7:0] accum_fine,
    output reg  [31:0] accum_freq,
    output reg  [15:0] accum_shift,
    output reg  [39:0] accum_second,
    output wire        accum_busy
);

  `include "jnd_defs.vh"

  localparam integer Y_W = INV_OUT_W;
  localparam integer M_W = ACQ_MAG_IN_W;
  localparam integer HALF_W = M_W / 2;
  localparam integer SQ_W = 2 * M_W;
  localparam integer SUM_W = SQ_W + 1;
  localparam integer V_W = ACQ_SURF_W;
  localparam integer LAG_W = ACQ_LAG_W;
  localparam integer PAIR_W = LOG2N_MAX - 2;
  localparam integer QUEUE_DEPTH = 4;

  // Descriptor queue, popped by the first point of a frame
  reg  [ADESC_W-1:0] queue_entry[0:QUEUE_DEPTH-1];
  reg  [        1:0] queue_wr_ptr;
  reg  [        1:0] queue_rd_ptr;
  wire               queue_pop = dit_out_valid && dit_out_first;
  wire [ADESC_W-1:0] queue_head = queue_entry[queue_rd_ptr];
  reg  [ADESC_W-1:0] frame_desc;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_wr_ptr <= 2'd0;
      queue_rd_ptr <= 2'd0;
    end else begin
      if (prod_desc_valid) begin
        queue_wr_ptr <= queue_wr_ptr + 2'd1;
      end
      if (queue_pop) begin
        queue_rd_ptr <= queue_rd_ptr + 2'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (prod_desc_valid) begin
      queue_entry[queue_wr_ptr] <= prod_desc;
    end
    if (queue_pop) begin
      frame_desc <= queue_head;
    end
  end

  wire [ADESC_W-1:0] point_desc = dit_out_first ? queue_head : frame_desc;
  wire [LAG_W:0] half = {{LAG_W{1'b0}}, 1'b1} << (ctl_log2n - 4'd1);
  wire [LAG_W:0] point_index = {{(LAG_W + 1 - LOG2N_MAX) {1'b0}}, dit_out_index};
  wire point_use = dit_out_valid && (point_index < half) && !ctl_discard;

  // Lags near the peak, in the rerun only: circular distance at most the zone
  wire [LAG_W-1:0] half_mask = half[LAG_W-1:0] - 1'b1;
  wire [LAG_W-1:0] lag_diff = (point_index[LAG_W-1:0] - accum_lag) & half_mask;
  wire [LAG_W:0] zone_far = half - {2'b00, ctl_zone};
  wire point_rerun = (point_desc[ADESC_PASS_LSB+:ACQ_PASS_W] == ACQ_PASS_RERUN);
  wire point_near = point_rerun && (({1'b0, lag_diff} <= {2'b00, ctl_zone}) ||
      ({2'b00, ctl_zone} >= half) || ({1'b0, lag_diff} >= zone_far));

  // Stage 1: magnitudes of both rails, limited to M_W bits. A rail of 2^M_W
  // or more always gives a term past 32 bits, so it only sets a flag that
  // forces the clipped term.
  function [M_W-1:0] magnitude;
    input [Y_W-1:0] value;
    begin
      magnitude = value[Y_W-1] ? (~value[M_W-1:0] + 1'b1) : value[M_W-1:0];
    end
  endfunction

  function beyond;
    input [Y_W-1:0] value;
    begin
      if (value[Y_W-1]) begin
        beyond = !(&value[Y_W-2:M_W]) || (value[M_W-1:0] == {M_W{1'b0}});
      end else begin
        beyond = |value[Y_W-2:M_W];
      end
    end
  endfunction

  reg           use_s1;
  reg [  M_W-1:0] mag_re_s1;
  reg [  M_W-1:0] mag_im_s1;
  reg           over_s1;
  reg [LAG_W-1:0] lag_s1;
  reg           near_s1;
  reg           first_s1;
  reg           last_s1;
  reg           main_s1;
  reg           rerun_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      use_s1 <= 1'b0;
    end else begin
      use_s1 <= point_use;
    end
  end

  always @(posedge clk) begin
    mag_re_s1 <= magnitude(dit_out_re);
    mag_im_s1 <= magnitude(dit_out_im);
    over_s1   <= beyond(dit_out_re) || beyond(dit_out_im);
    lag_s1    <= point_index[LAG_W-1:0];
    near_s1   <= point_near;
    first_s1  <= point_desc[ADESC_SEG_FIRST];
    last_s1   <= point_desc[ADESC_SEG_LAST];
    main_s1   <= (point_desc[ADESC_PASS_LSB+:ACQ_PASS_W] == ACQ_PASS_MAIN);
    rerun_s1  <= point_rerun;
  end

  // Stages 2 to 4: squares from 8-bit halves, then the sum of the rails in
  // two halves
  reg              use_s2;
  reg              use_s3;
  reg              use_s4;
  reg [2*HALF_W-1:0] re_hh_s2;
  reg [2*HALF_W-1:0] re_ll_s2;
  reg [2*HALF_W-1:0] re_hl_s2;
  reg [2*HALF_W-1:0] im_hh_s2;
  reg [2*HALF_W-1:0] im_ll_s2;
  reg [2*HALF_W-1:0] im_hl_s2;
  reg [  SQ_W-1:0] re_sq_s3;
  reg [  SQ_W-1:0] im_sq_s3;
  reg [      16:0] power_low_s4;
  reg [SUM_W-17:0] power_high_s4;
  reg [LAG_W-1:0] lag_s2;
  reg [LAG_W-1:0] lag_s3;
  reg [LAG_W-1:0] lag_s4;
  reg [       4:0] flags_s2;
  reg [       4:0] flags_s3;
  reg [       4:0] flags_s4;
  reg              over_s2;
  reg              over_s3;
  reg              over_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      use_s2 <= 1'b0;
      use_s3 <= 1'b0;
      use_s4 <= 1'b0;
    end else begin
      use_s2 <= use_s1;
      use_s3 <= use_s2;
      use_s4 <= use_s3;
    end
  end

  always @(posedge clk) begin
    re_hh_s2 <= mag_re_s1[M_W-1:HALF_W] * mag_re_s1[M_W-1:HALF_W];
    re_ll_s2 <= mag_re_s1[HALF_W-1:0] * mag_re_s1[HALF_W-1:0];
    re_hl_s2 <= mag_re_s1[M_W-1:HALF_W] * mag_re_s1[HALF_W-1:0];
    im_hh_s2 <= mag_im_s1[M_W-1:HALF_W] * mag_im_s1[M_W-1:HALF_W];
    im_ll_s2 <= mag_im_s1[HALF_W-1:0] * mag_im_s1[HALF_W-1:0];
    im_hl_s2 <= mag_im_s1[M_W-1:HALF_W] * mag_im_s1[HALF_W-1:0];
    re_sq_s3 <= {re_hh_s2, re_ll_s2} + {{(HALF_W - 1) {1'b0}}, re_hl_s2, {(HALF_W + 1) {1'b0}}};
    im_sq_s3 <= {im_hh_s2, im_ll_s2} + {{(HALF_W - 1) {1'b0}}, im_hl_s2, {(HALF_W + 1) {1'b0}}};
    power_low_s4  <= {1'b0, re_sq_s3[15:0]} + {1'b0, im_sq_s3[15:0]};
    power_high_s4 <= {1'b0, re_sq_s3[SQ_W-1:16]} + {1'b0, im_sq_s3[SQ_W-1:16]};
    lag_s2   <= lag_s1;
    lag_s3   <= lag_s2;
    lag_s4   <= lag_s3;
    flags_s2 <= {rerun_s1, main_s1, last_s1, first_s1, near_s1};
    flags_s3 <= flags_s2;
    flags_s4 <= flags_s3;
    over_s2  <= over_s1;
    over_s3  <= over_s2;
    over_s4  <= over_s3;
  end

  // Stage 5: the carry of the low half, and the scale to the surface units.
  // The inverse output is y 2^(21 - 2 log2 N), so |y|^2 / 2^(2 log2 N - 19)
  // is the power shifted left by 2 log2 N - 23 bits.
  wire [SUM_W-1:0] power_s4 = {power_high_s4 + {{(SUM_W - 17) {1'b0}}, power_low_s4[16]},
                               power_low_s4[15:0]};
  reg  [SUM_W+6:0] power_scaled;

  always @(*) begin
    case (ctl_log2n)
      4'd12:   power_scaled = {6'd0, power_s4, 1'd0};
      4'd13:   power_scaled = {4'd0, power_s4, 3'd0};
      4'd14:   power_scaled = {2'd0, power_s4, 5'd0};
      default: power_scaled = {power_s4, 7'd0};
    endcase
  end

  reg        mag_valid;
  reg [31:0] mag;
  reg [LAG_W-1:0] mag_lag;
  reg [       4:0] mag_flags;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mag_valid <= 1'b0;
    end else begin
      mag_valid <= use_s4;
    end
  end

  always @(posedge clk) begin
    mag       <= (over_s4 || (|power_scaled[SUM_W+6:32])) ? 32'hFFFF_FFFF : power_scaled[31:0];
    mag_lag   <= lag_s4;
    mag_flags <= flags_s4;
  end

  wire mag_near = mag_flags[0];
  wire mag_first = mag_flags[1];

  // Read of the pair at its even lag, then the sums, then the write
  wire          pair_read = mag_valid && !mag_lag[0] && !mag_first;
  wire [2*V_W-1:0] ram_rdata;
  reg  [2*V_W-1:0] ram_rdata_q;
  reg  [   V_W-1:0] even_mag_r1;
  reg  [   V_W-1:0] even_mag_r2;
  reg  [   V_W-1:0] odd_mag_r2;
  reg              odd_r1;
  reg              pair_r2;
  reg              pair_r3;
  reg              first_r1;
  reg  [   2:0] flags_r1;
  reg  [   2:0] flags_r2;
  reg  [   2:0] flags_r3;
  reg              even_near_r1;
  reg              even_near_r2;
  reg              even_near_r3;
  reg              odd_near_r2;
  reg              odd_near_r3;
  reg  [LAG_W-1:0] pair_lag_r2;
  reg  [LAG_W-1:0] pair_lag_r3;
  reg  [   V_W-1:0] even_sum_r3;
  reg  [   V_W-1:0] odd_sum_r3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      odd_r1  <= 1'b0;
      pair_r2 <= 1'b0;
      pair_r3 <= 1'b0;
    end else begin
      odd_r1  <= mag_valid && !mag_lag[0];
      pair_r2 <= odd_r1 && mag_valid && mag_lag[0];
      pair_r3 <= pair_r2;
    end
  end

  always @(posedge clk) begin
    if (mag_valid && !mag_lag[0]) begin
      even_mag_r1  <= {{(V_W - 32) {1'b0}}, mag};
      even_near_r1 <= mag_near;
      first_r1     <= mag_first;
      flags_r1     <= mag_flags[4:2];
    end
    ram_rdata_q  <= first_r1 ? {2 * V_W{1'b0}} : ram_rdata;
    even_mag_r2  <= even_mag_r1;
    even_near_r2 <= even_near_r1;
    flags_r2     <= flags_r1;
    odd_mag_r2   <= {{(V_W - 32) {1'b0}}, mag};
    odd_near_r2  <= mag_near;
    pair_lag_r2  <= {mag_lag[LAG_W-1:1], 1'b0};
    even_sum_r3  <= ram_rdata_q[V_W-1:0] + even_mag_r2;
    odd_sum_r3   <= ram_rdata_q[2*V_W-1:V_W] + odd_mag_r2;
    even_near_r3 <= even_near_r2;
    odd_near_r3  <= odd_near_r2;
    pair_lag_r3  <= pair_lag_r2;
    flags_r3     <= flags_r2;
  end

  // Surface buffer, one port: reads at the even lags, writes two cycles later
  wire [PAIR_W-1:0] read_pair = mag_lag[PAIR_W:1];
  wire [PAIR_W-1:0] write_pair = pair_lag_r3[PAIR_W:1];

  jnd_ram_sp #(
      .WIDTH(2 * V_W),
      .DEPTH(1 << PAIR_W)
  ) u_ram (
      .clk      (clk),
      .ram_en   (pair_read || pair_r3),
      .ram_we   (pair_r3),
      .ram_addr (pair_r3 ? write_pair : read_pair),
      .ram_wdata({odd_sum_r3, even_sum_r3}),
      .ram_rdata(ram_rdata)
  );

  // Peak of the pair: the even lag wins a tie
  reg              best_r4;
  reg              best_ok_r4;
  reg  [   V_W-1:0] best_value_r4;
  reg  [LAG_W-1:0] best_lag_r4;
  reg              main_r4;
  reg              rerun_r4;
  reg              frame_end_r4;
  wire             last_pair_r3 = (pair_lag_r3 == half_mask - 1'b1);
  wire             even_ok = !even_near_r3;
  wire             odd_ok = !odd_near_r3;
  wire             odd_wins = odd_ok && (!even_ok || (odd_sum_r3 > even_sum_r3));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      best_r4      <= 1'b0;
      frame_end_r4 <= 1'b0;
    end else begin
      best_r4      <= pair_r3 && flags_r3[0];
      frame_end_r4 <= pair_r3 && flags_r3[0] && last_pair_r3;
    end
  end

  always @(posedge clk) begin
    best_ok_r4    <= even_ok || odd_ok;
    best_value_r4 <= odd_wins ? odd_sum_r3 : even_sum_r3;
    best_lag_r4   <= odd_wins ? {pair_lag_r3[LAG_W-1:1], 1'b1} : pair_lag_r3;
    main_r4       <= flags_r3[1];
    rerun_r4      <= flags_r3[2];
  end

  // Peak of the cell, then the winner or the second peak
  reg              cell_any;
  reg  [   V_W-1:0] cell_value;
  reg  [LAG_W-1:0] cell_lag;
  reg              cell_done;
  reg              cell_main;
  reg              cell_rerun;
  reg  [         7:0] cell_fine;
  reg  [        31:0] cell_freq;
  reg  [        15:0] cell_shift;
  reg              pair_first_r4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cell_any      <= 1'b0;
      cell_done     <= 1'b0;
      pair_first_r4 <= 1'b1;
    end else begin
      cell_done <= frame_end_r4;
      if (best_r4) begin
        pair_first_r4 <= frame_end_r4;
        if (best_ok_r4 && (pair_first_r4 || !cell_any || best_value_r4 > cell_value)) begin
          cell_any <= 1'b1;
        end else if (pair_first_r4) begin
          cell_any <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (best_r4 && best_ok_r4 && (pair_first_r4 || !cell_any || best_value_r4 > cell_value)) begin
      cell_value <= best_value_r4;
      cell_lag   <= best_lag_r4;
    end
    if (frame_end_r4) begin
      cell_main  <= main_r4;
      cell_rerun <= rerun_r4;
      cell_fine  <= frame_desc[ADESC_FINE_LSB+:8];
      cell_freq  <= frame_desc[ADESC_FREQ_LSB+:32];
      cell_shift <= frame_desc[ADESC_COARSE_LSB+:16];
    end
  end

  reg accum_found;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accum_found  <= 1'b0;
      accum_peak   <= {V_W{1'b0}};
      accum_lag    <= {LAG_W{1'b0}};
      accum_fine   <= 8'd0;
      accum_freq   <= 32'd0;
      accum_shift  <= 16'd0;
      accum_second <= {V_W{1'b0}};
    end else if (ctl_accum_start) begin
      accum_found  <= 1'b0;
      accum_second <= {V_W{1'b0}};
    end else if (cell_done) begin
      if (cell_main && cell_any && (!accum_found || cell_value > accum_peak)) begin
        accum_found <= 1'b1;
        accum_peak  <= cell_value;
        accum_lag   <= cell_lag;
        accum_fine  <= cell_fine;
        accum_freq  <= cell_freq;
        accum_shift <= cell_shift;
      end
      if (cell_rerun) begin
        accum_second <= cell_any ? cell_value : {V_W{1'b0}};
      end
    end
  end

  assign accum_busy = dit_out_valid || use_s1 || use_s2 || use_s3 || use_s4 || mag_valid || odd_r1 || pair_r2 ||
      pair_r3 || best_r4 || cell_done;

endmodule
