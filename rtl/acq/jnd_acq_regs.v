// Register window of the acquisition engine. The staging registers are copied
// into a request FIFO of four entries by a push, which we refuse when a field is
// out of range, the input is absent from the build or the FIFO is full. The
// FIFO's read register holds the request in progress, because the control reads
// an entry again only after that request's record. A flush empties the FIFO at once and leaves the flushed
// requests' record fields in a small RAM by sequence number, where the control
// takes them one by one. The handoff templates sit in a small RAM that the host
// reaches through an address and data pair, and a host write to a template that
// a waiting or running request hands off with is refused.
module jnd_acq_regs #(
    parameter integer NUM_INPUTS = 6,
    parameter integer LOG2N_MAX  = 15
) (
    input wire clk,
    input wire rst_n,

    // Unit register bus
    input  wire        unit_req_valid,
    input  wire [ 1:0] unit_req_sel,
    input  wire        unit_req_write,
    input  wire [ 7:0] unit_req_addr,
    input  wire [31:0] unit_req_wdata,
    output reg         acq_rsp_valid,
    output reg         acq_rsp_err,
    output reg  [31:0] acq_rsp_rdata,

    // Request FIFO
    output reg  [  2:0] regs_fifo_level,
    input  wire         ctl_fifo_pop,
    output wire [783:0] regs_fifo_head,

    // Flushed requests waiting for their records
    output wire        regs_flushed_waiting,
    input  wire        ctl_flushed_take,
    output wire [15:0] regs_flushed_seq,
    output wire [ 2:0] regs_flushed_input,
    output wire [ 3:0] regs_flushed_log2n,
    output wire [ 5:0] regs_flushed_segments,
    output wire        regs_flushed_ho_en,
    output wire [ 5:0] regs_flushed_channel,

    // Commands
    output reg regs_abort,
    output reg regs_flush,
    output reg regs_cache_clear,

    // Template reads for a handoff; the host's own accesses go first
    input  wire        ho_tpl_rd_valid,
    input  wire [ 5:0] ho_tpl_rd_addr,
    output wire        regs_tpl_rd_ready,
    output wire [31:0] regs_tpl_rd_data,

    // Status
    input wire        ctl_busy,
    input wire [ 2:0] ctl_stage,
    input wire [15:0] ctl_seq,
    input wire        rec_push,
    input wire        cache_transform_start,
    input wire [ 7:0] cache_occupied,
    input wire [ 7:0] cache_memory,
    input wire        cache_transform_busy
);

  `include "jnd_defs.vh"
  `include "jnd_regs.vh"

  localparam integer WORDS = ACQ_STAGING_WORDS;
  localparam integer ENTRY_W = WORDS * 32 + ACQ_SEQ_W;
  localparam [3:0] LOG2N_LOW = ACQ_LOG2N_MIN[3:0];
  localparam [3:0] LOG2N_HIGH = LOG2N_MAX[3:0];
  localparam [ACQ_FIFO_LEVEL_W-1:0] LEVEL_FULL = ACQ_FIFO_DEPTH[ACQ_FIFO_LEVEL_W-1:0];
  localparam [ACQ_FLUSHED_COUNT_W-1:0] KEPT_FULL = ACQ_FLUSHED_DEPTH[ACQ_FLUSHED_COUNT_W-1:0];
  localparam integer SHORT_W = ACQ_SEQ_W + 1 + CHANNEL_W + INPUT_SEL_W + ACQ_LOG2N_W + ACQ_SEGMENTS_W;
  localparam [31:0] COUNT_MAX = 32'hFFFF_FFFF;
  localparam [1:0] WINDOW_SEL = 2'd0;
  localparam integer TPL_DEPTH = ACQ_TPL_COUNT * ACQ_TPL_WORDS;
  localparam integer TPL_SEL_W = ACQ_TPL_ADDR_W - 4;
  localparam [INPUT_SEL_W-1:0] INPUT_LIMIT = NUM_INPUTS[INPUT_SEL_W-1:0];

  // Named fields of each staging word
  function [31:0] word_mask;
    input [4:0] word;
    reg [31:0] index;
    begin
      index = {27'd0, word};
      case (index)
        ACQW_CFG: word_mask = ACQ_CFG_MASK;
        ACQW_CODE_LEN, ACQW_A_TAPS, ACQW_B_TAPS, ACQW_A_INIT, ACQW_B_INIT:
        word_mask = ACQ_CODE_FIELD_MASK;
        ACQW_CODE_GEN: word_mask = ACQ_CODE_GEN_MASK;
        ACQW_CELLS: word_mask = ACQ_CELLS_MASK;
        ACQW_PEAK: word_mask = ACQ_PEAK_MASK;
        ACQW_HO_CTRL: word_mask = ACQ_HO_CTRL_MASK;
        ACQW_HO_PERIOD_HI: word_mask = ACQ_PERIOD_HI_MASK;
        default: word_mask = 32'hFFFF_FFFF;
      endcase
    end
  endfunction

  // Request stage: the access is registered before it is decoded
  reg        rq_valid_s1;
  reg        rq_write_s1;
  reg [ 7:0] rq_addr_s1;
  reg [31:0] rq_wdata_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_valid_s1 <= 1'b0;
    end else begin
      rq_valid_s1 <= unit_req_valid && (unit_req_sel == WINDOW_SEL);
    end
  end

  always @(posedge clk) begin
    if (unit_req_valid) begin
      rq_write_s1 <= unit_req_write;
      rq_addr_s1  <= unit_req_addr;
      rq_wdata_s1 <= unit_req_wdata;
    end
  end

  // Decode
  wire rq_staging = (rq_addr_s1[1:0] == 2'b00) && (rq_addr_s1 < ACQ_PUSH);
  wire [4:0] rq_word = rq_addr_s1[6:2];
  wire rq_push = rq_write_s1 && (rq_addr_s1 == ACQ_PUSH);
  wire rq_ctrl = rq_write_s1 && (rq_addr_s1 == ACQ_CTRL);
  wire rq_tpl_data = (rq_addr_s1 == ACQ_TPL_DATA);
  wire rq_tpl_addr = (rq_addr_s1 == ACQ_TPL_ADDR);
  wire rq_readable_ro = (rq_addr_s1 == ACQ_STATUS) || (rq_addr_s1 == ACQ_NEXT_SEQ) ||
      (rq_addr_s1 == ACQ_DONE_COUNT) || (rq_addr_s1 == ACQ_REFUSED_COUNT) ||
      (rq_addr_s1 == ACQ_TRANSFORM_COUNT) || (rq_addr_s1 == ACQ_CACHE);
  wire rq_write_only = (rq_addr_s1 == ACQ_PUSH) || (rq_addr_s1 == ACQ_CTRL);
  wire rq_mapped = rq_staging || rq_write_only || rq_tpl_data || rq_tpl_addr || rq_readable_ro;

  // Staging registers
  reg [31:0] stage_word[0:WORDS-1];
  integer word_index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (word_index = 0; word_index < WORDS; word_index = word_index + 1) begin
        stage_word[word_index] <= 32'd0;
      end
    end else if (rq_valid_s1 && rq_write_s1 && rq_staging) begin
      for (word_index = 0; word_index < WORDS; word_index = word_index + 1) begin
        if (rq_word == word_index[4:0]) begin
          stage_word[word_index] <= rq_wdata_s1 & word_mask(rq_word);
        end
      end
    end
  end

  // Push checks, registered from the staging registers, which only change in
  // the cycle after a write, while pushes come several cycles apart
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] stage_cfg = stage_word[ACQW_CFG];
  wire [31:0] stage_rate = stage_word[ACQW_RATE];
  wire [31:0] stage_cells = stage_word[ACQW_CELLS];
  wire [31:0] stage_ho_ctrl = stage_word[ACQW_HO_CTRL];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [3:0] stage_log2n = stage_cfg[ACFG_LOG2N_LSB+:ACQ_LOG2N_W];
  wire [6:0] stage_segments = {1'b0, stage_cfg[ACFG_SEGMENTS_LSB+:ACQ_SEGMENTS_W]};
  wire [INPUT_SEL_W-1:0] stage_input = stage_cfg[ACFG_INPUT_LSB+:INPUT_SEL_W];
  reg [6:0] stage_segments_limit;
  reg stage_ok;
  wire stage_log2n_high_ok;

  // Every size up to 15 exists in a full build, where the check falls away
  generate
    if (LOG2N_MAX < 15) begin : g_size_check
      assign stage_log2n_high_ok = (stage_log2n <= LOG2N_HIGH);
    end else begin : g_size_any
      assign stage_log2n_high_ok = 1'b1;
    end
  endgenerate

  always @(*) begin
    case (stage_log2n)
      4'd12:   stage_segments_limit = 7'd63;
      4'd13:   stage_segments_limit = 7'd31;
      4'd14:   stage_segments_limit = 7'd15;
      default: stage_segments_limit = 7'd7;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_ok <= 1'b0;
    end else begin
      stage_ok <= (stage_log2n >= LOG2N_LOW) && stage_log2n_high_ok &&
          (stage_segments != 7'd0) && (stage_segments <= stage_segments_limit) &&
          (stage_rate >= ACQ_RATE_MIN) && (stage_rate <= ACQ_RATE_MAX) &&
          (stage_cells[ACELLS_FINE_LSB+:ACQ_COUNT_W] != 8'd0) &&
          (stage_cells[ACELLS_COARSE_LSB+:ACQ_COUNT_W] != 8'd0) && (stage_input < INPUT_LIMIT);
    end
  end

  // Request FIFO: one port, so a push waits a cycle when the control pops.
  // Flushed requests without a record still count against the record RAM.
  reg  [            ENTRY_W-1:0] fifo_wdata;
  reg  [                    1:0] fifo_wr_ptr;
  reg  [                    1:0] fifo_rd_ptr;
  reg  [          ACQ_SEQ_W-1:0] rq_next_seq;
  reg  [ACQ_FLUSHED_COUNT_W-1:0] flushed_count;
  reg                            rq_push_wait;
  wire [ACQ_FLUSHED_COUNT_W-1:0] rq_kept = {1'b0, regs_fifo_level} + flushed_count;
  wire                           rq_push_now = (rq_valid_s1 && rq_push) || rq_push_wait;
  wire                           rq_push_ok = stage_ok && (regs_fifo_level != LEVEL_FULL) &&
      (rq_kept != KEPT_FULL);
  wire                           fifo_write = rq_push_now && rq_push_ok && !ctl_fifo_pop;
  wire                           rq_push_done = rq_push_now && !(rq_push_ok && ctl_fifo_pop);

  integer fill_index;

  always @(*) begin
    for (fill_index = 0; fill_index < WORDS; fill_index = fill_index + 1) begin
      fifo_wdata[32*fill_index+:32] = stage_word[fill_index];
    end
    fifo_wdata[ENTRY_W-1-:ACQ_SEQ_W] = rq_next_seq;
  end

  jnd_ram_sp #(
      .WIDTH(ENTRY_W),
      .DEPTH(ACQ_FIFO_DEPTH)
  ) u_fifo (
      .clk      (clk),
      .ram_en   (fifo_write || ctl_fifo_pop),
      .ram_we   (fifo_write),
      .ram_addr (ctl_fifo_pop ? fifo_rd_ptr : fifo_wr_ptr),
      .ram_wdata(fifo_wdata),
      .ram_rdata(regs_fifo_head)
  );

  // A flush takes every waiting request but one popped in the same cycle. A
  // push in that cycle is judged on the levels before it and stays queued.
  wire [ACQ_FLUSHED_COUNT_W-1:0] flush_moved = regs_flush ?
      {1'b0, regs_fifo_level} - {{(ACQ_FLUSHED_COUNT_W - 1) {1'b0}}, ctl_fifo_pop} :
      {ACQ_FLUSHED_COUNT_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_wr_ptr     <= 2'd0;
      fifo_rd_ptr     <= 2'd0;
      regs_fifo_level <= {ACQ_FIFO_LEVEL_W{1'b0}};
      rq_next_seq     <= {ACQ_SEQ_W{1'b0}};
      flushed_count   <= {ACQ_FLUSHED_COUNT_W{1'b0}};
      rq_push_wait    <= 1'b0;
    end else begin
      rq_push_wait <= rq_push_now && rq_push_ok && ctl_fifo_pop;
      if (fifo_write) begin
        fifo_wr_ptr <= fifo_wr_ptr + 2'd1;
        rq_next_seq <= rq_next_seq + 1'b1;
      end
      if (regs_flush) begin
        fifo_rd_ptr <= fifo_wr_ptr;
      end else if (ctl_fifo_pop) begin
        fifo_rd_ptr <= fifo_rd_ptr + 2'd1;
      end
      if (regs_flush) begin
        regs_fifo_level <= {{(ACQ_FIFO_LEVEL_W - 1) {1'b0}}, fifo_write};
      end else if (fifo_write && !ctl_fifo_pop) begin
        regs_fifo_level <= regs_fifo_level + 1'b1;
      end else if (ctl_fifo_pop && !fifo_write) begin
        regs_fifo_level <= regs_fifo_level - 1'b1;
      end
      flushed_count <= flushed_count + flush_moved -
          {{(ACQ_FLUSHED_COUNT_W - 1) {1'b0}}, ctl_flushed_take};
    end
  end

  // Record fields of every accepted request by sequence number. The requests
  // not yet recorded, besides the one in progress, have consecutive numbers
  // that end with the FIFO's newest, and the push check keeps them within
  // the RAM, so the oldest flushed one sits at a fixed distance behind it.
  wire [SHORT_W-1:0] short_wdata = {
    rq_next_seq,
    stage_ho_ctrl[AHO_EN],
    stage_ho_ctrl[AHO_CHANNEL_LSB+:CHANNEL_W],
    stage_input,
    stage_log2n,
    stage_segments[ACQ_SEGMENTS_W-1:0]
  };
  wire [ACQ_FLUSHED_ADDR_W-1:0] flushed_oldest = rq_next_seq[ACQ_FLUSHED_ADDR_W-1:0] -
      regs_fifo_level[ACQ_FLUSHED_ADDR_W-1:0] - flushed_count[ACQ_FLUSHED_ADDR_W-1:0];
  wire [SHORT_W-1:0] short_rdata;

  jnd_ram_1r1w #(
      .WIDTH(SHORT_W),
      .DEPTH(ACQ_FLUSHED_DEPTH)
  ) u_short (
      .clk        (clk),
      .ram_rd_en  (ctl_flushed_take),
      .ram_rd_addr(flushed_oldest),
      .ram_rd_data(short_rdata),
      .ram_wr_en  (fifo_write),
      .ram_wr_addr(rq_next_seq[ACQ_FLUSHED_ADDR_W-1:0]),
      .ram_wr_data(short_wdata)
  );

  assign regs_flushed_waiting = (flushed_count != {ACQ_FLUSHED_COUNT_W{1'b0}});
  assign {regs_flushed_seq, regs_flushed_ho_en, regs_flushed_channel, regs_flushed_input,
          regs_flushed_log2n, regs_flushed_segments} = short_rdata;

  // Template guard: the handoff template of every FIFO slot, and of the
  // request in progress from its pop to its record
  reg  [ ACQ_FIFO_DEPTH-1:0] slot_ho_en;
  reg  [      TPL_SEL_W-1:0] slot_template    [0:ACQ_FIFO_DEPTH-1];
  reg                        running_ho_en;
  reg  [      TPL_SEL_W-1:0] running_template;
  reg  [  ACQ_TPL_COUNT-1:0] tpl_guarded;
  reg  [                1:0] slot_offset;
  integer                    slot_index;
  integer                    guard_index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_ho_en       <= {ACQ_FIFO_DEPTH{1'b0}};
      running_ho_en    <= 1'b0;
      running_template <= {TPL_SEL_W{1'b0}};
      for (slot_index = 0; slot_index < ACQ_FIFO_DEPTH; slot_index = slot_index + 1) begin
        slot_template[slot_index] <= {TPL_SEL_W{1'b0}};
      end
    end else begin
      if (fifo_write) begin
        slot_ho_en[fifo_wr_ptr]    <= stage_ho_ctrl[AHO_EN];
        slot_template[fifo_wr_ptr] <= stage_ho_ctrl[AHO_TEMPLATE_LSB+:TPL_SEL_W];
      end
      if (ctl_fifo_pop) begin
        running_ho_en    <= slot_ho_en[fifo_rd_ptr];
        running_template <= slot_template[fifo_rd_ptr];
      end else if (rec_push) begin
        running_ho_en <= 1'b0;
      end
    end
  end

  always @(*) begin
    for (guard_index = 0; guard_index < ACQ_TPL_COUNT; guard_index = guard_index + 1) begin
      tpl_guarded[guard_index] = running_ho_en && (running_template == guard_index[TPL_SEL_W-1:0]);
    end
    for (slot_index = 0; slot_index < ACQ_FIFO_DEPTH; slot_index = slot_index + 1) begin
      slot_offset = slot_index[1:0] - fifo_rd_ptr;
      if (({1'b0, slot_offset} < regs_fifo_level) && slot_ho_en[slot_index]) begin
        for (guard_index = 0; guard_index < ACQ_TPL_COUNT; guard_index = guard_index + 1) begin
          if (slot_template[slot_index] == guard_index[TPL_SEL_W-1:0]) begin
            tpl_guarded[guard_index] = 1'b1;
          end
        end
      end
    end
  end

  // Template RAM, host first
  reg  [ACQ_TPL_ADDR_W-1:0] tpl_addr;
  wire                      tpl_host = rq_valid_s1 && rq_tpl_data;
  wire                      tpl_refused = tpl_host && rq_write_s1 &&
      tpl_guarded[tpl_addr[ACQ_TPL_ADDR_W-1-:TPL_SEL_W]];
  wire                      tpl_write = tpl_host && rq_write_s1 && !tpl_refused;
  wire                      tpl_read = tpl_host ? !rq_write_s1 : ho_tpl_rd_valid;
  wire [ACQ_TPL_ADDR_W-1:0] tpl_ram_addr = tpl_host ? tpl_addr : ho_tpl_rd_addr;
  wire [              31:0] tpl_ram_rdata;

  jnd_ram_sp #(
      .WIDTH(32),
      .DEPTH(TPL_DEPTH)
  ) u_templates (
      .clk      (clk),
      .ram_en   (tpl_read || tpl_write),
      .ram_we   (tpl_write),
      .ram_addr (tpl_ram_addr),
      .ram_wdata(rq_wdata_s1),
      .ram_rdata(tpl_ram_rdata)
  );

  // The template RAM has no reset, so a flag per word, cleared by reset and
  // set by the host's write, turns a word not yet written into 0 for both
  // readers. The flag is taken with the read and holds with the read data.
  reg  [TPL_DEPTH-1:0] tpl_written;
  reg                  tpl_written_s2;
  wire [         31:0] tpl_rdata = tpl_ram_rdata & {32{tpl_written_s2}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tpl_written    <= {TPL_DEPTH{1'b0}};
      tpl_written_s2 <= 1'b0;
    end else begin
      if (tpl_write) begin
        tpl_written[tpl_addr] <= 1'b1;
      end
      if (tpl_read) begin
        tpl_written_s2 <= tpl_written[tpl_ram_addr];
      end
    end
  end

  assign regs_tpl_rd_ready = !tpl_host;
  assign regs_tpl_rd_data  = tpl_rdata;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tpl_addr <= {ACQ_TPL_ADDR_W{1'b0}};
    end else if (rq_valid_s1 && rq_tpl_addr && rq_write_s1) begin
      tpl_addr <= rq_wdata_s1[ACQ_TPL_ADDR_W-1:0];
    end else if (tpl_host && !tpl_refused) begin
      tpl_addr <= tpl_addr + 1'b1;
    end
  end

  // Commands
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_abort       <= 1'b0;
      regs_flush       <= 1'b0;
      regs_cache_clear <= 1'b0;
    end else begin
      regs_abort       <= rq_valid_s1 && rq_ctrl && rq_wdata_s1[ACTRL_ABORT];
      regs_flush       <= rq_valid_s1 && rq_ctrl && rq_wdata_s1[ACTRL_FLUSH];
      regs_cache_clear <= rq_valid_s1 && rq_ctrl && rq_wdata_s1[ACTRL_CACHE_CLEAR];
    end
  end

  // Counters
  reg [31:0] count_done;
  reg [31:0] count_refused;
  reg [31:0] count_transform;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_done      <= 32'd0;
      count_refused   <= 32'd0;
      count_transform <= 32'd0;
    end else begin
      if (rec_push && count_done != COUNT_MAX) begin
        count_done <= count_done + 32'd1;
      end
      if (rq_push_done && !rq_push_ok && count_refused != COUNT_MAX) begin
        count_refused <= count_refused + 32'd1;
      end
      if (cache_transform_start && count_transform != COUNT_MAX) begin
        count_transform <= count_transform + 32'd1;
      end
    end
  end

  // Read data of the plain registers
  reg [31:0] rq_rdata;
  integer read_index;

  always @(*) begin
    rq_rdata = 32'd0;
    if (rq_staging) begin
      for (read_index = 0; read_index < WORDS; read_index = read_index + 1) begin
        if (rq_word == read_index[4:0]) begin
          rq_rdata = stage_word[read_index];
        end
      end
    end else begin
      case (rq_addr_s1)
        ACQ_TPL_ADDR: rq_rdata = {{(32 - ACQ_TPL_ADDR_W) {1'b0}}, tpl_addr};
        ACQ_STATUS: begin
          rq_rdata[ASTAT_LEVEL_LSB+:ACQ_FIFO_LEVEL_W] = regs_fifo_level;
          rq_rdata[ASTAT_BUSY] = ctl_busy;
          rq_rdata[ASTAT_STAGE_LSB+:ACQ_STAGE_W] = ctl_stage;
          rq_rdata[ASTAT_SEQ_LSB+:ACQ_SEQ_W] = ctl_seq;
        end
        ACQ_NEXT_SEQ: rq_rdata = {{(32 - ACQ_SEQ_W) {1'b0}}, rq_next_seq};
        ACQ_DONE_COUNT: rq_rdata = count_done;
        ACQ_REFUSED_COUNT: rq_rdata = count_refused;
        ACQ_TRANSFORM_COUNT: rq_rdata = count_transform;
        ACQ_CACHE: begin
          rq_rdata[7:0] = cache_occupied;
          rq_rdata[ACACHE_MEM_LSB+:8] = cache_memory;
          rq_rdata[ACACHE_TRANSFORM] = cache_transform_busy;
        end
        default: rq_rdata = 32'd0;
      endcase
    end
  end

  // Answers: template data reads a cycle later than the rest, and a push that
  // met a pop a cycle later too
  reg tpl_read_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acq_rsp_valid <= 1'b0;
      acq_rsp_err   <= 1'b0;
      acq_rsp_rdata <= 32'd0;
      tpl_read_s2   <= 1'b0;
    end else begin
      tpl_read_s2   <= tpl_host && !rq_write_s1;
      acq_rsp_valid <= 1'b0;
      acq_rsp_err   <= 1'b0;
      acq_rsp_rdata <= 32'd0;
      if (tpl_read_s2) begin
        acq_rsp_valid <= 1'b1;
        acq_rsp_rdata <= tpl_rdata;
      end else if (rq_push_done) begin
        acq_rsp_valid <= 1'b1;
        acq_rsp_err   <= !rq_push_ok;
      end else if (rq_valid_s1 && !(rq_push || (rq_tpl_data && !rq_write_s1))) begin
        acq_rsp_valid <= 1'b1;
        if (!rq_mapped || (rq_write_s1 && rq_readable_ro) || tpl_refused) begin
          acq_rsp_err <= 1'b1;
        end else if (!rq_write_s1) begin
          acq_rsp_rdata <= rq_rdata;
        end
      end
    end
  end

endmodule
