// Code generator of one correlator engine: pilot and data code state of eight
// slots, advanced by one slot operation per cycle. Each operation returns the
// five-chip window around the prompt as it stood, then moves the window on by
// the advance, stepping both LFSRs up to twice or reading the next chips from
// the memory-code words. A load fetches the memory and secondary words, and
// the slot then prepares chip 0 before it reports ready.
module jnd_code_gen (
    input wire clk,
    input wire rst_n,

    // Code definition load. The words come whole from the context, and the
    // fields that the generator does not use are left unread.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire        cg_load_valid,
    input  wire [ 2:0] cg_load_slot,
    input  wire [31:0] cg_load_cfg,
    input  wire [24:0] cg_load_code_len,
    input  wire [24:0] cg_load_pilot_a_taps,
    input  wire [24:0] cg_load_pilot_b_taps,
    input  wire [24:0] cg_load_pilot_a_init,
    input  wire [24:0] cg_load_pilot_b_init,
    input  wire [31:0] cg_load_pilot_gen,
    input  wire [24:0] cg_load_data_a_taps,
    input  wire [24:0] cg_load_data_b_taps,
    input  wire [24:0] cg_load_data_a_init,
    input  wire [24:0] cg_load_data_b_init,
    input  wire [31:0] cg_load_data_gen,
    input  wire [31:0] cg_load_sec,
    input  wire [31:0] cg_load_a_short,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [ 7:0] cg_ready,

    // Slot operations
    input wire       cg_op_valid,
    input wire [2:0] cg_op_slot,
    input wire       cg_op_first,
    input wire [1:0] cg_op_advance,
    input wire [6:0] cg_op_pilot_pos,
    input wire [6:0] cg_op_data_pos,

    output reg        cg_out_valid,
    output reg [ 2:0] cg_out_slot,
    output reg [ 4:0] cg_win_pilot,
    output reg [ 4:0] cg_win_pilot_valid,
    output reg [ 4:0] cg_win_data,
    output reg [ 4:0] cg_win_data_valid,
    output reg        cg_sec_pilot,
    output reg        cg_sec_data,
    output reg [24:0] cg_chip,
    output reg        cg_epoch,

    // Memory-code RAM port
    output wire        mc_req_valid,
    output wire [ 9:0] mc_req_addr,
    output wire [ 4:0] mc_req_tag,
    input  wire        mc_req_ready,
    input  wire        mc_rsp_valid,
    input  wire [ 4:0] mc_rsp_tag,
    input  wire [63:0] mc_rsp_data,

    // Secondary-code RAM port
    output wire        sc_req_valid,
    output wire [ 6:0] sc_req_addr,
    output wire [ 4:0] sc_req_tag,
    input  wire        sc_req_ready,
    input  wire        sc_rsp_valid,
    input  wire [ 4:0] sc_rsp_tag,
    input  wire [63:0] sc_rsp_data
);

  `include "jnd_defs.vh"

  localparam integer STREAMS = 2 * SLOTS_PER_ENGINE;
  localparam integer CODES = 2;
  localparam integer WORD_POS_W = 6;
  localparam integer WORD_INDEX_W = CHIP_W - WORD_POS_W;
  localparam [LFSR_STAGES_W-1:0] STAGES_MAX = 5'd25;
  localparam [CHIP_W-1:0] CODE_LEN_MIN = 25'd2;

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

  // Load stage. The definition is registered before it is decoded, because
  // the stage masks and the reloads would not fit behind the port in one cycle.
  reg                     cg_load_valid_q;
  reg [              2:0] cg_load_slot_q;
  reg [              1:0] cg_load_mem_q;
  reg [       CHIP_W-1:0] cg_load_len_q;
  reg [       LFSR_W-1:0] cg_load_a_taps_q  [0:1];
  reg [       LFSR_W-1:0] cg_load_b_taps_q  [0:1];
  reg [       LFSR_W-1:0] cg_load_a_init_q  [0:1];
  reg [       LFSR_W-1:0] cg_load_b_init_q  [0:1];
  reg [LFSR_STAGES_W-1:0] cg_load_a_stages_q[0:1];
  reg [LFSR_STAGES_W-1:0] cg_load_b_stages_q[0:1];
  reg [    SEC_IDX_W-1:0] cg_load_sec_q     [0:1];
  reg [    A_SHORT_W-1:0] cg_load_short_q   [0:1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cg_load_valid_q <= 1'b0;
    end else begin
      cg_load_valid_q <= cg_load_valid;
    end
  end

  always @(posedge clk) begin
    if (cg_load_valid) begin
      cg_load_slot_q        <= cg_load_slot;
      cg_load_mem_q         <= {cg_load_cfg[CFG_DATA_MEM], cg_load_cfg[CFG_PILOT_MEM]};
      cg_load_len_q         <= cg_load_code_len;
      cg_load_a_taps_q[0]   <= cg_load_pilot_a_taps;
      cg_load_b_taps_q[0]   <= cg_load_pilot_b_taps;
      cg_load_a_init_q[0]   <= cg_load_pilot_a_init;
      cg_load_b_init_q[0]   <= cg_load_pilot_b_init;
      cg_load_a_stages_q[0] <= cg_load_pilot_gen[GEN_A_STAGES_LSB+:LFSR_STAGES_W];
      cg_load_b_stages_q[0] <= cg_load_pilot_gen[GEN_B_STAGES_LSB+:LFSR_STAGES_W];
      cg_load_a_taps_q[1]   <= cg_load_data_a_taps;
      cg_load_b_taps_q[1]   <= cg_load_data_b_taps;
      cg_load_a_init_q[1]   <= cg_load_data_a_init;
      cg_load_b_init_q[1]   <= cg_load_data_b_init;
      cg_load_a_stages_q[1] <= cg_load_data_gen[GEN_A_STAGES_LSB+:LFSR_STAGES_W];
      cg_load_b_stages_q[1] <= cg_load_data_gen[GEN_B_STAGES_LSB+:LFSR_STAGES_W];
      cg_load_sec_q[0]      <= cg_load_sec[SEC_PILOT_IDX_LSB+:SEC_IDX_W];
      cg_load_sec_q[1]      <= cg_load_sec[SEC_DATA_IDX_LSB+:SEC_IDX_W];
      cg_load_short_q[0]    <= cg_load_a_short[A_SHORT_W-1:0];
      cg_load_short_q[1]    <= cg_load_a_short[16+:A_SHORT_W];
    end
  end

  // Code definitions, per stream {slot, data code}
  reg                        cfg_mem         [         0:STREAMS-1];
  reg [          LFSR_W-1:0] cfg_taps_a      [         0:STREAMS-1];
  reg [          LFSR_W-1:0] cfg_taps_b      [         0:STREAMS-1];
  reg [          LFSR_W-1:0] cfg_top_a       [         0:STREAMS-1];
  reg [          LFSR_W-1:0] cfg_top_b       [         0:STREAMS-1];
  reg [          LFSR_W-1:0] cfg_init_a      [         0:STREAMS-1];
  reg [          LFSR_W-1:0] cfg_init_b      [         0:STREAMS-1];
  reg                        cfg_short_en    [         0:STREAMS-1];
  reg [       A_SHORT_W-1:0] cfg_short_last  [         0:STREAMS-1];
  reg [          CHIP_W-1:0] cfg_last_chip   [0:SLOTS_PER_ENGINE-1];
  reg [          CHIP_W-1:0] cfg_last_chip_m1[0:SLOTS_PER_ENGINE-1];

  // Running state
  reg [SLOTS_PER_ENGINE-1:0] cg_loaded;
  reg [SLOTS_PER_ENGINE-1:0] cg_loading;
  reg [SLOTS_PER_ENGINE-1:0] cg_started;
  reg [          CHIP_W-1:0] cg_prompt       [0:SLOTS_PER_ENGINE-1];
  reg [          CHIP_W-1:0] cg_head         [0:SLOTS_PER_ENGINE-1];
  reg [     CHIP_WINDOW-1:0] cg_valid        [0:SLOTS_PER_ENGINE-1];
  reg [     CHIP_WINDOW-1:0] cg_win          [         0:STREAMS-1];
  reg [          LFSR_W-1:0] cg_lfsr_a       [         0:STREAMS-1];
  reg [          LFSR_W-1:0] cg_lfsr_b       [         0:STREAMS-1];
  reg [       A_SHORT_W-1:0] cg_short        [         0:STREAMS-1];

  // Memory-code words: the first word of the code, and the current and next
  // words in two buffers that swap as the head enters a word
  reg [    MCODE_WORD_W-1:0] mw_first        [         0:STREAMS-1];
  reg [    MCODE_WORD_W-1:0] mw_buf0         [         0:STREAMS-1];
  reg [    MCODE_WORD_W-1:0] mw_buf1         [         0:STREAMS-1];
  reg [         STREAMS-1:0] mw_ptr;
  reg [         STREAMS-1:0] mw_next_ok;

  reg [  2*SCODE_WORD_W-1:0] sec_cache       [         0:STREAMS-1];

  assign cg_ready = cg_loaded & ~cg_loading;

  // Fetches
  wire [SLOTS_PER_ENGINE-1:0] fetch_slot_busy;

  // Responses carry {slot, data code, kind}: the next word or the upper half
  wire                        mc_fill_valid = mc_rsp_valid;
  wire [                 3:0] mc_fill_stream = mc_rsp_tag[4:1];
  wire                        mc_fill_next = mc_rsp_tag[0];
  wire                        sc_fill_valid = sc_rsp_valid;
  wire [                 3:0] sc_fill_stream = sc_rsp_tag[4:1];
  wire                        sc_fill_upper = sc_rsp_tag[0];
  wire [                 1:0] wb_fetch_valid;
  wire [                 9:0] wb_fetch_word                    [0:CODES-1];
  reg  [                 1:0] wb_fetch_valid_q;
  reg  [                 2:0] wb_fetch_slot_q;
  reg  [                 9:0] wb_fetch_word_q                  [0:CODES-1];
  reg  [                 2:0] s1_slot;

  jnd_code_fetch u_fetch (
      .clk                  (clk),
      .rst_n                (rst_n),
      .fetch_load_valid     (cg_load_valid_q),
      .fetch_load_slot      (cg_load_slot_q),
      .fetch_load_mem       (cg_load_mem_q),
      .fetch_load_base_pilot(cg_load_a_taps_q[0][MCODE_ADDR_W-1:0]),
      .fetch_load_base_data (cg_load_a_taps_q[1][MCODE_ADDR_W-1:0]),
      .fetch_load_sec_pilot (cg_load_sec_q[0]),
      .fetch_load_sec_data  (cg_load_sec_q[1]),
      .fetch_next_valid     (wb_fetch_valid_q),
      .fetch_next_slot      (wb_fetch_slot_q),
      .fetch_next_word_pilot(wb_fetch_word_q[0]),
      .fetch_next_word_data (wb_fetch_word_q[1]),
      .fetch_slot_loading   (cg_loading),
      .fetch_slot_busy      (fetch_slot_busy),
      .mc_req_valid         (mc_req_valid),
      .mc_req_addr          (mc_req_addr),
      .mc_req_tag           (mc_req_tag),
      .mc_req_ready         (mc_req_ready),
      .sc_req_valid         (sc_req_valid),
      .sc_req_addr          (sc_req_addr),
      .sc_req_tag           (sc_req_tag),
      .sc_req_ready         (sc_req_ready)
  );

  // Stage 0: pick the slot, and inject a prepare when a loaded slot is idle
  reg s1_prep;
  wire [SLOTS_PER_ENGINE-1:0] s0_prep_busy = s1_prep ? (8'd1 << s1_slot) : 8'd0;
  wire [SLOTS_PER_ENGINE-1:0] s0_prep_ready = cg_loading & ~fetch_slot_busy & ~s0_prep_busy;
  wire [SLOTS_PER_ENGINE-1:0] s0_prep_lowest = s0_prep_ready & (~s0_prep_ready + 8'd1);
  reg [2:0] s0_prep_slot;
  integer slot_scan;

  always @(*) begin
    s0_prep_slot = 3'd0;
    for (slot_scan = 0; slot_scan < SLOTS_PER_ENGINE; slot_scan = slot_scan + 1) begin
      if (s0_prep_lowest[slot_scan]) begin
        s0_prep_slot = slot_scan[2:0];
      end
    end
  end

  wire [2:0] s0_slot = cg_op_valid ? cg_op_slot : s0_prep_slot;
  wire [SLOTS_PER_ENGINE-1:0] s0_pick = cg_op_valid ? (8'd1 << cg_op_slot) : s0_prep_lowest;
  wire s0_kill = cg_load_valid_q && (cg_load_slot_q == s0_slot);
  wire s0_prep = (cg_op_valid ? s0_prep_ready[cg_op_slot] : |s0_prep_ready) && !s0_kill;
  wire s0_run = cg_op_valid && cg_ready[cg_op_slot] &&
      (cg_started[cg_op_slot] || cg_op_first) && !s0_kill;

  // Stage 0: read the slot's state, or take the new state of the same slot
  // from stage 1. Stage 1 works on these copies because selecting the state
  // there, in the same cycle as the advance, missed the clock.
  reg [CHIP_W-1:0] s0_rd_prompt;
  reg [CHIP_W-1:0] s0_rd_head;
  reg [CHIP_WINDOW-1:0] s0_rd_valid;
  reg [CHIP_W-1:0] s0_rd_last;
  reg [CHIP_W-1:0] s0_rd_last_m1;
  reg [CODES-1:0] s0_rd_mem;
  reg [CHIP_WINDOW-1:0] s0_rd_win[0:CODES-1];
  reg [LFSR_W-1:0] s0_rd_lfsr_a[0:CODES-1];
  reg [LFSR_W-1:0] s0_rd_lfsr_b[0:CODES-1];
  reg [A_SHORT_W-1:0] s0_rd_short[0:CODES-1];
  reg [LFSR_W-1:0] s0_rd_taps_a[0:CODES-1];
  reg [LFSR_W-1:0] s0_rd_taps_b[0:CODES-1];
  reg [LFSR_W-1:0] s0_rd_top_a[0:CODES-1];
  reg [LFSR_W-1:0] s0_rd_top_b[0:CODES-1];
  reg [LFSR_W-1:0] s0_rd_init_a[0:CODES-1];
  reg [LFSR_W-1:0] s0_rd_init_b[0:CODES-1];
  reg [CODES-1:0] s0_rd_short_en;
  reg [A_SHORT_W-1:0] s0_rd_short_last[0:CODES-1];
  integer read_slot;
  integer read_code;

  always @(*) begin
    s0_rd_prompt  = {CHIP_W{1'b0}};
    s0_rd_head    = {CHIP_W{1'b0}};
    s0_rd_valid   = {CHIP_WINDOW{1'b0}};
    s0_rd_last    = {CHIP_W{1'b0}};
    s0_rd_last_m1 = {CHIP_W{1'b0}};
    for (read_slot = 0; read_slot < SLOTS_PER_ENGINE; read_slot = read_slot + 1) begin
      s0_rd_prompt  = s0_rd_prompt | ({CHIP_W{s0_pick[read_slot]}} & cg_prompt[read_slot]);
      s0_rd_head    = s0_rd_head | ({CHIP_W{s0_pick[read_slot]}} & cg_head[read_slot]);
      s0_rd_valid   = s0_rd_valid | ({CHIP_WINDOW{s0_pick[read_slot]}} & cg_valid[read_slot]);
      s0_rd_last    = s0_rd_last | ({CHIP_W{s0_pick[read_slot]}} & cfg_last_chip[read_slot]);
      s0_rd_last_m1 = s0_rd_last_m1 | ({CHIP_W{s0_pick[read_slot]}} & cfg_last_chip_m1[read_slot]);
    end
    for (read_code = 0; read_code < CODES; read_code = read_code + 1) begin
      s0_rd_mem[read_code]        = 1'b0;
      s0_rd_win[read_code]        = {CHIP_WINDOW{1'b0}};
      s0_rd_lfsr_a[read_code]     = {LFSR_W{1'b0}};
      s0_rd_lfsr_b[read_code]     = {LFSR_W{1'b0}};
      s0_rd_short[read_code]      = {A_SHORT_W{1'b0}};
      s0_rd_taps_a[read_code]     = {LFSR_W{1'b0}};
      s0_rd_taps_b[read_code]     = {LFSR_W{1'b0}};
      s0_rd_top_a[read_code]      = {LFSR_W{1'b0}};
      s0_rd_top_b[read_code]      = {LFSR_W{1'b0}};
      s0_rd_init_a[read_code]     = {LFSR_W{1'b0}};
      s0_rd_init_b[read_code]     = {LFSR_W{1'b0}};
      s0_rd_short_en[read_code]   = 1'b0;
      s0_rd_short_last[read_code] = {A_SHORT_W{1'b0}};
      for (read_slot = 0; read_slot < SLOTS_PER_ENGINE; read_slot = read_slot + 1) begin
        s0_rd_mem[read_code] = s0_rd_mem[read_code] |
            (s0_pick[read_slot] & cfg_mem[2*read_slot+read_code]);
        s0_rd_win[read_code] = s0_rd_win[read_code] |
            ({CHIP_WINDOW{s0_pick[read_slot]}} & cg_win[2*read_slot+read_code]);
        s0_rd_lfsr_a[read_code] = s0_rd_lfsr_a[read_code] |
            ({LFSR_W{s0_pick[read_slot]}} & cg_lfsr_a[2*read_slot+read_code]);
        s0_rd_lfsr_b[read_code] = s0_rd_lfsr_b[read_code] |
            ({LFSR_W{s0_pick[read_slot]}} & cg_lfsr_b[2*read_slot+read_code]);
        s0_rd_short[read_code] = s0_rd_short[read_code] |
            ({A_SHORT_W{s0_pick[read_slot]}} & cg_short[2*read_slot+read_code]);
        s0_rd_taps_a[read_code] = s0_rd_taps_a[read_code] |
            ({LFSR_W{s0_pick[read_slot]}} & cfg_taps_a[2*read_slot+read_code]);
        s0_rd_taps_b[read_code] = s0_rd_taps_b[read_code] |
            ({LFSR_W{s0_pick[read_slot]}} & cfg_taps_b[2*read_slot+read_code]);
        s0_rd_top_a[read_code] = s0_rd_top_a[read_code] |
            ({LFSR_W{s0_pick[read_slot]}} & cfg_top_a[2*read_slot+read_code]);
        s0_rd_top_b[read_code] = s0_rd_top_b[read_code] |
            ({LFSR_W{s0_pick[read_slot]}} & cfg_top_b[2*read_slot+read_code]);
        s0_rd_init_a[read_code] = s0_rd_init_a[read_code] |
            ({LFSR_W{s0_pick[read_slot]}} & cfg_init_a[2*read_slot+read_code]);
        s0_rd_init_b[read_code] = s0_rd_init_b[read_code] |
            ({LFSR_W{s0_pick[read_slot]}} & cfg_init_b[2*read_slot+read_code]);
        s0_rd_short_en[read_code] = s0_rd_short_en[read_code] |
            (s0_pick[read_slot] & cfg_short_en[2*read_slot+read_code]);
        s0_rd_short_last[read_code] = s0_rd_short_last[read_code] |
            ({A_SHORT_W{s0_pick[read_slot]}} & cfg_short_last[2*read_slot+read_code]);
      end
    end
  end

  // Stage 1 registers
  reg s1_op_valid;
  reg s1_run;
  reg [1:0] s1_advance;
  reg [6:0] s1_pos[0:CODES-1];
  reg [CHIP_W-1:0] s1_prompt;
  reg [CHIP_W-1:0] s1_head;
  reg [CHIP_WINDOW-1:0] s1_valid;
  reg [CHIP_W-1:0] s1_last;
  reg [CHIP_W-1:0] s1_last_m1;
  reg [CODES-1:0] s1_cfg_mem;
  reg [CHIP_WINDOW-1:0] s1_win[0:CODES-1];
  reg [LFSR_W-1:0] s1_lfsr_a[0:CODES-1];
  reg [LFSR_W-1:0] s1_lfsr_b[0:CODES-1];
  reg [A_SHORT_W-1:0] s1_short[0:CODES-1];
  reg [LFSR_W-1:0] s1_taps_a[0:CODES-1];
  reg [LFSR_W-1:0] s1_taps_b[0:CODES-1];
  reg [LFSR_W-1:0] s1_top_a[0:CODES-1];
  reg [LFSR_W-1:0] s1_top_b[0:CODES-1];
  reg [LFSR_W-1:0] s1_init_a[0:CODES-1];
  reg [LFSR_W-1:0] s1_init_b[0:CODES-1];
  reg [CODES-1:0] s1_short_en;
  reg [A_SHORT_W-1:0] s1_short_last[0:CODES-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_op_valid <= 1'b0;
      s1_slot     <= 3'd0;
      s1_run      <= 1'b0;
      s1_prep     <= 1'b0;
      s1_advance  <= 2'd0;
      s1_pos[0]   <= 7'd0;
      s1_pos[1]   <= 7'd0;
    end else begin
      s1_op_valid <= cg_op_valid;
      s1_slot     <= s0_slot;
      s1_run      <= s0_run;
      s1_prep     <= s0_prep;
      s1_advance  <= cg_op_advance;
      s1_pos[0]   <= cg_op_pilot_pos;
      s1_pos[1]   <= cg_op_data_pos;
    end
  end

  // Stage 1: chip counters. A prepare moves the head from chip 0 to chip 2
  // and leaves the prompt on chip 0.
  wire s1_update = s1_run || s1_prep;
  wire [1:0] s1_step = s1_prep ? 2'd2 : (s1_advance[1] ? 2'd2 : s1_advance);

  wire s1_wrap1 = (s1_head == s1_last);
  wire s1_wrap2 = (s1_head == s1_last_m1);
  wire [CHIP_W-1:0] s1_head1 = s1_wrap1 ? {CHIP_W{1'b0}} : s1_head + 25'd1;
  wire [CHIP_W-1:0] s1_head2 = s1_wrap1 ? 25'd1 : (s1_wrap2 ? {CHIP_W{1'b0}} : s1_head + 25'd2);
  wire [CHIP_W-1:0] s1_head_new = s1_step[1] ? s1_head2 : (s1_step[0] ? s1_head1 : s1_head);

  wire s1_prompt_at_last = (s1_prompt == s1_last);
  wire s1_prompt_at_last_m1 = (s1_prompt == s1_last_m1);
  reg [CHIP_W-1:0] s1_prompt_new;
  always @(*) begin
    case (s1_step)
      2'd0: s1_prompt_new = s1_prompt;
      2'd1: s1_prompt_new = s1_prompt_at_last ? {CHIP_W{1'b0}} : s1_prompt + 25'd1;
      default: begin
        if (s1_prompt_at_last) begin
          s1_prompt_new = 25'd1;
        end else if (s1_prompt_at_last_m1) begin
          s1_prompt_new = {CHIP_W{1'b0}};
        end else begin
          s1_prompt_new = s1_prompt + 25'd2;
        end
      end
    endcase
    if (s1_prep) begin
      s1_prompt_new = s1_prompt;
    end
  end

  wire s1_epoch = s1_run && ((s1_step != 2'd0 && s1_prompt_at_last) ||
      (s1_step == 2'd2 && s1_prompt_at_last_m1));

  // Stage 1: word changes of the head
  wire [WORD_INDEX_W-1:0] s1_word = s1_head[CHIP_W-1:WORD_POS_W];
  wire [WORD_INDEX_W-1:0] s1_word_new = s1_head_new[CHIP_W-1:WORD_POS_W];
  wire s1_enter = (s1_word_new != s1_word);
  wire s1_fetch_more = s1_word_new < s1_last[CHIP_W-1:WORD_POS_W];
  wire [WORD_POS_W-1:0] s1_pos_in_word = s1_head[WORD_POS_W-1:0];
  wire s1_next_for_chip1 = (s1_step != 2'd0) && !s1_wrap1 && (s1_pos_in_word == 6'd63);
  wire s1_next_for_chip2 = (s1_step == 2'd2) && !s1_wrap1 && !s1_wrap2 && (s1_pos_in_word >= 6'd62);

  // Stage 1: memory-code bits that the head can reach
  wire [WORD_POS_W-1:0] s1_pos1 = s1_head[WORD_POS_W-1:0] + 6'd1;
  wire [WORD_POS_W-1:0] s1_pos2 = s1_head[WORD_POS_W-1:0] + 6'd2;
  wire s1_in_first = (s1_word == {WORD_INDEX_W{1'b0}});
  wire [6:0] s1_mem_bits[0:CODES-1];

  genvar code;
  generate
    for (code = 0; code < CODES; code = code + 1) begin : g_mem_bits
      wire [3:0] stream = {s1_slot, code[0]};
      wire [MCODE_WORD_W-1:0] first = mw_first[stream];
      wire [MCODE_WORD_W-1:0] buffered = mw_ptr[stream] ? mw_buf1[stream] : mw_buf0[stream];
      wire [MCODE_WORD_W-1:0] current = s1_in_first ? first : buffered;
      wire [1:0] next = mw_ptr[stream] ? mw_buf0[stream][1:0] : mw_buf1[stream][1:0];
      assign s1_mem_bits[code] = {
        mw_next_ok[stream], next, current[s1_pos2], current[s1_pos1], first[1:0]
      };
    end
  endgenerate

  // Stage 1: both codes
  wire [CHIP_WINDOW-1:0] s1_win_new[0:CODES-1];
  wire [LFSR_W-1:0] s1_lfsr_a_new[0:CODES-1];
  wire [LFSR_W-1:0] s1_lfsr_b_new[0:CODES-1];
  wire [A_SHORT_W-1:0] s1_short_new[0:CODES-1];
  wire [CODES-1:0] s1_mem;

  // Read only by the bound checker: a chip was due from a next word that has not arrived
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CODES-1:0] mc_word_late;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    for (code = 0; code < CODES; code = code + 1) begin : g_code
      wire [LFSR_W-1:0] taps_a = s1_taps_a[code];
      wire [LFSR_W-1:0] taps_b = s1_taps_b[code];
      wire [LFSR_W-1:0] top_a = s1_top_a[code];
      wire [LFSR_W-1:0] top_b = s1_top_b[code];
      wire [LFSR_W-1:0] init_a = s1_init_a[code];
      wire [LFSR_W-1:0] init_b = s1_init_b[code];
      wire short_en = s1_short_en[code];
      wire [A_SHORT_W-1:0] short_last = s1_short_last[code];
      wire [LFSR_W-1:0] lfsr_a = s1_lfsr_a[code];
      wire [LFSR_W-1:0] lfsr_b = s1_lfsr_b[code];
      wire [A_SHORT_W-1:0] short_count = s1_short[code];
      wire [CHIP_WINDOW-1:0] win = s1_win[code];
      wire [6:0] bits = s1_mem_bits[code];

      // Two LFSR steps; register A reloads at the epoch end or its short cycle
      wire reload_a1 = s1_wrap1 || (short_en && short_count == short_last);
      wire [A_SHORT_W-1:0] short_count1 = reload_a1 ? {A_SHORT_W{1'b0}} : short_count + 13'd1;
      wire [LFSR_W-1:0] lfsr_a1 = reload_a1 ? init_a : lfsr_step(lfsr_a, taps_a, top_a);
      wire [LFSR_W-1:0] lfsr_b1 = s1_wrap1 ? init_b : lfsr_step(lfsr_b, taps_b, top_b);
      wire reload_a2 = s1_wrap2 || (short_en && short_count1 == short_last);
      wire [A_SHORT_W-1:0] short_count2 = reload_a2 ? {A_SHORT_W{1'b0}} : short_count1 + 13'd1;
      wire [LFSR_W-1:0] lfsr_a2 = reload_a2 ? init_a : lfsr_step(lfsr_a1, taps_a, top_a);
      wire [LFSR_W-1:0] lfsr_b2 = s1_wrap2 ? init_b : lfsr_step(lfsr_b1, taps_b, top_b);

      // Memory chips; after a wrap the chips come from the first word
      wire mem_chip1 = s1_wrap1 ? bits[0] : (s1_pos_in_word == 6'd63 ? bits[4] : bits[2]);
      wire mem_chip2 = s1_wrap1 ? bits[1] : (s1_wrap2 ? bits[0] :
          (s1_pos_in_word == 6'd62 ? bits[4] : (s1_pos_in_word == 6'd63 ? bits[5] : bits[3])));

      wire chip0 = s1_cfg_mem[code] ? bits[0] : (lfsr_a[0] ^ lfsr_b[0]);
      wire chip1 = s1_cfg_mem[code] ? mem_chip1 : (lfsr_a1[0] ^ lfsr_b1[0]);
      wire chip2 = s1_cfg_mem[code] ? mem_chip2 : (lfsr_a2[0] ^ lfsr_b2[0]);

      // New state after the advance
      reg [CHIP_WINDOW-1:0] win_new;
      reg [LFSR_W-1:0] lfsr_a_new;
      reg [LFSR_W-1:0] lfsr_b_new;
      reg [A_SHORT_W-1:0] short_new;

      always @(*) begin
        case (s1_step)
          2'd0: begin
            win_new    = win;
            lfsr_a_new = lfsr_a;
            lfsr_b_new = lfsr_b;
            short_new  = short_count;
          end
          2'd1: begin
            win_new    = {chip1, win[4:1]};
            lfsr_a_new = lfsr_a1;
            lfsr_b_new = lfsr_b1;
            short_new  = short_count1;
          end
          default: begin
            win_new    = {chip2, chip1, win[4:2]};
            lfsr_a_new = lfsr_a2;
            lfsr_b_new = lfsr_b2;
            short_new  = short_count2;
          end
        endcase
        if (s1_prep) begin
          win_new = {chip2, chip1, chip0, 2'b00};
        end
      end

      assign s1_mem[code] = s1_cfg_mem[code];
      assign s1_win_new[code] = win_new;
      assign s1_lfsr_a_new[code] = lfsr_a_new;
      assign s1_lfsr_b_new[code] = lfsr_b_new;
      assign s1_short_new[code] = short_new;
      assign wb_fetch_valid[code] = s1_update && s1_cfg_mem[code] && s1_enter && s1_fetch_more;
      assign wb_fetch_word[code] = s1_word_new[MCODE_ADDR_W-1:0];
      assign mc_word_late[code] = s1_update && s1_cfg_mem[code] &&
          (s1_next_for_chip1 || s1_next_for_chip2) && !bits[6];
    end
  endgenerate

  wire [CHIP_WINDOW-1:0] s1_valid_new = s1_prep ? 5'b11100 :
      (s1_step == 2'd0) ? s1_valid :
      ((s1_step == 2'd1) ? {1'b1, s1_valid[4:1]} : {2'b11, s1_valid[4:2]});

  // The bypass is chosen from the operation's slot alone, off the prepare
  // pick. A prepare never meets an update of its own slot: a run needs the
  // slot ready, and a prepare right after a prepare of the slot is held off.
  wire s0_bypass = s1_update && cg_op_valid && (cg_op_slot == s1_slot);
  integer stage_code;

  // Slot state copies are data and need no reset. A load of the same slot
  // kills the operation, so stage 1 never holds a copy that a load replaced.
  always @(posedge clk) begin
    s1_prompt  <= s0_bypass ? s1_prompt_new : s0_rd_prompt;
    s1_head    <= s0_bypass ? s1_head_new : s0_rd_head;
    s1_valid   <= s0_bypass ? s1_valid_new : s0_rd_valid;
    s1_last    <= s0_rd_last;
    s1_last_m1 <= s0_rd_last_m1;
    s1_cfg_mem <= s0_rd_mem;
    s1_short_en <= s0_rd_short_en;
    for (stage_code = 0; stage_code < CODES; stage_code = stage_code + 1) begin
      s1_win[stage_code]        <= s0_bypass ? s1_win_new[stage_code] : s0_rd_win[stage_code];
      s1_lfsr_a[stage_code]     <= s0_bypass ? s1_lfsr_a_new[stage_code] : s0_rd_lfsr_a[stage_code];
      s1_lfsr_b[stage_code]     <= s0_bypass ? s1_lfsr_b_new[stage_code] : s0_rd_lfsr_b[stage_code];
      s1_short[stage_code]      <= s0_bypass ? s1_short_new[stage_code] : s0_rd_short[stage_code];
      s1_taps_a[stage_code]     <= s0_rd_taps_a[stage_code];
      s1_taps_b[stage_code]     <= s0_rd_taps_b[stage_code];
      s1_top_a[stage_code]      <= s0_rd_top_a[stage_code];
      s1_top_b[stage_code]      <= s0_rd_top_b[stage_code];
      s1_init_a[stage_code]     <= s0_rd_init_a[stage_code];
      s1_init_b[stage_code]     <= s0_rd_init_b[stage_code];
      s1_short_last[stage_code] <= s0_rd_short_last[stage_code];
    end
  end

  // Next-word fetches go to the fetch logic a cycle later, to keep the
  // request flags off the stage 1 path. A load of the slot in between drops them.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_fetch_valid_q <= 2'b00;
    end else begin
      wb_fetch_valid_q <= (cg_load_valid_q && cg_load_slot_q == s1_slot) ? 2'b00 : wb_fetch_valid;
    end
  end

  always @(posedge clk) begin
    wb_fetch_slot_q    <= s1_slot;
    wb_fetch_word_q[0] <= wb_fetch_word[0];
    wb_fetch_word_q[1] <= wb_fetch_word[1];
  end

  // Outputs describe the sample before the advance
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cg_out_valid       <= 1'b0;
      cg_out_slot        <= 3'd0;
      cg_win_pilot       <= 5'd0;
      cg_win_pilot_valid <= 5'd0;
      cg_win_data        <= 5'd0;
      cg_win_data_valid  <= 5'd0;
      cg_sec_pilot       <= 1'b0;
      cg_sec_data        <= 1'b0;
      cg_chip            <= {CHIP_W{1'b0}};
      cg_epoch           <= 1'b0;
    end else begin
      cg_out_valid       <= s1_op_valid;
      cg_out_slot        <= s1_slot;
      cg_win_pilot       <= s1_run ? s1_win[0] : 5'd0;
      cg_win_pilot_valid <= s1_run ? s1_valid : 5'd0;
      cg_win_data        <= s1_run ? s1_win[1] : 5'd0;
      cg_win_data_valid  <= s1_run ? s1_valid : 5'd0;
      cg_sec_pilot       <= s1_run && sec_cache[{s1_slot, 1'b0}][s1_pos[0]];
      cg_sec_data        <= s1_run && sec_cache[{s1_slot, 1'b1}][s1_pos[1]];
      cg_chip            <= s1_run ? s1_prompt : {CHIP_W{1'b0}};
      cg_epoch           <= s1_epoch;
    end
  end

  // Load decode
  wire [LFSR_STAGES_W-1:0] load_stages[0:3];
  wire [LFSR_W-1:0] load_mask[0:3];
  assign load_stages[0] = clamp_stages(cg_load_a_stages_q[0]);
  assign load_stages[1] = clamp_stages(cg_load_b_stages_q[0]);
  assign load_stages[2] = clamp_stages(cg_load_a_stages_q[1]);
  assign load_stages[3] = clamp_stages(cg_load_b_stages_q[1]);
  assign load_mask[0]   = stage_mask(load_stages[0]);
  assign load_mask[1]   = stage_mask(load_stages[1]);
  assign load_mask[2]   = stage_mask(load_stages[2]);
  assign load_mask[3]   = stage_mask(load_stages[3]);
  wire [CHIP_W-1:0] load_len = (cg_load_len_q < CODE_LEN_MIN) ? CODE_LEN_MIN : cg_load_len_q;
  wire [A_SHORT_W-1:0] load_short_pilot = cg_load_short_q[0];
  wire [A_SHORT_W-1:0] load_short_data = cg_load_short_q[1];
  wire [3:0] load_pilot = {cg_load_slot_q, 1'b0};
  wire [3:0] load_data = {cg_load_slot_q, 1'b1};

  // Definitions are data and need no reset
  always @(posedge clk) begin
    if (cg_load_valid_q) begin
      cfg_mem[load_pilot]              <= cg_load_mem_q[0];
      cfg_taps_a[load_pilot]           <= cg_load_a_taps_q[0] & load_mask[0];
      cfg_taps_b[load_pilot]           <= cg_load_b_taps_q[0] & load_mask[1];
      cfg_top_a[load_pilot]            <= load_mask[0] & ~(load_mask[0] >> 1);
      cfg_top_b[load_pilot]            <= load_mask[1] & ~(load_mask[1] >> 1);
      cfg_init_a[load_pilot]           <= cg_load_a_init_q[0] & load_mask[0];
      cfg_init_b[load_pilot]           <= cg_load_b_init_q[0] & load_mask[1];
      cfg_short_en[load_pilot]         <= (load_short_pilot != {A_SHORT_W{1'b0}});
      cfg_short_last[load_pilot]       <= load_short_pilot - 13'd1;
      cfg_mem[load_data]               <= cg_load_mem_q[1];
      cfg_taps_a[load_data]            <= cg_load_a_taps_q[1] & load_mask[2];
      cfg_taps_b[load_data]            <= cg_load_b_taps_q[1] & load_mask[3];
      cfg_top_a[load_data]             <= load_mask[2] & ~(load_mask[2] >> 1);
      cfg_top_b[load_data]             <= load_mask[3] & ~(load_mask[3] >> 1);
      cfg_init_a[load_data]            <= cg_load_a_init_q[1] & load_mask[2];
      cfg_init_b[load_data]            <= cg_load_b_init_q[1] & load_mask[3];
      cfg_short_en[load_data]          <= (load_short_data != {A_SHORT_W{1'b0}});
      cfg_short_last[load_data]        <= load_short_data - 13'd1;
      cfg_last_chip[cg_load_slot_q]    <= load_len - 25'd1;
      cfg_last_chip_m1[cg_load_slot_q] <= load_len - 25'd2;
    end
  end

  // Slot state: responses, then the write-back, then a load, which wins
  integer index;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cg_loaded  <= {SLOTS_PER_ENGINE{1'b0}};
      cg_loading <= {SLOTS_PER_ENGINE{1'b0}};
      cg_started <= {SLOTS_PER_ENGINE{1'b0}};
      mw_ptr     <= {STREAMS{1'b0}};
      mw_next_ok <= {STREAMS{1'b0}};
      for (index = 0; index < SLOTS_PER_ENGINE; index = index + 1) begin
        cg_prompt[index] <= {CHIP_W{1'b0}};
        cg_head[index]   <= {CHIP_W{1'b0}};
        cg_valid[index]  <= {CHIP_WINDOW{1'b0}};
      end
      for (index = 0; index < STREAMS; index = index + 1) begin
        cg_win[index]    <= {CHIP_WINDOW{1'b0}};
        cg_lfsr_a[index] <= {LFSR_W{1'b0}};
        cg_lfsr_b[index] <= {LFSR_W{1'b0}};
        cg_short[index]  <= {A_SHORT_W{1'b0}};
      end
    end else begin
      if (mc_fill_valid && mc_fill_next) begin
        mw_next_ok[mc_fill_stream] <= 1'b1;
      end

      if (s1_update) begin
        cg_prompt[s1_slot] <= s1_prompt_new;
        cg_head[s1_slot]   <= s1_head_new;
        cg_valid[s1_slot]  <= s1_valid_new;
        if (s1_prep) begin
          cg_loading[s1_slot] <= 1'b0;
        end
        if (s1_run) begin
          cg_started[s1_slot] <= 1'b1;
        end
        for (index = 0; index < CODES; index = index + 1) begin
          cg_win[{s1_slot, index[0]}]    <= s1_win_new[index];
          cg_lfsr_a[{s1_slot, index[0]}] <= s1_lfsr_a_new[index];
          cg_lfsr_b[{s1_slot, index[0]}] <= s1_lfsr_b_new[index];
          cg_short[{s1_slot, index[0]}]  <= s1_short_new[index];
          if (s1_mem[index] && s1_enter) begin
            mw_next_ok[{s1_slot, index[0]}] <= 1'b0;
            mw_ptr[{s1_slot, index[0]}]     <= ~mw_ptr[{s1_slot, index[0]}];
          end
        end
      end

      if (cg_load_valid_q) begin
        cg_loaded[cg_load_slot_q]  <= 1'b1;
        cg_loading[cg_load_slot_q] <= 1'b1;
        cg_started[cg_load_slot_q] <= 1'b0;
        cg_prompt[cg_load_slot_q]  <= {CHIP_W{1'b0}};
        cg_head[cg_load_slot_q]    <= {CHIP_W{1'b0}};
        cg_valid[cg_load_slot_q]   <= {CHIP_WINDOW{1'b0}};
        cg_win[load_pilot]         <= {CHIP_WINDOW{1'b0}};
        cg_win[load_data]          <= {CHIP_WINDOW{1'b0}};
        cg_lfsr_a[load_pilot]      <= cg_load_a_init_q[0] & load_mask[0];
        cg_lfsr_b[load_pilot]      <= cg_load_b_init_q[0] & load_mask[1];
        cg_lfsr_a[load_data]       <= cg_load_a_init_q[1] & load_mask[2];
        cg_lfsr_b[load_data]       <= cg_load_b_init_q[1] & load_mask[3];
        cg_short[load_pilot]       <= {A_SHORT_W{1'b0}};
        cg_short[load_data]        <= {A_SHORT_W{1'b0}};
        mw_ptr[load_pilot]         <= 1'b0;
        mw_ptr[load_data]          <= 1'b0;
        mw_next_ok[load_pilot]     <= 1'b0;
        mw_next_ok[load_data]      <= 1'b0;
      end
    end
  end

  // Word and secondary fills are data and need no reset
  always @(posedge clk) begin
    if (mc_fill_valid) begin
      if (!mc_fill_next) begin
        mw_first[mc_fill_stream] <= mc_rsp_data;
      end else if (mw_ptr[mc_fill_stream]) begin
        mw_buf0[mc_fill_stream] <= mc_rsp_data;
      end else begin
        mw_buf1[mc_fill_stream] <= mc_rsp_data;
      end
    end
    if (sc_fill_valid) begin
      if (sc_fill_upper) begin
        sec_cache[sc_fill_stream][SCODE_WORD_W+:SCODE_WORD_W] <= sc_rsp_data;
      end else begin
        sec_cache[sc_fill_stream][0+:SCODE_WORD_W] <= sc_rsp_data;
      end
    end
  end

endmodule
