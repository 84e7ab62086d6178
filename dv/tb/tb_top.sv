// Top-level testbench of jnd_top, run on one case directory (+case=DIR)
module tb_top;

  timeunit 1ps; timeprecision 1ps;
  import tb_pkg::*;

  parameter int NUM_INPUTS = 6;
  parameter int NOTCH_EN = 1;
  parameter int CODELESS_EN = 1;
  parameter int NUM_ENGINES = 8;
  parameter int ACQ_LOG2N_MAX = 15;

  logic                      clk = 1'b0;
  logic                      rst_n;
  longint                    cycle = IN_RESET;
  longint                    abs_cycle = IN_RESET;

  logic   [  NUM_INPUTS-1:0] fe_strobe;
  logic   [4*NUM_INPUTS-1:0] fe_i;
  logic   [4*NUM_INPUTS-1:0] fe_q;
  logic                      time_mark;
  logic                      pps;
  logic   [             3:0] irq;

  logic   [            15:0] s_axil_awaddr;
  logic   [             2:0] s_axil_awprot;
  logic                      s_axil_awvalid;
  logic                      s_axil_awready;
  logic   [            31:0] s_axil_wdata;
  logic   [             3:0] s_axil_wstrb;
  logic                      s_axil_wvalid;
  logic                      s_axil_wready;
  logic   [             1:0] s_axil_bresp;
  logic                      s_axil_bvalid;
  logic                      s_axil_bready;
  logic   [            15:0] s_axil_araddr;
  logic   [             2:0] s_axil_arprot;
  logic                      s_axil_arvalid;
  logic                      s_axil_arready;
  logic   [            31:0] s_axil_rdata;
  logic   [             1:0] s_axil_rresp;
  logic                      s_axil_rvalid;
  logic                      s_axil_rready;

  logic   [             3:0] m_axi_awid;
  logic   [            31:0] m_axi_awaddr;
  logic   [             7:0] m_axi_awlen;
  logic   [             2:0] m_axi_awsize;
  logic   [             1:0] m_axi_awburst;
  logic   [             3:0] m_axi_awcache;
  logic   [             2:0] m_axi_awprot;
  logic                      m_axi_awvalid;
  logic                      m_axi_awready;
  logic   [            63:0] m_axi_wdata;
  logic   [             7:0] m_axi_wstrb;
  logic                      m_axi_wlast;
  logic                      m_axi_wvalid;
  logic                      m_axi_wready;
  logic   [             3:0] m_axi_bid;
  logic   [             1:0] m_axi_bresp;
  logic                      m_axi_bvalid;
  logic                      m_axi_bready;

  int                        fe_errors;
  int                        mem_errors;
  int                        host_errors;
  int                        top_errors = 0;
  longint                    bursts_done;
  bit                        host_done;

  always #(CLK_HALF) clk = ~clk;

  // Cycle counts per the specification's sample timing
  always @(posedge clk) begin
    cycle <= rst_n && reset_applied ? cycle + 1 : IN_RESET;
    if (reset_applied && (rst_n || abs_cycle != IN_RESET)) abs_cycle <= abs_cycle + 1;
  end

  initial begin
    string dir;
    // The run script starts the simulator in the case directory
    if ($value$plusargs("case=%s", dir)) case_dir = dir;
  end

  jnd_top #(
      .NUM_INPUTS(NUM_INPUTS),
      .NOTCH_EN(NOTCH_EN),
      .CODELESS_EN(CODELESS_EN),
      .NUM_ENGINES(NUM_ENGINES),
      .ACQ_LOG2N_MAX(ACQ_LOG2N_MAX)
  ) dut (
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

  tb_fe #(
      .NUM_INPUTS(NUM_INPUTS)
  ) front_end (
      .clk(clk),
      .rst_n(rst_n),
      .cycle(cycle),
      .abs_cycle(abs_cycle),
      .fe_strobe(fe_strobe),
      .fe_i(fe_i),
      .fe_q(fe_q),
      .time_mark(time_mark),
      .errors(fe_errors)
  );

  tb_axil_host host (
      .clk(clk),
      .cycle(cycle),
      .abs_cycle(abs_cycle),
      .rst_n(rst_n),
      .awaddr(s_axil_awaddr),
      .awprot(s_axil_awprot),
      .awvalid(s_axil_awvalid),
      .awready(s_axil_awready),
      .wdata(s_axil_wdata),
      .wstrb(s_axil_wstrb),
      .wvalid(s_axil_wvalid),
      .wready(s_axil_wready),
      .bresp(s_axil_bresp),
      .bvalid(s_axil_bvalid),
      .bready(s_axil_bready),
      .araddr(s_axil_araddr),
      .arprot(s_axil_arprot),
      .arvalid(s_axil_arvalid),
      .arready(s_axil_arready),
      .rdata(s_axil_rdata),
      .rresp(s_axil_rresp),
      .rvalid(s_axil_rvalid),
      .rready(s_axil_rready),
      .irq(irq),
      .errors(host_errors),
      .done(host_done)
  );

  tb_axi_mem memory (
      .clk(clk),
      .rst_n(rst_n),
      .cycle(cycle),
      .awid(m_axi_awid),
      .awaddr(m_axi_awaddr),
      .awlen(m_axi_awlen),
      .awsize(m_axi_awsize),
      .awburst(m_axi_awburst),
      .awcache(m_axi_awcache),
      .awprot(m_axi_awprot),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .wdata(m_axi_wdata),
      .wstrb(m_axi_wstrb),
      .wlast(m_axi_wlast),
      .wvalid(m_axi_wvalid),
      .wready(m_axi_wready),
      .bid(m_axi_bid),
      .bresp(m_axi_bresp),
      .bvalid(m_axi_bvalid),
      .bready(m_axi_bready),
      .errors(mem_errors),
      .bursts_done(bursts_done)
  );

  // Interrupt and PPS logs, with registered outputs checked for X after reset
  int         irq_file;
  int         pps_file;
  logic [3:0] irq_last;
  logic       pps_last;
  bit         outputs_logged = 1'b0;

  initial begin
    #1ps;
    irq_file = $fopen(case_path("irq_log.txt"), "w");
    pps_file = $fopen(case_path("pps_log.txt"), "w");
  end

  always @(negedge clk) begin
    #(SETTLE);
    if (!rst_n) begin
      outputs_logged = 1'b0;
    end else if (cycle >= 0) begin
      if ($isunknown({irq, pps})) begin
        top_errors++;
        $error("cycle %0d: irq %b pps %b unknown after reset", cycle, irq, pps);
      end

      // The first values after a reset go in the logs by a flag, not by an X in the
      // last value, because a two-state simulator has no X to compare with
      if (!outputs_logged || irq !== irq_last) begin
        $fwrite(irq_file, "%0d %h\n", cycle, irq);
        irq_last = irq;
      end
      if (!outputs_logged || pps !== pps_last) begin
        $fwrite(pps_file, "%0d %0d\n", cycle, pps);
        pps_last = pps;
      end
      outputs_logged = 1'b1;
    end
  end

  // Cycle watchdog and the end of the run
  longint samples;
  longint watchdog;
  longint drain;
  bit     stop_after_host;

  initial begin
    #1ps;
    samples = param_int("samples", 1000);
    watchdog = param_int("watchdog", samples * 8 * 2 + 20000);
    drain = param_int("drain", 0);
    stop_after_host = param_int("stop_after_host", 0) != 0;
    $display("case %s: %0d samples, watchdog %0d cycles", case_dir, samples, watchdog);
  end

  always @(posedge clk) begin
    if (abs_cycle > watchdog) begin
      $error("watchdog: run not finished after %0d cycles (host %s)", watchdog,
             host_done ? "done" : "still running");
      finish_run(1);
    end
  end

  // The run covers the stimulus, counted on the front-end timeline, or with
  // stop_after_host set it ends when the host program does
  initial begin
    #1ps;
    while (abs_cycle < 8 * samples && !(stop_after_host && host_done)) @(negedge clk);
    if (!host_done) begin
      top_errors++;
      $error("host program still running when the stimulus ends at sample %0d", samples);
      wait (host_done);
    end
    repeat (drain) @(negedge clk);
    finish_run(0);
  end

  task automatic finish_run(bit timed_out);
    int total;
    int end_file;
    end_file = $fopen(case_path("run_end.txt"), "w");
    $fwrite(end_file, "%0d\n", abs_cycle);
    $fclose(end_file);
    $fflush(irq_file);
    $fflush(pps_file);
    total = fe_errors + mem_errors + host_errors + top_errors + (timed_out ? 1 : 0);
    $display(
        "end at cycle %0d (absolute %0d), %0d bursts written, errors: front end %0d, memory %0d, host %0d, top %0d",
        cycle, abs_cycle, bursts_done, fe_errors, mem_errors, host_errors, top_errors);
    if (total == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED: %0d errors", total);
    end
  endtask

endmodule
