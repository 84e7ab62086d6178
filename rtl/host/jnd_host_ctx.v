// Context port of the engines, shared by host accesses and handoff loads.
// One operation is in flight at a time: a shadow write, a context read or a
// command. A handoff load reads the target's STATE word, and only for an idle
// channel writes the 24 shadow words and issues START. During a load the port
// alternates between load steps and host context reads and writes, while host
// commands wait for the load to end, and host shadow writes and commands to the
// loading channel are refused without reaching the engines.
module jnd_host_ctx (
    clk,
    rst_n,
    seq_ctx_req,
    seq_ctx_op,
    seq_ctx_ch,
    seq_ctx_word,
    seq_ctx_wdata,
    seq_ctx_cmd,
    seq_ctx_abort,
    ctx_host_grant,
    ctx_host_done,
    ctx_host_error,
    ctx_host_rdata,
    acq_ho_valid,
    acq_ho_ch,
    acq_ho_words,
    host_ho_done,
    host_ho_result,
    ctx_wr_valid,
    ctx_wr_ch,
    ctx_wr_word,
    ctx_wr_data,
    eng_ctx_wr_done,
    eng_ctx_wr_refused,
    ctx_rd_valid,
    ctx_rd_ch,
    ctx_rd_word,
    eng_ctx_rd_done,
    eng_ctx_rd_data,
    cmd_valid,
    cmd_ch,
    cmd_op,
    eng_cmd_done,
    eng_cmd_refused
);

  parameter integer NUM_ENGINES = 8;

  `include "jnd_defs.vh"
  `include "jnd_regs.vh"

  localparam integer CTX_OP_W = 2;
  localparam integer HO_WORDS_W = (CTX_RESTART_LAST + 1) * 32;

  input wire clk;
  input wire rst_n;

  // Host side
  input wire seq_ctx_req;
  input wire [CTX_OP_W-1:0] seq_ctx_op;
  input wire [CHANNEL_W-1:0] seq_ctx_ch;
  input wire [CTX_WORD_W-1:0] seq_ctx_word;
  input wire [AXIL_DATA_W-1:0] seq_ctx_wdata;
  input wire [CMD_W-1:0] seq_ctx_cmd;
  input wire seq_ctx_abort;
  output wire ctx_host_grant;
  output wire ctx_host_done;
  output wire ctx_host_error;
  output wire [AXIL_DATA_W-1:0] ctx_host_rdata;

  // Handoff load
  input wire acq_ho_valid;
  input wire [CHANNEL_W-1:0] acq_ho_ch;
  input wire [HO_WORDS_W-1:0] acq_ho_words;
  output reg host_ho_done;
  output reg [HO_RESULT_W-1:0] host_ho_result;

  // Engines
  output reg ctx_wr_valid;
  output reg [CHANNEL_W-1:0] ctx_wr_ch;
  output reg [CTX_WORD_W-1:0] ctx_wr_word;
  output reg [AXIL_DATA_W-1:0] ctx_wr_data;
  input wire eng_ctx_wr_done;
  input wire eng_ctx_wr_refused;
  output reg ctx_rd_valid;
  output reg [CHANNEL_W-1:0] ctx_rd_ch;
  output reg [CTX_WORD_W-1:0] ctx_rd_word;
  input wire eng_ctx_rd_done;
  input wire [AXIL_DATA_W-1:0] eng_ctx_rd_data;
  output reg cmd_valid;
  output reg [CHANNEL_W-1:0] cmd_ch;
  output reg [CMD_W-1:0] cmd_op;
  input wire eng_cmd_done;
  input wire eng_cmd_refused;

  localparam integer CH_COUNT = 8 * NUM_ENGINES;
  localparam [6:0] CH_LIMIT = CH_COUNT[6:0];

  // Port operations
  localparam [1:0] CTX_OP_WRITE = 2'd0;
  localparam [1:0] CTX_OP_READ = 2'd1;
  localparam [1:0] CTX_OP_COMMAND = 2'd2;

  // Load states
  localparam [2:0] HO_IDLE = 3'd0;
  localparam [2:0] HO_READ = 3'd1;
  localparam [2:0] HO_WRITE = 3'd2;
  localparam [2:0] HO_START = 3'd3;

  reg [2:0] ctx_ho_state_q;
  reg [CHANNEL_W-1:0] ctx_ho_ch_q;
  reg [CTX_WORD_W-1:0] ctx_ho_word_q;
  reg ctx_ho_issued_q;
  reg ctx_busy_q;
  reg ctx_owner_host_q;
  reg ctx_orphan_q;
  reg [1:0] ctx_op_q;
  reg ctx_mark_loading_q;
  reg ctx_last_host_q;

  wire ctx_loading = (ctx_ho_state_q != HO_IDLE);

  // Answer of the operation in flight
  wire                      ctx_answer = ctx_busy_q && (
      (ctx_op_q == CTX_OP_WRITE && eng_ctx_wr_done) ||
      (ctx_op_q == CTX_OP_READ && eng_ctx_rd_done) ||
      (ctx_op_q == CTX_OP_COMMAND && eng_cmd_done));
  wire                      ctx_answer_error = (ctx_op_q == CTX_OP_WRITE) ? eng_ctx_wr_refused :
      (ctx_op_q == CTX_OP_COMMAND) ? eng_cmd_refused : 1'b0;
  wire ctx_port_free = !ctx_busy_q;

  // Host requests: refused on the loading channel, commands held off by a load
  wire ctx_host_refuse = seq_ctx_req && ctx_loading && (seq_ctx_ch == ctx_ho_ch_q) &&
      (seq_ctx_op != CTX_OP_READ);
  wire ctx_host_ready = seq_ctx_req && !ctx_host_refuse &&
      (!ctx_loading || seq_ctx_op != CTX_OP_COMMAND);
  wire ctx_ho_ready = (ctx_ho_state_q == HO_READ || ctx_ho_state_q == HO_WRITE ||
      ctx_ho_state_q == HO_START) && !ctx_ho_issued_q;

  // The port alternates when both wait
  wire ctx_grant_host = ctx_port_free && ctx_host_ready && (!ctx_ho_ready || !ctx_last_host_q);
  wire ctx_grant_ho = ctx_port_free && ctx_ho_ready && !ctx_grant_host;

  // A host request that waits when a load is taken gets the port first, since
  // no load step is ready in that cycle
  wire ctx_ho_take = (ctx_ho_state_q == HO_IDLE) && acq_ho_valid && !host_ho_done;
  wire ctx_ho_exists = ({1'b0, acq_ho_ch} < CH_LIMIT);

  // Load step operands
  wire [1:0] ctx_ho_op = (ctx_ho_state_q == HO_READ) ? CTX_OP_READ :
      (ctx_ho_state_q == HO_WRITE) ? CTX_OP_WRITE : CTX_OP_COMMAND;
  // Padded to 32 words, so that every value of the five-bit word index stays
  // inside the vector; the load stops at word 23
  wire [1023:0] ctx_ho_words_pad = {256'd0, acq_ho_words};
  wire [31:0] ctx_ho_wdata = ctx_ho_words_pad[32*ctx_ho_word_q+:32];
  wire ctx_ho_answer = ctx_answer && !ctx_owner_host_q;
  wire ctx_ho_busy_found = (eng_ctx_rd_data[STATE_CH_LSB+:CH_STATE_W] != CH_IDLE) ||
      eng_ctx_rd_data[STATE_COMMIT] || eng_ctx_rd_data[STATE_RESTART];
  wire ctx_ho_last_word = (ctx_ho_word_q == CTX_RESTART_LAST[CTX_WORD_W-1:0]);

  assign ctx_host_grant = ctx_grant_host;
  assign ctx_host_done = ctx_host_refuse || (ctx_answer && ctx_owner_host_q && !ctx_orphan_q);
  assign ctx_host_error = ctx_host_refuse || ctx_answer_error;
  assign ctx_host_rdata = ctx_host_refuse ? 32'd0 :
      (eng_ctx_rd_data | ({31'd0, ctx_mark_loading_q} << STATE_HO_LOADING));

  // Port and load state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_busy_q <= 1'b0;
      ctx_owner_host_q <= 1'b0;
      ctx_orphan_q <= 1'b0;
      ctx_op_q <= CTX_OP_WRITE;
      ctx_mark_loading_q <= 1'b0;
      ctx_last_host_q <= 1'b0;
      ctx_ho_state_q <= HO_IDLE;
      ctx_ho_ch_q <= {CHANNEL_W{1'b0}};
      ctx_ho_word_q <= {CTX_WORD_W{1'b0}};
      ctx_ho_issued_q <= 1'b0;
      host_ho_done <= 1'b0;
      host_ho_result <= HO_STARTED;
    end else begin
      host_ho_done <= 1'b0;

      if (ctx_answer) begin
        ctx_busy_q   <= 1'b0;
        ctx_orphan_q <= 1'b0;
      end
      if (seq_ctx_abort) begin
        ctx_orphan_q <= 1'b1;
      end
      if (ctx_grant_host) begin
        ctx_busy_q <= 1'b1;
        ctx_owner_host_q <= 1'b1;
        ctx_op_q <= seq_ctx_op;
        ctx_last_host_q <= 1'b1;
        ctx_mark_loading_q <= ctx_loading && (seq_ctx_ch == ctx_ho_ch_q) &&
            (seq_ctx_word == CTX_STATE[CTX_WORD_W-1:0]);
      end else if (ctx_grant_ho) begin
        ctx_busy_q <= 1'b1;
        ctx_owner_host_q <= 1'b0;
        ctx_op_q <= ctx_ho_op;
        ctx_last_host_q <= 1'b0;
        ctx_mark_loading_q <= 1'b0;
        ctx_ho_issued_q <= 1'b1;
      end

      case (ctx_ho_state_q)
        HO_IDLE: begin
          if (ctx_ho_take) begin
            ctx_ho_ch_q   <= acq_ho_ch;
            ctx_ho_word_q <= {CTX_WORD_W{1'b0}};
            if (ctx_ho_exists) begin
              ctx_ho_state_q <= HO_READ;
            end else begin
              host_ho_done   <= 1'b1;
              host_ho_result <= HO_REFUSED;
            end
          end
        end
        HO_READ: begin
          if (ctx_ho_answer) begin
            ctx_ho_issued_q <= 1'b0;
            if (ctx_ho_busy_found) begin
              ctx_ho_state_q <= HO_IDLE;
              host_ho_done   <= 1'b1;
              host_ho_result <= HO_BUSY;
            end else begin
              ctx_ho_state_q <= HO_WRITE;
            end
          end
        end
        HO_WRITE: begin
          if (ctx_ho_answer) begin
            ctx_ho_issued_q <= 1'b0;
            ctx_ho_word_q   <= ctx_ho_word_q + 1'b1;
            if (ctx_ho_last_word) begin
              ctx_ho_state_q <= HO_START;
            end
          end
        end
        default: begin
          if (ctx_ho_answer) begin
            ctx_ho_issued_q <= 1'b0;
            ctx_ho_state_q  <= HO_IDLE;
            host_ho_done    <= 1'b1;
            host_ho_result  <= eng_cmd_refused ? HO_REFUSED : HO_STARTED;
          end
        end
      endcase
    end
  end

  // Engine requests, one cycle after the grant
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_wr_valid <= 1'b0;
      ctx_wr_ch <= 6'd0;
      ctx_wr_word <= 5'd0;
      ctx_wr_data <= 32'd0;
      ctx_rd_valid <= 1'b0;
      ctx_rd_ch <= 6'd0;
      ctx_rd_word <= 5'd0;
      cmd_valid <= 1'b0;
      cmd_ch <= 6'd0;
      cmd_op <= CMD_NONE;
    end else begin
      ctx_wr_valid <= 1'b0;
      ctx_rd_valid <= 1'b0;
      cmd_valid <= 1'b0;

      if (ctx_grant_host) begin
        case (seq_ctx_op)
          CTX_OP_WRITE: begin
            ctx_wr_valid <= 1'b1;
            ctx_wr_ch <= seq_ctx_ch;
            ctx_wr_word <= seq_ctx_word;
            ctx_wr_data <= seq_ctx_wdata;
          end
          CTX_OP_READ: begin
            ctx_rd_valid <= 1'b1;
            ctx_rd_ch <= seq_ctx_ch;
            ctx_rd_word <= seq_ctx_word;
          end
          default: begin
            cmd_valid <= 1'b1;
            cmd_ch <= seq_ctx_ch;
            cmd_op <= seq_ctx_cmd;
          end
        endcase
      end else if (ctx_grant_ho) begin
        case (ctx_ho_state_q)
          HO_READ: begin
            ctx_rd_valid <= 1'b1;
            ctx_rd_ch <= ctx_ho_ch_q;
            ctx_rd_word <= CTX_STATE[CTX_WORD_W-1:0];
          end
          HO_WRITE: begin
            ctx_wr_valid <= 1'b1;
            ctx_wr_ch <= ctx_ho_ch_q;
            ctx_wr_word <= ctx_ho_word_q;
            ctx_wr_data <= ctx_ho_wdata;
          end
          default: begin
            cmd_valid <= 1'b1;
            cmd_ch <= ctx_ho_ch_q;
            cmd_op <= CMD_START;
          end
        endcase
      end
    end
  end

endmodule
