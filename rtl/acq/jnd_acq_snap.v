// Resampler and snapshot memory. From the second sample tick after a start we
// sum the selected conditioned input and step a fractional NCO by the rate; on
// each NCO carry the sum becomes one point, rounded and clipped to 4-bit I and
// Q, and four points fill one RAM word. The search reads the words back while
// no snapshot is being taken.
module jnd_acq_snap (
    clk,
    rst_n,
    tb_tick,
    tb_sample_count,
    cond_i,
    cond_q,
    cond_blank,
    ctl_snap_start,
    ctl_snap_stop,
    ctl_snap_input,
    ctl_snap_quant,
    ctl_snap_rate,
    ctl_snap_points,
    snap_busy,
    snap_done,
    snap_stamp,
    feed_rd_valid,
    feed_rd_addr,
    snap_rd_data
);

  `include "jnd_defs.vh"

  input wire clk;
  input wire rst_n;

  // Sample grid and conditioned inputs
  input wire tb_tick;
  input wire [63:0] tb_sample_count;
  input wire [MAX_INPUTS*CS_W-1:0] cond_i;
  input wire [MAX_INPUTS*CS_W-1:0] cond_q;
  input wire [MAX_INPUTS-1:0] cond_blank;

  // Control
  input wire ctl_snap_start;
  input wire ctl_snap_stop;
  input wire [INPUT_SEL_W-1:0] ctl_snap_input;
  input wire [2:0] ctl_snap_quant;
  input wire [31:0] ctl_snap_rate;
  input wire [17:0] ctl_snap_points;
  output reg snap_busy;
  output reg snap_done;
  output reg [63:0] snap_stamp;

  // Search reads: data two cycles after the address
  input wire feed_rd_valid;
  input wire [14:0] feed_rd_addr;
  output reg [31:0] snap_rd_data;

  localparam integer SUM_W = 11;
  localparam integer ROUND_W = 12;
  localparam integer WORD_DEPTH = ACQ_SNAP_POINTS / 4;
  localparam signed [ROUND_W-1:0] POINT_MAX = 12'sd7;
  localparam signed [ROUND_W-1:0] POINT_MIN = -12'sd8;

  // Start: the snapshot begins on the second tick, whose sample count is the
  // stamp, two more than the count at the start
  reg [1:0] snap_ticks_left;
  reg       snap_armed;
  reg       snap_run;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_armed      <= 1'b0;
      snap_ticks_left <= 2'd0;
      snap_run        <= 1'b0;
      snap_busy       <= 1'b0;
    end else if (ctl_snap_stop) begin
      snap_armed <= 1'b0;
      snap_run   <= 1'b0;
      snap_busy  <= 1'b0;
    end else if (ctl_snap_start) begin
      snap_armed      <= 1'b1;
      snap_ticks_left <= 2'd2;
      snap_run        <= 1'b0;
      snap_busy       <= 1'b1;
    end else begin
      if (snap_armed && tb_tick) begin
        snap_ticks_left <= snap_ticks_left - 2'd1;
        if (snap_ticks_left == 2'd1) begin
          snap_armed <= 1'b0;
          snap_run   <= 1'b1;
        end
      end
      if (snap_done) begin
        snap_run  <= 1'b0;
        snap_busy <= 1'b0;
      end
    end
  end

  // Stamp: the count at the start plus two, added over two cycles in halves
  // because a 64-bit add missed the clock. It is ready long before the
  // second tick.
  reg [63:0] stamp_base;
  reg        stamp_low_s1;
  reg        stamp_high_s2;
  reg        stamp_carry;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stamp_low_s1  <= 1'b0;
      stamp_high_s2 <= 1'b0;
    end else begin
      stamp_low_s1  <= ctl_snap_start;
      stamp_high_s2 <= stamp_low_s1;
    end
  end

  always @(posedge clk) begin
    if (ctl_snap_start) begin
      stamp_base <= tb_sample_count;
    end
    if (stamp_low_s1) begin
      {stamp_carry, snap_stamp[31:0]} <= {1'b0, stamp_base[31:0]} + 33'd2;
    end
    if (stamp_high_s2) begin
      snap_stamp[63:32] <= stamp_base[63:32] + {31'd0, stamp_carry};
    end
  end

  // Sample latch two cycles after the tick, as the engines take it
  reg tick_d1;
  reg tick_d2;
  reg sample_s1;
  reg signed [CS_W-1:0] sample_i_s1;
  reg signed [CS_W-1:0] sample_q_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_d1   <= 1'b0;
      tick_d2   <= 1'b0;
      sample_s1 <= 1'b0;
    end else begin
      tick_d1   <= tb_tick;
      tick_d2   <= tick_d1;
      sample_s1 <= tick_d2 && snap_run && !snap_done && !ctl_snap_stop;
    end
  end

  // Selects past the bus are refused at the push. The bus is padded to
  // every select value, blanked, so that the read stays within it.
  localparam integer SELECTS = 1 << INPUT_SEL_W;
  localparam integer PAD_W = (SELECTS - MAX_INPUTS) * CS_W;
  wire [SELECTS*CS_W-1:0] select_i = {{PAD_W{1'b0}}, cond_i};
  wire [SELECTS*CS_W-1:0] select_q = {{PAD_W{1'b0}}, cond_q};
  wire [SELECTS-1:0] select_blank = {{(SELECTS - MAX_INPUTS) {1'b1}}, cond_blank};

  always @(posedge clk) begin
    if (tick_d2) begin
      if (select_blank[ctl_snap_input]) begin
        sample_i_s1 <= {CS_W{1'b0}};
        sample_q_s1 <= {CS_W{1'b0}};
      end else begin
        sample_i_s1 <= select_i[CS_W*ctl_snap_input+:CS_W];
        sample_q_s1 <= select_q[CS_W*ctl_snap_input+:CS_W];
      end
    end
  end

  // The rate is copied at the start, so that the NCO add begins at a flop of
  // its own rather than behind the FIFO's read port
  reg [31:0] snap_rate;

  always @(posedge clk) begin
    if (ctl_snap_start) begin
      snap_rate <= ctl_snap_rate;
    end
  end

  // Integrate and dump under the fractional NCO. A sample has eight cycles,
  // so the NCO step and the sum take one cycle each.
  reg signed [SUM_W-1:0] sum_i;
  reg signed [SUM_W-1:0] sum_q;
  reg        [     30:0] nco_phase;
  reg                    add_s2;
  reg                    dump_s2;
  reg signed [  CS_W-1:0] sample_i_s2;
  reg signed [  CS_W-1:0] sample_q_s2;
  reg                    dump_s3;
  reg signed [SUM_W-1:0] dump_i_s3;
  reg signed [SUM_W-1:0] dump_q_s3;
  wire [31:0] nco_next = {1'b0, nco_phase} + snap_rate;
  wire signed [SUM_W-1:0] sum_i_next = sum_i + {{(SUM_W - CS_W) {sample_i_s2[CS_W-1]}}, sample_i_s2};
  wire signed [SUM_W-1:0] sum_q_next = sum_q + {{(SUM_W - CS_W) {sample_q_s2[CS_W-1]}}, sample_q_s2};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nco_phase <= 31'd0;
      add_s2    <= 1'b0;
      dump_s2   <= 1'b0;
      sum_i     <= {SUM_W{1'b0}};
      sum_q     <= {SUM_W{1'b0}};
      dump_s3   <= 1'b0;
    end else if (ctl_snap_start) begin
      nco_phase <= 31'd0;
      add_s2    <= 1'b0;
      dump_s2   <= 1'b0;
      sum_i     <= {SUM_W{1'b0}};
      sum_q     <= {SUM_W{1'b0}};
      dump_s3   <= 1'b0;
    end else begin
      add_s2  <= sample_s1;
      dump_s2 <= sample_s1 && nco_next[31];
      dump_s3 <= add_s2 && dump_s2;
      if (sample_s1) begin
        nco_phase <= nco_next[30:0];
      end
      if (add_s2) begin
        if (dump_s2) begin
          sum_i <= {SUM_W{1'b0}};
          sum_q <= {SUM_W{1'b0}};
        end else begin
          sum_i <= sum_i_next;
          sum_q <= sum_q_next;
        end
      end
    end
  end

  always @(posedge clk) begin
    sample_i_s2 <= sample_i_s1;
    sample_q_s2 <= sample_q_s1;
    if (add_s2) begin
      dump_i_s3 <= sum_i_next;
      dump_q_s3 <= sum_q_next;
    end
  end

  // Round half up, shift and clip to 4 bits
  function [ACQ_POINT_W-1:0] quantize;
    input signed [SUM_W-1:0] value;
    input [ACQ_QUANT_W-1:0] shift;
    reg signed [ROUND_W-1:0] widened;
    reg signed [ROUND_W-1:0] half;
    reg signed [ROUND_W-1:0] shifted;
    begin
      widened = {value[SUM_W-1], value};
      half = (shift == 3'd0) ? 12'sd0 : (12'sd1 <<< (shift - 3'd1));
      shifted = (widened + half) >>> shift;
      if (shifted > POINT_MAX) begin
        quantize = POINT_MAX[ACQ_POINT_W-1:0];
      end else if (shifted < POINT_MIN) begin
        quantize = POINT_MIN[ACQ_POINT_W-1:0];
      end else begin
        quantize = shifted[ACQ_POINT_W-1:0];
      end
    end
  endfunction

  reg        point_s4;
  reg [ 7:0] point_s4_value;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      point_s4 <= 1'b0;
    end else begin
      point_s4 <= dump_s3 && !ctl_snap_stop;
    end
  end

  always @(posedge clk) begin
    if (dump_s3) begin
      point_s4_value <= {quantize(dump_q_s3, ctl_snap_quant), quantize(dump_i_s3, ctl_snap_quant)};
    end
  end

  // Packing: point p goes to byte p mod 4 of word p / 4
  reg [17:0] point_count;
  reg [23:0] pack_word;
  reg        write_s5;
  reg [14:0] write_addr_s5;
  reg [31:0] write_data_s5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      point_count <= 18'd0;
      snap_done   <= 1'b0;
      write_s5    <= 1'b0;
    end else if (ctl_snap_start) begin
      point_count <= 18'd0;
      snap_done   <= 1'b0;
      write_s5    <= 1'b0;
    end else begin
      write_s5 <= point_s4 && (point_count[1:0] == 2'd3);
      if (point_s4) begin
        point_count <= point_count + 18'd1;
        if (point_count + 18'd1 == ctl_snap_points) begin
          snap_done <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (point_s4) begin
      case (point_count[1:0])
        2'd0: pack_word[7:0] <= point_s4_value;
        2'd1: pack_word[15:8] <= point_s4_value;
        2'd2: pack_word[23:16] <= point_s4_value;
        default: begin
          write_addr_s5 <= point_count[16:2];
          write_data_s5 <= {point_s4_value, pack_word};
        end
      endcase
    end
  end

  // Snapshot RAM; writes and search reads never overlap
  wire [31:0] ram_rdata;
  reg         read_s1;

  jnd_ram_sp #(
      .WIDTH(32),
      .DEPTH(WORD_DEPTH)
  ) u_ram (
      .clk      (clk),
      .ram_en   (write_s5 || feed_rd_valid),
      .ram_we   (write_s5),
      .ram_addr (write_s5 ? write_addr_s5 : feed_rd_addr),
      .ram_wdata(write_data_s5),
      .ram_rdata(ram_rdata)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_s1 <= 1'b0;
    end else begin
      read_s1 <= feed_rd_valid && !write_s5;
    end
  end

  always @(posedge clk) begin
    if (read_s1) begin
      snap_rd_data <= ram_rdata;
    end
  end

endmodule
