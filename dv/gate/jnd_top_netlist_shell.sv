// jnd_top around the synthesized netlist, so that the top-level testbench runs on it
module jnd_top #(
    parameter integer NUM_INPUTS    = 6,
    parameter integer NOTCH_EN      = 1,
    parameter integer CODELESS_EN   = 1,
    parameter integer NUM_ENGINES   = 8,
    parameter integer ACQ_LOG2N_MAX = 15
) (
    input wire clk,
    input wire rst_n,

    input wire [  NUM_INPUTS-1:0] fe_strobe,
    input wire [4*NUM_INPUTS-1:0] fe_i,
    input wire [4*NUM_INPUTS-1:0] fe_q,

    input  wire [15:0] s_axil_awaddr,
    input  wire [ 2:0] s_axil_awprot,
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
    input  wire [ 2:0] s_axil_arprot,
    input  wire        s_axil_arvalid,
    output wire        s_axil_arready,
    output wire [31:0] s_axil_rdata,
    output wire [ 1:0] s_axil_rresp,
    output wire        s_axil_rvalid,
    input  wire        s_axil_rready,

    output wire [ 3:0] m_axi_awid,
    output wire [31:0] m_axi_awaddr,
    output wire [ 7:0] m_axi_awlen,
    output wire [ 2:0] m_axi_awsize,
    output wire [ 1:0] m_axi_awburst,
    output wire [ 3:0] m_axi_awcache,
    output wire [ 2:0] m_axi_awprot,
    output wire        m_axi_awvalid,
    input  wire        m_axi_awready,
    output wire [63:0] m_axi_wdata,
    output wire [ 7:0] m_axi_wstrb,
    output wire        m_axi_wlast,
    output wire        m_axi_wvalid,
    input  wire        m_axi_wready,
    input  wire [ 3:0] m_axi_bid,
    input  wire [ 1:0] m_axi_bresp,
    input  wire        m_axi_bvalid,
    output wire        m_axi_bready,

    input  wire       time_mark,
    output wire       pps,
    output wire [3:0] irq
);

  // The netlist is the default build, so the testbench must ask for exactly that
  generate
    if (NUM_INPUTS != 6 || NOTCH_EN != 1 || CODELESS_EN != 1 || NUM_ENGINES != 8 || ACQ_LOG2N_MAX != 15)
    begin : g_wrong_build
      $error(
          "jnd_top netlist: the netlist is the default build, NUM_INPUTS %0d NOTCH_EN %0d CODELESS_EN %0d NUM_ENGINES %0d ACQ_LOG2N_MAX %0d asked for",
          NUM_INPUTS,
          NOTCH_EN,
          CODELESS_EN,
          NUM_ENGINES,
          ACQ_LOG2N_MAX
      );
    end
  endgenerate

  jnd_top_netlist u_netlist (
      .clk(clk),
      .rst_n(rst_n),
      .fe_strobe(fe_strobe),
      .fe_i(fe_i),
      .fe_q(fe_q),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awprot(s_axil_awprot),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_arprot(s_axil_arprot),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .time_mark(time_mark),
      .pps(pps),
      .irq(irq)
  );

  // The slave's protocol checker sees only ports, so it stays on at gate level.
  // The host's own reset is released two cycles after rst_n, and nothing is
  // accepted before that, so the top's rst_n serves it as well.
  jnd_axil_chk u_axil_chk (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready)
  );

endmodule
