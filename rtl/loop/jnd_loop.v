// Loop processor: closes the carrier and code loops of all 64 channels.
// The scheduler issues one full mailbox per eight-cycle frame, the datapath
// reads the dump and the channel's loop state in the frame's first cycle and
// writes the state back 100 cycles later, always on frame phase 4. The other six
// RAM cycles of a frame serve the host debug window and the sync engine, which
// correlates sign histories off the update path.
module jnd_loop #(
    parameter integer DR_WIDTH = 749,
    parameter integer UP_WIDTH = 128
) (
    input wire clk,
    input wire rst_n,

    // Mailboxes
    input  wire [        63:0] mbox_full,
    output wire                mbox_rd_valid,
    output wire [         5:0] mbox_rd_ch,
    input  wire [DR_WIDTH-1:0] mbox_rd_data,

    // Updates, symbols and events
    output wire                upd_valid,
    output wire [UP_WIDTH-1:0] upd_data,
    output wire                sym_valid,
    output wire [       127:0] sym_data,
    output wire                loop_lock_loss,
    output wire [         5:0] loop_lock_loss_ch,
    output wire                loop_dd_fallback,
    output wire [         5:0] loop_dd_fallback_ch,

    // Profiles
    input  wire        prof_wr_valid,
    input  wire [ 6:0] prof_addr,
    input  wire [31:0] prof_wdata,
    output wire [31:0] prof_rdata,

    // Debug window
    input  wire        dbg_rd_valid,
    input  wire [ 5:0] dbg_rd_ch,
    input  wire [ 7:0] dbg_rd_word,
    output wire        dbg_rd_done,
    output wire [31:0] dbg_rd_data,

    // Secondary-code RAM
    output wire        sync_sc_req_valid,
    output wire [ 6:0] sync_sc_req_addr,
    input  wire        sync_sc_req_ready,
    input  wire        sync_sc_rsp_valid,
    input  wire [63:0] sync_sc_rsp_data
);

  `include "jnd_defs.vh"

  localparam integer STATE_W = 768;
  localparam integer PROFILE_WORDS = 16;

  generate
    if (DR_WIDTH != DR_W || UP_WIDTH != UP_W) begin : g_bad_width
      $error("jnd_loop: record widths %0d and %0d do not match jnd_defs.vh", DR_WIDTH, UP_WIDTH);
    end
  endgenerate

  // Scheduler
  wire       sched_issue;
  wire [5:0] sched_ch;
  // The frame phase is read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2:0] sched_phase;
  /* verilator lint_on UNUSEDSIGNAL */

  jnd_loop_sched #(
      .CHANNELS (NUM_CHANNELS),
      .CHANNEL_W(CHANNEL_W)
  ) u_sched (
      .clk        (clk),
      .rst_n      (rst_n),
      .mbox_full  (mbox_full),
      .sched_issue(sched_issue),
      .sched_ch   (sched_ch),
      .sched_phase(sched_phase)
  );

  assign mbox_rd_valid = sched_issue;

  assign mbox_rd_ch    = sched_ch;

  // Profiles
  reg [31:0] prof_mem[0:127];
  wire [2:0] dp_prof_sel;
  wire [2:0] sync_prof_sel;
  reg [PROFILE_WORDS*32-1:0] dp_prof_words;
  integer word_index;
  integer read_index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (word_index = 0; word_index < 128; word_index = word_index + 1) begin
        prof_mem[word_index] <= 32'd0;
      end
    end else if (prof_wr_valid) begin
      prof_mem[prof_addr] <= prof_wdata;
    end
  end

  always @(*) begin
    for (read_index = 0; read_index < PROFILE_WORDS; read_index = read_index + 1) begin
      dp_prof_words[read_index*32+:32] = prof_mem[{dp_prof_sel, read_index[3:0]}];
    end
  end

  assign prof_rdata = prof_mem[prof_addr];
  // Only the two thresholds of the sync word go to the sync engine
  wire [       15:0] sync_prof_word = prof_mem[{sync_prof_sel, 4'd12}][15:0];

  // Valid flags
  reg  [       63:0] loop_valid_q;
  wire               dp_wr_valid;
  wire [        5:0] dp_wr_ch;
  wire [STATE_W-1:0] dp_wr_data;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_valid_q <= 64'd0;
    end else if (dp_wr_valid) begin
      loop_valid_q[dp_wr_ch] <= 1'b1;
    end
  end

  // Loop-state RAM port: issue read, state write, then debug, then sync
  wire        sync_rd_req;
  wire [ 5:0] sync_rd_ch;
  reg         dbg_pending_q;
  reg  [ 5:0] dbg_ch_q;
  reg  [ 7:0] dbg_word_q;
  reg         dbg_read_q;
  reg         dbg_done_q;
  reg  [31:0] dbg_data_q;

  wire        spare_cycle = !sched_issue && !dp_wr_valid;
  wire        dbg_grant = spare_cycle && dbg_pending_q;
  wire        sync_rd_grant = spare_cycle && !dbg_pending_q && sync_rd_req;

  reg         ram_en;
  reg         ram_we;
  reg  [ 5:0] ram_addr;
  always @(*) begin
    ram_en   = 1'b1;
    ram_we   = 1'b0;
    ram_addr = sched_ch;
    if (sched_issue) begin
      ram_addr = sched_ch;
    end else if (dp_wr_valid) begin
      ram_we   = 1'b1;
      ram_addr = dp_wr_ch;
    end else if (dbg_grant) begin
      ram_addr = dbg_ch_q;
    end else if (sync_rd_grant) begin
      ram_addr = sync_rd_ch;
    end else begin
      ram_en = 1'b0;
    end
  end

  wire [STATE_W-1:0] ram_rdata;

  jnd_ram_sp #(
      .WIDTH(STATE_W),
      .DEPTH(NUM_CHANNELS)
  ) u_state_ram (
      .clk      (clk),
      .ram_en   (ram_en),
      .ram_we   (ram_we),
      .ram_addr (ram_addr),
      .ram_wdata(dp_wr_data),
      .ram_rdata(ram_rdata)
  );

  // Debug window. Word 7 hides DDU and DN in its top bits, which word 25 shows.
  wire [31:0] state_words[0:31];
  genvar state_index;
  generate
    for (state_index = 0; state_index < 32; state_index = state_index + 1) begin : g_state_word
      if (state_index == 7) begin : g_seed
        assign state_words[state_index] = {9'd0, ram_rdata[state_index*32+:23]};
      end else if (state_index < 24) begin : g_word
        assign state_words[state_index] = ram_rdata[state_index*32+:32];
      end else if (state_index == LOOP_DBG_DD_WORD) begin : g_dd
        assign state_words[state_index] = {
          16'd0, ram_rdata[LOOP_STATE_DN_LSB+:DD_COUNT_W], 7'd0, ram_rdata[LOOP_STATE_DDU]
        };
      end else begin : g_none
        assign state_words[state_index] = 32'd0;
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dbg_pending_q <= 1'b0;
      dbg_read_q    <= 1'b0;
      dbg_done_q    <= 1'b0;
    end else begin
      dbg_read_q <= dbg_grant;
      dbg_done_q <= dbg_read_q;
      if (dbg_rd_valid) begin
        dbg_pending_q <= 1'b1;
      end else if (dbg_grant) begin
        dbg_pending_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (dbg_rd_valid) begin
      dbg_ch_q   <= dbg_rd_ch;
      dbg_word_q <= dbg_rd_word;
    end
    if (dbg_read_q) begin
      if (dbg_word_q == 8'd24) begin
        dbg_data_q <= {31'd0, loop_valid_q[dbg_ch_q]};
      end else if (dbg_word_q < 8'd32) begin
        dbg_data_q <= state_words[dbg_word_q[4:0]];
      end else begin
        dbg_data_q <= 32'd0;
      end
    end
  end

  assign dbg_rd_done = dbg_done_q;
  assign dbg_rd_data = dbg_data_q;

  // Datapath
  wire [5:0] dp_sync_ch;
  wire sync_look_done;
  wire sync_look_found;
  wire [6:0] sync_look_poff;
  wire [6:0] sync_look_doff;
  wire sync_look_pol;
  wire [7:0] sync_look_gen;
  wire [63:0] sync_busy;
  wire dp_sync_launch;
  wire dp_sync_clear;
  wire [5:0] dp_sync_launch_ch;

  jnd_loop_dp #(
      .DR_WIDTH(DR_WIDTH),
      .UP_WIDTH(UP_WIDTH)
  ) u_dp (
      .clk                (clk),
      .rst_n              (rst_n),
      .dp_issue           (sched_issue),
      .dp_issue_ch        (sched_ch),
      .dp_issue_vflag     (loop_valid_q[sched_ch]),
      .dp_state_rdata     (ram_rdata),
      .dp_dump_data       (mbox_rd_data),
      .dp_prof_sel        (dp_prof_sel),
      .dp_prof_words      (dp_prof_words),
      .dp_sync_ch         (dp_sync_ch),
      .sync_look_done     (sync_look_done),
      .sync_look_found    (sync_look_found),
      .sync_look_poff     (sync_look_poff),
      .sync_look_doff     (sync_look_doff),
      .sync_look_pol      (sync_look_pol),
      .sync_look_gen      (sync_look_gen),
      .sync_look_busy     (sync_busy[dp_sync_ch]),
      .dp_sync_launch     (dp_sync_launch),
      .dp_sync_clear      (dp_sync_clear),
      .dp_sync_launch_ch  (dp_sync_launch_ch),
      .dp_wr_valid        (dp_wr_valid),
      .dp_wr_ch           (dp_wr_ch),
      .dp_wr_data         (dp_wr_data),
      .upd_valid          (upd_valid),
      .upd_data           (upd_data),
      .sym_valid          (sym_valid),
      .sym_data           (sym_data),
      .loop_lock_loss     (loop_lock_loss),
      .loop_lock_loss_ch  (loop_lock_loss_ch),
      .loop_dd_fallback   (loop_dd_fallback),
      .loop_dd_fallback_ch(loop_dd_fallback_ch)
  );

  // Sync engine
  jnd_sync_engine u_sync (
      .clk              (clk),
      .rst_n            (rst_n),
      .sync_launch_valid(dp_sync_launch),
      .sync_launch_ch   (dp_sync_launch_ch),
      .sync_clear_valid (dp_sync_clear),
      .sync_clear_ch    (dp_sync_launch_ch),
      .sync_look_ch     (dp_sync_ch),
      .sync_look_done   (sync_look_done),
      .sync_look_found  (sync_look_found),
      .sync_look_poff   (sync_look_poff),
      .sync_look_doff   (sync_look_doff),
      .sync_look_pol    (sync_look_pol),
      .sync_look_gen    (sync_look_gen),
      .sync_busy        (sync_busy),
      .sync_rd_req      (sync_rd_req),
      .sync_rd_ch       (sync_rd_ch),
      .sync_rd_grant    (sync_rd_grant),
      .sync_rd_data     (ram_rdata),
      .sync_prof_sel    (sync_prof_sel),
      .sync_prof_word   (sync_prof_word),
      .sync_sc_req_valid(sync_sc_req_valid),
      .sync_sc_req_addr (sync_sc_req_addr),
      .sync_sc_req_ready(sync_sc_req_ready),
      .sync_sc_rsp_valid(sync_sc_rsp_valid),
      .sync_sc_rsp_data (sync_sc_rsp_data)
  );

endmodule
