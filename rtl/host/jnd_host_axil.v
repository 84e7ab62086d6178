// AXI4-Lite slave front end: holds one address and data per channel and hands
// the register block one access at a time. A read whose address came while
// part of a write was already held waits for that write.
module jnd_host_axil (
    input wire clk,
    input wire rst_n,

    input  wire [15:0] s_axil_awaddr,
    input  wire        s_axil_awvalid,
    output wire        s_axil_awready,
    input  wire [31:0] s_axil_wdata,
    input  wire [ 3:0] s_axil_wstrb,
    input  wire        s_axil_wvalid,
    output wire        s_axil_wready,
    output wire [ 1:0] s_axil_bresp,
    output wire        s_axil_bvalid,
    input  wire        s_axil_bready,
    input  wire [15:0] s_axil_araddr,
    input  wire        s_axil_arvalid,
    output wire        s_axil_arready,
    output wire [31:0] s_axil_rdata,
    output wire [ 1:0] s_axil_rresp,
    output wire        s_axil_rvalid,
    input  wire        s_axil_rready,

    output reg         acc_start,
    output reg         acc_write,
    output wire [15:0] acc_addr,
    output wire [31:0] acc_wdata,
    output wire [ 3:0] acc_wstrb,
    input  wire        acc_done,
    input  wire        acc_error,
    input  wire [31:0] acc_rdata
);

  `include "jnd_defs.vh"

  // Held requests
  reg        aw_held;
  reg [15:0] aw_addr_q;
  reg        w_held;
  reg [31:0] w_data_q;
  reg [ 3:0] w_strb_q;
  reg        ar_held;
  reg [15:0] ar_addr_q;
  reg        ar_behind_write;
  reg        busy;
  reg        bvalid_q;
  reg [ 1:0] bresp_q;
  reg        rvalid_q;
  reg [ 1:0] rresp_q;
  reg [31:0] rdata_q;

  // The synchronized reset gates the readies so that nothing is accepted in
  // reset and an access is taken in the first cycle after it
  assign s_axil_awready = rst_n && !aw_held;
  assign s_axil_wready  = rst_n && !w_held;
  assign s_axil_arready = rst_n && !ar_held;

  wire aw_take = s_axil_awvalid && s_axil_awready;
  wire w_take = s_axil_wvalid && s_axil_wready;
  wire ar_take = s_axil_arvalid && s_axil_arready;
  wire write_part_held = aw_held || w_held || aw_take || w_take;
  wire b_done = bvalid_q && s_axil_bready;
  wire r_done = rvalid_q && s_axil_rready;
  wire start_write = !busy && aw_held && w_held;
  wire start_read = !busy && !start_write && ar_held && !ar_behind_write;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_held <= 1'b0;
      aw_addr_q <= 16'd0;
      w_held <= 1'b0;
      w_data_q <= 32'd0;
      w_strb_q <= 4'd0;
      ar_held <= 1'b0;
      ar_addr_q <= 16'd0;
      ar_behind_write <= 1'b0;
      busy <= 1'b0;
      acc_start <= 1'b0;
      acc_write <= 1'b0;
      bvalid_q <= 1'b0;
      bresp_q <= RESP_OKAY;
      rvalid_q <= 1'b0;
      rresp_q <= RESP_OKAY;
      rdata_q <= 32'd0;
    end else begin
      acc_start <= 1'b0;

      // Address and data capture
      if (aw_take) begin
        aw_held   <= 1'b1;
        aw_addr_q <= s_axil_awaddr;
      end
      if (w_take) begin
        w_held   <= 1'b1;
        w_data_q <= s_axil_wdata;
        w_strb_q <= s_axil_wstrb;
      end
      if (ar_take) begin
        ar_held <= 1'b1;
        ar_addr_q <= s_axil_araddr;
        ar_behind_write <= write_part_held;
      end

      // One access at a time
      if (start_write) begin
        busy <= 1'b1;
        acc_start <= 1'b1;
        acc_write <= 1'b1;
      end else if (start_read) begin
        busy <= 1'b1;
        acc_start <= 1'b1;
        acc_write <= 1'b0;
      end

      // Responses
      if (acc_done && acc_write) begin
        bvalid_q <= 1'b1;
        bresp_q  <= acc_error ? RESP_SLVERR : RESP_OKAY;
      end else if (b_done) begin
        bvalid_q <= 1'b0;
        busy <= 1'b0;
        aw_held <= 1'b0;
        w_held <= 1'b0;
        ar_behind_write <= 1'b0;
      end

      if (acc_done && !acc_write) begin
        rvalid_q <= 1'b1;
        rresp_q  <= acc_error ? RESP_SLVERR : RESP_OKAY;
        rdata_q  <= acc_rdata;
      end else if (r_done) begin
        rvalid_q <= 1'b0;
        busy <= 1'b0;
        ar_held <= 1'b0;
      end
    end
  end

  assign acc_addr = acc_write ? aw_addr_q : ar_addr_q;
  assign acc_wdata = w_data_q;
  assign acc_wstrb = w_strb_q;
  assign s_axil_bvalid = bvalid_q;
  assign s_axil_bresp = bresp_q;
  assign s_axil_rvalid = rvalid_q;
  assign s_axil_rresp = rresp_q;
  assign s_axil_rdata = rdata_q;

endmodule
