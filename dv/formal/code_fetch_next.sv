// Fetch logic of one code generator, with loads, next-word requests, slot
// loading flags and the RAM's ready all free. A next-word request of a running
// slot waits for at most 16 grants of the generator's memory-code port (one
// request already waiting, then every other stream once), and is then granted
// next. As in the generator, a slot's loading flag rises with its load and
// drops only when the slot has no fetch outstanding.
module code_fetch_next (
    input logic        clk,
    input logic        load_valid,
    input logic [ 2:0] load_slot,
    input logic [ 1:0] load_mem,
    input logic [ 1:0] next_valid,
    input logic [ 2:0] next_slot,
    input logic [ 7:0] loading_clear,
    input logic        mc_ready_in,
    input logic        sc_ready_in
);

  localparam int STREAMS = 16;
  localparam int GRANT_BOUND = 16;

  // Reset in the first cycle only
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  wire rst_n = started;

  // Slot loading flags, raised by a load and dropped at will once the slot is idle
  logic [7:0] loading = '0;
  wire [7:0] load_one_hot = load_valid ? (8'd1 << load_slot) : 8'd0;
  wire [7:0] slot_busy;

  always_ff @(posedge clk) begin
    loading <= (loading & ~(loading_clear & ~slot_busy)) | load_one_hot;
  end

  wire        mc_req_valid;
  wire [11:0] mc_req_addr;
  wire [ 4:0] mc_req_tag;
  wire        sc_req_valid;
  wire [ 6:0] sc_req_addr;
  wire [ 4:0] sc_req_tag;
  wire        mc_req_ready = mc_ready_in && rst_n;
  wire        sc_req_ready = sc_ready_in && rst_n;

  jnd_code_fetch dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .fetch_load_valid     (load_valid),
      .fetch_load_slot      (load_slot),
      .fetch_load_mem       (load_mem),
      .fetch_load_base_pilot(12'd0),
      .fetch_load_base_data (12'd0),
      .fetch_load_sec_pilot (6'd0),
      .fetch_load_sec_data  (6'd0),
      .fetch_next_valid     (next_valid),
      .fetch_next_slot      (next_slot),
      .fetch_next_word_pilot(12'd0),
      .fetch_next_word_data (12'd0),
      .fetch_slot_loading   (loading),
      .fetch_slot_busy      (slot_busy),
      .mc_req_valid         (mc_req_valid),
      .mc_req_addr          (mc_req_addr),
      .mc_req_tag           (mc_req_tag),
      .mc_req_ready         (mc_req_ready),
      .sc_req_valid         (sc_req_valid),
      .sc_req_addr          (sc_req_addr),
      .sc_req_tag           (sc_req_tag),
      .sc_req_ready         (sc_req_ready)
  );

  // Next-word requests raised this cycle, as the fetch logic takes them
  wire [STREAMS-1:0] next_streams;
  for (genvar stream = 0; stream < STREAMS; stream++) begin : g_next
    assign next_streams[stream] = next_valid[stream%2] && next_slot == stream / 2 &&
        !(load_valid && load_slot == stream / 2);
  end

  wire granted = mc_req_valid && mc_req_ready;

  // Per stream: waiting as a flag, waiting in the request register, and the
  // grants of the port since the flag was raised
  logic [STREAMS-1:0] in_flag = '0;
  logic [STREAMS-1:0] in_register = '0;
  logic [4:0] grants[STREAMS] = '{default: '0};

  always_ff @(posedge clk) begin
    for (int stream = 0; stream < STREAMS; stream++) begin
      if (!rst_n || (load_valid && load_slot == stream / 2)) begin
        in_flag[stream] <= 1'b0;
        in_register[stream] <= 1'b0;
        grants[stream] <= '0;
      end else begin
        if (in_register[stream] && granted) begin
          in_register[stream] <= 1'b0;
        end
        if (in_flag[stream] && dut.fetch_mc_next_taken[stream]) begin
          in_flag[stream] <= 1'b0;
          in_register[stream] <= 1'b1;
        end else if (next_streams[stream] && !in_flag[stream]) begin
          in_flag[stream] <= 1'b1;
          grants[stream] <= '0;
        end
        if (in_flag[stream] && granted && grants[stream] != 5'd31) begin
          grants[stream] <= grants[stream] + 5'd1;
        end
      end
    end
  end

  // Properties
  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int stream = 0; stream < STREAMS; stream++) begin
        // A running slot's next-word request waits for at most 16 grants
        if (in_flag[stream] && !loading[stream/2]) begin
          assert (grants[stream] <= GRANT_BOUND);
        end
        // and once taken it is the request the port grants next
        if (in_register[stream]) begin
          assert (mc_req_valid && mc_req_tag == {stream[3:0], 1'b1});
        end
      end
    end
  end

endmodule
