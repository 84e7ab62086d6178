// Stub models of the units around jnd_host, for the host register bench.
// Every stub answers as doc/design.rst gives the unit's side of its port.
package host_bench_pkg;
  // Widths and fields shared with the design
  `include "jnd_defs.vh"
  `include "jnd_regs.vh"

  // One operation on the context port
  typedef struct {
    longint cycle;
    int kind;  // 0 shadow write, 1 read, 2 command
    int ch;
    int word;
    logic [31:0] data;
  } port_op_t;
endpackage

module host_stubs
  import host_bench_pkg::*;
#(
    parameter int NUM_INPUTS  = 6,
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
    input  logic [   MAX_INPUTS*HIST_ADDR_W-1:0] host_hist_addr,
    output logic [          STROBE_PHASES_W-1:0] cond_strobe_phase,
    output logic [               MAX_INPUTS-1:0] cond_strobe_seen,
    output logic [MAX_INPUTS*STROBE_COUNT_W-1:0] cond_miss_count,
    output logic [MAX_INPUTS*STROBE_COUNT_W-1:0] cond_double_count,
    output logic [      MAX_INPUTS*DC_ACC_W-1:0] cond_dc_i,
    output logic [      MAX_INPUTS*DC_ACC_W-1:0] cond_dc_q,
    output logic [     MAX_INPUTS*AGC_SUM_W-1:0] cond_agc_sum_i,
    output logic [     MAX_INPUTS*AGC_SUM_W-1:0] cond_agc_sum_q,
    output logic [   MAX_INPUTS*AXIL_DATA_W-1:0] cond_agc_seq,
    output logic [  MAX_INPUTS*HIST_COUNT_W-1:0] cond_hist_data,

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
    input  logic                    host_mc_valid,
    input  logic                    host_mc_write,
    input  logic [MCODE_ADDR_W-1:0] host_mc_addr,
    input  logic [            63:0] host_mc_wdata,
    output logic                    host_mc_ready,
    output logic                    host_mc_rsp_valid,
    output logic [            63:0] host_mc_rdata,
    input  logic                    host_sc_valid,
    input  logic                    host_sc_write,
    input  logic [             6:0] host_sc_addr,
    input  logic [            63:0] host_sc_wdata,
    output logic                    host_sc_ready,
    output logic                    host_sc_rsp_valid,
    output logic [            63:0] host_sc_rdata,

    // Loop
    input  logic        prof_wr_valid,
    input  logic [ 6:0] prof_addr,
    input  logic [31:0] prof_wdata,
    output logic [31:0] prof_rdata,
    input  logic        dbg_rd_valid,
    input  logic [ 5:0] dbg_rd_ch,
    input  logic [ 7:0] dbg_rd_word,
    output logic        dbg_rd_done,
    output logic [31:0] dbg_rd_data,

    // Unit register bus
    input  logic        unit_req_valid,
    input  logic [ 1:0] unit_req_sel,
    input  logic        unit_req_write,
    input  logic [ 7:0] unit_req_addr,
    input  logic [31:0] unit_req_wdata,
    output logic        unit_rsp_valid,
    output logic        unit_rsp_err,
    output logic [31:0] unit_rsp_rdata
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

  // Conditioning status: fixed per input, and a histogram bin per address.
  // Absent inputs carry status too, unlike the front end, which ties their
  // slices to 0, so that a read of an unmapped block that passed one on would
  // show.
  always_comb begin
    for (int unit = 0; unit < MAX_INPUTS; unit++) begin
      cond_strobe_phase[SAMPLE_PHASE_W*unit+:SAMPLE_PHASE_W] = SAMPLE_PHASE_W'(unit * 3 + 1);
      cond_strobe_seen[unit] = (unit != 2);
      cond_miss_count[STROBE_COUNT_W*unit+:STROBE_COUNT_W] = 16'h0100 + 16'(unit);
      cond_double_count[STROBE_COUNT_W*unit+:STROBE_COUNT_W] = 16'h0200 + 16'(unit);
      cond_dc_i[DC_ACC_W*unit+:DC_ACC_W] = (unit % 2 == 0) ? 24'hFF_FF80 - 24'(unit) :
          24'h00_0040 + 24'(unit);
      cond_dc_q[DC_ACC_W*unit+:DC_ACC_W] = 24'h80_0000 + 24'(unit);
      cond_agc_sum_i[AGC_SUM_W*unit+:AGC_SUM_W] = 32'h1000_0000 + 32'(unit);
      cond_agc_sum_q[AGC_SUM_W*unit+:AGC_SUM_W] = 32'h2000_0000 + 32'(unit);
      cond_agc_seq[AXIL_DATA_W*unit+:AXIL_DATA_W] = 32'h3000_0000 + 32'(unit);
      cond_hist_data[HIST_COUNT_W*unit+:HIST_COUNT_W] =
          hist_word(unit, int'(host_hist_addr[HIST_ADDR_W*unit+:HIST_ADDR_W]));
    end
  end

  // Engines: shadows, status words, commands. With state_model set, the
  // engines keep each channel's state as the interface specification gives it:
  // word 28 reads it, START needs idle, STOP armed or active, COMMIT and
  // RESTART active and a shadow CFG that names a present input, and shadow
  // writes are refused with a commit or restart pending. refuse_start stands
  // for a start inside the lead.
  logic [31:0] shadow[64][24];
  int cmd_wait;
  bit cmd_busy;
  bit cmd_refuse_pending;
  bit state_model = 1'b0;
  int ch_state[64];
  bit ch_commit[64];
  bit ch_restart[64];
  logic [7:0] ch_gen[64];
  bit refuse_start[64];
  logic [5:0] cmd_ch_held;
  logic [2:0] cmd_op_held;

  // Every operation on the context port, in order
  port_op_t port_log[$];

  function automatic logic [31:0] state_word(int channel);
    return {
      16'd0,
      ch_gen[channel],
      3'd0,
      1'b0,
      ch_restart[channel],
      ch_commit[channel],
      2'(ch_state[channel])
    };
  endfunction

  // Input that a shadow CFG names, three bits split over two fields
  function automatic int cfg_input(logic [31:0] cfg);
    return int'({cfg[CFG_INPUT_HI], cfg[CFG_INPUT_LSB+:2]});
  endfunction

  function automatic bit model_refusal(int channel, int op);
    bit absent_input = cfg_input(shadow[channel][CTX_CFG]) >= NUM_INPUTS;
    case (op)
      1: return ch_state[channel] != 0 || refuse_start[channel] || absent_input;
      2: return ch_state[channel] == 0;
      3, 4: return ch_state[channel] != 2 || absent_input;
      default: return 1'b1;
    endcase
  endfunction

  task automatic model_apply(int channel, int op);
    case (op)
      1: begin
        ch_state[channel] = 1;
        ch_gen[channel]++;
      end
      2: begin
        ch_state[channel]   = 0;
        ch_commit[channel]  = 1'b0;
        ch_restart[channel] = 1'b0;
      end
      3: ch_commit[channel] = 1'b1;
      4: ch_restart[channel] = 1'b1;
      default: ;
    endcase
  endtask

  function automatic bit write_refused(int channel);
    if (state_model) return ch_commit[channel] || ch_restart[channel];
    return refuse_wr[channel];
  endfunction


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
      // The host keeps one operation on the port at a time
      if ((ctx_wr_valid || ctx_rd_valid || cmd_valid) && cmd_busy) begin
        $error("host_stubs: context port request while a command is in progress");
      end
      if ($countones({ctx_wr_valid, ctx_rd_valid, cmd_valid}) > 1) begin
        $error("host_stubs: two context port requests in one cycle");
      end
      if (ctx_wr_valid) begin
        ctx_wr_count++;
        port_log.push_back('{cycle, 0, int'(ctx_wr_ch), int'(ctx_wr_word), ctx_wr_data});
        eng_ctx_wr_done <= 1'b1;
        eng_ctx_wr_refused <= write_refused(ctx_wr_ch);
        if (!write_refused(ctx_wr_ch)) shadow[ctx_wr_ch][ctx_wr_word] = ctx_wr_data;
      end
      if (ctx_rd_valid) begin
        ctx_rd_count++;
        port_log.push_back('{cycle, 1, int'(ctx_rd_ch), int'(ctx_rd_word), 32'd0});
        eng_ctx_rd_done <= 1'b1;
        if (ctx_rd_word < 24) begin
          eng_ctx_rd_data <= shadow[ctx_rd_ch][ctx_rd_word];
        end else if (state_model && ctx_rd_word == 28) begin
          eng_ctx_rd_data <= state_word(ctx_rd_ch);
        end else begin
          eng_ctx_rd_data <= status_word(ctx_rd_ch, ctx_rd_word);
        end
      end
      if (cmd_valid) begin
        port_log.push_back('{cycle, 2, int'(cmd_ch), int'(cmd_op), 32'd0});
        cmd_busy = 1'b1;
        cmd_wait = $urandom_range(cmd_latency_max - 1);
        cmd_refuse_pending = cmd_refusal(cmd_count, cmd_ch, cmd_op);
        cmd_ch_held = cmd_ch;
        cmd_op_held = cmd_op;
        cmd_count++;
      end else if (cmd_busy) begin
        if (cmd_wait == 0) begin
          // The state model decides on the state in force when it answers
          if (state_model) begin
            cmd_refuse_pending = model_refusal(cmd_ch_held, cmd_op_held);
            if (!cmd_refuse_pending) model_apply(cmd_ch_held, cmd_op_held);
          end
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

  // Code RAMs: a grant after a random wait, read data two cycles later, or
  // mc_latency cycles for the memory-code RAM, whose bank multiplexer may add
  // one
  localparam int MC_LATENCY_MAX = 3;
  int mc_latency = MC_LATENCY_MAX;
  logic [63:0] mcode[MCODE_DEPTH];
  logic [63:0] scode[128];
  logic [MC_LATENCY_MAX-1:0] mc_pipe;
  logic [1:0] sc_pipe;
  logic [63:0] mc_data_pipe[MC_LATENCY_MAX];
  logic [63:0] sc_data_pipe[2];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_mc_ready <= 1'b0;
      host_sc_ready <= 1'b0;
      mc_pipe <= '0;
      sc_pipe <= 2'b00;
    end else begin
      host_mc_ready <= ($urandom_range(99) >= ram_stall_pct);
      host_sc_ready <= ($urandom_range(99) >= ram_stall_pct);
      mc_pipe <= {mc_pipe[MC_LATENCY_MAX-2:0], 1'b0};
      sc_pipe <= {sc_pipe[0], 1'b0};
      for (int stage = 1; stage < MC_LATENCY_MAX; stage++)
      mc_data_pipe[stage] <= mc_data_pipe[stage-1];
      sc_data_pipe[1] <= sc_data_pipe[0];
      if (host_mc_valid && host_mc_ready) begin
        if (host_mc_write) begin
          mcode[host_mc_addr] = host_mc_wdata;
        end else begin
          // Enter the pipe at the stage that leaves mc_latency cycles
          mc_pipe[MC_LATENCY_MAX-mc_latency] <= 1'b1;
          mc_data_pipe[MC_LATENCY_MAX-mc_latency] <= mcode[host_mc_addr];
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

  assign host_mc_rsp_valid = mc_pipe[MC_LATENCY_MAX-1];
  assign host_mc_rdata = mc_pipe[MC_LATENCY_MAX-1] ? mc_data_pipe[MC_LATENCY_MAX-1] : 64'd0;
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

  // Unit register bus: every window is a file of 64 words, answered after
  // unit_latency cycles (1 to UNIT_RSP_MAX). Offsets from 0xE0 up, 0x44 of the
  // blankers, and in the blanker and notch windows the slices past the build's
  // inputs (0x20 bytes an input) answer with an error and a nonzero word that
  // the host must not pass on.
  int unit_latency = 1;
  int unit_req_count[4];
  logic [31:0] unit_regs[4][64];
  int unit_wait;
  bit unit_busy;
  bit unit_err_held;
  logic [31:0] unit_data_held;

  function automatic bit unit_error(int sel, int offset);
    bit sliced = (sel == 1 || sel == 2);
    return offset >= 32'hE0 || (sel == 1 && offset == 32'h44) ||
        (sliced && offset >= 32'h20 * NUM_INPUTS);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unit_rsp_valid <= 1'b0;
      unit_rsp_err   <= 1'b0;
      unit_rsp_rdata <= 32'd0;
      unit_busy = 1'b0;
    end else begin
      unit_rsp_valid <= 1'b0;
      unit_rsp_err   <= 1'b0;
      unit_rsp_rdata <= 32'd0;
      if (unit_req_valid) begin
        if (unit_busy) $error("host_stubs: unit request while one is outstanding");
        unit_req_count[unit_req_sel]++;
        unit_err_held = unit_error(unit_req_sel, unit_req_addr);
        unit_data_held = unit_err_held ? 32'hBAD0_0000 | unit_req_addr :
            unit_regs[unit_req_sel][unit_req_addr[7:2]];
        if (unit_req_write && !unit_err_held) begin
          unit_regs[unit_req_sel][unit_req_addr[7:2]] = unit_req_wdata;
        end
        unit_busy = 1'b1;
        unit_wait = unit_latency - 1;
      end
      if (unit_busy) begin
        if (unit_wait == 0) begin
          unit_rsp_valid <= 1'b1;
          unit_rsp_err   <= unit_err_held;
          unit_rsp_rdata <= unit_data_held;
          unit_busy = 1'b0;
        end else begin
          unit_wait--;
        end
      end
    end
  end

  initial begin
    for (int sel = 0; sel < 4; sel++) begin
      unit_req_count[sel] = 0;
      for (int word = 0; word < 64; word++)
      unit_regs[sel][word] = 32'h5100_0000 + sel * 32'h100 + word;
    end
    for (int ch = 0; ch < 64; ch++) begin
      ch_state[ch] = 0;
      ch_commit[ch] = 1'b0;
      ch_restart[ch] = 1'b0;
      ch_gen[ch] = 8'd0;
      refuse_start[ch] = 1'b0;
    end
  end

endmodule
