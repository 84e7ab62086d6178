// One code RAM behind a round-robin arbiter. The requester granted in cycle t
// owns the RAM in cycle t+1 and sees its response in cycle t+2, or in cycle
// t+3 when RSP_REG registers the read data once more.
module jnd_code_ram_bank #(
    parameter integer REQUESTERS = 9,
    parameter integer DEPTH = 1024,
    parameter integer ADDR_W = 10,
    parameter integer WIDTH = 64,
    parameter integer TAG_W = 5,
    parameter integer RSP_REG = 0
) (
    input wire clk,
    input wire rst_n,

    input  wire [       REQUESTERS-1:0] bank_req_valid,
    input  wire [REQUESTERS*ADDR_W-1:0] bank_req_addr,
    input  wire [ REQUESTERS*TAG_W-1:0] bank_req_tag,
    input  wire [       REQUESTERS-1:0] bank_req_write,
    input  wire [ REQUESTERS*WIDTH-1:0] bank_req_wdata,
    output wire [       REQUESTERS-1:0] bank_req_ready,

    output wire [REQUESTERS-1:0] bank_rsp_valid,
    output wire [     TAG_W-1:0] bank_rsp_tag,
    output wire [     WIDTH-1:0] bank_rsp_data,
    output reg                   bank_write_event
);

  generate
    if (RSP_REG != 0 && RSP_REG != 1) begin : g_bad_rsp_reg
      $error("jnd_code_ram_bank: RSP_REG %0d is not 0 or 1", RSP_REG);
    end
  endgenerate

  wire [REQUESTERS-1:0] bank_grant;
  reg                   bank_live;
  wire                  bank_taken = bank_live && |bank_req_valid;

  // No grant in reset, since the ready follows the requests combinationally
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_live <= 1'b0;
    end else begin
      bank_live <= 1'b1;
    end
  end

  jnd_code_rr #(
      .WIDTH(REQUESTERS)
  ) u_rr (
      .clk      (clk),
      .rst_n    (rst_n),
      .rr_req   (bank_req_valid),
      .rr_urgent({REQUESTERS{1'b0}}),
      .rr_taken (bank_taken),
      .rr_grant (bank_grant)
  );

  assign bank_req_ready = {REQUESTERS{bank_live}} & bank_grant;

  // Granted request
  reg     [ADDR_W-1:0] bank_addr_mux;
  reg     [ TAG_W-1:0] bank_tag_mux;
  reg     [ WIDTH-1:0] bank_wdata_mux;
  reg                  bank_write_mux;
  integer              requester;

  always @(*) begin
    bank_addr_mux  = {ADDR_W{1'b0}};
    bank_tag_mux   = {TAG_W{1'b0}};
    bank_wdata_mux = {WIDTH{1'b0}};
    bank_write_mux = 1'b0;
    for (requester = 0; requester < REQUESTERS; requester = requester + 1) begin
      if (bank_grant[requester]) begin
        bank_addr_mux  = bank_addr_mux | bank_req_addr[requester*ADDR_W+:ADDR_W];
        bank_tag_mux   = bank_tag_mux | bank_req_tag[requester*TAG_W+:TAG_W];
        bank_wdata_mux = bank_wdata_mux | bank_req_wdata[requester*WIDTH+:WIDTH];
        bank_write_mux = bank_write_mux | bank_req_write[requester];
      end
    end
  end

  // Access stage
  reg                  bank_access_en;
  reg                  bank_access_we;
  reg [    ADDR_W-1:0] bank_access_addr;
  reg [     WIDTH-1:0] bank_access_wdata;
  reg [     TAG_W-1:0] bank_access_tag;
  reg [REQUESTERS-1:0] bank_access_reader;
  reg [REQUESTERS-1:0] bank_read_valid;
  reg [     TAG_W-1:0] bank_read_tag;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_access_en     <= 1'b0;
      bank_access_we     <= 1'b0;
      bank_access_addr   <= {ADDR_W{1'b0}};
      bank_access_tag    <= {TAG_W{1'b0}};
      bank_access_reader <= {REQUESTERS{1'b0}};
      bank_read_valid    <= {REQUESTERS{1'b0}};
      bank_read_tag      <= {TAG_W{1'b0}};
      bank_write_event   <= 1'b0;
    end else begin
      bank_access_en     <= bank_taken;
      bank_access_we     <= bank_taken && bank_write_mux;
      bank_access_addr   <= bank_addr_mux;
      bank_access_tag    <= bank_tag_mux;
      bank_access_reader <= bank_write_mux ? {REQUESTERS{1'b0}} : bank_req_ready;
      bank_read_valid    <= bank_access_reader;
      bank_read_tag      <= bank_access_tag;
      bank_write_event   <= bank_taken && bank_write_mux;
    end
  end

  // Write data is only meaningful with the write enable, so it needs no reset
  always @(posedge clk) begin
    bank_access_wdata <= bank_wdata_mux;
  end

  wire [WIDTH-1:0] bank_read_data;

  jnd_ram_sp #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk      (clk),
      .ram_en   (bank_access_en),
      .ram_we   (bank_access_we),
      .ram_addr (bank_access_addr),
      .ram_wdata(bank_access_wdata),
      .ram_rdata(bank_read_data)
  );

  // Response stage
  generate
    if (RSP_REG == 1) begin : g_rsp_reg
      reg [REQUESTERS-1:0] bank_rsp_valid_q;
      reg [     TAG_W-1:0] bank_rsp_tag_q;
      reg [     WIDTH-1:0] bank_rsp_data_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          bank_rsp_valid_q <= {REQUESTERS{1'b0}};
          bank_rsp_tag_q   <= {TAG_W{1'b0}};
        end else begin
          bank_rsp_valid_q <= bank_read_valid;
          bank_rsp_tag_q   <= bank_read_tag;
        end
      end

      // The data register loads on reads only, so it holds as the macro does
      always @(posedge clk) begin
        if (|bank_read_valid) begin
          bank_rsp_data_q <= bank_read_data;
        end
      end

      assign bank_rsp_valid = bank_rsp_valid_q;
      assign bank_rsp_tag   = bank_rsp_tag_q;
      assign bank_rsp_data  = bank_rsp_data_q;
    end else begin : g_rsp_direct
      assign bank_rsp_valid = bank_read_valid;
      assign bank_rsp_tag   = bank_read_tag;
      assign bank_rsp_data  = bank_read_data;
    end
  endgenerate

endmodule
