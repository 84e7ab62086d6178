// Code definitions of the eight slots of one code generator. A load is
// registered, decoded into stage masks and feedback masks, and written to the
// slot's two streams. Stage 0 of the generator reads the definitions of the
// slot that it picks.
module jnd_code_defs (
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
    cg_load_valid_q,
    cg_load_slot_q,
    cg_load_mem_q,
    cg_load_base_pilot,
    cg_load_base_data,
    cg_load_sec_pilot,
    cg_load_sec_data,
    cg_load_init_a,
    cg_load_init_b,
    cg_load_len_min,
    cg_pick_s0,
    cg_rd_mem_s0,
    cg_rd_taps_a_s0,
    cg_rd_taps_b_s0,
    cg_rd_top_a_s0,
    cg_rd_top_b_s0,
    cg_rd_init_a_s0,
    cg_rd_init_b_s0,
    cg_rd_short_en_s0,
    cg_rd_short_last_s0,
    cg_rd_last_s0,
    cg_rd_last_m1_s0,
    cg_rd_last_m2_s0,
    cg_rd_last_m3_s0
);

  `include "jnd_defs.vh"

  input wire clk;
  input wire rst_n;

  // Definition load, as at the generator's port
  /* verilator lint_off UNUSEDSIGNAL */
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
  /* verilator lint_on UNUSEDSIGNAL */

  // Registered load, with the masked initial states; pairs are {data, pilot}
  output reg cg_load_valid_q;
  output reg [2:0] cg_load_slot_q;
  output reg [1:0] cg_load_mem_q;
  output wire [MCODE_ADDR_W-1:0] cg_load_base_pilot;
  output wire [MCODE_ADDR_W-1:0] cg_load_base_data;
  output wire [5:0] cg_load_sec_pilot;
  output wire [5:0] cg_load_sec_data;
  output wire [49:0] cg_load_init_a;
  output wire [49:0] cg_load_init_b;
  output wire cg_load_len_min;

  // Stage 0 read of the picked slot; pairs are {data, pilot}
  input wire [7:0] cg_pick_s0;
  output reg [1:0] cg_rd_mem_s0;
  output reg [49:0] cg_rd_taps_a_s0;
  output reg [49:0] cg_rd_taps_b_s0;
  output reg [49:0] cg_rd_top_a_s0;
  output reg [49:0] cg_rd_top_b_s0;
  output reg [49:0] cg_rd_init_a_s0;
  output reg [49:0] cg_rd_init_b_s0;
  output reg [1:0] cg_rd_short_en_s0;
  output reg [25:0] cg_rd_short_last_s0;
  output reg [24:0] cg_rd_last_s0;
  output reg [24:0] cg_rd_last_m1_s0;
  output reg [24:0] cg_rd_last_m2_s0;
  output reg [24:0] cg_rd_last_m3_s0;

  localparam integer STREAMS = 2 * SLOTS_PER_ENGINE;
  localparam integer CODES = 2;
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


  // Load stage. The definition is registered before it is decoded, because
  // the stage masks and the reloads would not fit behind the port in one cycle.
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
  reg                      cfg_mem         [         0:STREAMS-1];
  reg  [       LFSR_W-1:0] cfg_taps_a      [         0:STREAMS-1];
  reg  [       LFSR_W-1:0] cfg_taps_b      [         0:STREAMS-1];
  reg  [       LFSR_W-1:0] cfg_top_a       [         0:STREAMS-1];
  reg  [       LFSR_W-1:0] cfg_top_b       [         0:STREAMS-1];
  reg  [       LFSR_W-1:0] cfg_init_a      [         0:STREAMS-1];
  reg  [       LFSR_W-1:0] cfg_init_b      [         0:STREAMS-1];
  reg                      cfg_short_en    [         0:STREAMS-1];
  reg  [    A_SHORT_W-1:0] cfg_short_last  [         0:STREAMS-1];
  reg  [       CHIP_W-1:0] cfg_last_chip   [0:SLOTS_PER_ENGINE-1];
  reg  [       CHIP_W-1:0] cfg_last_chip_m1[0:SLOTS_PER_ENGINE-1];
  reg  [       CHIP_W-1:0] cfg_last_chip_m2[0:SLOTS_PER_ENGINE-1];
  reg  [       CHIP_W-1:0] cfg_last_chip_m3[0:SLOTS_PER_ENGINE-1];

  // Load decode
  wire [LFSR_STAGES_W-1:0] load_stages     [                 0:3];
  wire [       LFSR_W-1:0] load_mask       [                 0:3];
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
      cfg_last_chip_m2[cg_load_slot_q] <= load_len - 25'd3;
      cfg_last_chip_m3[cg_load_slot_q] <= load_len - 25'd4;
    end
  end

  assign cg_load_base_pilot = cg_load_a_taps_q[0][MCODE_ADDR_W-1:0];
  assign cg_load_base_data = cg_load_a_taps_q[1][MCODE_ADDR_W-1:0];
  assign cg_load_sec_pilot = cg_load_sec_q[0];
  assign cg_load_sec_data = cg_load_sec_q[1];
  assign cg_load_init_a = {cg_load_a_init_q[1] & load_mask[2], cg_load_a_init_q[0] & load_mask[0]};
  assign cg_load_init_b = {cg_load_b_init_q[1] & load_mask[3], cg_load_b_init_q[0] & load_mask[1]};
  assign cg_load_len_min = (load_len == CODE_LEN_MIN);

  // Stage 0 read
  integer read_slot;
  integer read_code;

  always @(*) begin
    cg_rd_last_s0    = {CHIP_W{1'b0}};
    cg_rd_last_m1_s0 = {CHIP_W{1'b0}};
    cg_rd_last_m2_s0 = {CHIP_W{1'b0}};
    cg_rd_last_m3_s0 = {CHIP_W{1'b0}};
    for (read_slot = 0; read_slot < SLOTS_PER_ENGINE; read_slot = read_slot + 1) begin
      cg_rd_last_s0 = cg_rd_last_s0 | ({CHIP_W{cg_pick_s0[read_slot]}} & cfg_last_chip[read_slot]);
      cg_rd_last_m1_s0 = cg_rd_last_m1_s0 |
          ({CHIP_W{cg_pick_s0[read_slot]}} & cfg_last_chip_m1[read_slot]);
      cg_rd_last_m2_s0 = cg_rd_last_m2_s0 |
          ({CHIP_W{cg_pick_s0[read_slot]}} & cfg_last_chip_m2[read_slot]);
      cg_rd_last_m3_s0 = cg_rd_last_m3_s0 |
          ({CHIP_W{cg_pick_s0[read_slot]}} & cfg_last_chip_m3[read_slot]);
    end
    cg_rd_mem_s0        = {CODES{1'b0}};
    cg_rd_taps_a_s0     = {CODES * LFSR_W{1'b0}};
    cg_rd_taps_b_s0     = {CODES * LFSR_W{1'b0}};
    cg_rd_top_a_s0      = {CODES * LFSR_W{1'b0}};
    cg_rd_top_b_s0      = {CODES * LFSR_W{1'b0}};
    cg_rd_init_a_s0     = {CODES * LFSR_W{1'b0}};
    cg_rd_init_b_s0     = {CODES * LFSR_W{1'b0}};
    cg_rd_short_en_s0   = {CODES{1'b0}};
    cg_rd_short_last_s0 = {CODES * A_SHORT_W{1'b0}};
    for (read_code = 0; read_code < CODES; read_code = read_code + 1) begin
      for (read_slot = 0; read_slot < SLOTS_PER_ENGINE; read_slot = read_slot + 1) begin
        cg_rd_mem_s0[read_code] = cg_rd_mem_s0[read_code] |
            (cg_pick_s0[read_slot] & cfg_mem[2*read_slot+read_code]);
        cg_rd_taps_a_s0[read_code*LFSR_W+:LFSR_W] = cg_rd_taps_a_s0[read_code*LFSR_W+:LFSR_W] |
            ({LFSR_W{cg_pick_s0[read_slot]}} & cfg_taps_a[2*read_slot+read_code]);
        cg_rd_taps_b_s0[read_code*LFSR_W+:LFSR_W] = cg_rd_taps_b_s0[read_code*LFSR_W+:LFSR_W] |
            ({LFSR_W{cg_pick_s0[read_slot]}} & cfg_taps_b[2*read_slot+read_code]);
        cg_rd_top_a_s0[read_code*LFSR_W+:LFSR_W] = cg_rd_top_a_s0[read_code*LFSR_W+:LFSR_W] |
            ({LFSR_W{cg_pick_s0[read_slot]}} & cfg_top_a[2*read_slot+read_code]);
        cg_rd_top_b_s0[read_code*LFSR_W+:LFSR_W] = cg_rd_top_b_s0[read_code*LFSR_W+:LFSR_W] |
            ({LFSR_W{cg_pick_s0[read_slot]}} & cfg_top_b[2*read_slot+read_code]);
        cg_rd_init_a_s0[read_code*LFSR_W+:LFSR_W] = cg_rd_init_a_s0[read_code*LFSR_W+:LFSR_W] |
            ({LFSR_W{cg_pick_s0[read_slot]}} & cfg_init_a[2*read_slot+read_code]);
        cg_rd_init_b_s0[read_code*LFSR_W+:LFSR_W] = cg_rd_init_b_s0[read_code*LFSR_W+:LFSR_W] |
            ({LFSR_W{cg_pick_s0[read_slot]}} & cfg_init_b[2*read_slot+read_code]);
        cg_rd_short_en_s0[read_code] = cg_rd_short_en_s0[read_code] |
            (cg_pick_s0[read_slot] & cfg_short_en[2*read_slot+read_code]);
        cg_rd_short_last_s0[read_code*A_SHORT_W+:A_SHORT_W] =
            cg_rd_short_last_s0[read_code*A_SHORT_W+:A_SHORT_W] |
            ({A_SHORT_W{cg_pick_s0[read_slot]}} & cfg_short_last[2*read_slot+read_code]);
      end
    end
  end

endmodule
