// Word fetches of one code generator. It keeps a request flag per stream and
// word, picks one memory-code and one secondary request per cycle, and tracks
// the grants until their responses land. Next-word fetches of running slots
// go ahead of the start fetches so that a start never delays a word that a
// running code needs.
module jnd_code_fetch (
    clk,
    rst_n,
    fetch_load_valid,
    fetch_load_slot,
    fetch_load_mem,
    fetch_load_base_pilot,
    fetch_load_base_data,
    fetch_load_sec_pilot,
    fetch_load_sec_data,
    fetch_next_valid,
    fetch_next_slot,
    fetch_next_word_pilot,
    fetch_next_word_data,
    fetch_slot_loading,
    fetch_slot_busy,
    mc_req_valid,
    mc_req_addr,
    mc_req_tag,
    mc_req_ready,
    sc_req_valid,
    sc_req_addr,
    sc_req_tag,
    sc_req_ready
);

  `include "jnd_defs.vh"

  input wire clk;
  input wire rst_n;

  // Slot loads
  input wire fetch_load_valid;
  input wire [2:0] fetch_load_slot;
  input wire [1:0] fetch_load_mem;
  input wire [MCODE_ADDR_W-1:0] fetch_load_base_pilot;
  input wire [MCODE_ADDR_W-1:0] fetch_load_base_data;
  input wire [5:0] fetch_load_sec_pilot;
  input wire [5:0] fetch_load_sec_data;

  // Next-word requests from the op pipeline: the word index in the epoch
  // that the head has entered, modulo the RAM depth
  input wire [1:0] fetch_next_valid;
  input wire [2:0] fetch_next_slot;
  input wire [MCODE_ADDR_W-1:0] fetch_next_word_pilot;
  input wire [MCODE_ADDR_W-1:0] fetch_next_word_data;

  input wire [7:0] fetch_slot_loading;
  output wire [7:0] fetch_slot_busy;

  // Memory-code RAM port
  output wire mc_req_valid;
  output wire [MCODE_ADDR_W-1:0] mc_req_addr;
  output wire [4:0] mc_req_tag;
  input wire mc_req_ready;

  // Secondary-code RAM port
  output wire sc_req_valid;
  output wire [SCODE_ADDR_W-1:0] sc_req_addr;
  output wire [4:0] sc_req_tag;
  input wire sc_req_ready;

  localparam integer STREAMS = 2 * SLOTS_PER_ENGINE;
  localparam integer REQUESTS = 2 * STREAMS;

  // Cycles from a grant to its response, as jnd_code_ram answers
  localparam integer MC_LATENCY = 3;
  localparam integer SC_LATENCY = 2;

  function [4:0] one_hot_index;
    input [REQUESTS-1:0] one_hot;
    integer bit_index;
    begin
      one_hot_index = 5'd0;
      for (bit_index = 0; bit_index < REQUESTS; bit_index = bit_index + 1) begin
        if (one_hot[bit_index]) begin
          one_hot_index = one_hot_index | bit_index[4:0];
        end
      end
    end
  endfunction

  function [STREAMS-1:0] slot_streams;
    input [2:0] slot;
    begin
      slot_streams = {{(STREAMS - 2) {1'b0}}, 2'b11} << {slot, 1'b0};
    end
  endfunction

  // Request flags: bit s of each vector is stream s ({slot, data code})
  reg  [     STREAMS-1:0] fetch_mc_first;
  reg  [     STREAMS-1:0] fetch_mc_next;
  reg  [MCODE_ADDR_W-1:0] fetch_mc_next_addr     [0:STREAMS-1];
  reg  [MCODE_ADDR_W-1:0] fetch_mc_base          [0:STREAMS-1];
  reg  [             5:0] fetch_sec_entry        [0:STREAMS-1];
  reg  [    REQUESTS-1:0] fetch_sc_req;

  // Memory-code pick: next words of running slots first
  wire [     STREAMS-1:0] fetch_loading_streams;
  wire [     STREAMS-1:0] fetch_mc_urgent;
  wire                    fetch_mc_any;
  wire [    REQUESTS-1:0] fetch_mc_grant_one_hot;
  wire [             4:0] fetch_mc_pick;
  wire                    fetch_mc_taken;
  wire                    fetch_mc_free;

  genvar slot_index;
  generate
    for (
        slot_index = 0; slot_index < SLOTS_PER_ENGINE; slot_index = slot_index + 1
    ) begin : g_loading
      assign fetch_loading_streams[2*slot_index+:2] = {2{fetch_slot_loading[slot_index]}};
    end
  endgenerate

  assign fetch_mc_urgent = fetch_mc_next & ~fetch_loading_streams;
  assign fetch_mc_any = |{fetch_mc_next, fetch_mc_first};

  jnd_code_rr #(
      .WIDTH(REQUESTS)
  ) u_mc_rr (
      .clk      (clk),
      .rst_n    (rst_n),
      .rr_req   ({fetch_mc_next, fetch_mc_first}),
      .rr_urgent({fetch_mc_urgent, {STREAMS{1'b0}}}),
      .rr_taken (fetch_mc_taken),
      .rr_grant (fetch_mc_grant_one_hot)
  );

  assign fetch_mc_pick  = one_hot_index(fetch_mc_grant_one_hot);
  assign fetch_mc_free  = !mc_req_valid || mc_req_ready;
  assign fetch_mc_taken = fetch_mc_free && fetch_mc_any;

  // Secondary pick
  wire [REQUESTS-1:0] fetch_sc_grant_one_hot;
  wire [         4:0] fetch_sc_pick;
  wire                fetch_sc_taken;
  wire                fetch_sc_free;

  jnd_code_rr #(
      .WIDTH(REQUESTS)
  ) u_sc_rr (
      .clk      (clk),
      .rst_n    (rst_n),
      .rr_req   (fetch_sc_req),
      .rr_urgent({REQUESTS{1'b0}}),
      .rr_taken (fetch_sc_taken),
      .rr_grant (fetch_sc_grant_one_hot)
  );

  assign fetch_sc_pick  = one_hot_index(fetch_sc_grant_one_hot);
  assign fetch_sc_free  = !sc_req_valid || sc_req_ready;
  assign fetch_sc_taken = fetch_sc_free && |fetch_sc_req;

  // Addresses of the picked requests, selected straight from the one-hot grants
  reg     [MCODE_ADDR_W-1:0] fetch_mc_pick_addr;
  reg     [             5:0] fetch_sc_pick_entry;
  integer                    pick;

  always @(*) begin
    fetch_mc_pick_addr  = {MCODE_ADDR_W{1'b0}};
    fetch_sc_pick_entry = 6'd0;
    for (pick = 0; pick < STREAMS; pick = pick + 1) begin
      fetch_mc_pick_addr = fetch_mc_pick_addr |
          ({MCODE_ADDR_W{fetch_mc_grant_one_hot[pick]}} & fetch_mc_base[pick]) |
          ({MCODE_ADDR_W{fetch_mc_grant_one_hot[STREAMS+pick]}} & fetch_mc_next_addr[pick]);
      fetch_sc_pick_entry = fetch_sc_pick_entry |
          ({6{fetch_sc_grant_one_hot[pick] | fetch_sc_grant_one_hot[STREAMS+pick]}} &
          fetch_sec_entry[pick]);
    end
  end

  // Requests leave from registers, so that the RAM arbiter sees flops and
  // the payload holds until the grant
  reg                    mc_req_valid_q;
  reg [MCODE_ADDR_W-1:0] mc_req_addr_q;
  reg [             4:0] mc_req_tag_q;
  reg                    sc_req_valid_q;
  reg [SCODE_ADDR_W-1:0] sc_req_addr_q;
  reg [             4:0] sc_req_tag_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mc_req_valid_q <= 1'b0;
      mc_req_addr_q  <= {MCODE_ADDR_W{1'b0}};
      mc_req_tag_q   <= 5'd0;
      sc_req_valid_q <= 1'b0;
      sc_req_addr_q  <= {SCODE_ADDR_W{1'b0}};
      sc_req_tag_q   <= 5'd0;
    end else begin
      if (fetch_mc_free) begin
        mc_req_valid_q <= fetch_mc_any;
        mc_req_tag_q   <= {fetch_mc_pick[3:0], fetch_mc_pick[4]};
        mc_req_addr_q  <= fetch_mc_pick_addr;
      end
      if (fetch_sc_free) begin
        sc_req_valid_q <= |fetch_sc_req;
        sc_req_tag_q   <= {fetch_sc_pick[3:0], fetch_sc_pick[4]};
        sc_req_addr_q  <= {fetch_sc_pick_entry, fetch_sc_pick[4]};
      end
    end
  end

  assign mc_req_valid = mc_req_valid_q;
  assign mc_req_addr  = mc_req_addr_q;
  assign mc_req_tag   = mc_req_tag_q;
  assign sc_req_valid = sc_req_valid_q;
  assign sc_req_addr  = sc_req_addr_q;
  assign sc_req_tag   = sc_req_tag_q;

  // Flags. A load replaces whatever its slot had raised.
  wire [STREAMS-1:0] fetch_load_slot_streams = slot_streams(fetch_load_slot);
  wire [STREAMS-1:0] fetch_next_slot_streams = slot_streams(fetch_next_slot);
  wire [STREAMS-1:0] fetch_load_streams = {STREAMS{fetch_load_valid}} & fetch_load_slot_streams;
  wire [STREAMS-1:0] fetch_load_mem_streams = fetch_load_streams & {(STREAMS / 2) {fetch_load_mem}};
  wire [STREAMS-1:0] fetch_next_streams = {(STREAMS / 2) {fetch_next_valid}} &
      fetch_next_slot_streams & ~fetch_load_streams;
  wire [REQUESTS-1:0] fetch_mc_taken_one_hot = {REQUESTS{fetch_mc_taken}} & fetch_mc_grant_one_hot;
  wire [REQUESTS-1:0] fetch_sc_taken_one_hot = {REQUESTS{fetch_sc_taken}} & fetch_sc_grant_one_hot;
  wire [STREAMS-1:0] fetch_mc_first_taken = fetch_mc_taken_one_hot[STREAMS-1:0];
  wire [STREAMS-1:0] fetch_mc_next_taken = fetch_mc_taken_one_hot[REQUESTS-1:STREAMS];

  integer stream;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_mc_first <= {STREAMS{1'b0}};
      fetch_mc_next  <= {STREAMS{1'b0}};
      fetch_sc_req   <= {REQUESTS{1'b0}};
    end else begin
      fetch_mc_first <= (fetch_mc_first & ~fetch_mc_first_taken & ~fetch_load_streams) |
          fetch_load_mem_streams;
      fetch_mc_next <= (fetch_mc_next & ~fetch_mc_next_taken & ~fetch_load_streams) |
          fetch_load_mem_streams | fetch_next_streams;
      fetch_sc_req <= (fetch_sc_req & ~fetch_sc_taken_one_hot) | {2{fetch_load_streams}};
    end
  end

  // Addresses are data and need no reset
  wire [MCODE_ADDR_W-1:0] fetch_mc_base_load[0:1];
  assign fetch_mc_base_load[0] = fetch_load_base_pilot;
  assign fetch_mc_base_load[1] = fetch_load_base_data;
  wire [MCODE_ADDR_W-1:0] fetch_next_word[0:1];
  assign fetch_next_word[0] = fetch_next_word_pilot;
  assign fetch_next_word[1] = fetch_next_word_data;

  always @(posedge clk) begin
    for (stream = 0; stream < STREAMS; stream = stream + 1) begin
      if (fetch_next_streams[stream]) begin
        fetch_mc_next_addr[stream] <= fetch_mc_base[stream] + fetch_next_word[stream[0]] + 1'b1;
      end
      if (fetch_load_streams[stream]) begin
        fetch_mc_base[stream] <= fetch_mc_base_load[stream[0]];
        fetch_mc_next_addr[stream] <= fetch_mc_base_load[stream[0]] + 1'b1;
        fetch_sec_entry[stream] <= stream[0] ? fetch_load_sec_data : fetch_load_sec_pilot;
      end
    end
  end

  // Grants in flight, one stage per cycle of RAM latency. A load cancels
  // neither them nor a waiting request: a stale word lands before the new
  // fetch of the same stream, which the load has raised again.
  reg [  MC_LATENCY-1:0] fetch_mc_flight_valid;
  reg [MC_LATENCY*3-1:0] fetch_mc_flight_slot;
  reg [  SC_LATENCY-1:0] fetch_sc_flight_valid;
  reg [SC_LATENCY*3-1:0] fetch_sc_flight_slot;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_mc_flight_valid <= {MC_LATENCY{1'b0}};
      fetch_mc_flight_slot  <= {(MC_LATENCY * 3) {1'b0}};
      fetch_sc_flight_valid <= {SC_LATENCY{1'b0}};
      fetch_sc_flight_slot  <= {(SC_LATENCY * 3) {1'b0}};
    end else begin
      fetch_mc_flight_valid <= {
        fetch_mc_flight_valid[MC_LATENCY-2:0], mc_req_valid && mc_req_ready
      };
      fetch_mc_flight_slot <= {fetch_mc_flight_slot[3*MC_LATENCY-4:0], mc_req_tag[4:2]};
      fetch_sc_flight_valid <= {
        fetch_sc_flight_valid[SC_LATENCY-2:0], sc_req_valid && sc_req_ready
      };
      fetch_sc_flight_slot <= {fetch_sc_flight_slot[3*SC_LATENCY-4:0], sc_req_tag[4:2]};
    end
  end

  // Busy slots: a flag, a waiting request or a grant still to land
  reg [SLOTS_PER_ENGINE-1:0] fetch_flight_busy;
  integer flight;

  always @(*) begin
    fetch_flight_busy = {SLOTS_PER_ENGINE{1'b0}};
    for (flight = 0; flight < MC_LATENCY; flight = flight + 1) begin
      fetch_flight_busy = fetch_flight_busy |
          ({SLOTS_PER_ENGINE{fetch_mc_flight_valid[flight]}} &
          (8'd1 << fetch_mc_flight_slot[3*flight+:3]));
    end
    for (flight = 0; flight < SC_LATENCY; flight = flight + 1) begin
      fetch_flight_busy = fetch_flight_busy |
          ({SLOTS_PER_ENGINE{fetch_sc_flight_valid[flight]}} &
          (8'd1 << fetch_sc_flight_slot[3*flight+:3]));
    end
  end

  generate
    for (slot_index = 0; slot_index < SLOTS_PER_ENGINE; slot_index = slot_index + 1) begin : g_busy
      wire [STREAMS-1:0] streams = slot_streams(slot_index);
      wire [STREAMS-1:0] flags = fetch_mc_first | fetch_mc_next | fetch_sc_req[STREAMS-1:0] |
          fetch_sc_req[REQUESTS-1:STREAMS];
      assign fetch_slot_busy[slot_index] = |(flags & streams) ||
          (mc_req_valid && mc_req_tag[4:2] == slot_index) ||
          (sc_req_valid && sc_req_tag[4:2] == slot_index) || fetch_flight_busy[slot_index];
    end
  endgenerate

endmodule
