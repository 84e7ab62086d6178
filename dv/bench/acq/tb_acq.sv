// Acquisition engine bench: plays conditioned samples on the sample grid, runs
// a register script on the unit bus, answers the memory-code and handoff ports
// and logs every answer, record and handoff request for run_acq.py to check.
module tb_acq;

  `include "jnd_defs.vh"

`ifndef ACQ_LOG2N_MAX
  `define ACQ_LOG2N_MAX 12
`endif
`ifndef TB_NUM_INPUTS
  `define TB_NUM_INPUTS 6
`endif

  localparam int LOG2N_MAX = `ACQ_LOG2N_MAX;
  localparam int NUM_INPUTS = `TB_NUM_INPUTS;
  localparam int MC_DEPTH = MCODE_DEPTH;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  longint max_cycles;
  int errors = 0;
  int log_fd;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) begin
      $fatal(1, "watchdog: the script did not end within %0d cycles", max_cycles);
    end
  end

  // Sample grid: tick every eight cycles, count from 0 after reset
  logic        tb_tick;
  logic [63:0] tb_sample_count;
  logic [ 2:0] phase;
  logic [MAX_INPUTS*CS_W-1:0] cond_i;
  logic [MAX_INPUTS*CS_W-1:0] cond_q;
  logic [MAX_INPUTS-1:0] cond_blank;
  int          sample_fd;
  bit          samples_done = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase           <= 3'd0;
      tb_sample_count <= 64'd0;
    end else begin
      phase <= phase + 3'd1;
      if (phase == 3'd7) begin
        tb_sample_count <= tb_sample_count + 64'd1;
      end
    end
  end

  assign tb_tick = rst_n && (phase == 3'd0);

  // A new sample for every count, read from the file, and zeros once it ends.
  // Line j of the file is the sample whose count is j less the line at the
  // last reset release, which the log gives.
  int sample_line = 0;

  task automatic next_sample();
    logic [13*MAX_INPUTS-1:0] packed_sample;
    if (!samples_done && $fscanf(sample_fd, "%h\n", packed_sample) == 1) begin
      sample_line++;
      for (int input_index = 0; input_index < MAX_INPUTS; input_index++) begin
        cond_i[6*input_index+:6] = packed_sample[13*input_index+:6];
        cond_q[6*input_index+:6] = packed_sample[13*input_index+6+:6];
        cond_blank[input_index]  = packed_sample[13*input_index+12];
      end
    end else begin
      samples_done = 1'b1;
      cond_i       = '0;
      cond_q       = '0;
      cond_blank   = '0;
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && phase == 3'd7) begin
      #0.2;
      next_sample();
    end
  end

  // Unit register bus
  logic         unit_req_valid = 1'b0;
  logic [  1:0] unit_req_sel = 2'd0;
  logic         unit_req_write = 1'b0;
  logic [  7:0] unit_req_addr = '0;
  logic [ 31:0] unit_req_wdata = '0;
  logic         acq_rsp_valid;
  logic         acq_rsp_err;
  logic [ 31:0] acq_rsp_rdata;

  // Handoff load port
  logic         acq_ho_valid;
  logic [  5:0] acq_ho_ch;
  logic [767:0] acq_ho_words;
  logic         host_ho_done = 1'b0;
  logic [  1:0] host_ho_result = 2'd0;
  int           ho_result_next = 0;
  int           ho_delay_next = 3;
  int           ho_count = 0;

  // Memory-code port
  logic         acq_mc_req_valid;
  logic [MCODE_ADDR_W-1:0] acq_mc_req_addr;
  logic [  4:0] acq_mc_req_tag;
  logic         acq_mc_req_ready;
  logic         acq_mc_rsp_valid;
  logic [ 63:0] acq_mc_rsp_data;
  logic         mc_host_write_event = 1'b0;
  logic [ 63:0] mc_image           [MC_DEPTH];
  int           mc_grant_percent = 60;
  int           mc_reads = 0;

  logic         acq_valid;
  logic [255:0] acq_data;
  int           records = 0;

  jnd_acq #(
      .NUM_INPUTS(NUM_INPUTS),
      .LOG2N_MAX (LOG2N_MAX)
  ) u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .tb_tick            (tb_tick),
      .tb_sample_count    (tb_sample_count),
      .cond_i             (cond_i),
      .cond_q             (cond_q),
      .cond_blank         (cond_blank),
      .unit_req_valid     (unit_req_valid),
      .unit_req_sel       (unit_req_sel),
      .unit_req_write     (unit_req_write),
      .unit_req_addr      (unit_req_addr),
      .unit_req_wdata     (unit_req_wdata),
      .acq_rsp_valid      (acq_rsp_valid),
      .acq_rsp_err        (acq_rsp_err),
      .acq_rsp_rdata      (acq_rsp_rdata),
      .acq_ho_valid       (acq_ho_valid),
      .acq_ho_ch          (acq_ho_ch),
      .acq_ho_words       (acq_ho_words),
      .host_ho_done       (host_ho_done),
      .host_ho_result     (host_ho_result),
      .acq_mc_req_valid   (acq_mc_req_valid),
      .acq_mc_req_addr    (acq_mc_req_addr),
      .acq_mc_req_tag     (acq_mc_req_tag),
      .acq_mc_req_ready   (acq_mc_req_ready),
      .acq_mc_rsp_valid   (acq_mc_rsp_valid),
      .acq_mc_rsp_data    (acq_mc_rsp_data),
      .mc_host_write_event(mc_host_write_event),
      .acq_valid          (acq_valid),
      .acq_data           (acq_data)
  );

  // Memory-code RAM model: random grants, the word three cycles after the
  // grant as the banked RAM answers
  localparam int MC_LATENCY = 3;
  logic                    mc_ready_q = 1'b0;
  logic [  MC_LATENCY-1:0] mc_rsp_pipe;
  logic [MCODE_ADDR_W-1:0] mc_addr_pipe [MC_LATENCY];

  always @(negedge clk) begin
    mc_ready_q <= rst_n && ($urandom_range(0, 99) < mc_grant_percent);
  end

  assign acq_mc_req_ready = mc_ready_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mc_rsp_pipe <= '0;
    end else begin
      mc_rsp_pipe     <= {mc_rsp_pipe[MC_LATENCY-2:0], acq_mc_req_valid && acq_mc_req_ready};
      mc_addr_pipe[0] <= acq_mc_req_addr;
      for (int stage = 1; stage < MC_LATENCY; stage++) begin
        mc_addr_pipe[stage] <= mc_addr_pipe[stage-1];
      end
      if (acq_mc_req_valid && acq_mc_req_ready) begin
        mc_reads++;
      end
    end
  end

  assign acq_mc_rsp_valid = mc_rsp_pipe[MC_LATENCY-1];
  assign acq_mc_rsp_data = mc_rsp_pipe[MC_LATENCY-1] ? mc_image[mc_addr_pipe[MC_LATENCY-1]] : 64'hx;

  // In reset every output toward the block is low and known, so no port
  // takes or offers a transfer while the unit is in reset
  always @(posedge clk) begin
    if (!rst_n && ($isunknown({acq_rsp_valid, acq_ho_valid, acq_mc_req_valid, acq_valid}) ||
                   {acq_rsp_valid, acq_ho_valid, acq_mc_req_valid, acq_valid} != 4'b0000)) begin
      errors++;
      $error("in reset: answer %b, handoff %b, fetch %b, record %b", acq_rsp_valid, acq_ho_valid,
             acq_mc_req_valid, acq_valid);
    end
  end

  // Records and handoff requests
  always @(posedge clk) begin
    if (rst_n && acq_valid) begin
      records++;
      $fdisplay(log_fd, "REC %0d %016h %016h %016h %016h", cycle, acq_data[63:0], acq_data[127:64],
                acq_data[191:128], acq_data[255:192]);
    end
  end

  // Pops of the request FIFO, with the sample count and phase of their cycle
  always @(posedge clk) begin
    if (rst_n && u_dut.ctl_fifo_pop) begin
      $fdisplay(log_fd, "POP %0d %0d %0d", cycle, tb_sample_count, phase);
    end
  end

  // Flushes that meet a pop of the request FIFO
  always @(posedge clk) begin
    if (rst_n && u_dut.regs_flush && u_dut.ctl_fifo_pop) begin
      $fdisplay(log_fd, "FLUSHPOP %0d", cycle);
    end
  end

  // Stage changes as ACQ_STATUS shows them, logged once a script asks, and the
  // rerun-to-handoff time of the last request that reached the handoff stage
  bit          log_stages = 1'b0;
  logic [ 2:0] stage_q = ACQ_STAGE_IDLE;
  longint      rerun_cycle = 0;
  longint      rerun_to_go = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      stage_q <= ACQ_STAGE_IDLE;
    end else if (u_dut.ctl_stage != stage_q) begin
      stage_q <= u_dut.ctl_stage;
      if (log_stages) begin
        $fdisplay(log_fd, "STAGE %0d %0d", cycle, u_dut.ctl_stage);
      end
      if (u_dut.ctl_stage == ACQ_STAGE_RERUN) begin
        rerun_cycle = cycle;
      end else if (u_dut.ctl_stage == ACQ_STAGE_HANDOFF && stage_q == ACQ_STAGE_RERUN) begin
        rerun_to_go = cycle - rerun_cycle;
      end
    end
  end

  logic ho_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      ho_seen <= 1'b0;
    end else if (acq_ho_valid && !ho_seen) begin
      ho_seen <= 1'b1;
      ho_count++;
      $fwrite(log_fd, "HO %0d %0d", cycle, acq_ho_ch);
      for (int word = 0; word < 24; word++) begin
        $fwrite(log_fd, " %08h", acq_ho_words[32*word+:32]);
      end
      $fwrite(log_fd, "\n");
      fork
        begin
          automatic int result = ho_result_next;
          repeat (ho_delay_next) @(posedge clk);
          #0.2;
          host_ho_done   = 1'b1;
          host_ho_result = 2'(result);
          @(posedge clk);
          #0.2;
          host_ho_done = 1'b0;
        end
      join_none
    end else if (!acq_ho_valid) begin
      ho_seen <= 1'b0;
    end
  end

  // Unit bus access: request for one cycle, then wait for the answer
  task automatic access(input bit write, input logic [7:0] address, input logic [31:0] data,
                        input bit log_it);
    int waited = 0;
    @(posedge clk);
    #0.2;
    unit_req_valid = 1'b1;
    unit_req_write = write;
    unit_req_addr  = address;
    unit_req_wdata = data;
    @(posedge clk);
    #0.2;
    unit_req_valid = 1'b0;
    while (!acq_rsp_valid && waited < 20) begin
      @(posedge clk);
      #0.1;
      waited++;
    end
    if (!acq_rsp_valid) begin
      errors++;
      $error("no answer to the access of %02h within 20 cycles", address);
    end else if (log_it) begin
      $fdisplay(log_fd, "%s %02h %08h %0d %0d %0d %0d", write ? "W" : "R", address,
                write ? data : acq_rsp_rdata, acq_rsp_err, cycle, tb_sample_count, waited + 1);
    end
  endtask

  // Script
  initial begin
    string script_path;
    string sample_path;
    string log_path;
    string mcode_path;
    string command;
    int script_fd;
    int count;
    logic [31:0] value_a;
    logic [31:0] value_b;
    logic [63:0] value_word;
    longint go_predicted;
    int go_lead;

    if (!$value$plusargs("ACQ_SCRIPT=%s", script_path)) $fatal(1, "give +ACQ_SCRIPT=FILE");
    if (!$value$plusargs("ACQ_SAMPLES=%s", sample_path)) $fatal(1, "give +ACQ_SAMPLES=FILE");
    if (!$value$plusargs("ACQ_MCODE=%s", mcode_path)) $fatal(1, "give +ACQ_MCODE=FILE");
    if (!$value$plusargs("ACQ_LOG=%s", log_path)) $fatal(1, "give +ACQ_LOG=FILE");
    if (!$value$plusargs("ACQ_MAX_CYCLES=%d", max_cycles)) $fatal(1, "give +ACQ_MAX_CYCLES=N");

    script_fd = $fopen(script_path, "r");
    sample_fd = $fopen(sample_path, "r");
    log_fd = $fopen(log_path, "w");
    if (script_fd == 0 || sample_fd == 0 || log_fd == 0) begin
      $fatal(1, "cannot open the script, sample file or log");
    end
    for (int word = 0; word < MC_DEPTH; word++) begin
      mc_image[word] = '0;
    end
    $readmemh(mcode_path, mc_image);

    rst_n = 1'b1;
    #0.5 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #0.3 rst_n = 1'b1;
    $fdisplay(log_fd, "RELEASE %0d %0d", cycle, sample_line);
    next_sample();

    while ($fscanf(script_fd, "%s", command) == 1) begin
      if (command == "W") begin
        count = $fscanf(script_fd, "%h %h", value_a, value_b);
        access(1'b1, value_a[7:0], value_b, 1'b1);
      end else if (command == "R") begin
        count = $fscanf(script_fd, "%h", value_a);
        access(1'b0, value_a[7:0], 32'd0, 1'b1);
      end else if (command == "WAIT") begin
        count = $fscanf(script_fd, "%d", value_a);
        repeat (value_a) @(posedge clk);
      end else if (command == "WAITREC") begin
        count = $fscanf(script_fd, "%d", value_a);
        while (records < value_a) @(posedge clk);
      end else if (command == "WAITSAMPLE") begin
        count = $fscanf(script_fd, "%d", value_a);
        while (tb_sample_count < value_a) @(posedge clk);
      end else if (command == "WAITSTAGE") begin
        count = $fscanf(script_fd, "%d", value_a);
        while (u_dut.ctl_stage != value_a[2:0]) @(posedge clk);
      end else if (command == "WAITHOSTATE") begin
        // Handoff sequence state, read after the edge, so that an abort can be aimed at one step
        count = $fscanf(script_fd, "%d", value_a);
        @(posedge clk);
        #0.1;
        while (u_dut.u_handoff.state != value_a[3:0]) begin
          @(posedge clk);
          #0.1;
        end
      end else if (command == "WAITPOP") begin
        // Returns in the cycle of the next pop, read after the edge as above
        @(posedge clk);
        #0.1;
        while (!u_dut.ctl_fifo_pop) begin
          @(posedge clk);
          #0.1;
        end
      end else if (command == "LOGSTAGES") begin
        log_stages = 1'b1;
      end else if (command == "WAITGO") begin
        // Returns the given number of cycles before the handoff stage of the
        // request in progress would start, read after the edge as WAITPOP. The
        // rerun of one request size takes the same time on every run, so the
        // start is predicted from the rerun entry and the last request that
        // reached the handoff stage, and the log shows where it really came.
        count = $fscanf(script_fd, "%d", go_lead);
        if (rerun_to_go == 0) $fatal(1, "WAITGO before any request reached the handoff stage");
        @(posedge clk);
        #0.1;
        if (u_dut.ctl_stage == ACQ_STAGE_RERUN) $fatal(1, "WAITGO called in the rerun stage");
        while (u_dut.ctl_stage != ACQ_STAGE_RERUN) begin
          @(posedge clk);
          #0.1;
        end
        go_predicted = cycle + rerun_to_go;
        while (cycle < go_predicted - go_lead) begin
          @(posedge clk);
          #0.1;
        end
      end else if (command == "WAITHO") begin
        count = $fscanf(script_fd, "%d", value_a);
        while (ho_count < value_a) @(posedge clk);
      end else if (command == "HO") begin
        count = $fscanf(script_fd, "%d %d", ho_result_next, ho_delay_next);
      end else if (command == "GRANT") begin
        count = $fscanf(script_fd, "%d", mc_grant_percent);
      end else if (command == "MCW") begin
        // A host write to the memory-code RAM: the word changes and the event pulses
        count = $fscanf(script_fd, "%h %h", value_a, value_word);
        @(posedge clk);
        #0.2;
        mc_image[value_a[MCODE_ADDR_W-1:0]] = value_word;
        mc_host_write_event = 1'b1;
        @(posedge clk);
        #0.2;
        mc_host_write_event = 1'b0;
        $fdisplay(log_fd, "MCW %0d %03h", cycle, value_a[MCODE_ADDR_W-1:0]);
      end else if (command == "RESET") begin
        count = $fscanf(script_fd, "%d", value_a);
        @(posedge clk);
        #0.3 rst_n = 1'b0;
        $fdisplay(log_fd, "RESET %0d", cycle);
        repeat (value_a) @(posedge clk);
        #0.3 rst_n = 1'b1;
        records = 0;
        $fdisplay(log_fd, "RELEASE %0d %0d", cycle, sample_line);
        next_sample();
      end else if (command == "END") begin
        break;
      end else begin
        $fatal(1, "unknown script command %s", command);
      end
    end

    repeat (20) @(posedge clk);
    $fdisplay(log_fd, "END %0d %0d %0d", cycle, mc_reads, ho_count);
    $fclose(log_fd);
    if (errors == 0) $display("TEST PASSED (bench checks; the log is judged by run_acq.py)");
    else $display("TEST FAILED: %0d bench errors", errors);
    $finish;
  end

endmodule
