// Code RAM bank at four requesters with its response register. Every held
// request is granted within four cycles (three of waiting, one more when it
// was already held as the bank left reset), one grant a cycle, and each read
// answers three cycles after its grant with its tag and the word last written.
module code_ram_grant (
    input logic       clk,
    input logic [3:0] new_valid,
    input logic [3:0] new_write,
    input logic [7:0] new_addr,
    input logic [7:0] new_data
);

  localparam int REQUESTERS = 4;
  localparam int ADDR_W = 2;
  localparam int WIDTH = 2;
  localparam int TAG_W = 2;
  localparam int LATENCY = 3;

  // Reset in the first cycle only
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  wire rst_n = started;

  // Requesters hold a request and its payload until the grant, as the ports do
  logic [REQUESTERS-1:0] req_valid = '0;
  logic [REQUESTERS-1:0] req_write = '0;
  logic [REQUESTERS*ADDR_W-1:0] req_addr = '0;
  logic [REQUESTERS*WIDTH-1:0] req_wdata = '0;
  logic [REQUESTERS*TAG_W-1:0] req_tag;
  wire [REQUESTERS-1:0] req_ready;
  wire [REQUESTERS-1:0] rsp_valid;
  wire [TAG_W-1:0] rsp_tag;
  wire [WIDTH-1:0] rsp_data;
  wire write_event;

  // Each requester tags its requests with its own number
  for (genvar requester = 0; requester < REQUESTERS; requester++) begin : g_tag
    assign req_tag[requester*TAG_W+:TAG_W] = TAG_W'(requester);
  end

  always_ff @(posedge clk) begin
    for (int requester = 0; requester < REQUESTERS; requester++) begin
      if (!req_valid[requester] || req_ready[requester]) begin
        req_valid[requester] <= new_valid[requester];
        req_write[requester] <= new_write[requester];
        req_addr[requester*ADDR_W+:ADDR_W] <= new_addr[requester*ADDR_W+:ADDR_W];
        req_wdata[requester*WIDTH+:WIDTH] <= new_data[requester*WIDTH+:WIDTH];
      end
    end
  end

  jnd_code_ram_bank #(
      .REQUESTERS(REQUESTERS),
      .DEPTH     (4),
      .ADDR_W    (ADDR_W),
      .WIDTH     (WIDTH),
      .TAG_W     (TAG_W),
      .RSP_REG   (1)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .bank_req_valid  (req_valid),
      .bank_req_addr   (req_addr),
      .bank_req_tag    (req_tag),
      .bank_req_write  (req_write),
      .bank_req_wdata  (req_wdata),
      .bank_req_ready  (req_ready),
      .bank_rsp_valid  (rsp_valid),
      .bank_rsp_tag    (rsp_tag),
      .bank_rsp_data   (rsp_data),
      .bank_write_event(write_event)
  );

  // Granted request, one-hot to index
  logic [TAG_W-1:0] grant_index;
  logic [ADDR_W-1:0] grant_addr;
  logic [WIDTH-1:0] grant_wdata;
  logic grant_write;

  always_comb begin
    grant_index = '0;
    grant_addr  = '0;
    grant_wdata = '0;
    grant_write = 1'b0;
    for (int requester = 0; requester < REQUESTERS; requester++) begin
      if (req_ready[requester]) begin
        grant_index = TAG_W'(requester);
        grant_addr  = req_addr[requester*ADDR_W+:ADDR_W];
        grant_wdata = req_wdata[requester*WIDTH+:WIDTH];
        grant_write = req_write[requester];
      end
    end
  end

  wire granted = |req_ready;

  // Shadow of the RAM in grant order, which is also the order of the accesses
  logic [WIDTH-1:0] shadow[4];
  logic [3:0] known = '0;

  always_ff @(posedge clk) begin
    if (granted && grant_write) begin
      shadow[grant_addr] <= grant_wdata;
      known[grant_addr]  <= 1'b1;
    end
  end

  // Reads in flight: valid, requester, whether the word is known, and the word
  logic [LATENCY-1:0] read_valid = '0;
  logic [TAG_W-1:0] read_index[LATENCY];
  logic [LATENCY-1:0] read_known = '0;
  logic [WIDTH-1:0] read_word[LATENCY];
  logic [LATENCY-1:0] write_valid = '0;

  always_ff @(posedge clk) begin
    read_valid[0] <= rst_n && granted && !grant_write;
    read_index[0] <= grant_index;
    read_known[0] <= known[grant_addr];
    read_word[0]  <= shadow[grant_addr];
    write_valid[0] <= rst_n && granted && grant_write;
    for (int stage = 1; stage < LATENCY; stage++) begin
      read_valid[stage]  <= read_valid[stage-1];
      read_index[stage]  <= read_index[stage-1];
      read_known[stage]  <= read_known[stage-1];
      read_word[stage]   <= read_word[stage-1];
      write_valid[stage] <= write_valid[stage-1];
    end
  end

  wire [REQUESTERS-1:0] expect_rsp = read_valid[LATENCY-1] ?
      (REQUESTERS'(1) << read_index[LATENCY-1]) : '0;

  // Waits, and whether the request was already held in the cycle the bank was not yet live
  logic [3:0] waited[REQUESTERS] = '{default: '0};
  logic [REQUESTERS-1:0] held_at_start = '0;
  logic live_q = 1'b0;

  always_ff @(posedge clk) begin
    live_q <= rst_n;
    for (int requester = 0; requester < REQUESTERS; requester++) begin
      if (req_valid[requester] && !req_ready[requester]) begin
        if (waited[requester] != 4'hF) begin
          waited[requester] <= waited[requester] + 4'd1;
        end
        if (!live_q) begin
          held_at_start[requester] <= 1'b1;
        end
      end else begin
        waited[requester] <= '0;
        held_at_start[requester] <= 1'b0;
      end
    end
  end

  // Properties
  always_ff @(posedge clk) begin
    if (rst_n) begin
      a_one_grant : assert ((req_ready & (req_ready - 1'b1)) == '0);
      a_grant_requested : assert ((req_ready & ~req_valid) == '0);
      a_no_idle : assert (!live_q || !(|req_valid) || granted);
      for (int requester = 0; requester < REQUESTERS; requester++) begin
        assert (waited[requester] < REQUESTERS + (held_at_start[requester] ? 1 : 0));
      end
      a_response : assert (rsp_valid == expect_rsp);
      if (read_valid[LATENCY-1]) begin
        a_response_tag : assert (rsp_tag == read_index[LATENCY-1]);
        if (read_known[LATENCY-1]) begin
          a_response_data : assert (rsp_data == read_word[LATENCY-1]);
        end
      end
      a_write_event : assert (write_event == write_valid[0]);
    end
  end

endmodule
