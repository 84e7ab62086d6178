// Correlator engine bench: plays a case directory written by engine_bench.py
module tb_engine;

  parameter int NUM_INPUTS = 6;

  `include "jnd_defs.vh"

  localparam int MAX_SAMPLES = 65536;
  localparam int MAX_EVENTS = 4096;
  localparam int MAX_UPDATES = 256;
  // The memory-code RAM answers three cycles after the grant, behind its bank
  // multiplexer
  localparam int RAM_LATENCY = 3;

  // Clock, reset and the sample grid
  // The sample grid starts with the first reset release and keeps running
  // through later engine resets, as the time base would in a unit reset.
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic grid_run = 1'b0;
  longint unsigned cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    if (grid_run) cycle <= cycle + 1;
  end

  wire [2:0] phase = cycle[2:0];
  wire tb_tick = grid_run && (phase == 3'd0);
  wire [SAMPLE_COUNT_W-1:0] tb_sample_count = cycle >> 3;

  // Case data
  logic [CS_W-1:0] sample_i[MAX_INPUTS][MAX_SAMPLES];
  logic [CS_W-1:0] sample_q[MAX_INPUTS][MAX_SAMPLES];
  logic sample_blank[MAX_INPUTS][MAX_SAMPLES];
  logic epoch_flag[MAX_SAMPLES];
  logic [SCODE_WORD_W-1:0] scode_ram[SCODE_DEPTH];
  logic [MCODE_WORD_W-1:0] mcode_ram[MCODE_DEPTH];
  int sample_total;
  int end_sample;

  // Host events: W write, C command, R read, H mailbox hold
  byte event_kind[MAX_EVENTS];
  int event_sample[MAX_EVENTS];
  int event_ch[MAX_EVENTS];
  int event_word[MAX_EVENTS];
  logic [31:0] event_data[MAX_EVENTS];
  int event_count;

  // Scripted loop updates, sent after the n-th pilot dump of a channel
  int upd_ch[MAX_UPDATES];
  int upd_nth[MAX_UPDATES];
  int upd_delay[MAX_UPDATES];
  logic [UP_W-1:0] upd_word[MAX_UPDATES];
  int upd_gen_delta[MAX_UPDATES];
  longint upd_send_at[MAX_UPDATES];
  bit upd_armed[MAX_UPDATES];
  int upd_count;
  int pilot_dumps[NUM_CHANNELS];

  // Taps are logged for the samples in [tap_first, tap_last)
  int tap_first = 0;
  int tap_last = 0;

  string case_dir;
  int log_fd;
  int errors = 0;

  // DUT. The slices of absent inputs are constant, blanked zeros, as the
  // front end drives them.
  wire [MAX_INPUTS*CS_W-1:0] cond_i;
  wire [MAX_INPUTS*CS_W-1:0] cond_q;
  wire [MAX_INPUTS-1:0] cond_blank;
  wire tb_epoch = epoch_flag[tb_sample_count];

  genvar input_index;
  generate
    for (input_index = 0; input_index < MAX_INPUTS; input_index++) begin : g_cond
      if (input_index < NUM_INPUTS) begin : g_present
        assign cond_i[CS_W*input_index+:CS_W] = sample_i[input_index][tb_sample_count];
        assign cond_q[CS_W*input_index+:CS_W] = sample_q[input_index][tb_sample_count];
        assign cond_blank[input_index] = sample_blank[input_index][tb_sample_count];
      end else begin : g_absent
        assign cond_i[CS_W*input_index+:CS_W] = '0;
        assign cond_q[CS_W*input_index+:CS_W] = '0;
        assign cond_blank[input_index] = 1'b1;
      end
    end
  endgenerate

  logic ctx_wr_valid = 1'b0;
  logic [CHANNEL_W-1:0] ctx_wr_ch = '0;
  logic [CTX_WORD_W-1:0] ctx_wr_word = '0;
  logic [31:0] ctx_wr_data = '0;
  wire eng_ctx_wr_done;
  wire eng_ctx_wr_refused;
  logic ctx_rd_valid = 1'b0;
  logic [CHANNEL_W-1:0] ctx_rd_ch = '0;
  logic [CTX_WORD_W-1:0] ctx_rd_word = '0;
  wire eng_ctx_rd_done;
  wire [31:0] eng_ctx_rd_data;
  logic cmd_valid = 1'b0;
  logic [CHANNEL_W-1:0] cmd_ch = '0;
  logic [CMD_W-1:0] cmd_op = '0;
  wire eng_cmd_done;
  wire eng_cmd_refused;
  wire [SLOTS_PER_ENGINE-1:0] eng_mbox_full;
  logic mbox_rd_valid = 1'b0;
  logic [SLOT_W-1:0] mbox_rd_slot = '0;
  wire [DR_W-1:0] eng_mbox_rd_data;
  logic upd_valid = 1'b0;
  logic [UP_W-1:0] upd_data = '0;
  logic cap_rd_valid = 1'b0;
  logic [SLOT_W-1:0] cap_rd_slot = '0;
  wire [MC_W-1:0] eng_cap_rd_data;
  wire eng_late;
  wire eng_stale;
  wire eng_sat;
  wire eng_mbox_overrun;
  wire eng_spacing;
  wire eng_tap_valid;
  wire [SLOT_W-1:0] eng_tap_slot;
  wire [TAP_W-1:0] eng_tap_data;
  wire mc_req_valid;
  wire [MCODE_ADDR_W-1:0] mc_req_addr;
  wire [4:0] mc_req_tag;
  wire sc_req_valid;
  wire [SCODE_ADDR_W-1:0] sc_req_addr;
  wire [4:0] sc_req_tag;
  logic mc_rsp_valid;
  logic [4:0] mc_rsp_tag;
  logic [MCODE_WORD_W-1:0] mc_rsp_data;
  logic sc_rsp_valid;
  logic [4:0] sc_rsp_tag;
  logic [SCODE_WORD_W-1:0] sc_rsp_data;

  jnd_corr_engine #(
      .ENGINE    (0),
      .NUM_INPUTS(NUM_INPUTS)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .tb_tick           (tb_tick),
      .tb_sample_count   (tb_sample_count),
      .tb_epoch          (tb_epoch),
      .cond_i            (cond_i),
      .cond_q            (cond_q),
      .cond_blank        (cond_blank),
      .ctx_wr_valid      (ctx_wr_valid),
      .ctx_wr_ch         (ctx_wr_ch),
      .ctx_wr_word       (ctx_wr_word),
      .ctx_wr_data       (ctx_wr_data),
      .eng_ctx_wr_done   (eng_ctx_wr_done),
      .eng_ctx_wr_refused(eng_ctx_wr_refused),
      .ctx_rd_valid      (ctx_rd_valid),
      .ctx_rd_ch         (ctx_rd_ch),
      .ctx_rd_word       (ctx_rd_word),
      .eng_ctx_rd_done   (eng_ctx_rd_done),
      .eng_ctx_rd_data   (eng_ctx_rd_data),
      .cmd_valid         (cmd_valid),
      .cmd_ch            (cmd_ch),
      .cmd_op            (cmd_op),
      .eng_cmd_done      (eng_cmd_done),
      .eng_cmd_refused   (eng_cmd_refused),
      .eng_mbox_full     (eng_mbox_full),
      .mbox_rd_valid     (mbox_rd_valid),
      .mbox_rd_slot      (mbox_rd_slot),
      .eng_mbox_rd_data  (eng_mbox_rd_data),
      .upd_valid         (upd_valid),
      .upd_data          (upd_data),
      .cap_rd_valid      (cap_rd_valid),
      .cap_rd_slot       (cap_rd_slot),
      .eng_cap_rd_data   (eng_cap_rd_data),
      .eng_late          (eng_late),
      .eng_stale         (eng_stale),
      .eng_sat           (eng_sat),
      .eng_mbox_overrun  (eng_mbox_overrun),
      .eng_spacing       (eng_spacing),
      .eng_tap_valid     (eng_tap_valid),
      .eng_tap_slot      (eng_tap_slot),
      .eng_tap_data      (eng_tap_data),
      .mc_req_valid      (mc_req_valid),
      .mc_req_addr       (mc_req_addr),
      .mc_req_tag        (mc_req_tag),
      .mc_req_ready      (1'b1),
      .mc_rsp_valid      (mc_rsp_valid),
      .mc_rsp_tag        (mc_rsp_tag),
      .mc_rsp_data       (mc_rsp_data),
      .sc_req_valid      (sc_req_valid),
      .sc_req_addr       (sc_req_addr),
      .sc_req_tag        (sc_req_tag),
      .sc_req_ready      (1'b1),
      .sc_rsp_valid      (sc_rsp_valid),
      .sc_rsp_tag        (sc_rsp_tag),
      .sc_rsp_data       (sc_rsp_data)
  );

  // Code RAMs: every request is granted at once and answered RAM_LATENCY cycles later
  logic [RAM_LATENCY-1:0] mc_pipe_valid = '0;
  logic [4:0] mc_pipe_tag[RAM_LATENCY];
  logic [MCODE_WORD_W-1:0] mc_pipe_data[RAM_LATENCY];
  logic [RAM_LATENCY-1:0] sc_pipe_valid = '0;
  logic [4:0] sc_pipe_tag[RAM_LATENCY];
  logic [SCODE_WORD_W-1:0] sc_pipe_data[RAM_LATENCY];

  always @(posedge clk) begin
    mc_pipe_valid   <= {mc_pipe_valid[RAM_LATENCY-2:0], mc_req_valid};
    mc_pipe_tag[0]  <= mc_req_tag;
    mc_pipe_data[0] <= mcode_ram[mc_req_addr];
    sc_pipe_valid   <= {sc_pipe_valid[RAM_LATENCY-2:0], sc_req_valid};
    sc_pipe_tag[0]  <= sc_req_tag;
    sc_pipe_data[0] <= scode_ram[sc_req_addr];
    for (int stage = 1; stage < RAM_LATENCY; stage++) begin
      mc_pipe_tag[stage]  <= mc_pipe_tag[stage-1];
      mc_pipe_data[stage] <= mc_pipe_data[stage-1];
      sc_pipe_tag[stage]  <= sc_pipe_tag[stage-1];
      sc_pipe_data[stage] <= sc_pipe_data[stage-1];
    end
  end

  assign mc_rsp_valid = mc_pipe_valid[RAM_LATENCY-1];
  assign mc_rsp_tag   = mc_pipe_tag[RAM_LATENCY-1];
  assign mc_rsp_data  = mc_pipe_data[RAM_LATENCY-1];
  assign sc_rsp_valid = sc_pipe_valid[RAM_LATENCY-1];
  assign sc_rsp_tag   = sc_pipe_tag[RAM_LATENCY-1];
  assign sc_rsp_data  = sc_pipe_data[RAM_LATENCY-1];

  // Case files
  task automatic load_case();
    int fd;
    int count;
    string kind;
    int values[3*MAX_INPUTS];
    logic [63:0] wide;
    logic [31:0] word;

    if (!$value$plusargs("ENGINE_CASE=%s", case_dir)) begin
      $fatal(1, "tb_engine: give the case directory as +ENGINE_CASE=DIR");
    end

    for (int n = 0; n < MAX_SAMPLES; n++) begin
      epoch_flag[n] = 1'b0;
      for (int k = 0; k < MAX_INPUTS; k++) begin
        sample_i[k][n] = '0;
        sample_q[k][n] = '0;
        sample_blank[k][n] = 1'b1;
      end
    end

    fd = $fopen({case_dir, "/samples.txt"}, "r");
    if (fd == 0) $fatal(1, "tb_engine: no samples.txt in %s", case_dir);
    sample_total = 0;
    while (!$feof(
        fd
    )) begin
      // One line per sample: I, Q and the blanked flag of each of the six inputs
      count = $fscanf(
          fd,
          "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d\n",
          values[0],
          values[1],
          values[2],
          values[3],
          values[4],
          values[5],
          values[6],
          values[7],
          values[8],
          values[9],
          values[10],
          values[11],
          values[12],
          values[13],
          values[14],
          values[15],
          values[16],
          values[17]
      );
      if (count != 3 * MAX_INPUTS) break;
      for (int k = 0; k < MAX_INPUTS; k++) begin
        sample_i[k][sample_total] = values[3*k][CS_W-1:0];
        sample_q[k][sample_total] = values[3*k+1][CS_W-1:0];
        sample_blank[k][sample_total] = (values[3*k+2] != 0);
      end
      sample_total++;
    end
    $fclose(fd);

    fd = $fopen({case_dir, "/scode.txt"}, "r");
    if (fd == 0) $fatal(1, "tb_engine: no scode.txt in %s", case_dir);
    for (int w = 0; w < SCODE_DEPTH; w++) begin
      if ($fscanf(fd, "%h\n", wide) != 1) $fatal(1, "tb_engine: scode.txt is short");
      scode_ram[w] = wide;
    end
    $fclose(fd);

    fd = $fopen({case_dir, "/mcode.txt"}, "r");
    if (fd == 0) $fatal(1, "tb_engine: no mcode.txt in %s", case_dir);
    for (int w = 0; w < MCODE_DEPTH; w++) begin
      if ($fscanf(fd, "%h\n", wide) != 1) $fatal(1, "tb_engine: mcode.txt is short");
      mcode_ram[w] = wide;
    end
    $fclose(fd);

    fd = $fopen({case_dir, "/script.txt"}, "r");
    if (fd == 0) $fatal(1, "tb_engine: no script.txt in %s", case_dir);
    event_count = 0;
    upd_count   = 0;
    end_sample  = -1;
    while (!$feof(
        fd
    )) begin
      if ($fscanf(fd, "%s", kind) != 1) break;
      case (kind)
        "W", "C", "R", "H", "X", "D": begin
          count = $fscanf(fd, "%d %d %d %h\n", values[0], values[1], values[2], word);
          if (count != 4) $fatal(1, "tb_engine: bad %s line", kind);
          event_kind[event_count] = byte'(kind.getc(0));
          event_sample[event_count] = values[0];
          event_ch[event_count] = values[1];
          event_word[event_count] = values[2];
          event_data[event_count] = word;
          event_count++;
        end
        "E": begin
          count = $fscanf(fd, "%d\n", values[0]);
          epoch_flag[values[0]] = 1'b1;
        end
        "T": begin
          count = $fscanf(fd, "%d %d\n", tap_first, tap_last);
          if (count != 2) $fatal(1, "tb_engine: bad T line");
        end
        "U": begin
          count = $fscanf(
              fd,
              "%d %d %d %d %h\n",
              values[0],
              values[1],
              values[2],
              values[3],
              upd_word[upd_count]
          );
          if (count != 5) $fatal(1, "tb_engine: bad U line");
          upd_ch[upd_count] = values[0];
          upd_nth[upd_count] = values[1];
          upd_delay[upd_count] = values[2];
          upd_gen_delta[upd_count] = values[3];
          upd_armed[upd_count] = 1'b0;
          upd_count++;
        end
        "END": begin
          count = $fscanf(fd, "%d\n", end_sample);
        end
        default: $fatal(1, "tb_engine: unknown script line %s", kind);
      endcase
    end
    $fclose(fd);
    if (end_sample < 0 || end_sample + 4 > sample_total) begin
      $fatal(1, "tb_engine: END %0d against %0d samples", end_sample, sample_total);
    end
  endtask

  // Host events, one at a time, never before their sample
  bit mbox_hold[SLOTS_PER_ENGINE];

  // Inputs change on the falling edge and outputs are sampled there too
  task automatic host_events();
    bit refused;
    bit just_reset = 1'b0;
    for (int e = 0; e < event_count; e++) begin
      // The access after a reset goes out in the first cycle after it ends
      if (!just_reset) @(negedge clk);
      just_reset = 1'b0;
      while (tb_sample_count < event_sample[e]) @(negedge clk);
      case (event_kind[e])
        "D": begin
          // Deposit an accumulator rail of a slot, between its write-back in
          // phase 0 and its next read in phase 3 + 4
          while (phase != 3'd3) @(negedge clk);
          u_dut.u_pipe.u_acc.eng_slot_acc[event_ch[e]%SLOTS_PER_ENGINE][ACC_W*event_word[e]+:ACC_W] = event_data[e];
          $fdisplay(log_fd, "DEPOSIT %0d %0d %h %0d", event_ch[e], event_word[e], event_data[e],
                    tb_sample_count);
        end
        "X": begin
          rst_n = 1'b0;
          $fdisplay(log_fd, "RESET %0d", tb_sample_count);
          repeat (event_word[e]) @(negedge clk);
          rst_n = 1'b1;
          just_reset = 1'b1;
        end
        "W": begin
          ctx_wr_valid = 1'b1;
          ctx_wr_ch = event_ch[e];
          ctx_wr_word = event_word[e];
          ctx_wr_data = event_data[e];
          @(negedge clk);
          ctx_wr_valid = 1'b0;
          while (!eng_ctx_wr_done) @(negedge clk);
          $fdisplay(log_fd, "WR %0d %0d %0d %0d", event_ch[e], event_word[e], eng_ctx_wr_refused,
                    tb_sample_count);
        end
        "R": begin
          ctx_rd_valid = 1'b1;
          ctx_rd_ch = event_ch[e];
          ctx_rd_word = event_word[e];
          @(negedge clk);
          ctx_rd_valid = 1'b0;
          while (!eng_ctx_rd_done) @(negedge clk);
          $fdisplay(log_fd, "RD %0d %0d %h %0d", event_ch[e], event_word[e], eng_ctx_rd_data,
                    tb_sample_count);
        end
        "H": begin
          mbox_hold[event_ch[e]%SLOTS_PER_ENGINE] = (event_data[e] != 0);
        end
        default: begin
          cmd_valid = 1'b1;
          cmd_ch = event_ch[e];
          cmd_op = event_word[e];
          @(negedge clk);
          cmd_valid = 1'b0;
          while (!eng_cmd_done) @(negedge clk);
          refused = eng_cmd_refused;
          // The write response follows one cycle after the engine's answer
          @(negedge clk);
          $fdisplay(log_fd, "CMD %0d %0d %0d %0d", event_ch[e], event_word[e], refused ? 1 : 0,
                    tb_sample_count);
        end
      endcase
    end
  endtask

  // Mailbox reader, update sender and capture reader. They work on the falling
  // edge, so the engine's outputs are stable and inputs settle before it samples.
  logic mbox_read_pending = 1'b0;
  logic [SLOT_W-1:0] mbox_read_slot;
  logic [DR_W-1:0] mbox_record;
  int mbox_channel;

  always @(negedge clk) begin
    mbox_rd_valid = 1'b0;
    if (mbox_read_pending) begin
      mbox_read_pending = 1'b0;
      mbox_record = eng_mbox_rd_data;
      mbox_channel = int'(mbox_record[DR_CHANNEL_LSB+:CHANNEL_W]);
      $fdisplay(log_fd, "DUMP %0d %h", mbox_channel, mbox_record);
      if (mbox_channel != mbox_read_slot) begin
        $error("tb_engine: mailbox %0d returned channel %0d", mbox_read_slot, mbox_channel);
        errors++;
      end
      if (mbox_record[DR_PILOT_DONE]) begin
        pilot_dumps[mbox_channel]++;
        for (int u = 0; u < upd_count; u++) begin
          if (upd_ch[u] == mbox_channel && upd_nth[u] == pilot_dumps[mbox_channel]) begin
            upd_armed[u] = 1'b1;
            upd_send_at[u] = mbox_record[DR_SAMPLE_LSB+:SAMPLE_COUNT_W] + upd_delay[u];
            upd_word[u][UP_GEN_LSB+:GEN_W] = mbox_record[DR_GEN_LSB+:GEN_W] + upd_gen_delta[u];
            upd_word[u][UP_CHANNEL_LSB+:CHANNEL_W] = mbox_channel;
            $fdisplay(log_fd, "UPDDUMP %0d %0d %0d", u, mbox_channel,
                      mbox_record[DR_SAMPLE_LSB+:SAMPLE_COUNT_W]);
          end
        end
      end
    end else if (rst_n) begin
      for (int slot = SLOTS_PER_ENGINE - 1; slot >= 0; slot--) begin
        if (eng_mbox_full[slot] && !mbox_hold[slot]) begin
          mbox_rd_valid = 1'b1;
          mbox_rd_slot  = slot;
        end
      end
      if (mbox_rd_valid) begin
        mbox_read_pending = 1'b1;
        mbox_read_slot = mbox_rd_slot;
      end
    end
  end

  // Updates arrive in phase 7, the latest point of a sample
  always @(negedge clk) begin
    upd_valid = 1'b0;
    if (grid_run && phase == 3'd7) begin
      for (int u = 0; u < upd_count; u++) begin
        if (upd_armed[u] && upd_send_at[u] <= tb_sample_count) begin
          upd_valid = 1'b1;
          upd_data = upd_word[u];
          upd_armed[u] = 1'b0;
          $fdisplay(log_fd, "UPD %0d %0d %h", u, tb_sample_count, upd_word[u]);
          break;
        end
      end
    end
  end

  // Captures are read two samples after the epoch sample
  logic cap_read_pending = 1'b0;
  logic [SLOT_W-1:0] cap_read_slot;
  longint cap_epoch;

  always @(negedge clk) begin
    if (cap_read_pending) begin
      $fdisplay(log_fd, "CAP %0d %0d %h", cap_read_slot, cap_epoch, eng_cap_rd_data);
    end
    cap_rd_valid = 1'b0;
    cap_read_pending = 1'b0;
    if (grid_run && tb_sample_count >= 2 && epoch_flag[tb_sample_count-2]) begin
      cap_rd_valid = 1'b1;
      cap_rd_slot = phase;
      cap_epoch = tb_sample_count - 2;
      cap_read_pending = 1'b1;
      cap_read_slot = phase;
    end
  end

  // Codeless taps: slot s of sample n comes in phase s of sample n + 1
  always @(negedge clk) begin
    if (eng_tap_valid) begin
      if (eng_tap_slot != phase) begin
        $error("tb_engine: tap of slot %0d in phase %0d", eng_tap_slot, phase);
        errors++;
      end
      if (tb_sample_count >= tap_first + 1 && tb_sample_count < tap_last + 1) begin
        $fdisplay(log_fd, "TAP %0d %0d %h", eng_tap_slot, tb_sample_count - 1, eng_tap_data);
      end
    end
  end

  // Dump spacing events, labelled with the dump that the engine posts with them
  always @(negedge clk) begin
    if (eng_spacing) begin
      if (!u_dut.eng_mbox_wr_valid || !u_dut.eng_mbox_wr_data[DR_PILOT_DONE]) begin
        $error("tb_engine: spacing event without a posted pilot dump");
        errors++;
      end
      $fdisplay(log_fd, "SPACING %0d %0d", u_dut.eng_mbox_wr_data[DR_CHANNEL_LSB+:CHANNEL_W],
                u_dut.eng_mbox_wr_data[DR_SAMPLE_LSB+:SAMPLE_COUNT_W]);
    end
  end

  // Event counters
  int late_count = 0;
  int stale_count = 0;
  int sat_count = 0;
  int overrun_count = 0;

  always @(negedge clk) begin
    if (eng_late) late_count++;
    if (eng_stale) stale_count++;
    if (eng_sat) sat_count++;
    if (eng_mbox_overrun) overrun_count++;
  end

  // Watchdog
  longint watchdog_limit;

  always @(posedge clk) begin
    if (grid_run && cycle > watchdog_limit) begin
      $fatal(1, "tb_engine: watchdog at cycle %0d", cycle);
    end
  end

  initial begin
    for (int c = 0; c < NUM_CHANNELS; c++) pilot_dumps[c] = 0;
    for (int s = 0; s < SLOTS_PER_ENGINE; s++) mbox_hold[s] = 1'b0;
    watchdog_limit = 64'd1 << 40;
    load_case();
    watchdog_limit = longint'(end_sample + 64) * 8;
    log_fd = $fopen({case_dir, "/log.txt"}, "w");
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    grid_run <= 1'b1;
    fork
      host_events();
    join_none
    while (tb_sample_count < end_sample) @(posedge clk);
    $fdisplay(log_fd, "COUNTS %0d %0d %0d %0d", late_count, stale_count, sat_count, overrun_count);
    $fdisplay(log_fd, "END %0d", tb_sample_count);
    $fclose(log_fd);
    if (errors != 0) $fatal(1, "tb_engine: %0d bench errors", errors);
    $display("SIM DONE %0d samples", end_sample);
    $finish;
  end

endmodule
