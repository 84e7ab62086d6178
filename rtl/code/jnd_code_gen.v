// Code generator of one correlator engine: pilot and data code state of eight
// slots, advanced by one slot operation per cycle. Each operation returns the
// five-chip window around the prompt as it stood, then moves the window on by
// the advance, stepping both LFSRs up to twice or reading the next chips from
// the memory-code words. A load fetches the memory and secondary words, and
// the slot then prepares chip 0 before it reports ready.
module jnd_code_gen (
    clk,
    rst_n,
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
    cg_load_a_short,
    cg_ready,
    cg_op_valid,
    cg_op_slot,
    cg_op_first,
    cg_op_advance,
    cg_op_pilot_pos,
    cg_op_data_pos,
    cg_out_valid,
    cg_out_slot,
    cg_win_pilot,
    cg_win_pilot_valid,
    cg_win_data,
    cg_win_data_valid,
    cg_sec_pilot,
    cg_sec_data,
    cg_chip,
    cg_epoch,
    mc_req_valid,
    mc_req_addr,
    mc_req_tag,
    mc_req_ready,
    mc_rsp_valid,
    mc_rsp_tag,
    mc_rsp_data,
    sc_req_valid,
    sc_req_addr,
    sc_req_tag,
    sc_req_ready,
    sc_rsp_valid,
    sc_rsp_tag,
    sc_rsp_data
);

  `include "jnd_defs.vh"

  input wire clk;
  input wire rst_n;

  // Code definition load. The words come whole from the context.
  input wire cg_load_valid;
  input wire [2:0] cg_load_slot;
  input wire [31:0] cg_load_cfg;
  input wire [24:0] cg_load_code_len;
  input wire [24:0] cg_load_pilot_a_taps;
  input wire [24:0] cg_load_pilot_b_taps;
  input wire [24:0] cg_load_pilot_a_init;
  input wire [24:0] cg_load_pilot_b_init;
  input wire [31:0] cg_load_pilot_gen;
  input wire [24:0] cg_load_data_a_taps;
  input wire [24:0] cg_load_data_b_taps;
  input wire [24:0] cg_load_data_a_init;
  input wire [24:0] cg_load_data_b_init;
  input wire [31:0] cg_load_data_gen;
  input wire [31:0] cg_load_sec;
  input wire [31:0] cg_load_a_short;
  output wire [7:0] cg_ready;

  // Slot operations
  input wire cg_op_valid;
  input wire [2:0] cg_op_slot;
  input wire cg_op_first;
  input wire [1:0] cg_op_advance;
  input wire [6:0] cg_op_pilot_pos;
  input wire [6:0] cg_op_data_pos;

  output reg cg_out_valid;
  output reg [2:0] cg_out_slot;
  output reg [4:0] cg_win_pilot;
  output reg [4:0] cg_win_pilot_valid;
  output reg [4:0] cg_win_data;
  output reg [4:0] cg_win_data_valid;
  output reg cg_sec_pilot;
  output reg cg_sec_data;
  output reg [24:0] cg_chip;
  output reg cg_epoch;

  // Memory-code RAM port
  output wire mc_req_valid;
  output wire [MCODE_ADDR_W-1:0] mc_req_addr;
  output wire [4:0] mc_req_tag;
  input wire mc_req_ready;
  input wire mc_rsp_valid;
  input wire [4:0] mc_rsp_tag;
  input wire [MCODE_WORD_W-1:0] mc_rsp_data;

  // Secondary-code RAM port
  output wire sc_req_valid;
  output wire [SCODE_ADDR_W-1:0] sc_req_addr;
  output wire [4:0] sc_req_tag;
  input wire sc_req_ready;
  input wire sc_rsp_valid;
  input wire [4:0] sc_rsp_tag;
  input wire [SCODE_WORD_W-1:0] sc_rsp_data;

  localparam integer STREAMS = 2 * SLOTS_PER_ENGINE;
  localparam integer CODES = 2;
  localparam integer WORD_POS_W = 6;
  localparam integer WORD_INDEX_W = CHIP_W - WORD_POS_W;

  // Code definitions
  wire cg_load_valid_q;
  wire [2:0] cg_load_slot_q;
  wire [1:0] cg_load_mem_q;
  wire [MCODE_ADDR_W-1:0] cg_load_base_pilot;
  wire [MCODE_ADDR_W-1:0] cg_load_base_data;
  wire [SEC_IDX_W-1:0] cg_load_sec_pilot;
  wire [SEC_IDX_W-1:0] cg_load_sec_data;
  wire [CODES*LFSR_W-1:0] cg_load_init_a;
  wire [CODES*LFSR_W-1:0] cg_load_init_b;
  wire cg_load_len_min;
  wire [SLOTS_PER_ENGINE-1:0] cg_pick_s0;
  wire [CODES-1:0] cg_rd_mem_s0;
  wire [CODES*LFSR_W-1:0] cg_rd_taps_a_s0;
  wire [CODES*LFSR_W-1:0] cg_rd_taps_b_s0;
  wire [CODES*LFSR_W-1:0] cg_rd_top_a_s0;
  wire [CODES*LFSR_W-1:0] cg_rd_top_b_s0;
  wire [CODES*LFSR_W-1:0] cg_rd_init_a_s0;
  wire [CODES*LFSR_W-1:0] cg_rd_init_b_s0;
  wire [CODES-1:0] cg_rd_short_en_s0;
  wire [CODES*A_SHORT_W-1:0] cg_rd_short_last_s0;
  wire [CHIP_W-1:0] cg_rd_last_s0;
  wire [CHIP_W-1:0] cg_rd_last_m1_s0;
  wire [CHIP_W-1:0] cg_rd_last_m2_s0;
  wire [CHIP_W-1:0] cg_rd_last_m3_s0;

  jnd_code_defs u_defs (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cg_load_valid       (cg_load_valid),
      .cg_load_slot        (cg_load_slot),
      .cg_load_cfg         (cg_load_cfg),
      .cg_load_code_len    (cg_load_code_len),
      .cg_load_pilot_a_taps(cg_load_pilot_a_taps),
      .cg_load_pilot_b_taps(cg_load_pilot_b_taps),
      .cg_load_pilot_a_init(cg_load_pilot_a_init),
      .cg_load_pilot_b_init(cg_load_pilot_b_init),
      .cg_load_pilot_gen   (cg_load_pilot_gen),
      .cg_load_data_a_taps (cg_load_data_a_taps),
      .cg_load_data_b_taps (cg_load_data_b_taps),
      .cg_load_data_a_init (cg_load_data_a_init),
      .cg_load_data_b_init (cg_load_data_b_init),
      .cg_load_data_gen    (cg_load_data_gen),
      .cg_load_sec         (cg_load_sec),
      .cg_load_a_short     (cg_load_a_short),
      .cg_load_valid_q     (cg_load_valid_q),
      .cg_load_slot_q      (cg_load_slot_q),
      .cg_load_mem_q       (cg_load_mem_q),
      .cg_load_base_pilot  (cg_load_base_pilot),
      .cg_load_base_data   (cg_load_base_data),
      .cg_load_sec_pilot   (cg_load_sec_pilot),
      .cg_load_sec_data    (cg_load_sec_data),
      .cg_load_init_a      (cg_load_init_a),
      .cg_load_init_b      (cg_load_init_b),
      .cg_load_len_min     (cg_load_len_min),
      .cg_pick_s0          (cg_pick_s0),
      .cg_rd_mem_s0        (cg_rd_mem_s0),
      .cg_rd_taps_a_s0     (cg_rd_taps_a_s0),
      .cg_rd_taps_b_s0     (cg_rd_taps_b_s0),
      .cg_rd_top_a_s0      (cg_rd_top_a_s0),
      .cg_rd_top_b_s0      (cg_rd_top_b_s0),
      .cg_rd_init_a_s0     (cg_rd_init_a_s0),
      .cg_rd_init_b_s0     (cg_rd_init_b_s0),
      .cg_rd_short_en_s0   (cg_rd_short_en_s0),
      .cg_rd_short_last_s0 (cg_rd_short_last_s0),
      .cg_rd_last_s0       (cg_rd_last_s0),
      .cg_rd_last_m1_s0    (cg_rd_last_m1_s0),
      .cg_rd_last_m2_s0    (cg_rd_last_m2_s0),
      .cg_rd_last_m3_s0    (cg_rd_last_m3_s0)
  );

  // Running state. The wrap flags say that the head is on the last or the
  // last but one chip of the epoch.
  reg [SLOTS_PER_ENGINE-1:0] cg_loaded;
  reg [SLOTS_PER_ENGINE-1:0] cg_loading;
  reg [SLOTS_PER_ENGINE-1:0] cg_started;
  reg [          CHIP_W-1:0] cg_prompt  [0:SLOTS_PER_ENGINE-1];
  reg [          CHIP_W-1:0] cg_head    [0:SLOTS_PER_ENGINE-1];
  reg [SLOTS_PER_ENGINE-1:0] cg_wrap1;
  reg [SLOTS_PER_ENGINE-1:0] cg_wrap2;
  reg [     CHIP_WINDOW-1:0] cg_valid   [0:SLOTS_PER_ENGINE-1];
  reg [     CHIP_WINDOW-1:0] cg_win     [         0:STREAMS-1];
  reg [          LFSR_W-1:0] cg_lfsr_a  [         0:STREAMS-1];
  reg [          LFSR_W-1:0] cg_lfsr_b  [         0:STREAMS-1];
  reg [       A_SHORT_W-1:0] cg_short   [         0:STREAMS-1];

  assign cg_ready = cg_loaded & ~cg_loading;

  // Fetches
  wire [SLOTS_PER_ENGINE-1:0] fetch_slot_busy;

  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire                        mc_fill_valid = mc_rsp_valid;
  wire [                 3:0] mc_fill_stream = mc_rsp_tag[4:1];
  wire                        mc_fill_next = mc_rsp_tag[0];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [                 1:0] wb_fetch_valid;
  wire [    MCODE_ADDR_W-1:0] wb_fetch_word                    [0:CODES-1];
  reg  [                 1:0] wb_fetch_valid_q;
  reg  [                 2:0] wb_fetch_slot_q;
  reg  [    MCODE_ADDR_W-1:0] wb_fetch_word_q                  [0:CODES-1];
  reg  [                 2:0] cg_slot_s1;

  jnd_code_fetch u_fetch (
      .clk                  (clk),
      .rst_n                (rst_n),
      .fetch_load_valid     (cg_load_valid_q),
      .fetch_load_slot      (cg_load_slot_q),
      .fetch_load_mem       (cg_load_mem_q),
      .fetch_load_base_pilot(cg_load_base_pilot),
      .fetch_load_base_data (cg_load_base_data),
      .fetch_load_sec_pilot (cg_load_sec_pilot),
      .fetch_load_sec_data  (cg_load_sec_data),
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
  reg cg_prep_s1;
  wire [SLOTS_PER_ENGINE-1:0] cg_prep_busy_s0 = cg_prep_s1 ? (8'd1 << cg_slot_s1) : 8'd0;
  wire [SLOTS_PER_ENGINE-1:0] cg_prep_ready_s0 = cg_loading & ~fetch_slot_busy & ~cg_prep_busy_s0;
  wire [SLOTS_PER_ENGINE-1:0] cg_prep_lowest_s0 = cg_prep_ready_s0 & (~cg_prep_ready_s0 + 8'd1);
  reg [2:0] cg_prep_slot_s0;
  integer slot_scan;

  always @(*) begin
    cg_prep_slot_s0 = 3'd0;
    for (slot_scan = 0; slot_scan < SLOTS_PER_ENGINE; slot_scan = slot_scan + 1) begin
      if (cg_prep_lowest_s0[slot_scan]) begin
        cg_prep_slot_s0 = slot_scan[2:0];
      end
    end
  end

  wire [2:0] cg_slot_s0 = cg_op_valid ? cg_op_slot : cg_prep_slot_s0;
  assign cg_pick_s0 = cg_op_valid ? (8'd1 << cg_op_slot) : cg_prep_lowest_s0;
  wire cg_kill_s0 = cg_load_valid_q && (cg_load_slot_q == cg_slot_s0);
  wire cg_prep_s0 = (cg_op_valid ? cg_prep_ready_s0[cg_op_slot] : |cg_prep_ready_s0) && !cg_kill_s0;
  wire cg_run_s0 = cg_op_valid && cg_ready[cg_op_slot] &&
      (cg_started[cg_op_slot] || cg_op_first) && !cg_kill_s0;

  // Step and update get stage 1 flops of their own. Decoding them from the
  // prepare flag put its fan-out on the path to the word buffer flags.
  wire cg_update_s0 = cg_run_s0 || cg_prep_s0;
  wire [1:0] cg_step_s0 = cg_prep_s0 ? 2'd2 : (cg_op_advance[1] ? 2'd2 : cg_op_advance);

  // Stage 0: read the slot's state, or take the new state of the same slot
  // from stage 1. Stage 1 works on these copies because selecting the state
  // there, in the same cycle as the advance, missed the clock.
  reg [CHIP_W-1:0] cg_rd_prompt_s0;
  reg [CHIP_W-1:0] cg_rd_head_s0;
  reg cg_rd_wrap1_s0;
  reg cg_rd_wrap2_s0;
  reg [CHIP_WINDOW-1:0] cg_rd_valid_s0;
  reg [CHIP_WINDOW-1:0] cg_rd_win_s0[0:CODES-1];
  reg [LFSR_W-1:0] cg_rd_lfsr_a_s0[0:CODES-1];
  reg [LFSR_W-1:0] cg_rd_lfsr_b_s0[0:CODES-1];
  reg [A_SHORT_W-1:0] cg_rd_short_s0[0:CODES-1];
  integer read_slot;
  integer read_code;

  always @(*) begin
    cg_rd_prompt_s0 = {CHIP_W{1'b0}};
    cg_rd_head_s0   = {CHIP_W{1'b0}};
    cg_rd_wrap1_s0  = |(cg_pick_s0 & cg_wrap1);
    cg_rd_wrap2_s0  = |(cg_pick_s0 & cg_wrap2);
    cg_rd_valid_s0  = {CHIP_WINDOW{1'b0}};
    for (read_slot = 0; read_slot < SLOTS_PER_ENGINE; read_slot = read_slot + 1) begin
      cg_rd_prompt_s0 = cg_rd_prompt_s0 | ({CHIP_W{cg_pick_s0[read_slot]}} & cg_prompt[read_slot]);
      cg_rd_head_s0 = cg_rd_head_s0 | ({CHIP_W{cg_pick_s0[read_slot]}} & cg_head[read_slot]);
      cg_rd_valid_s0 = cg_rd_valid_s0 |
          ({CHIP_WINDOW{cg_pick_s0[read_slot]}} & cg_valid[read_slot]);
    end
    for (read_code = 0; read_code < CODES; read_code = read_code + 1) begin
      cg_rd_win_s0[read_code]    = {CHIP_WINDOW{1'b0}};
      cg_rd_lfsr_a_s0[read_code] = {LFSR_W{1'b0}};
      cg_rd_lfsr_b_s0[read_code] = {LFSR_W{1'b0}};
      cg_rd_short_s0[read_code]  = {A_SHORT_W{1'b0}};
      for (read_slot = 0; read_slot < SLOTS_PER_ENGINE; read_slot = read_slot + 1) begin
        cg_rd_win_s0[read_code] = cg_rd_win_s0[read_code] |
            ({CHIP_WINDOW{cg_pick_s0[read_slot]}} & cg_win[2*read_slot+read_code]);
        cg_rd_lfsr_a_s0[read_code] = cg_rd_lfsr_a_s0[read_code] |
            ({LFSR_W{cg_pick_s0[read_slot]}} & cg_lfsr_a[2*read_slot+read_code]);
        cg_rd_lfsr_b_s0[read_code] = cg_rd_lfsr_b_s0[read_code] |
            ({LFSR_W{cg_pick_s0[read_slot]}} & cg_lfsr_b[2*read_slot+read_code]);
        cg_rd_short_s0[read_code] = cg_rd_short_s0[read_code] |
            ({A_SHORT_W{cg_pick_s0[read_slot]}} & cg_short[2*read_slot+read_code]);
      end
    end
  end

  // Stage 1 registers
  reg cg_op_valid_s1;
  reg cg_run_s1;
  reg cg_update_s1;
  reg [1:0] cg_step_s1;
  reg [6:0] cg_pos_s1[0:CODES-1];
  reg [CHIP_W-1:0] cg_prompt_s1;
  reg [CHIP_W-1:0] cg_head_s1;
  reg cg_wrap1_s1;
  reg cg_wrap2_s1;
  reg [CHIP_WINDOW-1:0] cg_valid_s1;
  reg [CHIP_W-1:0] cg_last_s1;
  reg [CHIP_W-1:0] cg_last_m1_s1;
  reg [CHIP_W-1:0] cg_last_m2_s1;
  reg [CHIP_W-1:0] cg_last_m3_s1;
  reg [CODES-1:0] cg_cfg_mem_s1;
  reg [CHIP_WINDOW-1:0] cg_win_s1[0:CODES-1];
  reg [LFSR_W-1:0] cg_lfsr_a_s1[0:CODES-1];
  reg [LFSR_W-1:0] cg_lfsr_b_s1[0:CODES-1];
  reg [A_SHORT_W-1:0] cg_short_s1[0:CODES-1];
  reg [LFSR_W-1:0] cg_taps_a_s1[0:CODES-1];
  reg [LFSR_W-1:0] cg_taps_b_s1[0:CODES-1];
  reg [LFSR_W-1:0] cg_top_a_s1[0:CODES-1];
  reg [LFSR_W-1:0] cg_top_b_s1[0:CODES-1];
  reg [LFSR_W-1:0] cg_init_a_s1[0:CODES-1];
  reg [LFSR_W-1:0] cg_init_b_s1[0:CODES-1];
  reg [CODES-1:0] cg_short_en_s1;
  reg [A_SHORT_W-1:0] cg_short_last_s1[0:CODES-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cg_op_valid_s1 <= 1'b0;
      cg_slot_s1     <= 3'd0;
      cg_run_s1      <= 1'b0;
      cg_prep_s1     <= 1'b0;
      cg_update_s1   <= 1'b0;
      cg_step_s1     <= 2'd0;
      cg_pos_s1[0]   <= 7'd0;
      cg_pos_s1[1]   <= 7'd0;
    end else begin
      cg_op_valid_s1 <= cg_op_valid;
      cg_slot_s1     <= cg_slot_s0;
      cg_run_s1      <= cg_run_s0;
      cg_prep_s1     <= cg_prep_s0;
      cg_update_s1   <= cg_update_s0;
      cg_step_s1     <= cg_step_s0;
      cg_pos_s1[0]   <= cg_op_pilot_pos;
      cg_pos_s1[1]   <= cg_op_data_pos;
    end
  end

  // Stage 1: chip counters. A prepare moves the head from chip 0 to chip 2
  // and leaves the prompt on chip 0.
  wire [CHIP_W-1:0] cg_head1_s1 = cg_wrap1_s1 ? {CHIP_W{1'b0}} : cg_head_s1 + 25'd1;
  wire [CHIP_W-1:0] cg_head2_s1 = cg_wrap1_s1 ? 25'd1 :
      (cg_wrap2_s1 ? {CHIP_W{1'b0}} : cg_head_s1 + 25'd2);
  wire [CHIP_W-1:0] cg_head_new_s1 = cg_step_s1[1] ? cg_head2_s1 :
      (cg_step_s1[0] ? cg_head1_s1 : cg_head_s1);

  // Stage 1: wrap flags of the new head, from compares of the old head. They
  // are kept with the head because comparing the head in stage 1, ahead of
  // the two LFSR steps, missed the clock.
  wire cg_at_m2_s1 = (cg_head_s1 == cg_last_m2_s1);
  wire cg_at_m3_s1 = (cg_head_s1 == cg_last_m3_s1);
  wire cg_len2_s1 = (cg_last_m1_s1 == {CHIP_W{1'b0}});
  wire cg_len3_s1 = (cg_last_m2_s1 == {CHIP_W{1'b0}});
  reg cg_wrap1_new_s1;
  reg cg_wrap2_new_s1;
  always @(*) begin
    case (cg_step_s1)
      2'd0: begin
        cg_wrap1_new_s1 = cg_wrap1_s1;
        cg_wrap2_new_s1 = cg_wrap2_s1;
      end
      2'd1: begin
        cg_wrap1_new_s1 = cg_wrap2_s1;
        cg_wrap2_new_s1 = cg_wrap1_s1 ? cg_len2_s1 : cg_at_m2_s1;
      end
      default: begin
        cg_wrap1_new_s1 = cg_wrap1_s1 ? cg_len2_s1 : (!cg_wrap2_s1 && cg_at_m2_s1);
        cg_wrap2_new_s1 = cg_wrap1_s1 ? cg_len3_s1 : (cg_wrap2_s1 ? cg_len2_s1 : cg_at_m3_s1);
      end
    endcase
  end

  wire cg_prompt_at_last_s1 = (cg_prompt_s1 == cg_last_s1);
  wire cg_prompt_at_last_m1_s1 = (cg_prompt_s1 == cg_last_m1_s1);
  reg [CHIP_W-1:0] cg_prompt_new_s1;
  always @(*) begin
    case (cg_step_s1)
      2'd0: cg_prompt_new_s1 = cg_prompt_s1;
      2'd1: cg_prompt_new_s1 = cg_prompt_at_last_s1 ? {CHIP_W{1'b0}} : cg_prompt_s1 + 25'd1;
      default: begin
        if (cg_prompt_at_last_s1) begin
          cg_prompt_new_s1 = 25'd1;
        end else if (cg_prompt_at_last_m1_s1) begin
          cg_prompt_new_s1 = {CHIP_W{1'b0}};
        end else begin
          cg_prompt_new_s1 = cg_prompt_s1 + 25'd2;
        end
      end
    endcase
    if (cg_prep_s1) begin
      cg_prompt_new_s1 = cg_prompt_s1;
    end
  end

  wire cg_epoch_s1 = cg_run_s1 && ((cg_step_s1 != 2'd0 && cg_prompt_at_last_s1) ||
      (cg_step_s1 == 2'd2 && cg_prompt_at_last_m1_s1));

  // Stage 1: word changes of the head. The entry and the fetch decision are
  // taken from the old head's position and wrap flags, because going through
  // the new head put the head adders in front of the buffer flags.
  wire [WORD_INDEX_W-1:0] cg_word_s1 = cg_head_s1[CHIP_W-1:WORD_POS_W];
  wire [MCODE_ADDR_W-1:0] cg_word_new_s1 = cg_head_new_s1[WORD_POS_W+:MCODE_ADDR_W];
  wire [WORD_INDEX_W-1:0] cg_word_up_s1 = cg_word_s1 + 1'b1;
  wire [WORD_INDEX_W-1:0] cg_last_word_s1 = cg_last_s1[CHIP_W-1:WORD_POS_W];
  wire [WORD_POS_W-1:0] cg_pos_in_word_s1 = cg_head_s1[WORD_POS_W-1:0];
  wire cg_in_first_s1 = (cg_word_s1 == {WORD_INDEX_W{1'b0}});
  wire cg_wrapping_s1 = cg_wrap1_s1 || (cg_step_s1[1] && cg_wrap2_s1);
  wire cg_carry_s1 = cg_step_s1[1] ? (cg_pos_in_word_s1 >= 6'd62) : (cg_pos_in_word_s1 == 6'd63);
  wire cg_enter_s1 = (cg_step_s1 != 2'd0) && (cg_wrapping_s1 ? !cg_in_first_s1 : cg_carry_s1);
  wire cg_fetch_more_s1 = cg_wrapping_s1 ? (cg_last_word_s1 != {WORD_INDEX_W{1'b0}}) :
      (cg_word_up_s1 < cg_last_word_s1);
  wire cg_next_for_chip1_s1 = (cg_step_s1 != 2'd0) && !cg_wrap1_s1 && (cg_pos_in_word_s1 == 6'd63);
  wire cg_next_for_chip2_s1 = (cg_step_s1 == 2'd2) && !cg_wrap1_s1 && !cg_wrap2_s1 &&
      (cg_pos_in_word_s1 >= 6'd62);

  // Stage 1: memory-code words and secondary chips
  wire [6:0] cg_mem_bits_s1[0:CODES-1];
  wire cg_sec_chip_s1[0:CODES-1];

  jnd_code_words u_words (
      .clk                 (clk),
      .rst_n               (rst_n),
      .mc_rsp_valid        (mc_rsp_valid),
      .mc_rsp_tag          (mc_rsp_tag),
      .mc_rsp_data         (mc_rsp_data),
      .sc_rsp_valid        (sc_rsp_valid),
      .sc_rsp_tag          (sc_rsp_tag),
      .sc_rsp_data         (sc_rsp_data),
      .cg_load_valid_q     (cg_load_valid_q),
      .cg_load_slot_q      (cg_load_slot_q),
      .cg_slot_s1          (cg_slot_s1),
      .cg_update_s1        (cg_update_s1),
      .cg_mem_s1           (cg_cfg_mem_s1),
      .cg_enter_s1         (cg_enter_s1),
      .cg_in_first_s1      (cg_in_first_s1),
      .cg_pos1_s1          (cg_pos_in_word_s1 + 6'd1),
      .cg_pos2_s1          (cg_pos_in_word_s1 + 6'd2),
      .cg_sec_pos_pilot_s1 (cg_pos_s1[0]),
      .cg_sec_pos_data_s1  (cg_pos_s1[1]),
      .cg_mem_bits_pilot_s1(cg_mem_bits_s1[0]),
      .cg_mem_bits_data_s1 (cg_mem_bits_s1[1]),
      .cg_sec_chip_pilot_s1(cg_sec_chip_s1[0]),
      .cg_sec_chip_data_s1 (cg_sec_chip_s1[1])
  );

  // Stage 1: both codes
  wire [CHIP_WINDOW-1:0] cg_win_new_s1[0:CODES-1];
  wire [LFSR_W-1:0] cg_lfsr_a_new_s1[0:CODES-1];
  wire [LFSR_W-1:0] cg_lfsr_b_new_s1[0:CODES-1];
  wire [A_SHORT_W-1:0] cg_short_new_s1[0:CODES-1];

  // Read only by the bound checker: a chip was due from a next word that has not arrived
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CODES-1:0] mc_word_late;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar code;
  generate
    for (code = 0; code < CODES; code = code + 1) begin : g_code
      jnd_code_step u_step (
          .cg_step_s1       (cg_step_s1),
          .cg_prep_s1       (cg_prep_s1),
          .cg_wrap1_s1      (cg_wrap1_s1),
          .cg_wrap2_s1      (cg_wrap2_s1),
          .cg_pos_in_word_s1(cg_pos_in_word_s1),
          .cg_mem_s1        (cg_cfg_mem_s1[code]),
          .cg_taps_a_s1     (cg_taps_a_s1[code]),
          .cg_taps_b_s1     (cg_taps_b_s1[code]),
          .cg_top_a_s1      (cg_top_a_s1[code]),
          .cg_top_b_s1      (cg_top_b_s1[code]),
          .cg_init_a_s1     (cg_init_a_s1[code]),
          .cg_init_b_s1     (cg_init_b_s1[code]),
          .cg_short_en_s1   (cg_short_en_s1[code]),
          .cg_short_last_s1 (cg_short_last_s1[code]),
          .cg_lfsr_a_s1     (cg_lfsr_a_s1[code]),
          .cg_lfsr_b_s1     (cg_lfsr_b_s1[code]),
          .cg_short_s1      (cg_short_s1[code]),
          .cg_win_s1        (cg_win_s1[code]),
          .cg_mem_bits_s1   (cg_mem_bits_s1[code][5:0]),
          .cg_win_new_s1    (cg_win_new_s1[code]),
          .cg_lfsr_a_new_s1 (cg_lfsr_a_new_s1[code]),
          .cg_lfsr_b_new_s1 (cg_lfsr_b_new_s1[code]),
          .cg_short_new_s1  (cg_short_new_s1[code])
      );

      assign wb_fetch_valid[code] = cg_update_s1 && cg_cfg_mem_s1[code] && cg_enter_s1 &&
          cg_fetch_more_s1;
      assign wb_fetch_word[code] = cg_word_new_s1;
      assign mc_word_late[code] = cg_update_s1 && cg_cfg_mem_s1[code] &&
          (cg_next_for_chip1_s1 || cg_next_for_chip2_s1) && !cg_mem_bits_s1[code][6];
    end
  endgenerate

  wire [CHIP_WINDOW-1:0] cg_valid_new_s1 = cg_prep_s1 ? 5'b11100 :
      (cg_step_s1 == 2'd0) ? cg_valid_s1 :
      ((cg_step_s1 == 2'd1) ? {1'b1, cg_valid_s1[4:1]} : {2'b11, cg_valid_s1[4:2]});

  // Slot state copies are data and need no reset. A load of the same slot
  // kills the operation, so stage 1 never holds a copy that a load replaced.
  // No copy is taken from stage 1 either: an operation that updates comes
  // no sooner than eight cycles after the last one of its slot, and the one
  // right after a prepare finds its slot still loading and changes nothing.
  integer stage_code;

  always @(posedge clk) begin
    cg_prompt_s1   <= cg_rd_prompt_s0;
    cg_head_s1     <= cg_rd_head_s0;
    cg_wrap1_s1    <= cg_rd_wrap1_s0;
    cg_wrap2_s1    <= cg_rd_wrap2_s0;
    cg_valid_s1    <= cg_rd_valid_s0;
    cg_last_s1     <= cg_rd_last_s0;
    cg_last_m1_s1  <= cg_rd_last_m1_s0;
    cg_last_m2_s1  <= cg_rd_last_m2_s0;
    cg_last_m3_s1  <= cg_rd_last_m3_s0;
    cg_cfg_mem_s1  <= cg_rd_mem_s0;
    cg_short_en_s1 <= cg_rd_short_en_s0;
    for (stage_code = 0; stage_code < CODES; stage_code = stage_code + 1) begin
      cg_win_s1[stage_code] <= cg_rd_win_s0[stage_code];
      cg_lfsr_a_s1[stage_code] <= cg_rd_lfsr_a_s0[stage_code];
      cg_lfsr_b_s1[stage_code] <= cg_rd_lfsr_b_s0[stage_code];
      cg_short_s1[stage_code] <= cg_rd_short_s0[stage_code];
      cg_taps_a_s1[stage_code] <= cg_rd_taps_a_s0[stage_code*LFSR_W+:LFSR_W];
      cg_taps_b_s1[stage_code] <= cg_rd_taps_b_s0[stage_code*LFSR_W+:LFSR_W];
      cg_top_a_s1[stage_code] <= cg_rd_top_a_s0[stage_code*LFSR_W+:LFSR_W];
      cg_top_b_s1[stage_code] <= cg_rd_top_b_s0[stage_code*LFSR_W+:LFSR_W];
      cg_init_a_s1[stage_code] <= cg_rd_init_a_s0[stage_code*LFSR_W+:LFSR_W];
      cg_init_b_s1[stage_code] <= cg_rd_init_b_s0[stage_code*LFSR_W+:LFSR_W];
      cg_short_last_s1[stage_code] <= cg_rd_short_last_s0[stage_code*A_SHORT_W+:A_SHORT_W];
    end
  end

  // Next-word fetches go to the fetch logic a cycle later, to keep the
  // request flags off the stage 1 path. A load of the slot in between drops them.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_fetch_valid_q <= 2'b00;
    end else begin
      wb_fetch_valid_q <= (cg_load_valid_q && cg_load_slot_q == cg_slot_s1) ? 2'b00 : wb_fetch_valid;
    end
  end

  always @(posedge clk) begin
    wb_fetch_slot_q    <= cg_slot_s1;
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
      cg_out_valid       <= cg_op_valid_s1;
      cg_out_slot        <= cg_slot_s1;
      cg_win_pilot       <= cg_run_s1 ? cg_win_s1[0] : 5'd0;
      cg_win_pilot_valid <= cg_run_s1 ? cg_valid_s1 : 5'd0;
      cg_win_data        <= cg_run_s1 ? cg_win_s1[1] : 5'd0;
      cg_win_data_valid  <= cg_run_s1 ? cg_valid_s1 : 5'd0;
      cg_sec_pilot       <= cg_run_s1 && cg_sec_chip_s1[0];
      cg_sec_data        <= cg_run_s1 && cg_sec_chip_s1[1];
      cg_chip            <= cg_run_s1 ? cg_prompt_s1 : {CHIP_W{1'b0}};
      cg_epoch           <= cg_epoch_s1;
    end
  end

  // Slot state: the write-back, then a load, which wins
  wire [3:0] load_pilot = {cg_load_slot_q, 1'b0};
  wire [3:0] load_data = {cg_load_slot_q, 1'b1};
  integer index;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cg_loaded  <= {SLOTS_PER_ENGINE{1'b0}};
      cg_loading <= {SLOTS_PER_ENGINE{1'b0}};
      cg_started <= {SLOTS_PER_ENGINE{1'b0}};
      cg_wrap1   <= {SLOTS_PER_ENGINE{1'b0}};
      cg_wrap2   <= {SLOTS_PER_ENGINE{1'b0}};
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
      if (cg_update_s1) begin
        cg_prompt[cg_slot_s1] <= cg_prompt_new_s1;
        cg_head[cg_slot_s1]   <= cg_head_new_s1;
        cg_valid[cg_slot_s1]  <= cg_valid_new_s1;
        cg_wrap1[cg_slot_s1]  <= cg_wrap1_new_s1;
        cg_wrap2[cg_slot_s1]  <= cg_wrap2_new_s1;
        if (cg_prep_s1) begin
          cg_loading[cg_slot_s1] <= 1'b0;
        end
        if (cg_run_s1) begin
          cg_started[cg_slot_s1] <= 1'b1;
        end
        for (index = 0; index < CODES; index = index + 1) begin
          cg_win[{cg_slot_s1, index[0]}]    <= cg_win_new_s1[index];
          cg_lfsr_a[{cg_slot_s1, index[0]}] <= cg_lfsr_a_new_s1[index];
          cg_lfsr_b[{cg_slot_s1, index[0]}] <= cg_lfsr_b_new_s1[index];
          cg_short[{cg_slot_s1, index[0]}]  <= cg_short_new_s1[index];
        end
      end

      if (cg_load_valid_q) begin
        cg_loaded[cg_load_slot_q]  <= 1'b1;
        cg_loading[cg_load_slot_q] <= 1'b1;
        cg_started[cg_load_slot_q] <= 1'b0;
        cg_prompt[cg_load_slot_q]  <= {CHIP_W{1'b0}};
        cg_head[cg_load_slot_q]    <= {CHIP_W{1'b0}};
        cg_valid[cg_load_slot_q]   <= {CHIP_WINDOW{1'b0}};
        cg_wrap1[cg_load_slot_q]   <= 1'b0;
        cg_wrap2[cg_load_slot_q]   <= cg_load_len_min;
        cg_win[load_pilot]         <= {CHIP_WINDOW{1'b0}};
        cg_win[load_data]          <= {CHIP_WINDOW{1'b0}};
        cg_lfsr_a[load_pilot]      <= cg_load_init_a[0+:LFSR_W];
        cg_lfsr_b[load_pilot]      <= cg_load_init_b[0+:LFSR_W];
        cg_lfsr_a[load_data]       <= cg_load_init_a[LFSR_W+:LFSR_W];
        cg_lfsr_b[load_data]       <= cg_load_init_b[LFSR_W+:LFSR_W];
        cg_short[load_pilot]       <= {A_SHORT_W{1'b0}};
        cg_short[load_data]        <= {A_SHORT_W{1'b0}};
      end
    end
  end

endmodule
