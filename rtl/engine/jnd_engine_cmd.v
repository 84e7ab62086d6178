// Host side of an engine: the shadow RAM of its eight channels, status reads,
// and the command sequencer. A command reads its channel's shadow words,
// reduces the warm offsets, and is decided in phases 3 and 4 of sample m against
// the channel state of that sample. It then waits in the hold register until
// the sample latch of m + 1 applies it, so every command acts from sample m + 1.
module jnd_engine_cmd (
    clk,
    rst_n,
    eng_phase,
    eng_latch,
    eng_proc_sample,
    ctx_wr_valid,
    ctx_wr_ch,
    ctx_wr_word,
    ctx_wr_data,
    eng_ctx_wr_done,
    eng_ctx_wr_refused,
    ctx_rd_valid,
    ctx_rd_ch,
    ctx_rd_word,
    eng_ctx_rd_done,
    eng_ctx_rd_data,
    cmd_valid,
    cmd_ch,
    cmd_op,
    eng_cmd_done,
    eng_cmd_refused,
    eng_state_flat,
    eng_gen_flat,
    eng_commit_flat,
    eng_restart_flat,
    eng_staged_sample_flat,
    eng_staged_sec_flat,
    eng_status_flat,
    eng_last_dump_flat,
    eng_hold_valid,
    eng_hold_apply,
    eng_hold_slot,
    eng_hold_op,
    eng_hold_pilot_red,
    eng_hold_data_red,
    eng_hold_sample_lo,
    eng_shadow_cfg,
    eng_shadow_taps,
    eng_shadow_carr_rate,
    eng_shadow_code_rate,
    eng_shadow_frac,
    eng_shadow_phase,
    eng_shadow_sample,
    eng_shadow_warm,
    eng_shadow_sec,
    cg_load_valid,
    cg_load_slot,
    cg_load_cfg,
    cg_load_code_len,
    cg_load_pilot_a_taps,
    cg_load_pilot_b_taps,
    cg_load_pilot_a_init,
    cg_load_pilot_b_init,
    cg_load_pilot_gen,
    cg_load_data_a_taps,
    cg_load_data_b_taps,
    cg_load_data_a_init,
    cg_load_data_b_init,
    cg_load_data_gen,
    cg_load_sec,
    cg_load_a_short
);

  parameter integer ENGINE = 0;
  parameter integer NUM_INPUTS = 6;

  `include "jnd_defs.vh"

  localparam integer SHADOW_WORDS = CTX_RESTART_LAST + 1;
  localparam integer TAPS_W = NUM_TAPS * TAP_OFF_W;
  localparam integer WARM_W = 20;
  localparam integer DUE_W = 16;
  localparam [ENGINE_W-1:0] ENGINE_ID = ENGINE[ENGINE_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire [SAMPLE_PHASE_W-1:0] eng_phase;
  input wire eng_latch;
  input wire [SAMPLE_COUNT_W-1:0] eng_proc_sample;
  input wire ctx_wr_valid;
  input wire [CHANNEL_W-1:0] ctx_wr_ch;
  input wire [CTX_WORD_W-1:0] ctx_wr_word;
  input wire [31:0] ctx_wr_data;
  output reg eng_ctx_wr_done;
  output reg eng_ctx_wr_refused;
  input wire ctx_rd_valid;
  input wire [CHANNEL_W-1:0] ctx_rd_ch;
  input wire [CTX_WORD_W-1:0] ctx_rd_word;
  output reg eng_ctx_rd_done;
  output wire [31:0] eng_ctx_rd_data;
  input wire cmd_valid;
  input wire [CHANNEL_W-1:0] cmd_ch;
  input wire [CMD_W-1:0] cmd_op;
  output reg eng_cmd_done;
  output reg eng_cmd_refused;
  input wire [SLOTS_PER_ENGINE*CH_STATE_W-1:0] eng_state_flat;
  input wire [SLOTS_PER_ENGINE*GEN_W-1:0] eng_gen_flat;
  input wire [SLOTS_PER_ENGINE-1:0] eng_commit_flat;
  input wire [SLOTS_PER_ENGINE-1:0] eng_restart_flat;
  input wire [SLOTS_PER_ENGINE*SAMPLE_COUNT_W-1:0] eng_staged_sample_flat;
  input wire [SLOTS_PER_ENGINE*32-1:0] eng_staged_sec_flat;
  input wire [SLOTS_PER_ENGINE*STATUS_W-1:0] eng_status_flat;
  input wire [SLOTS_PER_ENGINE*9-1:0] eng_last_dump_flat;
  output reg eng_hold_valid;
  output wire eng_hold_apply;
  output reg [SLOT_W-1:0] eng_hold_slot;
  output reg [CMD_W-1:0] eng_hold_op;
  output reg [SEC_POS_W-1:0] eng_hold_pilot_red;
  output reg [SEC_POS_W-1:0] eng_hold_data_red;
  output reg [DUE_W-1:0] eng_hold_sample_lo;
  output wire [31:0] eng_shadow_cfg;
  output wire [TAPS_W-1:0] eng_shadow_taps;
  output wire [CARR_RATE_W-1:0] eng_shadow_carr_rate;
  output wire [CODE_RATE_W-1:0] eng_shadow_code_rate;
  output wire [CODE_FRAC_W-1:0] eng_shadow_frac;
  output wire [CARR_START_W-1:0] eng_shadow_phase;
  output wire [SAMPLE_COUNT_W-1:0] eng_shadow_sample;
  output wire [WARM_W-1:0] eng_shadow_warm;
  output wire [31:0] eng_shadow_sec;
  output reg cg_load_valid;
  output reg [SLOT_W-1:0] cg_load_slot;
  output wire [31:0] cg_load_cfg;
  output wire [CHIP_W-1:0] cg_load_code_len;
  output wire [LFSR_W-1:0] cg_load_pilot_a_taps;
  output wire [LFSR_W-1:0] cg_load_pilot_b_taps;
  output wire [LFSR_W-1:0] cg_load_pilot_a_init;
  output wire [LFSR_W-1:0] cg_load_pilot_b_init;
  output wire [31:0] cg_load_pilot_gen;
  output wire [LFSR_W-1:0] cg_load_data_a_taps;
  output wire [LFSR_W-1:0] cg_load_data_b_taps;
  output wire [LFSR_W-1:0] cg_load_data_a_init;
  output wire [LFSR_W-1:0] cg_load_data_b_init;
  output wire [31:0] cg_load_data_gen;
  output wire [31:0] cg_load_sec;
  output wire [31:0] cg_load_a_short;

  // Secondary offset reduction, one restoring step
  function [SEC_POS_W-1:0] reduce_step;
    input [SEC_POS_W-1:0] value;
    input [SEC_LEN_W-1:0] length;
    input [2:0] shift;
    reg [15:0] scaled;
    begin
      scaled = {8'd0, length} << shift;
      if ({9'd0, value} >= scaled) begin
        reduce_step = value - scaled[SEC_POS_W-1:0];
      end else begin
        reduce_step = value;
      end
    end
  endfunction

  function [SEC_LEN_W-1:0] sec_length;
    input [SEC_LEN_W-1:0] field;
    begin
      sec_length = ((field == 8'd0) || (field > 8'd128)) ? 8'd128 : field;
    end
  endfunction

  // Command hold, applied at the next sample latch
  assign eng_hold_apply = eng_latch && eng_hold_valid;

  // Shadow staging buffer of the command in progress
  reg [31:0] eng_shadow_buf[0:SHADOW_WORDS-1];

  // Host view of a slot, with a decided command not yet applied
  function [CH_STATE_W+GEN_W+1:0] host_view;
    input [CH_STATE_W-1:0] view_state_in;
    input [GEN_W-1:0] view_gen_in;
    input view_commit_in;
    input view_restart_in;
    input view_hold;
    input [CMD_W-1:0] view_op;
    reg [CH_STATE_W-1:0] view_state;
    reg [GEN_W-1:0] view_gen;
    reg view_commit;
    reg view_restart;
    begin
      view_state = view_state_in;
      view_gen = view_gen_in;
      view_commit = view_commit_in;
      view_restart = view_restart_in;
      if (view_hold) begin
        case (view_op)
          CMD_START: begin
            view_state = CH_ARMED;
            view_gen = view_gen + 1'b1;
            view_commit = 1'b0;
            view_restart = 1'b0;
          end
          CMD_STOP: begin
            view_state = CH_IDLE;
            view_gen = view_gen + 1'b1;
            view_commit = 1'b0;
            view_restart = 1'b0;
          end
          CMD_COMMIT: begin
            view_commit = !view_restart;
          end
          CMD_RESTART: begin
            view_restart = 1'b1;
            view_commit  = 1'b0;
          end
          default: begin
          end
        endcase
      end
      host_view = {view_restart, view_commit, view_gen, view_state};
    end
  endfunction

  // Shadow RAM, 32 words per slot, words 0 to 23 used
  reg eng_shadow_en;
  reg eng_shadow_we;
  reg [SLOT_W+CTX_WORD_W-1:0] eng_shadow_addr;
  reg [31:0] eng_shadow_wdata;
  wire [31:0] eng_shadow_rdata;

  jnd_ram_sp #(
      .WIDTH(32),
      .DEPTH(SLOTS_PER_ENGINE * CTX_WORDS)
  ) u_shadow (
      .clk      (clk),
      .ram_en   (eng_shadow_en),
      .ram_we   (eng_shadow_we),
      .ram_addr (eng_shadow_addr),
      .ram_wdata(eng_shadow_wdata),
      .ram_rdata(eng_shadow_rdata)
  );

  // Host accesses
  wire eng_wr_hit = ctx_wr_valid && (ctx_wr_ch[CHANNEL_W-1:SLOT_W] == ENGINE_ID);
  wire eng_rd_hit = ctx_rd_valid && (ctx_rd_ch[CHANNEL_W-1:SLOT_W] == ENGINE_ID);
  wire [SLOT_W-1:0] eng_wr_slot = ctx_wr_ch[SLOT_W-1:0];
  wire [SLOT_W-1:0] eng_view_slot = ctx_rd_ch[SLOT_W-1:0];
  wire [CH_STATE_W+GEN_W+1:0] eng_wr_view = host_view(
      eng_state_flat[CH_STATE_W*eng_wr_slot+:CH_STATE_W],
      eng_gen_flat[GEN_W*eng_wr_slot+:GEN_W],
      eng_commit_flat[eng_wr_slot],
      eng_restart_flat[eng_wr_slot],
      eng_hold_valid && (eng_hold_slot == eng_wr_slot),
      eng_hold_op
  );
  wire [CH_STATE_W+GEN_W+1:0] eng_rd_view = host_view(
      eng_state_flat[CH_STATE_W*eng_view_slot+:CH_STATE_W],
      eng_gen_flat[GEN_W*eng_view_slot+:GEN_W],
      eng_commit_flat[eng_view_slot],
      eng_restart_flat[eng_view_slot],
      eng_hold_valid && (eng_hold_slot == eng_view_slot),
      eng_hold_op
  );
  wire eng_wr_pending = eng_wr_view[CH_STATE_W+GEN_W] || eng_wr_view[CH_STATE_W+GEN_W+1];
  wire eng_wr_shadow_word = (ctx_wr_word <= CTX_RESTART_LAST[CTX_WORD_W-1:0]);
  wire eng_wr_accept = eng_wr_hit && eng_wr_shadow_word && !eng_wr_pending;

  reg eng_rd_word_shadow;
  reg [31:0] eng_rd_status_word;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_ctx_wr_done <= 1'b0;
      eng_ctx_wr_refused <= 1'b0;
      eng_ctx_rd_done <= 1'b0;
    end else begin
      eng_ctx_wr_done <= eng_wr_hit;
      eng_ctx_wr_refused <= eng_wr_hit && !eng_wr_accept;
      eng_ctx_rd_done <= eng_rd_hit;
    end
  end

  always @(posedge clk) begin
    if (eng_rd_hit) begin
      eng_rd_word_shadow <= (ctx_rd_word <= CTX_RESTART_LAST[CTX_WORD_W-1:0]);
      case (ctx_rd_word)
        CTX_STATE[CTX_WORD_W-1:0]: begin
          eng_rd_status_word <= {
            16'd0,
            eng_rd_view[CH_STATE_W+:GEN_W],
            3'd0,
            1'b0,
            eng_rd_view[CH_STATE_W+GEN_W+1],
            eng_rd_view[CH_STATE_W+GEN_W],
            eng_rd_view[0+:CH_STATE_W]
          };
        end
        CTX_LAST_DUMP[CTX_WORD_W-1:0]: begin
          eng_rd_status_word <= {23'd0, eng_last_dump_flat[9*ctx_rd_ch[SLOT_W-1:0]+:9]};
        end
        CTX_STATUS[CTX_WORD_W-1:0]: begin
          eng_rd_status_word <= {16'd0, eng_status_flat[STATUS_W*ctx_rd_ch[SLOT_W-1:0]+:STATUS_W]};
        end
        default: begin
          eng_rd_status_word <= 32'd0;
        end
      endcase
    end
  end

  assign eng_ctx_rd_data = !eng_ctx_rd_done ? 32'd0 : eng_rd_word_shadow ? eng_shadow_rdata : eng_rd_status_word;

  // Command sequencer
  localparam [2:0] CS_IDLE = 3'd0;
  localparam [2:0] CS_WAIT_HOLD = 3'd1;
  localparam [2:0] CS_READ = 3'd2;
  localparam [2:0] CS_REDUCE = 3'd3;
  localparam [2:0] CS_WAIT_PHASE = 3'd4;
  localparam [2:0] CS_CHECK = 3'd5;
  localparam [2:0] CS_DECIDE = 3'd6;

  reg [2:0] eng_cmd_state;
  reg [SLOT_W-1:0] eng_cmd_slot;
  reg [CMD_W-1:0] eng_cmd_kind;
  reg [CTX_WORD_W-1:0] eng_cmd_word;
  reg eng_cmd_read_pending;
  reg [CTX_WORD_W-1:0] eng_cmd_read_word;
  reg [2:0] eng_cmd_step;
  reg [SEC_POS_W-1:0] eng_cmd_pilot_red;
  reg [SEC_POS_W-1:0] eng_cmd_data_red;
  reg eng_cmd_valid_q;
  reg [32:0] eng_cmd_lead_low;
  reg eng_cmd_high_negative;
  reg eng_cmd_high_zero;
  reg eng_cmd_high_borrow_negative;
  reg eng_cmd_high_borrow_zero;
  reg [31:0] eng_cmd_start_high_m1;
  reg [SAMPLE_COUNT_W-1:0] eng_cmd_sample;
  reg [DUE_W-1:0] eng_cmd_next_sample_lo;
  reg [CH_STATE_W-1:0] eng_cmd_ch_state;
  reg eng_cmd_input_absent;

  wire eng_cmd_hit = cmd_valid && !eng_cmd_valid_q && (cmd_ch[CHANNEL_W-1:SLOT_W] == ENGINE_ID);
  wire eng_cmd_needs_shadow = (eng_cmd_kind == CMD_START) || (eng_cmd_kind == CMD_COMMIT) ||
      (eng_cmd_kind == CMD_RESTART);

  // Offsets reduce against the new code's lengths at a start, else the loaded ones
  wire [SEC_LEN_W-1:0] eng_cmd_pilot_len = sec_length(
      (eng_cmd_kind == CMD_START) ? eng_shadow_buf[CTX_SEC][SEC_PILOT_LEN_LSB+:SEC_LEN_W] :
      eng_staged_sec_flat[32*eng_cmd_slot+SEC_PILOT_LEN_LSB+:SEC_LEN_W]
  );
  wire [SEC_LEN_W-1:0] eng_cmd_data_len = sec_length(
      (eng_cmd_kind == CMD_START) ? eng_shadow_buf[CTX_SEC][SEC_DATA_LEN_LSB+:SEC_LEN_W] :
      eng_staged_sec_flat[32*eng_cmd_slot+SEC_DATA_LEN_LSB+:SEC_LEN_W]
  );

  wire [CH_STATE_W-1:0] eng_cmd_raw_state = eng_state_flat[CH_STATE_W*eng_cmd_slot+:CH_STATE_W];
  wire eng_cmd_starts_now = (eng_cmd_raw_state == CH_ARMED) &&
      (eng_staged_sample_flat[SAMPLE_COUNT_W*eng_cmd_slot+:SAMPLE_COUNT_W] == eng_cmd_sample);

  // Start lead: START_SAMPLE - m over two cycles, low half in the check cycle
  wire [SAMPLE_COUNT_W-1:0] eng_cmd_start_sample = {
    eng_shadow_buf[CTX_START_SAMPLE_HI], eng_shadow_buf[CTX_START_SAMPLE_LO]
  };
  wire eng_cmd_inside_lead = eng_cmd_lead_low[32] ?
      (eng_cmd_high_borrow_negative ||
       (eng_cmd_high_borrow_zero && (eng_cmd_lead_low[31:0] < START_LEAD[31:0]))) :
      (eng_cmd_high_negative || (eng_cmd_high_zero && (eng_cmd_lead_low[31:0] < START_LEAD[31:0])));

  // Input of the shadow CFG, checked by every command that reads the shadow
  wire [INPUT_SEL_W-1:0] eng_cmd_input = {
    eng_shadow_buf[CTX_CFG][CFG_INPUT_HI], eng_shadow_buf[CTX_CFG][CFG_INPUT_LSB+:INPUT_SEL_W-1]
  };

  reg eng_cmd_refuse;

  always @(*) begin
    case (eng_cmd_kind)
      CMD_START: begin
        eng_cmd_refuse = (eng_cmd_ch_state != CH_IDLE) || eng_cmd_inside_lead ||
            eng_cmd_input_absent;
      end
      CMD_STOP: eng_cmd_refuse = (eng_cmd_ch_state == CH_IDLE);
      CMD_COMMIT: eng_cmd_refuse = (eng_cmd_ch_state != CH_ACTIVE) || eng_cmd_input_absent;
      CMD_RESTART: eng_cmd_refuse = (eng_cmd_ch_state != CH_ACTIVE) || eng_cmd_input_absent;
      default: eng_cmd_refuse = 1'b1;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_cmd_state <= CS_IDLE;
      eng_cmd_valid_q <= 1'b0;
      eng_cmd_read_pending <= 1'b0;
      eng_cmd_done <= 1'b0;
      eng_cmd_refused <= 1'b0;
      eng_hold_valid <= 1'b0;
    end else begin
      eng_cmd_valid_q <= cmd_valid;
      eng_cmd_done <= 1'b0;
      eng_cmd_refused <= 1'b0;
      eng_cmd_read_pending <= 1'b0;
      if (eng_hold_apply) begin
        eng_hold_valid <= 1'b0;
      end

      case (eng_cmd_state)
        CS_IDLE: begin
          if (eng_cmd_hit) begin
            eng_cmd_state <= CS_WAIT_HOLD;
          end
        end
        CS_WAIT_HOLD: begin
          if (!eng_hold_valid) begin
            eng_cmd_state <= eng_cmd_needs_shadow ? CS_READ : CS_WAIT_PHASE;
          end
        end
        CS_READ: begin
          eng_cmd_read_pending <= 1'b1;
          if (eng_cmd_word == CTX_RESTART_LAST[CTX_WORD_W-1:0]) begin
            eng_cmd_state <= CS_REDUCE;
          end
        end
        CS_REDUCE: begin
          if (eng_cmd_step == 3'd0) begin
            eng_cmd_state <= CS_WAIT_PHASE;
          end
        end
        CS_WAIT_PHASE: begin
          if (eng_phase == 3'd3) begin
            eng_cmd_state <= CS_CHECK;
          end
        end
        CS_CHECK: begin
          eng_cmd_state <= CS_DECIDE;
        end
        default: begin
          eng_cmd_done <= 1'b1;
          eng_cmd_refused <= eng_cmd_refuse;
          if (!eng_cmd_refuse) begin
            eng_hold_valid <= 1'b1;
          end
          eng_cmd_state <= CS_IDLE;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    case (eng_cmd_state)
      CS_IDLE: begin
        if (eng_cmd_hit) begin
          eng_cmd_slot <= cmd_ch[SLOT_W-1:0];
          eng_cmd_kind <= cmd_op;
          eng_cmd_word <= {CTX_WORD_W{1'b0}};
        end
      end
      CS_READ: begin
        eng_cmd_word <= eng_cmd_word + 1'b1;
        eng_cmd_read_word <= eng_cmd_word;
        eng_cmd_step <= 3'd7;
        eng_cmd_pilot_red <= 7'd0;
        eng_cmd_data_red <= 7'd0;
      end
      CS_REDUCE: begin
        if (eng_cmd_step == 3'd7) begin
          eng_cmd_pilot_red <= 7'd0;
          eng_cmd_data_red  <= 7'd0;
        end else if (eng_cmd_step == 3'd6) begin
          eng_cmd_pilot_red <= reduce_step(
              eng_shadow_buf[CTX_WARM][WARM_PILOT_OFF_LSB+:SEC_POS_W], eng_cmd_pilot_len, 3'd6
          );
          eng_cmd_data_red <= reduce_step(
              eng_shadow_buf[CTX_WARM][WARM_DATA_OFF_LSB+:SEC_POS_W], eng_cmd_data_len, 3'd6
          );
        end else begin
          eng_cmd_pilot_red <= reduce_step(eng_cmd_pilot_red, eng_cmd_pilot_len, eng_cmd_step);
          eng_cmd_data_red  <= reduce_step(eng_cmd_data_red, eng_cmd_data_len, eng_cmd_step);
        end
        eng_cmd_step <= eng_cmd_step - 1'b1;
      end
      CS_WAIT_PHASE: begin
        // Synthesis merges the engines' equal sample counts into one register,
        // so we take a local copy for the check. It only changes at the latch.
        eng_cmd_sample <= eng_proc_sample;
        // A borrow from the low half leaves the high half zero when START_HI is m_HI + 1
        eng_cmd_start_high_m1 <= eng_cmd_start_sample[63:32] - 32'd1;
      end
      CS_CHECK: begin
        // Both halves in the check cycle, the high one for either borrow
        eng_cmd_lead_low <= {1'b0, eng_cmd_start_sample[31:0]} - {1'b0, eng_cmd_sample[31:0]};
        eng_cmd_high_negative <= (eng_cmd_start_sample[63:32] < eng_cmd_sample[63:32]);
        eng_cmd_high_zero <= (eng_cmd_start_sample[63:32] == eng_cmd_sample[63:32]);
        eng_cmd_high_borrow_negative <= (eng_cmd_start_sample[63:32] <= eng_cmd_sample[63:32]);
        eng_cmd_high_borrow_zero <= (eng_cmd_start_high_m1 == eng_cmd_sample[63:32]);
        eng_cmd_next_sample_lo <= eng_cmd_sample[DUE_W-1:0] + 1'b1;
        eng_cmd_ch_state <= eng_cmd_starts_now ? CH_ACTIVE : eng_cmd_raw_state;
        eng_cmd_input_absent <= ({1'b0, eng_cmd_input} >= NUM_INPUTS[INPUT_SEL_W:0]);
      end
      CS_DECIDE: begin
        if (!eng_cmd_refuse) begin
          eng_hold_slot <= eng_cmd_slot;
          eng_hold_op <= eng_cmd_kind;
          eng_hold_pilot_red <= eng_cmd_pilot_red;
          eng_hold_data_red <= eng_cmd_data_red;
          eng_hold_sample_lo <= eng_cmd_next_sample_lo;
        end
      end
      default: begin
      end
    endcase
    if (eng_cmd_read_pending) begin
      eng_shadow_buf[eng_cmd_read_word] <= eng_shadow_rdata;
    end
  end

  // Shadow port: host accesses, or the sequencer's reads
  always @(*) begin
    eng_shadow_en = 1'b0;
    eng_shadow_we = 1'b0;
    eng_shadow_addr = {eng_cmd_slot, eng_cmd_word};
    eng_shadow_wdata = ctx_wr_data;
    if (eng_wr_accept) begin
      eng_shadow_en   = 1'b1;
      eng_shadow_we   = 1'b1;
      eng_shadow_addr = {ctx_wr_ch[SLOT_W-1:0], ctx_wr_word};
    end else if (eng_rd_hit) begin
      eng_shadow_en   = 1'b1;
      eng_shadow_addr = {ctx_rd_ch[SLOT_W-1:0], ctx_rd_word};
    end else if (eng_cmd_state == CS_READ) begin
      eng_shadow_en = 1'b1;
    end
  end

  // Code definition to the code generator at a start
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cg_load_valid <= 1'b0;
    end else begin
      cg_load_valid <= eng_hold_apply && (eng_hold_op == CMD_START);
    end
  end

  always @(posedge clk) begin
    if (eng_hold_apply) begin
      cg_load_slot <= eng_hold_slot;
    end
  end

  assign cg_load_cfg = eng_shadow_buf[CTX_CFG];
  assign cg_load_code_len = eng_shadow_buf[CTX_CODE_LEN][CHIP_W-1:0];
  assign cg_load_pilot_a_taps = eng_shadow_buf[CTX_PILOT_A_TAPS][LFSR_W-1:0];
  assign cg_load_pilot_b_taps = eng_shadow_buf[CTX_PILOT_B_TAPS][LFSR_W-1:0];
  assign cg_load_pilot_a_init = eng_shadow_buf[CTX_PILOT_A_INIT][LFSR_W-1:0];
  assign cg_load_pilot_b_init = eng_shadow_buf[CTX_PILOT_B_INIT][LFSR_W-1:0];
  assign cg_load_pilot_gen = eng_shadow_buf[CTX_PILOT_GEN];
  assign cg_load_data_a_taps = eng_shadow_buf[CTX_DATA_A_TAPS][LFSR_W-1:0];
  assign cg_load_data_b_taps = eng_shadow_buf[CTX_DATA_B_TAPS][LFSR_W-1:0];
  assign cg_load_data_a_init = eng_shadow_buf[CTX_DATA_A_INIT][LFSR_W-1:0];
  assign cg_load_data_b_init = eng_shadow_buf[CTX_DATA_B_INIT][LFSR_W-1:0];
  assign cg_load_data_gen = eng_shadow_buf[CTX_DATA_GEN];
  assign cg_load_sec = eng_shadow_buf[CTX_SEC];
  assign cg_load_a_short = eng_shadow_buf[CTX_A_SHORT];

  // Context words that a decided command stages for its slot
  assign eng_shadow_cfg = eng_shadow_buf[CTX_CFG];
  assign eng_shadow_taps = {
    eng_shadow_buf[CTX_TAPS_HI][TAP_OFF_W-1:0], eng_shadow_buf[CTX_TAPS_LO]
  };
  assign eng_shadow_carr_rate = {
    eng_shadow_buf[CTX_CARR_RATE_HI][CARR_RATE_W-33:0], eng_shadow_buf[CTX_CARR_RATE_LO]
  };
  assign eng_shadow_code_rate = eng_shadow_buf[CTX_CODE_RATE];
  assign eng_shadow_frac = eng_shadow_buf[CTX_START_FRAC];
  assign eng_shadow_phase = eng_shadow_buf[CTX_START_PHASE];
  assign eng_shadow_sample = {
    eng_shadow_buf[CTX_START_SAMPLE_HI], eng_shadow_buf[CTX_START_SAMPLE_LO]
  };
  assign eng_shadow_warm = eng_shadow_buf[CTX_WARM][WARM_W-1:0];
  assign eng_shadow_sec = eng_shadow_buf[CTX_SEC];

endmodule
