// Stub models of the units around jnd_host, for the host register bench.
// Every stub answers as doc/design.rst gives the unit's side of its port.
module host_stubs #(
    parameter int NUM_ENGINES = 8
) (
    input logic clk,
    input logic rst_n,

    // Time base
    output logic [63:0] tb_sample_count,
    output logic [63:0] tb_cycle_count,
    output logic [63:0] tb_tmark_cycle,
    output logic [31:0] tb_tmark_count,
    output logic [63:0] tb_pps_next,
    input  logic [ 1:0] host_pps_next_wr,
    input  logic [31:0] host_pps_wdata,

    // Conditioning
    input  logic [ 19:0] host_hist_addr,
    output logic [ 11:0] cond_strobe_phase,
    output logic [  3:0] cond_strobe_seen,
    output logic [ 63:0] cond_miss_count,
    output logic [ 63:0] cond_double_count,
    output logic [ 95:0] cond_dc_i,
    output logic [ 95:0] cond_dc_q,
    output logic [127:0] cond_agc_sum_i,
    output logic [127:0] cond_agc_sum_q,
    output logic [127:0] cond_agc_seq,
    output logic [127:0] cond_hist_data,

    // Engines
    input  logic        ctx_wr_valid,
    input  logic [ 5:0] ctx_wr_ch,
    input  logic [ 4:0] ctx_wr_word,
    input  logic [31:0] ctx_wr_data,
    output logic        eng_ctx_wr_done,
    output logic        eng_ctx_wr_refused,
    input  logic        ctx_rd_valid,
    input  logic [ 5:0] ctx_rd_ch,
    input  logic [ 4:0] ctx_rd_word,
    output logic        eng_ctx_rd_done,
    output logic [31:0] eng_ctx_rd_data,
    input  logic        cmd_valid,
    input  logic [ 5:0] cmd_ch,
    input  logic [ 2:0] cmd_op,
    output logic        eng_cmd_done,
    output logic        eng_cmd_refused,

    // Code RAMs
    input  logic        host_mc_valid,
    input  logic        host_mc_write,
    input  logic [ 9:0] host_mc_addr,
    input  logic [63:0] host_mc_wdata,
    output logic        host_mc_ready,
    output logic        host_mc_rsp_valid,
    output logic [63:0] host_mc_rdata,
    input  logic        host_sc_valid,
    input  logic        host_sc_write,
    input  logic [ 6:0] host_sc_addr,
    input  logic [63:0] host_sc_wdata,
    output logic        host_sc_ready,
    output logic        host_sc_rsp_valid,
    output logic [63:0] host_sc_rdata,

    // Loop
    input  logic        prof_wr_valid,
    input  logic [ 6:0] prof_addr,
    input  logic [31:0] prof_wdata,
    output logic [31:0] prof_rdata,
    input  logic        dbg_rd_valid,
    input  logic [ 5:0] dbg_rd_ch,
    input  logic [ 7:0] dbg_rd_word,
    output logic        dbg_rd_done,
    output logic [31:0] dbg_rd_data
);

  // Knobs and records the bench reads
  int cmd_latency_max = 64;
  int ram_stall_pct = 50;
  int dbg_latency_max = 30;
  bit dbg_mute = 1'b0;
  bit refuse_wr[64];
  int cmd_count = 0;
  int ctx_wr_count = 0;
  int ctx_rd_count = 0;
  int prof_wr_count = 0;
  longint cmd_done_cycle;  // bench cycle count while eng_cmd_done is high
  longint cycle = 0;

  function automatic bit cmd_refusal(int index, int channel, int op);
    return ((index * 7 + channel * 3 + op) % 5) == 0;
  endfunction

  function automatic logic [31:0] status_word(int channel, int word);
    return {8'hC7, 2'(word), 6'(channel), 16'h5A00 + 16'(channel * 32 + word)};
  endfunction

  function automatic logic [31:0] debug_word(int channel, int word);
    return {8'hDB, 8'(word), 10'd0, 6'(channel)} ^ 32'h1357_0000;
  endfunction

  function automatic logic [31:0] hist_word(int unit, int bin);
    return 32'h4800_0000 + unit * 32'h0001_0000 + bin * 32'h101;
  endfunction

  always @(posedge clk) cycle <= cycle + 1;

  // Time base: counters run from reset, PPS_NEXT is written in halves
  logic [63:0] sample_base;
  logic [ 2:0] divider;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tb_cycle_count <= 64'd0;
      tb_sample_count <= sample_base;
      divider <= 3'd0;
      tb_pps_next <= 64'd0;
    end else begin
      tb_cycle_count <= tb_cycle_count + 64'd1;
      divider <= divider + 3'd1;
      if (divider == 3'd7) tb_sample_count <= tb_sample_count + 64'd1;
      if (host_pps_next_wr[0]) tb_pps_next[31:0] <= host_pps_wdata;
      if (host_pps_next_wr[1]) tb_pps_next[63:32] <= host_pps_wdata;
    end
  end

  initial begin
    sample_base = 64'h0000_0001_FFFF_FFF0;
    tb_tmark_cycle = 64'h0000_0123_8765_4321;
    tb_tmark_count = 32'd17;
    for (int ch = 0; ch < 64; ch++) refuse_wr[ch] = ($urandom_range(3) == 0);
  end

  // Conditioning status: fixed per input, and a histogram bin per address
  always_comb begin
    for (int unit = 0; unit < 4; unit++) begin
      cond_strobe_phase[3*unit+:3] = 3'(unit * 3 + 1);
      cond_strobe_seen[unit] = (unit != 2);
      cond_miss_count[16*unit+:16] = 16'h0100 + 16'(unit);
      cond_double_count[16*unit+:16] = 16'h0200 + 16'(unit);
      cond_dc_i[24*unit+:24] = (unit % 2 == 0) ? 24'hFF_FF80 - 24'(unit) : 24'h00_0040 + 24'(unit);
      cond_dc_q[24*unit+:24] = 24'h80_0000 + 24'(unit);
      cond_agc_sum_i[32*unit+:32] = 32'h1000_0000 + 32'(unit);
      cond_agc_sum_q[32*unit+:32] = 32'h2000_0000 + 32'(unit);
      cond_agc_seq[32*unit+:32] = 32'h3000_0000 + 32'(unit);
      cond_hist_data[32*unit+:32] = hist_word(unit, int'(host_hist_addr[5*unit+:5]));
    end
  end

  // Engines: shadows, status words, commands
  logic [31:0] shadow[64][24];
  int cmd_wait;
  bit cmd_busy;
  bit cmd_refuse_pending;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_ctx_wr_done <= 1'b0;
      eng_ctx_wr_refused <= 1'b0;
      eng_ctx_rd_done <= 1'b0;
      eng_ctx_rd_data <= 32'd0;
      eng_cmd_done <= 1'b0;
      eng_cmd_refused <= 1'b0;
      cmd_busy = 1'b0;
    end else begin
      eng_ctx_wr_done <= 1'b0;
      eng_ctx_wr_refused <= 1'b0;
      eng_ctx_rd_done <= 1'b0;
      eng_ctx_rd_data <= 32'd0;
      eng_cmd_done <= 1'b0;
      eng_cmd_refused <= 1'b0;
      if (ctx_wr_valid) begin
        ctx_wr_count++;
        eng_ctx_wr_done <= 1'b1;
        eng_ctx_wr_refused <= refuse_wr[ctx_wr_ch];
        if (!refuse_wr[ctx_wr_ch]) shadow[ctx_wr_ch][ctx_wr_word] = ctx_wr_data;
      end
      if (ctx_rd_valid) begin
        ctx_rd_count++;
        eng_ctx_rd_done <= 1'b1;
        eng_ctx_rd_data <= (ctx_rd_word < 24) ? shadow[ctx_rd_ch][ctx_rd_word] : status_word(
            ctx_rd_ch, ctx_rd_word
        );
      end
      if (cmd_valid) begin
        cmd_busy = 1'b1;
        cmd_wait = $urandom_range(cmd_latency_max - 1);
        cmd_refuse_pending = cmd_refusal(cmd_count, cmd_ch, cmd_op);
        cmd_count++;
      end else if (cmd_busy) begin
        if (cmd_wait == 0) begin
          eng_cmd_done <= 1'b1;
          eng_cmd_refused <= cmd_refuse_pending;
          cmd_done_cycle = cycle + 1;
          cmd_busy = 1'b0;
        end else begin
          cmd_wait--;
        end
      end
    end
  end

  // Code RAMs: a grant after a random wait, read data two cycles later
  logic [63:0] mcode[1024];
  logic [63:0] scode[128];
  logic [1:0] mc_pipe;
  logic [1:0] sc_pipe;
  logic [63:0] mc_data_pipe[2];
  logic [63:0] sc_data_pipe[2];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_mc_ready <= 1'b0;
      host_sc_ready <= 1'b0;
      mc_pipe <= 2'b00;
      sc_pipe <= 2'b00;
    end else begin
      host_mc_ready <= ($urandom_range(99) >= ram_stall_pct);
      host_sc_ready <= ($urandom_range(99) >= ram_stall_pct);
      mc_pipe <= {mc_pipe[0], 1'b0};
      sc_pipe <= {sc_pipe[0], 1'b0};
      mc_data_pipe[1] <= mc_data_pipe[0];
      sc_data_pipe[1] <= sc_data_pipe[0];
      if (host_mc_valid && host_mc_ready) begin
        if (host_mc_write) begin
          mcode[host_mc_addr] = host_mc_wdata;
        end else begin
          mc_pipe[0] <= 1'b1;
          mc_data_pipe[0] <= mcode[host_mc_addr];
        end
      end
      if (host_sc_valid && host_sc_ready) begin
        if (host_sc_write) begin
          scode[host_sc_addr] = host_sc_wdata;
        end else begin
          sc_pipe[0] <= 1'b1;
          sc_data_pipe[0] <= scode[host_sc_addr];
        end
      end
    end
  end

  assign host_mc_rsp_valid = mc_pipe[1];
  assign host_mc_rdata = mc_pipe[1] ? mc_data_pipe[1] : 64'd0;
  assign host_sc_rsp_valid = sc_pipe[1];
  assign host_sc_rdata = sc_pipe[1] ? sc_data_pipe[1] : 64'd0;

  // Loop: profiles read combinationally, debug reads after a wait
  logic [31:0] profile[128];
  int dbg_wait;
  bit dbg_busy;
  logic [5:0] dbg_ch_held;
  logic [7:0] dbg_word_held;

  assign prof_rdata = profile[prof_addr];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dbg_rd_done <= 1'b0;
      dbg_rd_data <= 32'd0;
      dbg_busy = 1'b0;
    end else begin
      dbg_rd_done <= 1'b0;
      dbg_rd_data <= 32'd0;
      if (prof_wr_valid) begin
        profile[prof_addr] = prof_wdata;
        prof_wr_count++;
      end
      if (dbg_rd_valid) begin
        dbg_busy = 1'b1;
        dbg_wait = $urandom_range(dbg_latency_max);
        dbg_ch_held = dbg_rd_ch;
        dbg_word_held = dbg_rd_word;
      end else if (dbg_busy && !dbg_mute) begin
        if (dbg_wait == 0) begin
          dbg_rd_done <= 1'b1;
          dbg_rd_data <= debug_word(dbg_ch_held, dbg_word_held);
          dbg_busy = 1'b0;
        end else begin
          dbg_wait--;
        end
      end
    end
  end

  initial begin
    for (int word = 0; word < 128; word++) profile[word] = 32'hC0DE_0000 + word;
  end

endmodule
