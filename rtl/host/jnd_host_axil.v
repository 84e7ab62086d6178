// AXI4-Lite slave front end: holds one address and data per channel and hands
// the register block one access at a time. A read whose address came while
// part of a write was already held waits for that write. Since a second write
// is taken only after the response of the first, and a second read only after
// the first read's, neither direction ever waits behind more than one access
// of the other.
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
  reg        axil_aw_held;
  reg [15:0] axil_aw_addr_q;
  reg        axil_w_held;
  reg [31:0] axil_w_data_q;
  reg [ 3:0] axil_w_strb_q;
  reg        axil_ar_held;
  reg [15:0] axil_ar_addr_q;
  reg        axil_ar_behind_write;
  reg        axil_busy;
  reg        axil_bvalid_q;
  reg [ 1:0] axil_bresp_q;
  reg        axil_rvalid_q;
  reg [ 1:0] axil_rresp_q;
  reg [31:0] axil_rdata_q;

  // The synchronized reset gates the readies so that nothing is accepted in
  // reset and an access is taken in the first cycle after it
  assign s_axil_awready = rst_n && !axil_aw_held;
  assign s_axil_wready  = rst_n && !axil_w_held;
  assign s_axil_arready = rst_n && !axil_ar_held;

  wire axil_aw_take = s_axil_awvalid && s_axil_awready;
  wire axil_w_take = s_axil_wvalid && s_axil_wready;
  wire axil_ar_take = s_axil_arvalid && s_axil_arready;
  wire axil_write_part_held = axil_aw_held || axil_w_held || axil_aw_take || axil_w_take;
  wire axil_b_done = axil_bvalid_q && s_axil_bready;
  wire axil_r_done = axil_rvalid_q && s_axil_rready;
  wire axil_start_write = !axil_busy && axil_aw_held && axil_w_held;
  wire axil_start_read = !axil_busy && !axil_start_write && axil_ar_held && !axil_ar_behind_write;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axil_aw_held <= 1'b0;
      axil_aw_addr_q <= 16'd0;
      axil_w_held <= 1'b0;
      axil_w_data_q <= 32'd0;
      axil_w_strb_q <= 4'd0;
      axil_ar_held <= 1'b0;
      axil_ar_addr_q <= 16'd0;
      axil_ar_behind_write <= 1'b0;
      axil_busy <= 1'b0;
      acc_start <= 1'b0;
      acc_write <= 1'b0;
      axil_bvalid_q <= 1'b0;
      axil_bresp_q <= RESP_OKAY;
      axil_rvalid_q <= 1'b0;
      axil_rresp_q <= RESP_OKAY;
      axil_rdata_q <= 32'd0;
    end else begin
      acc_start <= 1'b0;

      // Address and data capture
      if (axil_aw_take) begin
        axil_aw_held   <= 1'b1;
        axil_aw_addr_q <= s_axil_awaddr;
      end
      if (axil_w_take) begin
        axil_w_held   <= 1'b1;
        axil_w_data_q <= s_axil_wdata;
        axil_w_strb_q <= s_axil_wstrb;
      end
      if (axil_ar_take) begin
        axil_ar_held <= 1'b1;
        axil_ar_addr_q <= s_axil_araddr;
        axil_ar_behind_write <= axil_write_part_held;
      end

      // One access at a time
      if (axil_start_write) begin
        axil_busy <= 1'b1;
        acc_start <= 1'b1;
        acc_write <= 1'b1;
      end else if (axil_start_read) begin
        axil_busy <= 1'b1;
        acc_start <= 1'b1;
        acc_write <= 1'b0;
      end

      // Responses
      if (acc_done && acc_write) begin
        axil_bvalid_q <= 1'b1;
        axil_bresp_q  <= acc_error ? RESP_SLVERR : RESP_OKAY;
      end else if (axil_b_done) begin
        axil_bvalid_q <= 1'b0;
        axil_busy <= 1'b0;
        axil_aw_held <= 1'b0;
        axil_w_held <= 1'b0;
        axil_ar_behind_write <= 1'b0;
      end

      if (acc_done && !acc_write) begin
        axil_rvalid_q <= 1'b1;
        axil_rresp_q  <= acc_error ? RESP_SLVERR : RESP_OKAY;
        axil_rdata_q  <= acc_rdata;
      end else if (axil_r_done) begin
        axil_rvalid_q <= 1'b0;
        axil_busy <= 1'b0;
        axil_ar_held <= 1'b0;
      end
    end
  end

  assign acc_addr = acc_write ? axil_aw_addr_q : axil_ar_addr_q;
  assign acc_wdata = axil_w_data_q;
  assign acc_wstrb = axil_w_strb_q;
  assign s_axil_bvalid = axil_bvalid_q;
  assign s_axil_bresp = axil_bresp_q;
  assign s_axil_rvalid = axil_rvalid_q;
  assign s_axil_rresp = axil_rresp_q;
  assign s_axil_rdata = axil_rdata_q;

endmodule
