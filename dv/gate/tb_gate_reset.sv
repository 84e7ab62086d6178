// Reset of the synthesized jnd_top from an unknown state
module tb_gate_reset;

  timeunit 1ps; timeprecision 1ps;

  `include "jnd_defs.vh"
  `include "jnd_regs.vh"

  localparam time CLK_HALF = 1111ps;
  localparam time SETTLE = 100ps;
  localparam time DRIVE = 300ps;
  localparam int POWER_UP_CYCLES = 4;
  localparam int RESET_CYCLES = 16;
  localparam int CHECK_CYCLES = 2000;
  localparam int ACCESS_BOUND = 260;
  localparam int REPORT_LIMIT = 20;

  logic          clk = 1'b0;
  logic          rst_n;
  longint        cycle = -2;

  // The netlist comes from the default build, which has every input
  logic   [  MAX_INPUTS-1:0] fe_strobe;
  logic   [4*MAX_INPUTS-1:0] fe_i;
  logic   [4*MAX_INPUTS-1:0] fe_q;
  logic          time_mark;
  logic          pps;
  logic   [ 3:0] irq;

  logic   [15:0] s_axil_awaddr;
  logic   [ 2:0] s_axil_awprot;
  logic          s_axil_awvalid;
  logic          s_axil_awready;
  logic   [31:0] s_axil_wdata;
  logic   [ 3:0] s_axil_wstrb;
  logic          s_axil_wvalid;
  logic          s_axil_wready;
  logic   [ 1:0] s_axil_bresp;
  logic          s_axil_bvalid;
  logic          s_axil_bready;
  logic   [15:0] s_axil_araddr;
  logic   [ 2:0] s_axil_arprot;
  logic          s_axil_arvalid;
  logic          s_axil_arready;
  logic   [31:0] s_axil_rdata;
  logic   [ 1:0] s_axil_rresp;
  logic          s_axil_rvalid;
  logic          s_axil_rready;

  logic   [ 3:0] m_axi_awid;
  logic   [31:0] m_axi_awaddr;
  logic   [ 7:0] m_axi_awlen;
  logic   [ 2:0] m_axi_awsize;
  logic   [ 1:0] m_axi_awburst;
  logic   [ 3:0] m_axi_awcache;
  logic   [ 2:0] m_axi_awprot;
  logic          m_axi_awvalid;
  logic          m_axi_awready;
  logic   [63:0] m_axi_wdata;
  logic   [ 7:0] m_axi_wstrb;
  logic          m_axi_wlast;
  logic          m_axi_wvalid;
  logic          m_axi_wready;
  logic   [ 3:0] m_axi_bid;
  logic   [ 1:0] m_axi_bresp;
  logic          m_axi_bvalid;
  logic          m_axi_bready;

  always #(CLK_HALF) clk = ~clk;

  // Cycle 0 begins at the second edge that samples rst_n high, as in the
  // specification's sample timing, which is when the synchronized reset ends
  always @(posedge clk) begin
    if (rst_n === 1'b1) cycle <= cycle + 1;
  end

  jnd_top dut (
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

  // Output rules
  int errors = 0;
  int checks = 0;
  bit in_reset;
  int reset_checks;

  task automatic fail(string port, string rule, string value);
    errors++;
    if (errors <= REPORT_LIMIT)
      $display("ERROR cycle %0d: %s is %s, must be %s", cycle, port, value, rule);
  endtask

  `define GATE_QUIET(port) \
    if (in_reset && port !== '0) fail(`"port`", "low in reset", $sformatf("%b", port)); \
    else if (!in_reset && $isunknown(port)) fail(`"port`", "known", $sformatf("%b", port));
  `define GATE_CONTROL(port) \
    if (!in_reset && $isunknown(port)) fail(`"port`", "known", $sformatf("%b", port));
  `define GATE_CONSTANT(port, value) \
    if (!in_reset && port !== value) fail(`"port`", $sformatf("%b", value), $sformatf("%b", port));
  `define GATE_PAYLOAD(port, valid) \
    if (!in_reset && valid === 1'b1 && $isunknown(port)) fail(`"port`", `"known with valid`", $sformatf("%h", port));

  task automatic check_outputs();
    `include "gate_outputs.svh"
    checks++;
  endtask

  `undef GATE_QUIET
  `undef GATE_CONTROL
  `undef GATE_CONSTANT
  `undef GATE_PAYLOAD

  // The quiet rule runs while rst_n is low and until the synchronized reset is
  // released, the other rules from cycle 0 on
  initial begin
    in_reset = 1'b1;
    reset_checks = 0;
    wait (rst_n === 1'b0);
    forever begin
      @(negedge clk);
      #(SETTLE);
      in_reset = rst_n !== 1'b1 || cycle < 0;
      if (in_reset) reset_checks++;
      check_outputs();
    end
  end

  // Nothing may start a transfer, pulse PPS or raise an interrupt without a register write
  always @(negedge clk) begin
    #(SETTLE);
    if (!in_reset && rst_n === 1'b1) begin
      if (m_axi_awvalid !== 1'b0 || m_axi_wvalid !== 1'b0)
        fail("m_axi_awvalid/wvalid", "0 with every queue disabled", $sformatf(
             "%b%b", m_axi_awvalid, m_axi_wvalid));
      if (pps !== 1'b0) fail("pps", "0 with PPS disabled", $sformatf("%b", pps));
      if (irq !== 4'd0) fail("irq", "0 with every interrupt disabled", $sformatf("%b", irq));
    end
  end

  // First accesses: a write to the read-only ID register and a read of it,
  // both presented from the cycle in which rst_n rises
  bit            aw_done = 1'b0;
  bit            w_done = 1'b0;
  bit            ar_done = 1'b0;
  longint        ar_cycle = -1;
  longint        b_cycle = -1;
  longint        r_cycle = -1;
  logic   [ 1:0] b_resp;
  logic   [ 1:0] r_resp;
  logic   [31:0] r_data;

  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      if (s_axil_awvalid && s_axil_awready === 1'b1) aw_done <= 1'b1;
      if (s_axil_wvalid && s_axil_wready === 1'b1) w_done <= 1'b1;
      if (s_axil_arvalid && s_axil_arready === 1'b1) begin
        ar_done  <= 1'b1;
        ar_cycle <= cycle;
      end
      if (s_axil_bvalid === 1'b1 && b_cycle < 0) begin
        b_cycle <= cycle;
        b_resp  <= s_axil_bresp;
      end
      if (s_axil_rvalid === 1'b1 && r_cycle < 0) begin
        r_cycle <= cycle;
        r_resp  <= s_axil_rresp;
        r_data  <= s_axil_rdata;
      end
    end
  end

  always @(negedge clk) begin
    #(DRIVE);
    if (rst_n === 1'b1) begin
      if (aw_done) s_axil_awvalid = 1'b0;
      if (w_done) s_axil_wvalid = 1'b0;
      if (ar_done) s_axil_arvalid = 1'b0;
    end
  end

  int unknown_at_power_up;

  function automatic int count_unknown();
    logic [255:0] outputs;
    int count = 0;
    outputs = {
      s_axil_awready,
      s_axil_wready,
      s_axil_bresp,
      s_axil_bvalid,
      s_axil_arready,
      s_axil_rdata,
      s_axil_rresp,
      s_axil_rvalid,
      m_axi_awid,
      m_axi_awaddr,
      m_axi_awlen,
      m_axi_awsize,
      m_axi_awburst,
      m_axi_awcache,
      m_axi_awprot,
      m_axi_awvalid,
      m_axi_wdata,
      m_axi_wstrb,
      m_axi_wlast,
      m_axi_wvalid,
      m_axi_bready,
      pps,
      irq
    };
    foreach (outputs[bit_index]) count += int'($isunknown(outputs[bit_index]));
    return count;
  endfunction

  // Stimulus: unknown inputs at power-up, then reset with the inputs idle
  initial begin
    rst_n = 1'bx;
    {fe_strobe, fe_i, fe_q, time_mark} = 'x;
    {s_axil_awaddr, s_axil_awprot, s_axil_awvalid, s_axil_wdata, s_axil_wstrb, s_axil_wvalid, s_axil_bready} = 'x;
    {s_axil_araddr, s_axil_arprot, s_axil_arvalid, s_axil_rready} = 'x;
    {m_axi_awready, m_axi_wready, m_axi_bid, m_axi_bresp, m_axi_bvalid} = 'x;
    repeat (POWER_UP_CYCLES) @(negedge clk);

    // The run must really start from X, so the outputs are still unknown here
    unknown_at_power_up = count_unknown();
    $display("power-up: %0d output bits unknown before reset", unknown_at_power_up);
    if (unknown_at_power_up == 0) begin
      errors++;
      $display("ERROR every output is known before reset, so the run did not start from X");
    end

    #(DRIVE);
    rst_n = 1'b0;
    {fe_strobe, fe_i, fe_q, time_mark} = '0;
    {s_axil_awaddr, s_axil_awprot, s_axil_awvalid, s_axil_wdata, s_axil_wstrb, s_axil_wvalid} = '0;
    {s_axil_araddr, s_axil_arprot, s_axil_arvalid} = '0;
    s_axil_bready = 1'b1;
    s_axil_rready = 1'b1;
    {m_axi_bid, m_axi_bresp, m_axi_bvalid} = '0;
    m_axi_awready = 1'b1;
    m_axi_wready = 1'b1;
    repeat (RESET_CYCLES) @(negedge clk);

    #(DRIVE);
    rst_n = 1'b1;
    s_axil_awaddr = REG_ID;
    s_axil_wdata = 32'hFFFF_FFFF;
    s_axil_wstrb = 4'hF;
    s_axil_awvalid = 1'b1;
    s_axil_wvalid = 1'b1;
    s_axil_araddr = REG_ID;
    s_axil_arvalid = 1'b1;
    while (cycle < CHECK_CYCLES) @(negedge clk);
    #(SETTLE * 2);
    finish_run();
  end

  task automatic finish_run();
    if (reset_checks < RESET_CYCLES) begin
      errors++;
      $display("ERROR only %0d checks ran in reset", reset_checks);
    end
    if (b_cycle < 0 || b_cycle > ACCESS_BOUND) begin
      errors++;
      $display("ERROR write response at cycle %0d, must come by cycle %0d", b_cycle, ACCESS_BOUND);
    end else if (b_resp !== 2'b10) begin
      errors++;
      $display("ERROR write to the read-only ID answered %b, must be SLVERR", b_resp);
    end
    if (r_cycle < 0 || r_cycle > ACCESS_BOUND) begin
      errors++;
      $display("ERROR read response at cycle %0d, must come by cycle %0d", r_cycle, ACCESS_BOUND);
    end else if (r_resp !== 2'b00 || r_data !== ID_VALUE) begin
      errors++;
      $display("ERROR ID read answered %b with %h, must be OKAY with %h", r_resp, r_data, ID_VALUE);
    end
    if (r_cycle >= 0 && b_cycle >= 0 && r_cycle <= b_cycle) begin
      errors++;
      $display("ERROR read issued with a write answered at cycle %0d, before the write's %0d",
               r_cycle, b_cycle);
    end
    $display(
        "reset: %0d checks in reset, %0d in all, read accepted at cycle %0d, write answered at %0d, read at %0d",
        reset_checks, checks, ar_cycle, b_cycle, r_cycle);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED: %0d errors", errors);
    end
  endtask

endmodule
