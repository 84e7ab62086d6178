// Threshold test and handoff. Every step is one multiply-add on the serial
// unit: the ratio test first, then the carrier and code rates, the code period
// with its Doppler, the epoch time, the estimate of the epoch count and its
// correction, the start sample and the start fraction. The template words are
// then copied and the load request is held until the host decides.
module jnd_acq_handoff (
    input wire clk,
    input wire rst_n,

    // Control
    input  wire        ctl_ho_go,
    input  wire        ctl_ho_abort,
    output reg         ho_done,
    output reg  [ 2:0] ho_status,
    output reg  [63:0] ho_start,

    // Request fields
    input wire [ 3:0] ctl_log2n,
    input wire [31:0] ctl_rate,
    input wire [15:0] ctl_threshold,
    input wire        ctl_ho_en,
    input wire [ 5:0] ctl_ho_channel,
    input wire [ 1:0] ctl_ho_template,
    input wire [31:0] ctl_margin,
    input wire [31:0] ctl_spp,
    input wire [31:0] ctl_offset,
    input wire [47:0] ctl_period,
    input wire [31:0] ctl_period_k,
    input wire [31:0] ctl_inv_period,
    input wire [31:0] ctl_code_base,
    input wire [31:0] ctl_code_k,

    // Search results
    input wire [39:0] accum_peak,
    input wire [39:0] accum_second,
    input wire [14:0] accum_lag,
    input wire [31:0] accum_freq,
    input wire [15:0] accum_shift,
    input wire [63:0] snap_stamp,

    // Template reads
    output reg         ho_tpl_rd_valid,
    output reg  [ 5:0] ho_tpl_rd_addr,
    input  wire        regs_tpl_rd_ready,
    input  wire [31:0] regs_tpl_rd_data,

    // Handoff load port
    output reg          acq_ho_valid,
    output reg  [  5:0] acq_ho_ch,
    output reg  [767:0] acq_ho_words,
    input  wire         host_ho_done,
    input  wire [  1:0] host_ho_result
);

  `include "jnd_defs.vh"

  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_LOAD = 4'd1;
  localparam [3:0] ST_WAIT = 4'd2;
  localparam [3:0] ST_TEMPLATE = 4'd3;
  localparam [3:0] ST_TEMPLATE_DATA = 4'd4;
  localparam [3:0] ST_PORT = 4'd5;
  localparam [3:0] ST_FINISH = 4'd6;

  // Steps, in order
  localparam [3:0] OP_TEST = 4'd0;
  localparam [3:0] OP_CARR = 4'd1;
  localparam [3:0] OP_CODE = 4'd2;
  localparam [3:0] OP_PERIOD = 4'd3;
  localparam [3:0] OP_EPOCH = 4'd4;
  localparam [3:0] OP_DISTANCE = 4'd5;
  localparam [3:0] OP_ESTIMATE = 4'd6;
  localparam [3:0] OP_TIME = 4'd7;
  localparam [3:0] OP_EXCESS = 4'd8;
  localparam [3:0] OP_EXCESS_LESS = 4'd9;
  localparam [3:0] OP_CHOSEN = 4'd10;
  localparam [3:0] OP_CEIL = 4'd11;
  localparam [3:0] OP_START = 4'd12;
  localparam [3:0] OP_FRAC = 4'd13;

  // Host decisions
  localparam [1:0] RESULT_STARTED = 2'd0;
  localparam [1:0] RESULT_BUSY = 2'd1;

  localparam [47:0] B_ONE = 48'd1;
  localparam [47:0] B_MINUS_ONE = {48{1'b1}};
  localparam [47:0] B_MINUS_SECOND = -48'sd16777216;
  localparam [47:0] B_FRACTION = 48'd16777215;

  reg [3:0] state;
  reg [3:0] op;
  reg       abort_seen;

  // Results of the steps
  reg [47:0] carr_rate;
  reg [31:0] code_rate;
  reg [47:0] period;
  reg [63:0] epoch_time;
  reg [39:0] distance;
  reg [22:0] estimate;
  reg [79:0] time_first;
  reg [79:0] excess;
  reg        excess_less_negative;
  reg [79:0] time_chosen;
  reg [63:0] start_ceil;
  reg [23:0] start_delay;
  reg [31:0] start_frac;

  // Doppler in cycles per point times 2^32
  reg [36:0] doppler;

  always @(*) begin
    case (ctl_log2n)
      4'd12:   doppler = {accum_shift[15], accum_shift, 20'd0};
      4'd13:   doppler = {{2{accum_shift[15]}}, accum_shift, 19'd0};
      4'd14:   doppler = {{3{accum_shift[15]}}, accum_shift, 18'd0};
      default: doppler = {{4{accum_shift[15]}}, accum_shift, 17'd0};
    endcase
    doppler = doppler + {{5{accum_freq[31]}}, accum_freq};
  end

  // Serial multiply-add
  reg          mul_start;
  reg  [ 79:0] mul_a;
  reg  [ 47:0] mul_b;
  reg  [127:0] mul_c;
  wire         mul_done;
  // Every step reads the sign and its own slice of the result
  /* verilator lint_off UNUSEDSIGNAL */
  wire [127:0] mul_result;
  /* verilator lint_on UNUSEDSIGNAL */

  jnd_acq_muladd u_muladd (
      .clk       (clk),
      .rst_n     (rst_n),
      .mul_start (mul_start),
      .mul_a     (mul_a),
      .mul_b     (mul_b),
      .mul_c     (mul_c),
      .mul_done  (mul_done),
      .mul_result(mul_result)
  );

  // Operands of each step
  wire [79:0] peak_shifted = {28'd0, accum_peak, 12'd0};
  wire signed [1:0] choice = (estimate != 23'd0 && !excess_less_negative) ? -2'sd1 :
      (!excess[79] ? 2'sd0 : 2'sd1);

  always @(posedge clk) begin
    if (state == ST_LOAD) begin
      case (op)
        OP_TEST: begin
          mul_a <= {40'd0, accum_second};
          mul_b <= -{32'd0, ctl_threshold};
          mul_c <= {48'd0, peak_shifted};
        end
        OP_CARR: begin
          mul_a <= {{43{doppler[36]}}, doppler};
          mul_b <= {16'd0, ctl_rate};
          mul_c <= 128'd0;
        end
        OP_CODE: begin
          mul_a <= {{32{carr_rate[47]}}, carr_rate};
          mul_b <= {{16{ctl_code_k[31]}}, ctl_code_k};
          mul_c <= {42'd0, ctl_code_base, 54'd0};
        end
        OP_PERIOD: begin
          mul_a <= {{32{carr_rate[47]}}, carr_rate};
          mul_b <= {{16{ctl_period_k[31]}}, ctl_period_k};
          mul_c <= {40'd0, ctl_period, 40'd0};
        end
        OP_EPOCH: begin
          mul_a <= {65'd0, accum_lag};
          mul_b <= {16'd0, ctl_spp};
          mul_c <= {{96{ctl_offset[31]}}, ctl_offset};
        end
        OP_DISTANCE: begin
          mul_a <= {{16{epoch_time[63]}}, epoch_time};
          mul_b <= B_MINUS_ONE;
          mul_c <= {72'd0, ctl_margin, 24'd0};
        end
        OP_ESTIMATE: begin
          mul_a <= {40'd0, distance};
          mul_b <= {16'd0, ctl_inv_period};
          mul_c <= 128'd0;
        end
        OP_TIME: begin
          mul_a <= {32'd0, period};
          mul_b <= {25'd0, estimate};
          mul_c <= {{64{epoch_time[63]}}, epoch_time};
        end
        OP_EXCESS: begin
          mul_a <= {48'd0, ctl_margin};
          mul_b <= B_MINUS_SECOND;
          mul_c <= {{48{time_first[79]}}, time_first};
        end
        OP_EXCESS_LESS: begin
          mul_a <= {32'd0, period};
          mul_b <= B_MINUS_ONE;
          mul_c <= {{48{excess[79]}}, excess};
        end
        OP_CHOSEN: begin
          mul_a <= {32'd0, period};
          mul_b <= {{46{choice[1]}}, choice};
          mul_c <= {{48{time_first[79]}}, time_first};
        end
        OP_CEIL: begin
          mul_a <= 80'd1;
          mul_b <= B_FRACTION;
          mul_c <= {{48{time_chosen[79]}}, time_chosen};
        end
        OP_START: begin
          mul_a <= {{16{start_ceil[63]}}, start_ceil};
          mul_b <= B_ONE;
          mul_c <= {64'd0, snap_stamp};
        end
        default: begin
          mul_a <= {56'd0, start_delay};
          mul_b <= {16'd0, code_rate};
          mul_c <= 128'd0;
        end
      endcase
    end
  end

  // Sequence
  reg [4:0] template_word;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state           <= ST_IDLE;
      op              <= OP_TEST;
      abort_seen      <= 1'b0;
      mul_start       <= 1'b0;
      ho_done         <= 1'b0;
      ho_status       <= ACQ_NOT_FOUND;
      ho_tpl_rd_valid <= 1'b0;
      acq_ho_valid    <= 1'b0;
      template_word   <= 5'd0;
    end else begin
      mul_start <= 1'b0;
      ho_done   <= 1'b0;
      if (ctl_ho_abort && state != ST_IDLE && state != ST_PORT) begin
        abort_seen <= 1'b1;
      end
      case (state)
        ST_IDLE: begin
          // The go cycle's abort is taken here, as the control has passed it on
          if (ctl_ho_go) begin
            state      <= ST_LOAD;
            op         <= OP_TEST;
            abort_seen <= ctl_ho_abort;
          end
        end
        ST_LOAD: begin
          mul_start <= 1'b1;
          state     <= ST_WAIT;
        end
        ST_WAIT: begin
          if (mul_done) begin
            if (abort_seen || ctl_ho_abort) begin
              ho_status <= ACQ_ABORTED;
              state     <= ST_FINISH;
            end else if (op == OP_TEST) begin
              if (mul_result[127]) begin
                ho_status <= ACQ_NOT_FOUND;
                state     <= ST_FINISH;
              end else if (!ctl_ho_en) begin
                ho_status <= ACQ_FOUND;
                state     <= ST_FINISH;
              end else begin
                op    <= OP_CARR;
                state <= ST_LOAD;
              end
            end else if (op == OP_FRAC) begin
              state         <= ST_TEMPLATE;
              template_word <= 5'd0;
            end else if (op == OP_DISTANCE && (mul_result[127] || mul_result[63:0] == 64'd0)) begin
              // The margin is already behind the epoch found: no periods to add
              op    <= OP_TIME;
              state <= ST_LOAD;
            end else begin
              op    <= op + 4'd1;
              state <= ST_LOAD;
            end
          end
        end
        ST_TEMPLATE: begin
          if (abort_seen || ctl_ho_abort) begin
            ho_tpl_rd_valid <= 1'b0;
            ho_status       <= ACQ_ABORTED;
            state           <= ST_FINISH;
          end else if (ho_tpl_rd_valid && regs_tpl_rd_ready) begin
            ho_tpl_rd_valid <= 1'b0;
            state           <= ST_TEMPLATE_DATA;
          end else begin
            ho_tpl_rd_valid <= 1'b1;
          end
        end
        ST_TEMPLATE_DATA: begin
          template_word <= template_word + 5'd1;
          if (abort_seen || ctl_ho_abort) begin
            ho_status <= ACQ_ABORTED;
            state     <= ST_FINISH;
          end else if (template_word == 5'd15) begin
            state          <= ST_PORT;
            acq_ho_valid   <= 1'b1;
          end else begin
            state <= ST_TEMPLATE;
          end
        end
        ST_PORT: begin
          if (host_ho_done) begin
            acq_ho_valid <= 1'b0;
            state        <= ST_FINISH;
            case (host_ho_result)
              RESULT_STARTED: ho_status <= ACQ_FOUND;
              RESULT_BUSY:    ho_status <= ACQ_TARGET_BUSY;
              default:           ho_status <= ACQ_REFUSED;
            endcase
          end
        end
        ST_FINISH: begin
          ho_done <= 1'b1;
          state   <= ST_IDLE;
        end
        default: state <= ST_IDLE;
      endcase
    end
  end

  // Step results
  always @(posedge clk) begin
    if (state == ST_IDLE && ctl_ho_go) begin
      estimate <= 23'd0;
      ho_start <= 64'd0;
    end
    if (state == ST_WAIT && mul_done) begin
      case (op)
        OP_CARR: carr_rate <= mul_result[62:15];
        OP_CODE: code_rate <= mul_result[85:54];
        OP_PERIOD: period <= mul_result[87:40];
        OP_EPOCH: epoch_time <= mul_result[63:0];
        OP_DISTANCE: distance <= mul_result[63:24];
        OP_ESTIMATE: estimate <= mul_result[64:42];
        OP_TIME: time_first <= mul_result[79:0];
        OP_EXCESS: excess <= mul_result[79:0];
        OP_EXCESS_LESS: excess_less_negative <= mul_result[79];
        OP_CHOSEN: begin
          time_chosen <= mul_result[79:0];
          start_delay <= ~mul_result[23:0] + 24'd1;
        end
        OP_CEIL: start_ceil <= mul_result[87:24];
        OP_START: ho_start <= mul_result[63:0];
        OP_FRAC: start_frac <= mul_result[53:22];
        default: ;
      endcase
    end
  end

  // Template words and the computed restart words
  always @(posedge clk) begin
    if (state == ST_TEMPLATE_DATA) begin
      acq_ho_words[32*template_word+:32] <= regs_tpl_rd_data;
    end
    if (state == ST_TEMPLATE && template_word == 5'd0) begin
      acq_ho_ch <= ctl_ho_channel;
      acq_ho_words[32*CTX_CARR_RATE_LO+:32] <= carr_rate[31:0];
      acq_ho_words[32*CTX_CARR_RATE_HI+:32] <= {16'd0, carr_rate[47:32]};
      acq_ho_words[32*CTX_CODE_RATE+:32] <= code_rate;
      acq_ho_words[32*CTX_START_FRAC+:32] <= start_frac;
      acq_ho_words[32*CTX_START_PHASE+:32] <= 32'd0;
      acq_ho_words[32*CTX_START_SAMPLE_LO+:32] <= ho_start[31:0];
      acq_ho_words[32*CTX_START_SAMPLE_HI+:32] <= ho_start[63:32];
      acq_ho_words[32*CTX_WARM+:32] <= 32'd0;
    end
    if (state == ST_TEMPLATE && !ho_tpl_rd_valid) begin
      ho_tpl_rd_addr <= {ctl_ho_template, template_word[3:0]};
    end
  end

endmodule
