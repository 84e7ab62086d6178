// Loop bench: plays a command stream into jnd_loop and logs what comes out.
// Commands come one per line from +cmd=FILE (a named pipe in lockstep runs):
//   P addr hex32     profile word           S addr hex64   secondary-code word
//   D ch hexDR       dump into a mailbox    W n            wait n cycles
//   Q                wait until idle, print READY        G ch word   debug read
//   X                reset pulse            E              end
// Results go to +out=FILE as ISSUE, FULL, UPD, SYM, LOSS, FALL, DBG and READY lines. The
// defines LOOP_CMD, LOOP_OUT and LOOP_MAX_CYCLES take the place of the plusargs.
`timescale 1ns / 1ps
module tb_loop;

  `include "jnd_defs.vh"

  localparam integer IDLE_LIMIT = 40000;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1 clk = ~clk;

  // Mailboxes
  reg [63:0] mbox_full;
  reg [DR_W-1:0] mbox_mem[0:63];
  wire mbox_rd_valid;
  wire [5:0] mbox_rd_ch;
  reg [DR_W-1:0] mbox_rd_data;
  reg [5:0] rd_ch_d1;
  reg [5:0] rd_ch_d2;
  reg rd_d1;
  reg rd_d2;

  // Secondary-code RAM with a two-cycle response
  reg [63:0] sc_mem[0:127];
  wire sync_sc_req_valid;
  wire [6:0] sync_sc_req_addr;
  reg sync_sc_req_ready;
  reg sync_sc_rsp_valid;
  reg [63:0] sync_sc_rsp_data;
  reg [6:0] sc_addr_d1;
  reg sc_grant_d1;

  // Loop ports
  wire upd_valid;
  wire [UP_W-1:0] upd_data;
  wire sym_valid;
  wire [127:0] sym_data;
  wire loop_lock_loss;
  wire [5:0] loop_lock_loss_ch;
  wire loop_dd_fallback;
  wire [5:0] loop_dd_fallback_ch;
  reg prof_wr_valid;
  reg [6:0] prof_addr;
  reg [31:0] prof_wdata;
  wire [31:0] prof_rdata;
  reg dbg_rd_valid;
  reg [5:0] dbg_rd_ch;
  reg [7:0] dbg_rd_word;
  wire dbg_rd_done;
  wire [31:0] dbg_rd_data;

  jnd_loop #(
      .DR_WIDTH(DR_W),
      .UP_WIDTH(UP_W)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .mbox_full          (mbox_full),
      .mbox_rd_valid      (mbox_rd_valid),
      .mbox_rd_ch         (mbox_rd_ch),
      .mbox_rd_data       (mbox_rd_data),
      .upd_valid          (upd_valid),
      .upd_data           (upd_data),
      .sym_valid          (sym_valid),
      .sym_data           (sym_data),
      .loop_lock_loss     (loop_lock_loss),
      .loop_lock_loss_ch  (loop_lock_loss_ch),
      .loop_dd_fallback   (loop_dd_fallback),
      .loop_dd_fallback_ch(loop_dd_fallback_ch),
      .prof_wr_valid      (prof_wr_valid),
      .prof_addr          (prof_addr),
      .prof_wdata         (prof_wdata),
      .prof_rdata         (prof_rdata),
      .dbg_rd_valid       (dbg_rd_valid),
      .dbg_rd_ch          (dbg_rd_ch),
      .dbg_rd_word        (dbg_rd_word),
      .dbg_rd_done        (dbg_rd_done),
      .dbg_rd_data        (dbg_rd_data),
      .sync_sc_req_valid  (sync_sc_req_valid),
      .sync_sc_req_addr   (sync_sc_req_addr),
      .sync_sc_req_ready  (sync_sc_req_ready),
      .sync_sc_rsp_valid  (sync_sc_rsp_valid),
      .sync_sc_rsp_data   (sync_sc_rsp_data)
  );

  integer out_fd;
  integer cmd_fd;
  longint cycle = 0;
  longint max_cycles = 64'd200000000;
  integer posted_pilot = 0;
  integer seen_updates = 0;
  integer last_activity = 0;
  integer sc_stall_seed = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // Cycle watchdog
  always @(posedge clk) begin
    if (cycle > max_cycles) begin
      $display("tb_loop: watchdog expired at cycle %0d", cycle);
      $fatal(1, "watchdog");
    end
  end

  // Mailbox reads: data two cycles after the request, full clears with it
  always @(posedge clk) begin
    rd_d1 <= mbox_rd_valid && rst_n;
    rd_ch_d1 <= mbox_rd_ch;
    rd_d2 <= rd_d1;
    rd_ch_d2 <= rd_ch_d1;
    if (rd_d1) begin
      mbox_rd_data <= mbox_mem[rd_ch_d1];
    end
    if (mbox_rd_valid && rst_n) begin
      if (!mbox_full[mbox_rd_ch]) begin
        $display("tb_loop: read of empty mailbox %0d", mbox_rd_ch);
        $fatal(1, "empty mailbox read");
      end
      $fdisplay(out_fd, "ISSUE %0d %0d", cycle, mbox_rd_ch);
    end
  end

  // Secondary-code RAM, with a stall every few cycles
  always @(posedge clk) begin
    sc_stall_seed <= sc_stall_seed + 1;
    sync_sc_req_ready <= (sc_stall_seed % 5) != 3;
    sc_grant_d1 <= sync_sc_req_valid && sync_sc_req_ready;
    sc_addr_d1 <= sync_sc_req_addr;
    sync_sc_rsp_valid <= sc_grant_d1;
    sync_sc_rsp_data <= sc_mem[sc_addr_d1];
  end

  // Outputs
  always @(posedge clk) begin
    if (rst_n && upd_valid) begin
      $fdisplay(out_fd, "UPD %0d %h", cycle, upd_data);
      seen_updates <= seen_updates + 1;
    end
    if (rst_n && sym_valid) begin
      $fdisplay(out_fd, "SYM %0d %h", cycle, sym_data);
    end
    if (rst_n && loop_lock_loss) begin
      $fdisplay(out_fd, "LOSS %0d %0d", cycle, loop_lock_loss_ch);
    end
    if (rst_n && loop_dd_fallback) begin
      $fdisplay(out_fd, "FALL %0d %0d", cycle, loop_dd_fallback_ch);
    end
    if (rst_n && dbg_rd_done) begin
      $fdisplay(out_fd, "DBG %0d %h", cycle, dbg_rd_data);
    end
  end

  // Command player
  string line;
  reg [DR_W-1:0] dump_word;
  reg [63:0] wide_word;
  integer code;
  integer arg_a;
  integer arg_b;
  integer wait_count;
  byte    kind;
  string  cmd_path;
  string  out_path;

  task automatic wait_idle;
    integer idle;
    begin
      idle = 0;
      wait_count = 0;
      while (idle < 4) begin
        @(posedge clk);
        wait_count = wait_count + 1;
        if (mbox_full != 64'd0 || seen_updates != posted_pilot || dut.u_sync.se_state_q != 0 ||
            dut.u_sync.se_pending_q != 64'd0 || dut.u_dp.lp_valid != 0) begin
          idle = 0;
        end else begin
          idle = idle + 1;
        end
        if (wait_count > IDLE_LIMIT) begin
          $display("tb_loop: loop did not go idle (updates %0d of %0d)", seen_updates,
                   posted_pilot);
          $fatal(1, "idle watchdog");
        end
      end
    end
  endtask

  initial begin
    mbox_full = 64'd0;
    prof_wr_valid = 1'b0;
    dbg_rd_valid = 1'b0;
    // Paths come as defines, because plusargs do not reach every simulator through sim.sh
`ifdef LOOP_CMD
    cmd_path   = `LOOP_CMD;
    out_path   = `LOOP_OUT;
    max_cycles = `LOOP_MAX_CYCLES;
`else
    if (!$value$plusargs("cmd=%s", cmd_path)) cmd_path = "loop_cmd.txt";
    if (!$value$plusargs("out=%s", out_path)) out_path = "loop_out.txt";
    void'($value$plusargs("max_cycles=%d", max_cycles));
`endif
    out_fd = $fopen(out_path, "w");
    cmd_fd = $fopen(cmd_path, "r");
    if (cmd_fd == 0 || out_fd == 0) begin
      $fatal(1, "tb_loop: cannot open command or output file");
    end
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    forever begin
      code = $fgets(line, cmd_fd);
      if (code == 0) begin
        $display("tb_loop: command stream ended without E");
        $fatal(1, "no end command");
      end
      kind = line.getc(0);
      case (kind)
        "P": begin
          code = $sscanf(line, "P %d %h", arg_a, wide_word);
          prof_wr_valid = 1'b1;
          prof_addr = arg_a[6:0];
          prof_wdata = wide_word[31:0];
          @(negedge clk);
          prof_wr_valid = 1'b0;
        end
        "S": begin
          code = $sscanf(line, "S %d %h", arg_a, wide_word);
          sc_mem[arg_a] = wide_word;
        end
        "D": begin
          code = $sscanf(line, "D %d %h", arg_a, dump_word);
          if (mbox_full[arg_a]) begin
            $display("tb_loop: dump into a full mailbox %0d", arg_a);
            $fatal(1, "mailbox overrun");
          end
          mbox_mem[arg_a]  = dump_word;
          mbox_full[arg_a] = 1'b1;
          if (dump_word[DR_PILOT_DONE]) posted_pilot = posted_pilot + 1;
          $fdisplay(out_fd, "FULL %0d %0d", cycle, arg_a);
        end
        "W": begin
          code = $sscanf(line, "W %d", arg_a);
          repeat (arg_a) @(negedge clk);
        end
        "Q": begin
          wait_idle();
          @(negedge clk);
          $fdisplay(out_fd, "READY %0d", cycle);
          $fflush(out_fd);
        end
        "G": begin
          code = $sscanf(line, "G %d %d", arg_a, arg_b);
          dbg_rd_valid = 1'b1;
          dbg_rd_ch = arg_a[5:0];
          dbg_rd_word = arg_b[7:0];
          @(negedge clk);
          dbg_rd_valid = 1'b0;
          wait_count   = 0;
          while (!dbg_rd_done) begin
            @(posedge clk);
            wait_count = wait_count + 1;
            if (wait_count > 64) $fatal(1, "tb_loop: debug read not answered");
          end
          @(negedge clk);
        end
        "X": begin
          $fdisplay(out_fd, "RESET %0d", cycle);
          rst_n = 1'b0;
          mbox_full = 64'd0;
          posted_pilot = 0;
          repeat (3) @(negedge clk);
          rst_n = 1'b1;
          seen_updates = 0;
        end
        "E": begin
          wait_idle();
          $fdisplay(out_fd, "END %0d", cycle);
          $fclose(out_fd);
          $finish;
        end
        default: begin
        end
      endcase
    end
  end

  // Full clears when the mailbox data leaves
  always @(posedge clk) begin
    if (rd_d1) begin
      mbox_full[rd_ch_d1] <= 1'b0;
    end
  end

endmodule
