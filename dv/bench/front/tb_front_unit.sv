// Blanker and notch bench: plays a sample file and a register script into one
// unit (UNIT 0 blanker, 1 notch) and logs every presented sample, answer and
// event for the comparison with the reference in front_ref.py
`timescale 1ns / 1ps
module tb_front_unit;

  parameter int UNIT = 0;
  parameter int INPUT = 1;

  localparam int MAX_SAMPLES = 1 << 20;
  localparam int MAX_OPS = 1 << 14;
  localparam int OP_WRITE = 0;
  localparam int OP_READ = 1;
  localparam int OP_RESET = 2;
  localparam int OP_END = 3;
  localparam logic [1:0] SELECT = (UNIT == 0) ? 2'd1 : 2'd2;

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  logic        tb_tick;
  logic [ 2:0] tb_phase;
  logic [ 5:0] in_i;
  logic [ 5:0] in_q;
  logic        in_flag;
  logic        unit_req_valid = 1'b0;
  logic [ 1:0] unit_req_sel = 2'd0;
  logic        unit_req_write = 1'b0;
  logic [ 7:0] unit_req_addr = '0;
  logic [31:0] unit_req_wdata = '0;
  logic        rsp_valid;
  logic        rsp_err;
  logic [31:0] rsp_rdata;
  logic [ 5:0] out_i;
  logic [ 5:0] out_q;
  logic        out_flag;
  logic        ev_sat;

  always #1.11 clk = ~clk;

  // Stimulus: one sample a line (flag, I, Q as 13 bits), and operations of
  // four words (cycle, kind, address, data)
  logic   [12:0] samples     [MAX_SAMPLES];
  logic   [31:0] ops         [  4*MAX_OPS];
  string         sample_path;
  string         ops_path;
  string         log_path;
  int            log_file;
  longint        watchdog;

  initial begin
    if (!$value$plusargs("samples=%s", sample_path)) $fatal(1, "no +samples=");
    if (!$value$plusargs("ops=%s", ops_path)) $fatal(1, "no +ops=");
    if (!$value$plusargs("log=%s", log_path)) $fatal(1, "no +log=");
    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = 2_000_000;
    $readmemh(sample_path, samples);
    $readmemh(ops_path, ops);
    log_file = $fopen(log_path, "w");
    if (log_file == 0) $fatal(1, "cannot open %s", log_path);
  end

  // Sample grid restarted by every reset, as the time base gives it
  longint cycle = 0;
  longint grid_cycle = 0;
  int     segment = 0;
  int     cursor = 0;

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grid_cycle <= 0;
    end else begin
      grid_cycle <= grid_cycle + 1;
    end
  end

  assign tb_phase = grid_cycle[2:0];
  assign tb_tick  = rst_n && tb_phase == 3'd0;

  // The input changes at the end of phase 7, as the stage before does it
  always @(posedge clk) begin
    if (rst_n && tb_phase == 3'd7) cursor <= cursor + 1;
  end

  assign {in_flag, in_i, in_q} = samples[cursor];

  // Unit under test
  generate
    if (UNIT == 0) begin : g_blanker
      jnd_blanker #(
          .INPUT(INPUT)
      ) u_dut (
          .clk            (clk),
          .rst_n          (rst_n),
          .tb_tick        (tb_tick),
          .cond_i         (in_i),
          .cond_q         (in_q),
          .cond_blank     (in_flag),
          .unit_req_valid (unit_req_valid),
          .unit_req_sel   (unit_req_sel),
          .unit_req_write (unit_req_write),
          .unit_req_addr  (unit_req_addr),
          .unit_req_wdata (unit_req_wdata),
          .blank_rsp_valid(rsp_valid),
          .blank_rsp_err  (rsp_err),
          .blank_rsp_rdata(rsp_rdata),
          .blank_out_i    (out_i),
          .blank_out_q    (out_q),
          .blank_out_flag (out_flag),
          .blank_ev_sat   (ev_sat)
      );
    end else begin : g_notch
      jnd_notch #(
          .INPUT(INPUT)
      ) u_dut (
          .clk            (clk),
          .rst_n          (rst_n),
          .tb_tick        (tb_tick),
          .blank_out_i    (in_i),
          .blank_out_q    (in_q),
          .blank_out_flag (in_flag),
          .unit_req_valid (unit_req_valid),
          .unit_req_sel   (unit_req_sel),
          .unit_req_write (unit_req_write),
          .unit_req_addr  (unit_req_addr),
          .unit_req_wdata (unit_req_wdata),
          .notch_rsp_valid(rsp_valid),
          .notch_rsp_err  (rsp_err),
          .notch_rsp_rdata(rsp_rdata),
          .notch_out_i    (out_i),
          .notch_out_q    (out_q),
          .notch_out_flag (out_flag)
      );
      assign ev_sat = 1'b0;
    end
  endgenerate

  // Operations, one at a time in the order of the script. A reset holds
  // rst_n low for the given cycles, and an operation due in the cycle of the
  // release lands in the first cycle out of reset.
  int     op_index = 0;
  longint reset_until = 3;
  longint request_sample;
  int     request_phase;
  logic   request_write;
  logic   waiting = 1'b0;
  int     answer_delay;
  int     errors = 0;
  longint period_count = 0;
  logic   release_now;
  logic   op_due;
  int     op_kind;

  // Only the unit's own slice of the window answers
  logic   own_slice;

  assign own_slice = unit_req_addr[7:5] == INPUT[2:0];
  assign release_now = !rst_n && cycle + 1 >= reset_until;
  assign op_kind = int'(ops[4*op_index+1]);
  assign op_due = !waiting && op_kind != OP_END && cycle + 1 >= longint'(ops[4*op_index]);

  always @(posedge clk) begin
    unit_req_valid <= 1'b0;
    if (release_now) rst_n <= 1'b1;
    if (op_due && op_kind == OP_RESET && (rst_n || release_now)) begin
      rst_n       <= 1'b0;
      reset_until <= cycle + 1 + longint'(ops[4*op_index+3]);
      segment     <= segment + 1;
      op_index    <= op_index + 1;
    end else if (op_due && (op_kind == OP_WRITE || op_kind == OP_READ) && (rst_n || release_now)) begin
      unit_req_valid <= 1'b1;
      unit_req_sel   <= (ops[4*op_index+2][31]) ? 2'd3 - SELECT : SELECT;
      unit_req_write <= op_kind == OP_WRITE;
      unit_req_addr  <= ops[4*op_index+2][7:0];
      unit_req_wdata <= ops[4*op_index+3];
      request_write  <= op_kind == OP_WRITE;
      request_sample <= release_now ? 0 : (grid_cycle + 1) / 8;
      request_phase  <= release_now ? 0 : int'((grid_cycle + 1) % 8);
      waiting        <= 1'b1;
      answer_delay   <= 0;
    end else if (waiting) begin
      answer_delay <= answer_delay + 1;
      if (rsp_valid) begin
        // The host raises its write response in the cycle after the answer,
        // so a write is timed from the sample count of that cycle
        if (request_write) begin
          $fdisplay(log_file, "W %0d %0d %0d %h %h %0d", segment, (grid_cycle + 1) / 8,
                    (grid_cycle + 1) % 8, unit_req_addr, unit_req_wdata, rsp_err);
        end else begin
          $fdisplay(log_file, "R %0d %0d %0d %h %h %0d", segment, request_sample, request_phase,
                    unit_req_addr, rsp_rdata, rsp_err);
        end
        if (answer_delay != 1 || ops[4*op_index+2][31] || !own_slice) begin
          $display("ERROR: answer to %h %0d cycles after the request", unit_req_addr, answer_delay);
          errors++;
        end
        waiting  <= 1'b0;
        op_index <= op_index + 1;
      end else if (answer_delay > 4) begin
        if (ops[4*op_index+2][31] || !own_slice) begin
          $fdisplay(log_file, "N %0d %h", segment, unit_req_addr);
        end else begin
          $display("ERROR: no answer to the access of %h", unit_req_addr);
          errors++;
        end
        waiting  <= 1'b0;
        op_index <= op_index + 1;
      end
    end
  end

  // Presented samples and events
  always @(posedge clk) begin
    if (rst_n && tb_tick) begin
      $fdisplay(log_file, "P %0d %0d %h %h %0d %h %h %0d", segment, grid_cycle / 8, in_i, in_q,
                in_flag, out_i, out_q, out_flag);
      period_count <= period_count + 1;
    end
    if (rst_n && ev_sat) begin
      $fdisplay(log_file, "E %0d %0d %0d", segment, grid_cycle / 8, grid_cycle % 8);
    end
  end

  // Finish
  initial begin
    wait (op_kind == OP_END && !waiting);
    while (cycle < longint'(ops[4*op_index])) @(posedge clk);
    $fclose(log_file);
    if (errors == 0) begin
      $display("TEST PASSED: %0d periods logged", period_count);
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

  initial begin
    #1;
    while (cycle < watchdog) @(posedge clk);
    $display("TEST FAILED: watchdog at %0d cycles", cycle);
    $finish;
  end

endmodule
