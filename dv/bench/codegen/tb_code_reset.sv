// Code generator and code RAMs held in reset under requests, then one host write and read
module tb_code_reset;

  `include "jnd_defs.vh"

  localparam int ENGINES = 8;
  localparam int RESET_CYCLES = 24;
  localparam int WATCHDOG_CYCLES = 2000;
  localparam logic [63:0] PATTERN = 64'hA5C3_0F1E_7788_1234;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;
  int   errors = 0;
  int   checks = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: no finish after %0d cycles", WATCHDOG_CYCLES);
  end

  // Code RAMs
  logic [ENGINES-1:0] mc_req_valid = '0;
  logic [MCODE_ADDR_W*ENGINES-1:0] mc_req_addr = '0;
  logic [5*ENGINES-1:0] mc_req_tag = '0;
  wire [ENGINES-1:0] mc_req_ready;
  wire [ENGINES-1:0] mc_rsp_valid;
  wire [4:0] mc_rsp_tag;
  wire [63:0] mc_rsp_data;
  logic [ENGINES-1:0] sc_req_valid = '0;
  logic [7*ENGINES-1:0] sc_req_addr = '0;
  logic [5*ENGINES-1:0] sc_req_tag = '0;
  wire [ENGINES-1:0] sc_req_ready;
  wire [ENGINES-1:0] sc_rsp_valid;
  wire [4:0] sc_rsp_tag;
  wire [63:0] sc_rsp_data;
  logic sync_sc_req_valid = 1'b0;
  logic [6:0] sync_sc_req_addr = '0;
  wire sync_sc_req_ready;
  wire sync_sc_rsp_valid;
  wire [63:0] sync_sc_rsp_data;
  logic acq_mc_req_valid = 1'b0;
  wire acq_mc_req_ready;
  wire acq_mc_rsp_valid;
  wire [63:0] acq_mc_rsp_data;
  logic host_mc_valid = 1'b0;
  logic host_mc_write = 1'b0;
  logic [MCODE_ADDR_W-1:0] host_mc_addr = '0;
  logic [63:0] host_mc_wdata = '0;
  wire host_mc_ready;
  wire host_mc_rsp_valid;
  wire [63:0] host_mc_rdata;
  logic host_sc_valid = 1'b0;
  logic host_sc_write = 1'b0;
  logic [6:0] host_sc_addr = '0;
  logic [63:0] host_sc_wdata = '0;
  wire host_sc_ready;
  wire host_sc_rsp_valid;
  wire [63:0] host_sc_rdata;
  wire mc_host_write_event;

  jnd_code_ram #(
      .NUM_ENGINES(ENGINES)
  ) u_ram (
      .clk                (clk),
      .rst_n              (rst_n),
      .mc_req_valid       (mc_req_valid),
      .mc_req_addr        (mc_req_addr),
      .mc_req_tag         (mc_req_tag),
      .mc_req_ready       (mc_req_ready),
      .mc_rsp_valid       (mc_rsp_valid),
      .mc_rsp_tag         (mc_rsp_tag),
      .mc_rsp_data        (mc_rsp_data),
      .sc_req_valid       (sc_req_valid),
      .sc_req_addr        (sc_req_addr),
      .sc_req_tag         (sc_req_tag),
      .sc_req_ready       (sc_req_ready),
      .sc_rsp_valid       (sc_rsp_valid),
      .sc_rsp_tag         (sc_rsp_tag),
      .sc_rsp_data        (sc_rsp_data),
      .sync_sc_req_valid  (sync_sc_req_valid),
      .sync_sc_req_addr   (sync_sc_req_addr),
      .sync_sc_req_ready  (sync_sc_req_ready),
      .sync_sc_rsp_valid  (sync_sc_rsp_valid),
      .sync_sc_rsp_data   (sync_sc_rsp_data),
      .host_mc_valid      (host_mc_valid),
      .host_mc_write      (host_mc_write),
      .host_mc_addr       (host_mc_addr),
      .host_mc_wdata      (host_mc_wdata),
      .host_mc_ready      (host_mc_ready),
      .host_mc_rsp_valid  (host_mc_rsp_valid),
      .host_mc_rdata      (host_mc_rdata),
      .host_sc_valid      (host_sc_valid),
      .host_sc_write      (host_sc_write),
      .host_sc_addr       (host_sc_addr),
      .host_sc_wdata      (host_sc_wdata),
      .host_sc_ready      (host_sc_ready),
      .host_sc_rsp_valid  (host_sc_rsp_valid),
      .host_sc_rdata      (host_sc_rdata),
      .acq_mc_req_valid   (acq_mc_req_valid),
      .acq_mc_req_addr    (12'd3),
      .acq_mc_req_tag     (5'd0),
      .acq_mc_req_ready   (acq_mc_req_ready),
      .acq_mc_rsp_valid   (acq_mc_rsp_valid),
      .acq_mc_rsp_data    (acq_mc_rsp_data),
      .mc_host_write_event(mc_host_write_event)
  );

  // Code generator, with operations offered and the RAM ports always ready
  logic cg_op_valid = 1'b0;
  wire [7:0] cg_ready;
  wire cg_out_valid;
  wire [2:0] cg_out_slot;
  wire [4:0] cg_win_pilot;
  wire [4:0] cg_win_pilot_valid;
  wire [4:0] cg_win_data;
  wire [4:0] cg_win_data_valid;
  wire cg_sec_pilot;
  wire cg_sec_data;
  wire [24:0] cg_chip;
  wire cg_epoch;
  wire gen_mc_req_valid;
  wire [MCODE_ADDR_W-1:0] gen_mc_req_addr;
  wire [4:0] gen_mc_req_tag;
  wire gen_sc_req_valid;
  wire [6:0] gen_sc_req_addr;
  wire [4:0] gen_sc_req_tag;

  jnd_code_gen u_gen (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cg_load_valid       (1'b0),
      .cg_load_slot        (3'd0),
      .cg_load_cfg         (32'd0),
      .cg_load_code_len    (25'd0),
      .cg_load_pilot_a_taps(25'd0),
      .cg_load_pilot_b_taps(25'd0),
      .cg_load_pilot_a_init(25'd0),
      .cg_load_pilot_b_init(25'd0),
      .cg_load_pilot_gen   (32'd0),
      .cg_load_data_a_taps (25'd0),
      .cg_load_data_b_taps (25'd0),
      .cg_load_data_a_init (25'd0),
      .cg_load_data_b_init (25'd0),
      .cg_load_data_gen    (32'd0),
      .cg_load_sec         (32'd0),
      .cg_load_a_short     (32'd0),
      .cg_ready            (cg_ready),
      .cg_op_valid         (cg_op_valid),
      .cg_op_slot          (cycle[2:0]),
      .cg_op_first         (1'b1),
      .cg_op_advance       (2'd1),
      .cg_op_pilot_pos     (7'd0),
      .cg_op_data_pos      (7'd0),
      .cg_out_valid        (cg_out_valid),
      .cg_out_slot         (cg_out_slot),
      .cg_win_pilot        (cg_win_pilot),
      .cg_win_pilot_valid  (cg_win_pilot_valid),
      .cg_win_data         (cg_win_data),
      .cg_win_data_valid   (cg_win_data_valid),
      .cg_sec_pilot        (cg_sec_pilot),
      .cg_sec_data         (cg_sec_data),
      .cg_chip             (cg_chip),
      .cg_epoch            (cg_epoch),
      .mc_req_valid        (gen_mc_req_valid),
      .mc_req_addr         (gen_mc_req_addr),
      .mc_req_tag          (gen_mc_req_tag),
      .mc_req_ready        (1'b1),
      .mc_rsp_valid        (1'b0),
      .mc_rsp_tag          (5'd0),
      .mc_rsp_data         (64'd0),
      .sc_req_valid        (gen_sc_req_valid),
      .sc_req_addr         (gen_sc_req_addr),
      .sc_req_tag          (gen_sc_req_tag),
      .sc_req_ready        (1'b1),
      .sc_rsp_valid        (1'b0),
      .sc_rsp_tag          (5'd0),
      .sc_rsp_data         (64'd0)
  );

  task automatic fail(string text);
    errors++;
    $error("cycle %0d: %s", cycle, text);
  endtask

  // Every output known, and no handshake given or answered, while in reset
  task automatic check_in_reset();
    checks++;
    if ($isunknown(
            {
              mc_req_ready,
              mc_rsp_valid,
              sc_req_ready,
              sc_rsp_valid,
              sync_sc_req_ready,
              sync_sc_rsp_valid,
              host_mc_ready,
              host_mc_rsp_valid,
              host_sc_ready,
              host_sc_rsp_valid,
              acq_mc_req_ready,
              acq_mc_rsp_valid,
              mc_host_write_event
            }
        ))
      fail("code RAM handshake unknown in reset");
    else if ({mc_req_ready, mc_rsp_valid, sc_req_ready, sc_rsp_valid, sync_sc_req_ready,
              sync_sc_rsp_valid, host_mc_ready, host_mc_rsp_valid, host_sc_ready,
              host_sc_rsp_valid, acq_mc_req_ready, acq_mc_rsp_valid, mc_host_write_event} != '0)
      fail("code RAM grants or answers in reset");
    if ($isunknown(
            {
              cg_ready,
              cg_out_valid,
              cg_out_slot,
              cg_win_pilot,
              cg_win_pilot_valid,
              cg_win_data,
              cg_win_data_valid,
              cg_sec_pilot,
              cg_sec_data,
              cg_chip,
              cg_epoch,
              gen_mc_req_valid,
              gen_sc_req_valid
            }
        ))
      fail("code generator output unknown in reset");
    else if ({cg_ready, cg_out_valid, gen_mc_req_valid, gen_sc_req_valid} != '0)
      fail("code generator ready, output or fetch in reset");
  endtask

  // Host access to the memory-code RAM: request until granted, then the response
  task automatic host_mc_access(input logic write, input logic [MCODE_ADDR_W-1:0] address,
                                input logic [63:0] data, output logic [63:0] read_data);
    int waited = 0;
    @(negedge clk);
    host_mc_valid = 1'b1;
    host_mc_write = write;
    host_mc_addr  = address;
    host_mc_wdata = data;
    do begin
      @(posedge clk);
      waited++;
    end while (!host_mc_ready && waited < 50);
    @(negedge clk);
    host_mc_valid = 1'b0;
    if (waited >= 50) begin
      fail("host memory-code access not granted");
      return;
    end
    if (write) return;
    waited = 0;
    while (!host_mc_rsp_valid && waited < 10) begin
      @(posedge clk);
      #0.1;
      waited++;
    end
    if (!host_mc_rsp_valid) fail("host memory-code read not answered");
    read_data = host_mc_rdata;
  endtask

  logic [63:0] read_back;

  initial begin
    // Every requester asks while the reset is held
    mc_req_valid = '1;
    sc_req_valid = '1;
    sync_sc_req_valid = 1'b1;
    acq_mc_req_valid = 1'b1;
    host_mc_valid = 1'b1;
    host_sc_valid = 1'b1;
    cg_op_valid = 1'b1;
    repeat (RESET_CYCLES) begin
      @(posedge clk);
      #0.1;
      check_in_reset();
    end

    @(negedge clk);
    mc_req_valid = '0;
    sc_req_valid = '0;
    sync_sc_req_valid = 1'b0;
    acq_mc_req_valid = 1'b0;
    host_mc_valid = 1'b0;
    host_sc_valid = 1'b0;
    cg_op_valid = 1'b0;
    rst_n = 1'b1;
    repeat (4) @(posedge clk);

    // The RAM works once the reset is over, in both macro rows
    host_mc_access(1'b1, 12'd517, PATTERN, read_back);
    host_mc_access(1'b1, 12'd3589, ~PATTERN, read_back);
    host_mc_access(1'b0, 12'd517, 64'd0, read_back);
    checks++;
    if (read_back !== PATTERN)
      fail($sformatf("memory-code word 517 reads %h, written %h", read_back, PATTERN));
    host_mc_access(1'b0, 12'd3589, 64'd0, read_back);
    checks++;
    if (read_back !== ~PATTERN)
      fail($sformatf("memory-code word 3589 reads %h, written %h", read_back, ~PATTERN));

    // And a second reset is quiet again from its first cycle
    @(negedge clk);
    mc_req_valid = '1;
    acq_mc_req_valid = 1'b1;
    host_mc_valid = 1'b1;
    cg_op_valid = 1'b1;
    rst_n = 1'b0;
    repeat (8) begin
      @(posedge clk);
      #0.1;
      check_in_reset();
    end

    if (errors == 0 && checks == RESET_CYCLES + 10) $display("TEST PASSED: %0d checks", checks);
    else $error("TEST FAILED: %0d errors in %0d checks", errors, checks);
    $finish;
  end

endmodule
