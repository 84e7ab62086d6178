// Word buffers of one code generator. Every memory-code stream keeps the first
// word of its code and the current and next words in two buffers that swap as
// the head enters a word. Every stream also keeps its 128-chip secondary code.
module jnd_code_words (
    input wire clk,
    input wire rst_n,

    // RAM responses, tagged {slot, data code, kind}
    input wire        mc_rsp_valid,
    input wire [ 4:0] mc_rsp_tag,
    input wire [63:0] mc_rsp_data,
    input wire        sc_rsp_valid,
    input wire [ 4:0] sc_rsp_tag,
    input wire [63:0] sc_rsp_data,

    // Slot loads
    input wire       cg_load_valid_q,
    input wire [2:0] cg_load_slot_q,

    // Stage 1 reads and updates
    input wire [2:0] cg_slot_s1,
    input wire       cg_update_s1,
    input wire [1:0] cg_mem_s1,
    input wire       cg_enter_s1,
    input wire       cg_in_first_s1,
    input wire [5:0] cg_pos1_s1,
    input wire [5:0] cg_pos2_s1,
    input wire [6:0] cg_sec_pos_pilot_s1,
    input wire [6:0] cg_sec_pos_data_s1,

    // {next word arrived, next word bits 1:0, head + 2, head + 1, first word bits 1:0}
    output wire [6:0] cg_mem_bits_pilot_s1,
    output wire [6:0] cg_mem_bits_data_s1,
    output wire       cg_sec_chip_pilot_s1,
    output wire       cg_sec_chip_data_s1
);

  `include "jnd_defs.vh"

  localparam integer STREAMS = 2 * SLOTS_PER_ENGINE;
  localparam integer CODES = 2;

  reg  [  MCODE_WORD_W-1:0] mw_first                         [0:STREAMS-1];
  reg  [  MCODE_WORD_W-1:0] mw_buf0                          [0:STREAMS-1];
  reg  [  MCODE_WORD_W-1:0] mw_buf1                          [0:STREAMS-1];
  reg  [       STREAMS-1:0] mw_ptr;
  reg  [       STREAMS-1:0] mw_next_ok;
  reg  [2*SCODE_WORD_W-1:0] sec_cache                        [0:STREAMS-1];

  wire                      mc_fill_valid = mc_rsp_valid;
  wire [               3:0] mc_fill_stream = mc_rsp_tag[4:1];
  wire                      mc_fill_next = mc_rsp_tag[0];
  wire                      sc_fill_valid = sc_rsp_valid;
  wire [               3:0] sc_fill_stream = sc_rsp_tag[4:1];
  wire                      sc_fill_upper = sc_rsp_tag[0];

  // Bits that the head can reach
  wire [               6:0] mem_bits                         [  0:CODES-1];

  genvar code;
  generate
    for (code = 0; code < CODES; code = code + 1) begin : g_mem_bits
      wire [3:0] stream = {cg_slot_s1, code[0]};
      wire [MCODE_WORD_W-1:0] first = mw_first[stream];
      wire [MCODE_WORD_W-1:0] buffered = mw_ptr[stream] ? mw_buf1[stream] : mw_buf0[stream];
      wire [MCODE_WORD_W-1:0] current = cg_in_first_s1 ? first : buffered;
      wire [1:0] next = mw_ptr[stream] ? mw_buf0[stream][1:0] : mw_buf1[stream][1:0];
      assign mem_bits[code] = {
        mw_next_ok[stream], next, current[cg_pos2_s1], current[cg_pos1_s1], first[1:0]
      };
    end
  endgenerate

  assign cg_mem_bits_pilot_s1 = mem_bits[0];
  assign cg_mem_bits_data_s1  = mem_bits[1];
  assign cg_sec_chip_pilot_s1 = sec_cache[{cg_slot_s1, 1'b0}][cg_sec_pos_pilot_s1];
  assign cg_sec_chip_data_s1  = sec_cache[{cg_slot_s1, 1'b1}][cg_sec_pos_data_s1];

  // Buffer flags: responses, then the swap at a word entry, then a load, which wins
  integer index;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mw_ptr     <= {STREAMS{1'b0}};
      mw_next_ok <= {STREAMS{1'b0}};
    end else begin
      if (mc_fill_valid && mc_fill_next) begin
        mw_next_ok[mc_fill_stream] <= 1'b1;
      end

      if (cg_update_s1 && cg_enter_s1) begin
        for (index = 0; index < CODES; index = index + 1) begin
          if (cg_mem_s1[index]) begin
            mw_next_ok[{cg_slot_s1, index[0]}] <= 1'b0;
            mw_ptr[{cg_slot_s1, index[0]}]     <= ~mw_ptr[{cg_slot_s1, index[0]}];
          end
        end
      end

      if (cg_load_valid_q) begin
        mw_ptr[{cg_load_slot_q, 1'b0}]     <= 1'b0;
        mw_ptr[{cg_load_slot_q, 1'b1}]     <= 1'b0;
        mw_next_ok[{cg_load_slot_q, 1'b0}] <= 1'b0;
        mw_next_ok[{cg_load_slot_q, 1'b1}] <= 1'b0;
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
