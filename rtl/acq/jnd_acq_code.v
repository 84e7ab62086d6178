// Code replica for the code transform: N/2 points of the request's code under
// a code NCO at the given chips per point, then N/2 zero points. We keep one
// code stream, so one chip step per cycle is enough; a point with a carry of
// one or two chips waits for its steps. Memory codes read their words through
// the code RAM arbiter, the next word fetched while the current one is used.
module jnd_acq_code (
    clk,
    rst_n,
    ctl_code_start,
    ctl_code_stop,
    ctl_code_log2n,
    ctl_code_mem,
    ctl_code_boc,
    ctl_code_len,
    ctl_code_a_taps,
    ctl_code_b_taps,
    ctl_code_a_init,
    ctl_code_b_init,
    ctl_code_gen,
    ctl_code_rate,
    code_busy,
    code_point_valid,
    code_point_neg,
    code_point_zero,
    acq_mc_req_valid,
    acq_mc_req_addr,
    acq_mc_req_tag,
    acq_mc_req_ready,
    acq_mc_rsp_valid,
    acq_mc_rsp_data
);

  `include "jnd_defs.vh"

  input wire clk;
  input wire rst_n;

  // Control
  input wire ctl_code_start;
  input wire ctl_code_stop;
  input wire [3:0] ctl_code_log2n;
  input wire ctl_code_mem;
  input wire ctl_code_boc;
  input wire [24:0] ctl_code_len;
  input wire [24:0] ctl_code_a_taps;
  input wire [24:0] ctl_code_b_taps;
  input wire [24:0] ctl_code_a_init;
  input wire [24:0] ctl_code_b_init;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [31:0] ctl_code_gen;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [31:0] ctl_code_rate;
  output wire code_busy;

  // Replica points: valid, then sign (chip value -1) or zero
  output reg code_point_valid;
  output reg code_point_neg;
  output reg code_point_zero;

  // Memory-code RAM port
  output reg acq_mc_req_valid;
  output reg [MCODE_ADDR_W-1:0] acq_mc_req_addr;
  output wire [4:0] acq_mc_req_tag;
  input wire acq_mc_req_ready;
  input wire acq_mc_rsp_valid;
  input wire [MCODE_WORD_W-1:0] acq_mc_rsp_data;

  localparam [LFSR_STAGES_W-1:0] STAGES_MAX = 5'd25;
  localparam [CHIP_W-1:0] CODE_LEN_MIN = 25'd2;
  localparam integer POINT_W = ACQ_LAG_W + 1;

  function [LFSR_STAGES_W-1:0] clamp_stages;
    input [LFSR_STAGES_W-1:0] stages;
    begin
      clamp_stages = (stages == 5'd0 || stages > STAGES_MAX) ? STAGES_MAX : stages;
    end
  endfunction

  function [LFSR_W-1:0] stage_mask;
    input [LFSR_STAGES_W-1:0] stages;
    integer bit_index;
    begin
      stage_mask = {LFSR_W{1'b0}};
      for (bit_index = 0; bit_index < LFSR_W; bit_index = bit_index + 1) begin
        stage_mask[bit_index] = (bit_index < stages);
      end
    end
  endfunction

  function [LFSR_W-1:0] lfsr_step;
    input [LFSR_W-1:0] state;
    input [LFSR_W-1:0] taps;
    input [LFSR_W-1:0] top;
    begin
      lfsr_step = ((state >> 1) & ~top) | ({LFSR_W{^(state & taps)}} & top);
    end
  endfunction

  assign acq_mc_req_tag = 5'd0;

  // Load: the definition is registered, then decoded, then the state set up
  reg                     load_s1;
  reg                     load_s2;
  reg                     run;
  reg [              3:0] def_log2n;
  reg                     def_mem;
  reg                     def_boc;
  reg [       CHIP_W-1:0] def_len;
  reg [       LFSR_W-1:0] def_a_taps;
  reg [       LFSR_W-1:0] def_b_taps;
  reg [       LFSR_W-1:0] def_a_init;
  reg [       LFSR_W-1:0] def_b_init;
  reg [LFSR_STAGES_W-1:0] def_a_stages;
  reg [LFSR_STAGES_W-1:0] def_b_stages;
  reg [    A_SHORT_W-1:0] def_short;
  reg [             31:0] def_rate;
  reg [       LFSR_W-1:0] dec_a_taps;
  reg [       LFSR_W-1:0] dec_b_taps;
  reg [       LFSR_W-1:0] dec_a_init;
  reg [       LFSR_W-1:0] dec_b_init;
  reg [       LFSR_W-1:0] dec_a_top;
  reg [       LFSR_W-1:0] dec_b_top;
  reg                     dec_short_en;
  reg [    A_SHORT_W-1:0] dec_short_last;
  reg [       CHIP_W-1:0] dec_last_chip;
  reg [ MCODE_ADDR_W-1:0] dec_base;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_s1 <= 1'b0;
      load_s2 <= 1'b0;
    end else begin
      load_s1 <= ctl_code_start && !ctl_code_stop;
      load_s2 <= load_s1 && !ctl_code_stop;
    end
  end

  always @(posedge clk) begin
    if (ctl_code_start) begin
      def_log2n    <= ctl_code_log2n;
      def_mem      <= ctl_code_mem;
      def_boc      <= ctl_code_boc;
      def_len      <= (ctl_code_len < CODE_LEN_MIN) ? CODE_LEN_MIN : ctl_code_len;
      def_a_taps   <= ctl_code_a_taps;
      def_b_taps   <= ctl_code_b_taps;
      def_a_init   <= ctl_code_a_init;
      def_b_init   <= ctl_code_b_init;
      def_a_stages <= clamp_stages(ctl_code_gen[GEN_A_STAGES_LSB+:LFSR_STAGES_W]);
      def_b_stages <= clamp_stages(ctl_code_gen[GEN_B_STAGES_LSB+:LFSR_STAGES_W]);
      def_short    <= ctl_code_gen[16+:A_SHORT_W];
      def_rate     <= (ctl_code_rate > CODE_RATE_MAX) ? CODE_RATE_MAX : ctl_code_rate;
    end
    if (load_s1) begin
      dec_a_taps     <= def_a_taps & stage_mask(def_a_stages);
      dec_b_taps     <= def_b_taps & stage_mask(def_b_stages);
      dec_a_init     <= def_a_init & stage_mask(def_a_stages);
      dec_b_init     <= def_b_init & stage_mask(def_b_stages);
      dec_a_top      <= {{(LFSR_W - 1) {1'b0}}, 1'b1} << (def_a_stages - 5'd1);
      dec_b_top      <= {{(LFSR_W - 1) {1'b0}}, 1'b1} << (def_b_stages - 5'd1);
      dec_short_en   <= (def_short != {A_SHORT_W{1'b0}});
      dec_short_last <= def_short - 1'b1;
      dec_last_chip  <= def_len - 1'b1;
      dec_base       <= def_a_taps[MCODE_ADDR_W-1:0];
    end
  end

  // Memory words: the current word and the next one, fetched while the
  // current one is used. The next word is the following word of the epoch, or
  // the first one when the epoch ends in the current word.
  reg [63:0] word_cur;
  reg [63:0] word_next;
  reg word_cur_ok;
  reg word_next_ok;
  reg word_swap_d;
  reg fetch_pending;
  reg fetch_to_cur;
  reg [19:0] word_index;
  reg [19:0] word_succ;

  // Chip state
  reg [24:0] chip;
  reg [24:0] chips_left;
  reg [24:0] lfsr_a;
  reg [24:0] lfsr_b;
  reg [12:0] since_load;
  reg [31:0] frac;
  reg [1:0] steps_left;
  reg [POINT_W-1:0] point;
  wire [POINT_W-1:0] half_points = {{(POINT_W - 1) {1'b0}}, 1'b1} << (def_log2n - 4'd1);
  wire [POINT_W-1:0] all_points = {{(POINT_W - 1) {1'b0}}, 1'b1} << def_log2n;
  wire chip_last = (chips_left == 25'd0);
  wire word_end = chip_last || (chip[5:0] == 6'd63);
  wire chip_bit = def_mem ? word_cur[chip[5:0]] : (lfsr_a[0] ^ lfsr_b[0]);
  wire [33:0] frac_sum = {2'b00, frac} + {def_rate, 2'b00};
  reg zero_fill;
  wire         step_go = run && !zero_fill && (steps_left != 2'd0) &&
      (!def_mem || !word_end || word_next_ok);
  wire         emit_go = run && (point != all_points) &&
      (zero_fill || ((steps_left == 2'd0) && (!def_mem || word_cur_ok)));
  wire replica = (point < half_points) && !zero_fill;

  // A stop finishes the frame with zero points, so the FFT keeps whole frames
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run              <= 1'b0;
      zero_fill        <= 1'b0;
      steps_left       <= 2'd0;
      point            <= {POINT_W{1'b0}};
      code_point_valid <= 1'b0;
    end else begin
      code_point_valid <= emit_go;
      if (ctl_code_stop) begin
        zero_fill <= 1'b1;
      end else if (load_s2) begin
        zero_fill <= 1'b0;
      end
      if (load_s2) begin
        run        <= 1'b1;
        steps_left <= 2'd0;
        point      <= {POINT_W{1'b0}};
      end else begin
        if (emit_go) begin
          point <= point + 1'b1;
          if (replica) begin
            steps_left <= frac_sum[33:32];
          end
          if (point + 1'b1 == all_points) begin
            run <= 1'b0;
          end
        end else if (step_go) begin
          steps_left <= steps_left - 2'd1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (emit_go) begin
      code_point_zero <= !replica;
      code_point_neg  <= chip_bit ^ (def_boc && frac[31]);
    end
    if (load_s2) begin
      chip       <= 25'd0;
      chips_left <= dec_last_chip;
      lfsr_a     <= dec_a_init;
      lfsr_b     <= dec_b_init;
      since_load <= 13'd0;
      frac       <= 32'd0;
    end else if (emit_go && replica) begin
      frac <= frac_sum[31:0];
    end else if (step_go) begin
      if (chip_last) begin
        chip       <= 25'd0;
        chips_left <= dec_last_chip;
        lfsr_a     <= dec_a_init;
        lfsr_b     <= dec_b_init;
        since_load <= 13'd0;
      end else begin
        chip       <= chip + 25'd1;
        chips_left <= chips_left - 25'd1;
        lfsr_b     <= lfsr_step(lfsr_b, dec_b_taps, dec_b_top);
        if (dec_short_en && since_load == dec_short_last) begin
          lfsr_a     <= dec_a_init;
          since_load <= 13'd0;
        end else begin
          lfsr_a     <= lfsr_step(lfsr_a, dec_a_taps, dec_a_top);
          since_load <= since_load + 13'd1;
        end
      end
    end
  end

  // Word fetches, one at a time
  wire word_swap = step_go && def_mem && word_end;
  wire fetch_idle = !acq_mc_req_valid && !fetch_pending;
  wire fetch_cur = run && !zero_fill && def_mem && fetch_idle && !word_cur_ok;
  wire fetch_next = run && !zero_fill && def_mem && fetch_idle && word_cur_ok && !word_next_ok &&
      !word_swap &&
      !word_swap_d;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_cur_ok      <= 1'b0;
      word_next_ok     <= 1'b0;
      word_swap_d      <= 1'b0;
      fetch_pending    <= 1'b0;
      acq_mc_req_valid <= 1'b0;
    end else begin
      word_swap_d <= word_swap;
      if (acq_mc_req_valid && acq_mc_req_ready) begin
        acq_mc_req_valid <= 1'b0;
        fetch_pending    <= 1'b1;
      end else if (fetch_cur || fetch_next) begin
        acq_mc_req_valid <= 1'b1;
      end
      if (acq_mc_rsp_valid) begin
        fetch_pending <= 1'b0;
      end
      if (ctl_code_stop || load_s2) begin
        word_cur_ok  <= 1'b0;
        word_next_ok <= 1'b0;
      end else if (acq_mc_rsp_valid && fetch_pending && fetch_to_cur) begin
        word_cur_ok <= 1'b1;
      end else if (acq_mc_rsp_valid && fetch_pending) begin
        word_next_ok <= 1'b1;
      end else if (word_swap) begin
        word_next_ok <= 1'b0;
      end
    end
  end

  // Word addresses wrap at the end of the RAM
  wire [MCODE_ADDR_W-1:0] fetch_offset = fetch_cur ? {MCODE_ADDR_W{1'b0}} :
      word_succ[MCODE_ADDR_W-1:0];

  always @(posedge clk) begin
    if (load_s2) begin
      word_index <= 20'd0;
    end else if (word_swap) begin
      word_index <= word_succ;
    end
    word_succ <= ({word_index + 20'd1, 6'd0} < {1'b0, def_len}) ? word_index + 20'd1 : 20'd0;
    if (fetch_cur || fetch_next) begin
      acq_mc_req_addr <= dec_base + fetch_offset;
      fetch_to_cur <= fetch_cur;
    end
    if (acq_mc_rsp_valid && fetch_pending) begin
      if (fetch_to_cur) begin
        word_cur <= acq_mc_rsp_data;
      end else begin
        word_next <= acq_mc_rsp_data;
      end
    end else if (word_swap) begin
      word_cur <= word_next;
    end
  end

  assign code_busy = run || load_s1 || load_s2 || fetch_pending || acq_mc_req_valid || code_point_valid;

endmodule
