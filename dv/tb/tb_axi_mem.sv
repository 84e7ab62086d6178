// AXI4 write-only memory with latency, backpressure, error beats and its own protocol checks
module tb_axi_mem (
    input  logic          clk,
    input  logic          rst_n,
    input  longint        cycle,
    input  logic   [ 3:0] awid,
    input  logic   [31:0] awaddr,
    input  logic   [ 7:0] awlen,
    input  logic   [ 2:0] awsize,
    input  logic   [ 1:0] awburst,
    input  logic   [ 3:0] awcache,
    input  logic   [ 2:0] awprot,
    input  logic          awvalid,
    output logic          awready,
    input  logic   [63:0] wdata,
    input  logic   [ 7:0] wstrb,
    input  logic          wlast,
    input  logic          wvalid,
    output logic          wready,
    output logic   [ 3:0] bid,
    output logic   [ 1:0] bresp,
    output logic          bvalid,
    input  logic          bready,
    output int            errors,
    output longint        bursts_done
);

  timeunit 1ps; timeprecision 1ps;
  import tb_pkg::*;

  localparam int MAX_OUTSTANDING = 8;
  localparam int MAX_EARLY_BEATS = 64;

  typedef struct {
    longint addr;
    int     len;
    longint aw_cycle;
  } address_t;

  typedef struct {
    logic [63:0] data;
    logic        last;
    longint      index;
    longint      beat_cycle;
  } beat_t;

  typedef struct {
    longint      addr;
    int          len;
    logic [1:0]  resp;
    longint      aw_cycle;
    longint      last_cycle;
    longint      ready_cycle;
    logic [63:0] data[$];
  } burst_t;

  address_t           addresses       [$];
  beat_t              beats           [$];
  burst_t             responses       [$];
  int                 outstanding;
  longint             beat_count;
  longint             error_beats     [$];
  longint             decerr_addresses[$];
  int                 latency;
  int                 aw_stall;
  int                 w_stall;
  int                 b_stall;
  int unsigned        random_state;
  int                 writes_file;
  int                 times_file;
  logic               in_reset = 1'b0;

  // Sampled at the settle point of the previous cycle
  logic               aw_taken;
  logic               w_taken;
  logic               b_taken;
  logic               aw_waiting;
  logic               w_waiting;
  address_t           aw_sample;
  beat_t              w_sample;
  logic        [31:0] aw_held_addr;
  logic        [ 7:0] aw_held_len;
  logic        [63:0] w_held_data;
  logic               w_held_last;

  function automatic void fail(string message);
    errors++;
    $error("axi memory, cycle %0d: %s", cycle, message);
  endfunction

  initial begin
    awready = 1'b0;
    wready = 1'b0;
    bvalid = 1'b0;
    bresp = 2'b00;
    bid = 4'd0;
    errors = 0;
    bursts_done = 0;
    beat_count = 0;
    outstanding = 0;
    {aw_taken, w_taken, b_taken, aw_waiting, w_waiting} = '0;
    #1ps;
    latency  = int'(param_int("axi_latency", 20));
    aw_stall = int'(param_int("axi_aw_stall", 0));
    w_stall  = int'(param_int("axi_w_stall", 0));
    b_stall  = int'(param_int("axi_b_stall", 0));
    param_list("axi_error_at", error_beats);
    param_list("axi_decerr_addr", decerr_addresses);
    random_state = seed_state(param_int("seed", 1), 3);
    writes_file  = $fopen(case_path("axi_writes.txt"), "w");
    times_file   = $fopen(case_path("axi_times.txt"), "w");
  end

  function automatic bit error_beat(longint index);
    foreach (error_beats[k]) begin
      if (error_beats[k] == index) return 1'b1;
    end
    return 1'b0;
  endfunction

  // The first burst to cover each listed byte address is answered DECERR, so the rewrite passes
  function automatic bit decerr_burst(longint addr, int len);
    foreach (decerr_addresses[k]) begin
      if (decerr_addresses[k] >= addr && decerr_addresses[k] < addr + 8 * (len + 1)) begin
        decerr_addresses.delete(k);
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Pair addresses with their beats in order
  function automatic void match_bursts();
    while (addresses.size() > 0 && beats.size() >= addresses[0].len + 1) begin
      burst_t burst;
      burst.addr = addresses[0].addr;
      burst.len = addresses[0].len;
      burst.aw_cycle = addresses[0].aw_cycle;
      burst.resp = 2'b00;
      burst.data.delete();
      for (int beat = 0; beat <= addresses[0].len; beat++) begin
        beat_t next;
        next = beats.pop_front();
        if (next.last !== (beat == addresses[0].len)) begin
          fail($sformatf(
               "wlast %0b on beat %0d of a %0d-beat burst at %h",
               next.last,
               beat,
               addresses[0].len + 1,
               addresses[0].addr
               ));
        end
        if (error_beat(next.index)) burst.resp = 2'b10;
        burst.data.push_back(next.data);
        burst.last_cycle = next.beat_cycle;
      end
      if (decerr_burst(burst.addr, burst.len)) burst.resp = 2'b11;
      if (burst.aw_cycle > burst.last_cycle) burst.last_cycle = burst.aw_cycle;
      burst.ready_cycle = burst.last_cycle + latency;
      responses.push_back(burst);
      void'(addresses.pop_front());
    end
  endfunction

  function automatic void log_burst(burst_t burst);
    $fwrite(writes_file, "%08h %0d", burst.addr[31:0], burst.resp);
    foreach (burst.data[k]) $fwrite(writes_file, " %016h", burst.data[k]);
    $fwrite(writes_file, "\n");
    $fwrite(times_file, "%08h %0d %0d %0d %0d %0d\n", burst.addr[31:0], burst.len, burst.resp,
            burst.aw_cycle, burst.last_cycle, cycle - 1);
    $fflush(writes_file);
    $fflush(times_file);
  endfunction

  always @(negedge clk) begin
    if (!rst_n || !reset_applied) begin
      // A reset drops everything in flight without a response
      if (addresses.size() + beats.size() + responses.size() > 0) begin
        $fwrite(times_file, "# reset drops %0d addresses, %0d beats, %0d responses\n",
                addresses.size(), beats.size(), responses.size());
      end
      addresses.delete();
      beats.delete();
      responses.delete();
      outstanding = 0;
      {aw_taken, w_taken, b_taken, aw_waiting, w_waiting} = '0;
      awready <= 1'b0;
      wready  <= 1'b0;
      bvalid  <= 1'b0;
      if (!in_reset && times_file != 0) $fwrite(times_file, "# reset\n");
      in_reset = 1'b1;
      #(SETTLE);
      if (reset_applied && (awvalid !== 1'b0 || wvalid !== 1'b0)) begin
        fail($sformatf("awvalid %b wvalid %b in reset", awvalid, wvalid));
      end
    end else begin
      in_reset = 1'b0;

      // Transfers that completed on the rising edge just passed
      if (aw_taken) begin
        addresses.push_back(aw_sample);
        outstanding++;
      end
      if (w_taken) begin
        beats.push_back(w_sample);
        beat_count++;
      end
      if (b_taken) begin
        burst_t done;
        done = responses.pop_front();
        log_burst(done);
        outstanding--;
        bursts_done++;
      end
      match_bursts();

      // Outputs for this cycle
      if (cycle >= 0) begin
        awready <= outstanding < MAX_OUTSTANDING && !chance(random_state, aw_stall);
        wready  <= beats.size() < MAX_EARLY_BEATS && !chance(random_state, w_stall);
        if (bvalid && !b_taken) begin
          bvalid <= 1'b1;
        end else if (responses.size() > 0 && cycle >= responses[0].ready_cycle && !chance(
                random_state, b_stall
            )) begin
          bvalid <= 1'b1;
          bresp  <= responses[0].resp;
        end else begin
          bvalid <= 1'b0;
        end
      end else begin
        awready <= 1'b0;
        wready  <= 1'b0;
        bvalid  <= 1'b0;
      end

      #(SETTLE);
      check_and_sample();
    end
  end

  task automatic check_and_sample();
    logic [12:0] end_offset;
    if (!rst_n) return;
    if (cycle < 0) begin
      if (awvalid !== 1'b0 || wvalid !== 1'b0) begin
        fail($sformatf("awvalid %b wvalid %b before reset release", awvalid, wvalid));
      end
      {aw_taken, w_taken, b_taken, aw_waiting, w_waiting} = '0;
      return;
    end
    if ($isunknown({awvalid, wvalid, bready})) begin
      fail($sformatf("unknown handshake awvalid %b wvalid %b bready %b", awvalid, wvalid, bready));
    end

    // Address channel
    if (aw_waiting && (awvalid !== 1'b1 || awaddr !== aw_held_addr || awlen !== aw_held_len)) begin
      fail("write address dropped or changed before awready");
    end
    if (awvalid === 1'b1) begin
      if ($isunknown({awid, awaddr, awlen, awsize, awburst, awcache, awprot})) begin
        fail("unknown write address fields");
      end
      if (awid !== 4'd0) fail($sformatf("awid %0d", awid));
      if (awsize !== 3'd3) fail($sformatf("awsize %0d", awsize));
      if (awburst !== 2'b01) fail($sformatf("awburst %0d", awburst));
      if (awcache !== 4'b0011) fail($sformatf("awcache %b", awcache));
      if (awprot !== 3'b000) fail($sformatf("awprot %b", awprot));
      if (awlen > 8'd15) fail($sformatf("awlen %0d over 16 beats", awlen));
      if (awaddr[2:0] !== 3'd0) fail($sformatf("awaddr %h not 8-byte aligned", awaddr));
      end_offset = {1'b0, awaddr[11:0]} + ({5'd0, awlen} + 13'd1) * 13'd8;
      if (end_offset > 13'd4096)
        fail($sformatf("burst at %h of %0d beats crosses 4 KB", awaddr, awlen + 1));
    end
    aw_taken = awvalid === 1'b1 && awready === 1'b1;
    aw_waiting = awvalid === 1'b1 && awready !== 1'b1;
    aw_held_addr = awaddr;
    aw_held_len = awlen;
    aw_sample.addr = awaddr;
    aw_sample.len = awlen;
    aw_sample.aw_cycle = cycle;

    // Data channel
    if (w_waiting && (wvalid !== 1'b1 || wdata !== w_held_data || wlast !== w_held_last)) begin
      fail("write beat dropped or changed before wready");
    end
    if (wvalid === 1'b1) begin
      if ($isunknown({wlast, wstrb})) fail("unknown wlast or wstrb");
      if (wstrb !== 8'hFF) fail($sformatf("wstrb %h", wstrb));
      if ($isunknown(wdata)) fail("unknown write data");
    end
    w_taken = wvalid === 1'b1 && wready === 1'b1;
    w_waiting = wvalid === 1'b1 && wready !== 1'b1;
    w_held_data = wdata;
    w_held_last = wlast;
    w_sample.data = wdata;
    w_sample.last = wlast;
    w_sample.index = beat_count;
    w_sample.beat_cycle = cycle;

    // Response channel
    b_taken = bvalid === 1'b1 && bready === 1'b1;
  endtask

  final begin
    if (addresses.size() + beats.size() + responses.size() > 0) begin
      $display(
          "axi memory at the end: %0d addresses without data, %0d beats without address, %0d responses not taken",
          addresses.size(), beats.size(), responses.size());
    end
    if (writes_file != 0) $fclose(writes_file);
    if (times_file != 0) $fclose(times_file);
  end

endmodule
