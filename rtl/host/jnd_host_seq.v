// Host access sequencer: carries out one access at a time. The cycle that
// starts an access latches its kind and read value from the register file, the
// execute cycle answers local accesses and sends the request of any other
// kind, and the wait state holds until the owning unit answers. An access that
// is still unanswered 255 cycles after its execute cycle answers SLVERR.
module jnd_host_seq (
    clk,
    rst_n,
    acc_start,
    acc_write,
    acc_addr,
    acc_wdata,
    acc_wstrb,
    acc_done,
    acc_error,
    acc_rdata,
    regs_kind,
    regs_rdata,
    regs_capture,
    regs_mcode_addr_q,
    regs_mcode_wr_hi_q,
    regs_scode_addr_q,
    regs_scode_wr_hi_q,
    regs_dbg_ch_q,
    regs_dbg_word_q,
    seq_local_write,
    seq_local_read,
    seq_rdata_q,
    seq_capture_q,
    seq_mc_done,
    seq_sc_done,
    seq_cmd_refused,
    seq_ctx_req,
    seq_ctx_op,
    seq_ctx_ch,
    seq_ctx_word,
    seq_ctx_cmd,
    seq_ctx_abort,
    ctx_host_grant,
    ctx_host_done,
    ctx_host_error,
    ctx_host_rdata,
    host_mc_valid,
    host_mc_write,
    host_mc_addr,
    host_mc_wdata,
    host_mc_ready,
    host_mc_rsp_valid,
    host_mc_rdata_lo,
    host_sc_valid,
    host_sc_write,
    host_sc_addr,
    host_sc_wdata,
    host_sc_ready,
    host_sc_rsp_valid,
    host_sc_rdata_lo,
    prof_wr_valid,
    prof_addr,
    prof_wdata,
    prof_rdata,
    dbg_rd_valid,
    dbg_rd_ch,
    dbg_rd_word,
    dbg_rd_done,
    dbg_rd_data,
    unit_req_valid,
    unit_req_sel,
    unit_req_write,
    unit_req_addr,
    unit_req_wdata,
    unit_rsp_valid,
    unit_rsp_err,
    unit_rsp_rdata
);

  `include "jnd_defs.vh"
  `include "jnd_regs.vh"

  localparam integer AXIL_STRB_W = AXIL_DATA_W / 8;
  localparam integer CTX_OP_W = 2;

  input wire clk;
  input wire rst_n;

  // Front end
  input wire acc_start;
  input wire acc_write;
  input wire [AXIL_ADDR_W-1:0] acc_addr;
  input wire [AXIL_DATA_W-1:0] acc_wdata;
  input wire [AXIL_STRB_W-1:0] acc_wstrb;
  output reg acc_done;
  output reg acc_error;
  output reg [AXIL_DATA_W-1:0] acc_rdata;

  // Register file
  input wire [HOST_KIND_W-1:0] regs_kind;
  input wire [AXIL_DATA_W-1:0] regs_rdata;
  input wire [AXIL_DATA_W-1:0] regs_capture;
  input wire [MCODE_ADDR_W-1:0] regs_mcode_addr_q;
  input wire [AXIL_DATA_W-1:0] regs_mcode_wr_hi_q;
  input wire [SCODE_ADDR_W-1:0] regs_scode_addr_q;
  input wire [AXIL_DATA_W-1:0] regs_scode_wr_hi_q;
  input wire [CHANNEL_W-1:0] regs_dbg_ch_q;
  input wire [DBG_WORD_W-1:0] regs_dbg_word_q;
  output wire seq_local_write;
  output wire seq_local_read;
  output reg [AXIL_DATA_W-1:0] seq_rdata_q;
  output reg [AXIL_DATA_W-1:0] seq_capture_q;
  output wire seq_mc_done;
  output wire seq_sc_done;
  output reg seq_cmd_refused;

  // Context port
  output wire seq_ctx_req;
  output wire [CTX_OP_W-1:0] seq_ctx_op;
  output wire [CHANNEL_W-1:0] seq_ctx_ch;
  output wire [CTX_WORD_W-1:0] seq_ctx_word;
  output wire [CMD_W-1:0] seq_ctx_cmd;
  output wire seq_ctx_abort;
  input wire ctx_host_grant;
  input wire ctx_host_done;
  input wire ctx_host_error;
  input wire [AXIL_DATA_W-1:0] ctx_host_rdata;

  // Code RAMs
  output reg host_mc_valid;
  output reg host_mc_write;
  output reg [MCODE_ADDR_W-1:0] host_mc_addr;
  output reg [MCODE_WORD_W-1:0] host_mc_wdata;
  input wire host_mc_ready;
  input wire host_mc_rsp_valid;
  input wire [AXIL_DATA_W-1:0] host_mc_rdata_lo;
  output reg host_sc_valid;
  output reg host_sc_write;
  output reg [SCODE_ADDR_W-1:0] host_sc_addr;
  output reg [SCODE_WORD_W-1:0] host_sc_wdata;
  input wire host_sc_ready;
  input wire host_sc_rsp_valid;
  input wire [AXIL_DATA_W-1:0] host_sc_rdata_lo;

  // Loop
  output reg prof_wr_valid;
  output reg [PROF_ADDR_W-1:0] prof_addr;
  output reg [AXIL_DATA_W-1:0] prof_wdata;
  input wire [AXIL_DATA_W-1:0] prof_rdata;
  output reg dbg_rd_valid;
  output reg [CHANNEL_W-1:0] dbg_rd_ch;
  output reg [DBG_WORD_W-1:0] dbg_rd_word;
  input wire dbg_rd_done;
  input wire [AXIL_DATA_W-1:0] dbg_rd_data;

  // Unit register bus
  output reg unit_req_valid;
  output reg [UNIT_SEL_W-1:0] unit_req_sel;
  output reg unit_req_write;
  output reg [UNIT_ADDR_W-1:0] unit_req_addr;
  output reg [AXIL_DATA_W-1:0] unit_req_wdata;
  input wire unit_rsp_valid;
  input wire unit_rsp_err;
  input wire [AXIL_DATA_W-1:0] unit_rsp_rdata;

  // Sequencer states
  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_EXEC = 2'd1;
  localparam [1:0] ST_WAIT = 2'd2;

  // Context port operations
  localparam [1:0] CTX_OP_WRITE = 2'd0;
  localparam [1:0] CTX_OP_READ = 2'd1;
  localparam [1:0] CTX_OP_COMMAND = 2'd2;

  localparam integer TIMEOUT_W = 8;

  reg [1:0] seq_state_q;
  reg [HOST_KIND_W-1:0] seq_kind_q;
  reg [TIMEOUT_W-1:0] seq_wait_q;
  reg seq_ram_granted_q;
  reg seq_ctx_issued_q;
  wire seq_timed_out = (seq_wait_q == {TIMEOUT_W{1'b1}});
  wire seq_exec = (seq_state_q == ST_EXEC);
  wire seq_wait = (seq_state_q == ST_WAIT);
  wire [31:0] seq_byte_mask = {
    {8{acc_wstrb[3]}}, {8{acc_wstrb[2]}}, {8{acc_wstrb[1]}}, {8{acc_wstrb[0]}}
  };

  assign seq_local_write = seq_exec && acc_write && (seq_kind_q == HOST_KIND_REG);
  assign seq_local_read  = seq_exec && !acc_write && (seq_kind_q == HOST_KIND_REG);

  // Context port request, from the execute cycle until the grant. It drops in
  // the time-out cycle, since a grant there would pass the engine's answer to
  // the next access.
  wire seq_ctx_kind = (seq_kind_q == HOST_KIND_CTX_WR) || (seq_kind_q == HOST_KIND_CTX_RD) ||
      (seq_kind_q == HOST_KIND_CMD);

  assign seq_ctx_req = (seq_exec || (seq_wait && !seq_timed_out)) && seq_ctx_kind &&
      !seq_ctx_issued_q;
  assign seq_ctx_op = (seq_kind_q == HOST_KIND_CMD) ? CTX_OP_COMMAND :
      (seq_kind_q == HOST_KIND_CTX_WR) ? CTX_OP_WRITE : CTX_OP_READ;
  assign seq_ctx_ch = (seq_kind_q == HOST_KIND_CMD) ? acc_wdata[CMD_CH_LSB+:CHANNEL_W] : acc_addr[12:7];
  assign seq_ctx_word = acc_addr[6:2];
  assign seq_ctx_cmd = acc_wdata[CMD_OP_LSB+:CMD_W];

  // Unit answers
  reg seq_unit_done;
  reg seq_unit_error;
  reg [31:0] seq_unit_rdata;

  always @(*) begin
    seq_unit_done  = 1'b0;
    seq_unit_error = 1'b0;
    seq_unit_rdata = 32'd0;
    case (seq_kind_q)
      HOST_KIND_CTX_WR, HOST_KIND_CTX_RD, HOST_KIND_CMD: begin
        seq_unit_done  = ctx_host_done;
        seq_unit_error = ctx_host_error;
        seq_unit_rdata = ctx_host_rdata;
      end
      HOST_KIND_MC: begin
        seq_unit_done = acc_write ? (host_mc_valid && host_mc_ready) :
            (seq_ram_granted_q && host_mc_rsp_valid);
        seq_unit_rdata = host_mc_rdata_lo;
      end
      HOST_KIND_SC: begin
        seq_unit_done = acc_write ? (host_sc_valid && host_sc_ready) :
            (seq_ram_granted_q && host_sc_rsp_valid);
        seq_unit_rdata = host_sc_rdata_lo;
      end
      HOST_KIND_DBG: begin
        seq_unit_done  = dbg_rd_done;
        seq_unit_rdata = dbg_rd_data;
      end
      HOST_KIND_UNIT: begin
        seq_unit_done  = unit_rsp_valid;
        seq_unit_error = unit_rsp_err;
        seq_unit_rdata = unit_rsp_rdata;
      end
      default: begin
        seq_unit_done  = 1'b0;
        seq_unit_error = 1'b0;
      end
    endcase
  end

  // Completion toward the front end. A refused context access can be answered
  // in the execute cycle itself, every other unit answer comes while waiting.
  always @(*) begin
    acc_done  = 1'b0;
    acc_error = 1'b0;
    acc_rdata = 32'd0;
    if (seq_exec) begin
      case (seq_kind_q)
        HOST_KIND_REG: begin
          acc_done  = 1'b1;
          acc_rdata = acc_write ? 32'd0 : seq_rdata_q;
        end
        HOST_KIND_ERR, HOST_KIND_CMD_BAD: begin
          acc_done  = 1'b1;
          acc_error = 1'b1;
        end
        HOST_KIND_PROF: begin
          acc_done  = 1'b1;
          acc_rdata = acc_write ? 32'd0 : prof_rdata;
        end
        HOST_KIND_CTX_WR, HOST_KIND_CTX_RD, HOST_KIND_CMD: begin
          acc_done  = ctx_host_done;
          acc_error = ctx_host_error;
        end
        default: acc_done = 1'b0;
      endcase
    end else if (seq_wait) begin
      if (seq_unit_done) begin
        acc_done  = 1'b1;
        acc_error = seq_unit_error;
        acc_rdata = (acc_write || seq_unit_error) ? 32'd0 : seq_unit_rdata;
      end else if (seq_timed_out) begin
        acc_done  = 1'b1;
        acc_error = 1'b1;
      end
    end
  end

  assign seq_mc_done = seq_wait && (seq_kind_q == HOST_KIND_MC) && seq_unit_done;
  assign seq_sc_done = seq_wait && (seq_kind_q == HOST_KIND_SC) && seq_unit_done;
  assign seq_ctx_abort = seq_wait && seq_ctx_kind && seq_ctx_issued_q && !seq_unit_done &&
      seq_timed_out;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_state_q <= ST_IDLE;
      seq_kind_q <= HOST_KIND_ERR;
      seq_rdata_q <= 32'd0;
      seq_capture_q <= 32'd0;
      seq_wait_q <= {TIMEOUT_W{1'b0}};
      seq_ram_granted_q <= 1'b0;
      seq_ctx_issued_q <= 1'b0;
    end else begin
      case (seq_state_q)
        ST_IDLE: begin
          if (acc_start) begin
            seq_state_q <= ST_EXEC;
            seq_kind_q <= regs_kind;
            seq_rdata_q <= regs_rdata;
            seq_capture_q <= regs_capture;
          end
        end
        ST_EXEC: begin
          seq_wait_q <= {TIMEOUT_W{1'b0}};
          seq_ram_granted_q <= 1'b0;
          seq_ctx_issued_q <= ctx_host_grant;
          seq_state_q <= acc_done ? ST_IDLE : ST_WAIT;
        end
        default: begin
          seq_wait_q <= seq_wait_q + {{(TIMEOUT_W - 1) {1'b0}}, 1'b1};
          if ((host_mc_valid && host_mc_ready) || (host_sc_valid && host_sc_ready)) begin
            seq_ram_granted_q <= 1'b1;
          end
          if (ctx_host_grant) begin
            seq_ctx_issued_q <= 1'b1;
          end
          if (acc_done) begin
            seq_state_q <= ST_IDLE;
            seq_ctx_issued_q <= 1'b0;
          end
        end
      endcase
    end
  end

  // Unit requests
  wire seq_ram_abort = seq_wait && seq_timed_out;
  wire seq_mc_release = host_mc_ready || seq_ram_abort;
  wire seq_sc_release = host_sc_ready || seq_ram_abort;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_cmd_refused <= 1'b0;
      host_mc_valid <= 1'b0;
      host_mc_write <= 1'b0;
      host_mc_addr <= {MCODE_ADDR_W{1'b0}};
      host_mc_wdata <= 64'd0;
      host_sc_valid <= 1'b0;
      host_sc_write <= 1'b0;
      host_sc_addr <= 7'd0;
      host_sc_wdata <= 64'd0;
      prof_wr_valid <= 1'b0;
      prof_addr <= 7'd0;
      prof_wdata <= 32'd0;
      dbg_rd_valid <= 1'b0;
      dbg_rd_ch <= 6'd0;
      dbg_rd_word <= 8'd0;
      unit_req_valid <= 1'b0;
      unit_req_sel <= UNIT_SEL_ACQ;
      unit_req_write <= 1'b0;
      unit_req_addr <= 8'd0;
      unit_req_wdata <= 32'd0;
    end else begin
      seq_cmd_refused <= 1'b0;
      prof_wr_valid <= 1'b0;
      dbg_rd_valid <= 1'b0;
      unit_req_valid <= 1'b0;

      if (seq_state_q == ST_IDLE && acc_start) begin
        prof_addr <= acc_addr[8:2];
      end

      if (seq_exec) begin
        case (seq_kind_q)
          HOST_KIND_CMD_BAD: seq_cmd_refused <= 1'b1;
          HOST_KIND_MC: begin
            host_mc_write <= acc_write;
            host_mc_addr  <= regs_mcode_addr_q;
            host_mc_wdata <= {regs_mcode_wr_hi_q, acc_wdata};
          end
          HOST_KIND_SC: begin
            host_sc_write <= acc_write;
            host_sc_addr  <= regs_scode_addr_q;
            host_sc_wdata <= {regs_scode_wr_hi_q, acc_wdata};
          end
          HOST_KIND_PROF: begin
            prof_wr_valid <= acc_write;
            prof_wdata <= (prof_rdata & ~seq_byte_mask) | (acc_wdata & seq_byte_mask);
          end
          HOST_KIND_DBG: begin
            dbg_rd_valid <= 1'b1;
            dbg_rd_ch <= regs_dbg_ch_q;
            dbg_rd_word <= regs_dbg_word_q;
          end
          HOST_KIND_UNIT: begin
            unit_req_valid <= 1'b1;
            unit_req_sel   <= acc_addr[9:8] + 2'd2;
            unit_req_write <= acc_write;
            unit_req_addr  <= {acc_addr[7:2], 2'b00};
            unit_req_wdata <= acc_wdata;
          end
          default: ;
        endcase
      end

      // A command that the engine or a handoff load refuses counts as refused
      if ((seq_exec || seq_wait) && seq_kind_q == HOST_KIND_CMD && ctx_host_done && ctx_host_error) begin
        seq_cmd_refused <= 1'b1;
      end
      // RAM requests hold from the execute cycle until the grant or a time-out
      host_mc_valid <= (seq_exec && seq_kind_q == HOST_KIND_MC) || (host_mc_valid && !seq_mc_release);
      host_sc_valid <= (seq_exec && seq_kind_q == HOST_KIND_SC) || (host_sc_valid && !seq_sc_release);
    end
  end

  // The register file decodes the page, and the low address bits select no byte
  wire seq_unused_addr = ^{acc_addr[15:13], acc_addr[1:0]};

endmodule
