// AXI4-Lite host: runs host.txt, owns rst_n, checks every response and the slave's protocol
module tb_axil_host (
    input  logic          clk,
    input  longint        cycle,
    input  longint        abs_cycle,
    output logic          rst_n,
    output logic   [15:0] awaddr,
    output logic   [ 2:0] awprot,
    output logic          awvalid,
    input  logic          awready,
    output logic   [31:0] wdata,
    output logic   [ 3:0] wstrb,
    output logic          wvalid,
    input  logic          wready,
    input  logic   [ 1:0] bresp,
    input  logic          bvalid,
    output logic          bready,
    output logic   [15:0] araddr,
    output logic   [ 2:0] arprot,
    output logic          arvalid,
    input  logic          arready,
    input  logic   [31:0] rdata,
    input  logic   [ 1:0] rresp,
    input  logic          rvalid,
    output logic          rready,
    input  logic   [ 3:0] irq,
    output int            errors,
    output bit            done
);

  timeunit 1ps; timeprecision 1ps;
  import tb_pkg::*;

  localparam int RESPONSE_BOUND = 300;
  // Any access under traffic in the other direction, from the specification
  localparam int TRAFFIC_BOUND = 520;
  localparam int ACCESS_LIMIT = 4000;
  localparam int POWER_UP_CYCLES = 16;

  int          log_file;
  int          latency_file;
  int unsigned random_state;
  bit          skew_enable;
  bit          first_after_reset;
  longint      accesses;
  longint      resets;
  longint      releases;
  int          response_bound;
  bit          streaming;
  longint      request_cycle;
  longint      excluded_cycles;
  longint      worst_read_latency;

  function automatic void fail(string message);
    errors++;
    $error("host, cycle %0d: %s", cycle, message);
  endfunction

  function automatic string resp_name(logic [1:0] resp);
    case (resp)
      2'b00:   return "OKAY";
      2'b01:   return "EXOKAY";
      2'b10:   return "SLVERR";
      2'b11:   return "DECERR";
      default: return "X";
    endcase
  endfunction

  function automatic longint sample_of(longint at_cycle);
    return at_cycle < 0 ? -1 : at_cycle / 8;
  endfunction

  function automatic void log_access(string command, logic [15:0] addr, logic [31:0] data,
                                     string resp, longint at_cycle, logic [3:0] strb);
    $fwrite(log_file, "%s %04h %08h %s %0d %0d", command, addr, data, resp, at_cycle, sample_of(
            at_cycle));
    if (strb !== 4'hF) $fwrite(log_file, " %h", strb);
    $fwrite(log_file, "\n");
    $fflush(log_file);
  endfunction

  task automatic idle_write();
    awvalid = 1'b0;
    wvalid  = 1'b0;
    bready  = 1'b0;
  endtask

  task automatic idle_read();
    arvalid = 1'b0;
    rready  = 1'b0;
  endtask

  task automatic idle_outputs();
    idle_write();
    idle_read();
  endtask

  // Reset: rst_n falls and rises between clock edges, and the release is logged at cycle 0
  task automatic pulse_reset(longint low_cycles);
    longint at_cycle;
    @(negedge clk);
    #300ps;
    at_cycle = cycle;
    rst_n = 1'b0;
    idle_outputs();
    resets++;
    $fwrite(log_file, "RESET 0000 %08h - %0d %0d\n", low_cycles, at_cycle, sample_of(at_cycle));
    repeat (low_cycles) @(negedge clk);
    #300ps;
    rst_n = 1'b1;
    while (cycle != 0) @(negedge clk);
    $fwrite(log_file, "RELEASE 0000 %08h - 0 0\n", abs_cycle);
    first_after_reset = 1'b1;
    releases++;
  endtask

  task automatic wait_release();
    wait (rst_n && releases == resets);
  endtask

  task automatic do_write(input logic [15:0] addr, input logic [31:0] data, input logic [3:0] strb,
                          output string resp, output longint resp_cycle);
    int     aw_delay;
    int     w_delay;
    int     b_delay;
    int     step;
    int     b_seen;
    longint aw_cycle;
    longint w_cycle;
    longint seen_resets;
    bit     first;
    first = first_after_reset;
    first_after_reset = 1'b0;
    aw_delay = (skew_enable && !first) ? int'(next_random(random_state) % 3) : 0;
    w_delay = (skew_enable && !first) ? int'(next_random(random_state) % 3) : 0;
    b_delay = skew_enable ? int'(next_random(random_state) % 3) : 0;
    aw_cycle = -1;
    w_cycle = -1;
    resp_cycle = -1;
    b_seen = -1;
    resp = "LOST";
    awaddr = addr;
    awprot = 3'd0;
    wdata = data;
    wstrb = strb;
    for (step = 0; step < ACCESS_LIMIT; step++) begin
      if (!rst_n) begin
        idle_write();
        return;
      end
      awvalid = aw_cycle < 0 && step >= aw_delay;
      wvalid  = w_cycle < 0 && step >= w_delay;
      bready  = b_delay == 0 || (b_seen >= 0 && b_seen >= b_delay);
      #(SETTLE);
      if (first && step == 0 && !(awready === 1'b1 && wready === 1'b1)) begin
        fail($sformatf(
             "write to %h in the first cycle after reset not accepted in cycle %0d", addr, cycle));
      end
      if (bvalid === 1'b1) begin
        if (b_seen < 0) begin
          b_seen = 0;
          resp_cycle = cycle;
          if (aw_cycle < 0 || w_cycle < 0 || cycle <= aw_cycle || cycle <= w_cycle) begin
            fail($sformatf("bvalid for %h before its address and data were accepted", addr));
          end else if (cycle - (aw_cycle > w_cycle ? aw_cycle : w_cycle) > response_bound) begin
            fail($sformatf(
                 "write response to %h after %0d cycles",
                 addr,
                 cycle - (aw_cycle > w_cycle ? aw_cycle : w_cycle)
                 ));
          end
        end
        if (bready) begin
          resp = resp_name(bresp);
          seen_resets = resets;
          @(negedge clk);
          // A reset that falls before the handshake edge takes the response with it
          if (resets != seen_resets) resp = "LOST";
          idle_write();
          return;
        end
      end
      if (awvalid && awready === 1'b1) aw_cycle = cycle;
      if (wvalid && wready === 1'b1) w_cycle = cycle;
      @(negedge clk);
      if (b_seen >= 0) b_seen++;
    end
    fail($sformatf("write to %h not answered in %0d cycles", addr, ACCESS_LIMIT));
    resp = "TIMEOUT";
    idle_write();
  endtask

  task automatic do_read(input logic [15:0] addr, output string resp, output logic [31:0] data,
                         output longint resp_cycle);
    int     ar_delay;
    int     r_delay;
    int     step;
    int     r_seen;
    longint ar_cycle;
    longint seen_resets;
    bit     first;
    first = first_after_reset;
    first_after_reset = 1'b0;
    ar_delay = (skew_enable && !first) ? int'(next_random(random_state) % 3) : 0;
    r_delay = skew_enable ? int'(next_random(random_state) % 3) : 0;
    ar_cycle = -1;
    r_seen = -1;
    resp_cycle = -1;
    resp = "LOST";
    data = '0;
    araddr = addr;
    arprot = 3'd0;
    for (step = 0; step < ACCESS_LIMIT; step++) begin
      if (!rst_n) begin
        idle_read();
        return;
      end
      arvalid = ar_cycle < 0 && step >= ar_delay;
      rready  = r_delay == 0 || (r_seen >= 0 && r_seen >= r_delay);
      if (arvalid && step == ar_delay) request_cycle = cycle;
      #(SETTLE);
      if (first && step == 0 && arready !== 1'b1) begin
        fail($sformatf(
             "read of %h in the first cycle after reset not accepted in cycle %0d", addr, cycle));
      end
      if (rvalid === 1'b1) begin
        if (r_seen < 0) begin
          r_seen = 0;
          resp_cycle = cycle;
          if (ar_cycle < 0 || cycle <= ar_cycle) begin
            fail($sformatf("rvalid for %h before its address was accepted", addr));
          end else if (cycle - ar_cycle > response_bound) begin
            fail($sformatf("read response from %h after %0d cycles", addr, cycle - ar_cycle));
          end
        end
        if (rready) begin
          resp = resp_name(rresp);
          data = rdata;
          seen_resets = resets;
          @(negedge clk);
          if (resets != seen_resets) resp = "LOST";
          idle_read();
          return;
        end
      end
      if (arvalid && arready === 1'b1) ar_cycle = cycle;
      @(negedge clk);
      if (r_seen >= 0) r_seen++;
    end
    fail($sformatf("read of %h not answered in %0d cycles", addr, ACCESS_LIMIT));
    resp = "TIMEOUT";
    idle_read();
  endtask

  // Back-to-back writes cycling through (address, data) pairs, the data counting up per round
  task automatic write_stream(longint count, longint pairs[$]);
    string  resp;
    longint resp_cycle;
    for (longint index = 0; index < count && rst_n; index++) begin
      int pair = int'(index % (pairs.size() / 2));
      logic [15:0] addr = pairs[2*pair][15:0];
      logic [31:0] data = pairs[2*pair+1][31:0] + 32'(index / (pairs.size() / 2));
      do_write(addr, data, 4'hF, resp, resp_cycle);
      accesses++;
      log_access("W", addr, data, resp, resp_cycle, 4'hF);
      if (resp != "OKAY" && resp != "LOST") begin
        fail($sformatf("stream write %h <- %h answered %s", addr, data, resp));
      end
    end
    streaming = 1'b0;
  endtask

  task automatic run_line(string line, int line_number);
    string         tokens     [$];
    string         command;
    string         resp;
    longint        resp_cycle;
    logic   [15:0] addr;
    logic   [31:0] data;
    logic   [31:0] expected;
    logic   [31:0] mask;
    logic   [ 3:0] strb;
    split(line, tokens);
    if (tokens.size() == 0 || tokens[0][0] == "#") return;
    command = tokens[0];
    wait_release();
    if (streaming && command != "RL" && command != "STREAMEND" && command != "WAIT") begin
      $fatal(1, "host.txt line %0d: %s while a write stream runs", line_number, command);
    end
    case (command)
      "STREAM": begin
        // STREAM COUNT ADDR DATA [ADDR DATA ...] runs in the background until STREAMEND
        longint count;
        longint pairs[$];
        if (tokens.size() < 4 || tokens.size() % 2 != 0 || $sscanf(tokens[1], "%d", count) != 1) begin
          $fatal(1, "host.txt line %0d: %s", line_number, line);
        end
        for (int index = 2; index < tokens.size(); index++) pairs.push_back(parse_hex(tokens[index]));
        streaming = 1'b1;
        response_bound = TRAFFIC_BOUND;
        skew_enable = 1'b0;
        fork
          write_stream(count, pairs);
        join_none
      end
      "STREAMEND": begin
        wait (!streaming);
        response_bound = RESPONSE_BOUND;
        skew_enable = param_int("host_skew", 1) != 0;
      end
      "RL": begin
        // A read whose latency is measured from its request, less the cycles the specification
        // leaves out of the bound (a write half accepted, a response waiting for its ready)
        longint excluded_before;
        longint latency;
        longint bound;
        if (tokens.size() < 5 || $sscanf(tokens[4], "%d", bound) != 1) begin
          $fatal(1, "host.txt line %0d: %s", line_number, line);
        end
        addr = parse_hex(tokens[1]);
        expected = parse_hex(tokens[2]);
        mask = parse_hex(tokens[3]);
        excluded_before = excluded_cycles;
        do_read(addr, resp, data, resp_cycle);
        accesses++;
        log_access("R", addr, data, resp, resp_cycle, 4'hF);
        if (resp != "LOST") begin
          latency = resp_cycle - request_cycle - (excluded_cycles - excluded_before);
          if (latency > worst_read_latency) worst_read_latency = latency;
          $fwrite(latency_file, "%04h %0d %0d %0d\n", addr, latency, request_cycle, resp_cycle);
          $fflush(latency_file);
          if (latency > bound) begin
            fail($sformatf("host.txt line %0d: read of %h answered %0d cycles after its request, bound %0d",
                           line_number, addr, latency, bound));
          end
          if (resp != "OKAY" || (data & mask) !== (expected & mask)) begin
            fail($sformatf("host.txt line %0d: read %h gave %h %s, expected %h mask %h", line_number, addr,
                           data, resp, expected, mask));
          end
        end
      end
      "W", "WE", "WV": begin
        if (tokens.size() < 3) $fatal(1, "host.txt line %0d: %s", line_number, line);
        addr = parse_hex(tokens[1]);
        data = parse_hex(tokens[2]);
        strb = tokens.size() > 3 ? parse_hex(tokens[3]) : 4'hF;
        do_write(addr, data, strb, resp, resp_cycle);
        accesses++;
        // WV takes either answer and is logged as the write it turned out to be
        if (command == "WV") command = resp == "OKAY" ? "W" : "WE";
        log_access(command, addr, data, resp, resp_cycle, strb);
        if (resp != "LOST" && resp != "OKAY" && resp != "SLVERR") begin
          fail($sformatf(
               "host.txt line %0d: write %h <- %h answered %s", line_number, addr, data, resp));
        end else if (tokens[0] != "WV" && resp != "LOST" && resp != (command == "W" ? "OKAY" : "SLVERR")) begin
          fail($sformatf(
               "host.txt line %0d: write %h <- %h answered %s", line_number, addr, data, resp));
        end
      end
      "R", "RE", "RV": begin
        if (tokens.size() < (command == "R" ? 4 : 2)) begin
          $fatal(1, "host.txt line %0d: %s", line_number, line);
        end
        addr = parse_hex(tokens[1]);
        do_read(addr, resp, data, resp_cycle);
        accesses++;
        log_access(command, addr, data, resp, resp_cycle, 4'hF);
        if (resp != "LOST") begin
          if (command == "R") begin
            expected = parse_hex(tokens[2]);
            mask = parse_hex(tokens[3]);
            if (resp != "OKAY" || (data & mask) !== (expected & mask)) begin
              fail($sformatf(
                   "host.txt line %0d: read %h gave %h %s, expected %h mask %h",
                   line_number,
                   addr,
                   data,
                   resp,
                   expected,
                   mask
                   ));
            end
          end else if (command == "RE" && (resp != "SLVERR" || data !== 32'd0)) begin
            fail($sformatf(
                 "host.txt line %0d: read %h gave %h %s, expected 0 SLVERR",
                 line_number,
                 addr,
                 data,
                 resp
                 ));
          end
        end
      end
      "WR": begin
        // A write and a read offered in the same cycle: the read is served after the write
        string         read_resp;
        longint        read_cycle;
        logic   [15:0] read_addr;
        logic   [31:0] read_data;
        if (tokens.size() < 6) $fatal(1, "host.txt line %0d: %s", line_number, line);
        addr = parse_hex(tokens[1]);
        data = parse_hex(tokens[2]);
        read_addr = parse_hex(tokens[3]);
        expected = parse_hex(tokens[4]);
        mask = parse_hex(tokens[5]);
        skew_enable = 1'b0;
        fork
          do_write(addr, data, 4'hF, resp, resp_cycle);
          do_read(read_addr, read_resp, read_data, read_cycle);
        join
        skew_enable = param_int("host_skew", 1) != 0;
        accesses += 2;
        log_access("W", addr, data, resp, resp_cycle, 4'hF);
        log_access("R", read_addr, read_data, read_resp, read_cycle, 4'hF);
        if (resp != "LOST" && read_resp != "LOST") begin
          if (resp != "OKAY" || read_resp != "OKAY" || (read_data & mask) !== (expected & mask)) begin
            fail($sformatf(
                 "host.txt line %0d: write %h %s, read %h gave %h %s, expected %h mask %h",
                 line_number,
                 addr,
                 resp,
                 read_addr,
                 read_data,
                 read_resp,
                 expected,
                 mask
                 ));
          end
          if (read_cycle < resp_cycle) begin
            fail($sformatf(
                 "host.txt line %0d: read answered in cycle %0d, write in cycle %0d",
                 line_number,
                 read_cycle,
                 resp_cycle
                 ));
          end
        end
      end
      "WAIT": begin
        longint target;
        if (tokens.size() < 2 || $sscanf(tokens[1], "%d", target) != 1) begin
          $fatal(1, "host.txt line %0d: %s", line_number, line);
        end
        while (!(rst_n && cycle >= 0 && cycle / 8 >= target)) @(negedge clk);
        first_after_reset = 1'b0;
      end
      "WAITIRQ": begin
        // Waits for an interrupt line, failing at the sample given. The line lags a
        // status clear by a cycle, so it is first sampled two cycles on.
        int     irq_line;
        longint limit;
        if (tokens.size() < 3 || $sscanf(tokens[1], "%d", irq_line) != 1
            || $sscanf(tokens[2], "%d", limit) != 1 || irq_line < 0 || irq_line > 3) begin
          $fatal(1, "host.txt line %0d: %s", line_number, line);
        end
        repeat (2) @(negedge clk);
        while (!(rst_n && cycle >= 0 && (irq[irq_line] === 1'b1 || cycle / 8 >= limit))) @(negedge clk);
        if (irq[irq_line] !== 1'b1) begin
          fail($sformatf("host.txt line %0d: irq[%0d] not asserted by sample %0d", line_number, irq_line,
                         limit));
        end
        first_after_reset = 1'b0;
      end
      "POLL": begin
        // Reads until the masked value matches, failing at the sample given. Every read
        // is logged as RP, which the model leaves alone, so the case judges the values.
        longint limit;
        bit     polling;
        if (tokens.size() < 5 || $sscanf(tokens[4], "%d", limit) != 1) begin
          $fatal(1, "host.txt line %0d: %s", line_number, line);
        end
        addr = parse_hex(tokens[1]);
        expected = parse_hex(tokens[2]);
        mask = parse_hex(tokens[3]);
        polling = 1'b1;
        while (polling) begin
          do_read(addr, resp, data, resp_cycle);
          accesses++;
          log_access("RP", addr, data, resp, resp_cycle, 4'hF);
          polling = 1'b0;
          if (resp == "OKAY" && (data & mask) !== (expected & mask)) begin
            if (cycle / 8 < limit) polling = 1'b1;
            else fail($sformatf("host.txt line %0d: %h never read %h mask %h by sample %0d",
                                line_number, addr, expected, mask, limit));
          end else if (resp != "OKAY" && resp != "LOST") begin
            fail($sformatf("host.txt line %0d: poll of %h answered %s", line_number, addr, resp));
          end
        end
      end
      "RESET": begin
        longint low_cycles;
        longint at_cycle;
        if (tokens.size() < 2 || $sscanf(tokens[1], "%d", low_cycles) != 1) begin
          $fatal(1, "host.txt line %0d: %s", line_number, line);
        end
        if (tokens.size() > 2) begin
          // Reset at a given cycle while the following accesses go on
          void'($sscanf(tokens[2], "%d", at_cycle));
          fork
            begin
              while (!(rst_n && cycle >= at_cycle - 1)) @(negedge clk);
              pulse_reset(low_cycles);
            end
          join_none
        end else begin
          pulse_reset(low_cycles);
          wait_release();
        end
      end
      default: $fatal(1, "host.txt line %0d: unknown command %s", line_number, command);
    endcase
  endtask

  initial begin
    int    host_file;
    string line;
    int    line_number;
    bit    ended;
    // Power-up. rst_n stays high for a few cycles, so that every reset synchronizer
    // output is high before rst_n falls and falls with it. Verilator applies an
    // asynchronous reset only on an edge, and an output that started low would leave
    // its flops random until the first clock edge. Nothing is defined before the
    // reset, so the checkers start when rst_n falls.
    $assertoff(0);
    rst_n = 1'b1;
    idle_outputs();
    awaddr = '0;
    awprot = '0;
    wdata = '0;
    wstrb = '0;
    araddr = '0;
    arprot = '0;
    errors = 0;
    done = 1'b0;
    response_bound = RESPONSE_BOUND;
    streaming = 1'b0;
    request_cycle = -1;
    excluded_cycles = 0;
    worst_read_latency = -1;
    accesses = 0;
    resets = 0;
    releases = 0;
    first_after_reset = 1'b0;
    repeat (POWER_UP_CYCLES) @(negedge clk);
    #300ps;
    rst_n = 1'b0;
    reset_applied = 1'b1;
    $asserton(0);
    random_state = seed_state(param_int("seed", 1), 5);
    skew_enable = param_int("host_skew", 1) != 0;
    log_file = $fopen(case_path("host_log.txt"), "w");
    latency_file = $fopen(case_path("read_latency.txt"), "w");
    host_file = $fopen(case_path("host.txt"), "r");
    if (host_file == 0) $fatal(1, "cannot open host.txt");

    repeat (int'(param_int("reset_cycles", 16))) @(negedge clk);
    #300ps;
    rst_n = 1'b1;
    while (cycle != 0) @(negedge clk);
    first_after_reset = param_int("first_access_check", 1) != 0;

    line_number = 0;
    ended = 1'b0;
    while (!ended && $fgets(
        line, host_file
    ) > 0) begin
      string tokens[$];
      line_number++;
      split(line, tokens);
      if (tokens.size() > 0 && tokens[0] == "END") begin
        ended = 1'b1;
      end else begin
        run_line(line, line_number);
      end
    end
    if (!ended) fail("host.txt has no END");
    if (streaming) fail("host.txt ends while a write stream runs");
    wait_release();
    if (worst_read_latency >= 0) $display("FIGURE worst read latency %0d cycles", worst_read_latency);
    $fclose(host_file);
    $fflush(log_file);
    done = 1'b1;
  end

  // Slave protocol: quiet in reset, responses held until taken, none unasked
  logic        b_waiting;
  logic        r_waiting;
  logic [ 1:0] b_held;
  logic [ 1:0] r_held;
  logic [31:0] r_held_data;
  int          writes_open;
  int          reads_open;
  int          aw_count;
  int          w_count;

  initial begin
    b_waiting = 1'b0;
    r_waiting = 1'b0;
    writes_open = 0;
    reads_open = 0;
    aw_count = 0;
    w_count = 0;
  end

  always @(negedge clk) begin
    #(SETTLE / 2);
    if (!rst_n || cycle < 0) begin
      if (reset_applied && {awready, wready, arready, bvalid, rvalid} !== 5'b0) begin
        fail($sformatf(
             "awready %b wready %b arready %b bvalid %b rvalid %b in reset",
             awready,
             wready,
             arready,
             bvalid,
             rvalid
             ));
      end
      b_waiting = 1'b0;
      r_waiting = 1'b0;
      writes_open = 0;
      reads_open = 0;
      aw_count = 0;
      w_count = 0;
    end else begin
      #(SETTLE);
      if ($isunknown({awready, wready, arready, bvalid, rvalid})) begin
        fail("unknown ready or valid on the slave");
      end
      if (b_waiting && (bvalid !== 1'b1 || bresp !== b_held)) begin
        fail("bvalid dropped or bresp changed before bready");
      end
      if (r_waiting && (rvalid !== 1'b1 || rresp !== r_held || rdata !== r_held_data)) begin
        fail("rvalid dropped or read data changed before rready");
      end
      if (bvalid === 1'b1 && writes_open == 0) fail("bvalid with no write open");
      if (rvalid === 1'b1 && reads_open == 0) fail("rvalid with no read open");
      b_waiting = bvalid === 1'b1 && bready !== 1'b1;
      r_waiting = rvalid === 1'b1 && rready !== 1'b1;
      b_held = bresp;
      r_held = rresp;
      r_held_data = rdata;

      // Count what the coming edge completes
      if ((aw_count > 0) != (w_count > 0) || (bvalid === 1'b1 && !bready)
          || (rvalid === 1'b1 && !rready)) begin
        excluded_cycles++;
      end
      if (awvalid && awready === 1'b1) aw_count++;
      if (wvalid && wready === 1'b1) w_count++;
      while (aw_count > 0 && w_count > 0) begin
        aw_count--;
        w_count--;
        writes_open++;
      end
      if (arvalid && arready === 1'b1) reads_open++;
      if (bvalid === 1'b1 && bready) writes_open--;
      if (rvalid === 1'b1 && rready) reads_open--;
    end
  end

endmodule
