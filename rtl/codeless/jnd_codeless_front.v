// Front end of the codeless monitor: per sample it pairs the aiding channel's
// tap with the conditioned sample and decides starts, breaks and integration
// ends, and its phase unit derives the prompt chip phase, the carrier phase
// and the wiped-off sample. The work of one sample is spread over the eight
// cycles after the tap snapshot, and its results reach the delay bank at the
// next snapshot.
module jnd_codeless_front #(
    parameter integer NUM_INPUTS  = 6,
    parameter integer NUM_ENGINES = 8
) (
    clk,
    rst_n,
    tb_tick,
    tb_sample_count,
    cond_i,
    cond_q,
    cond_blank,
    eng_tap_valid,
    eng_tap_slot,
    eng_tap_data,
    loop_lock_loss,
    loop_lock_loss_ch,
    mon_run_write,
    mon_reg_ctrl,
    mon_reg_aid,
    mon_reg_chip_ratio,
    mon_reg_carr_ratio,
    mon_reg_code_offset,
    mon_reg_carr_offset,
    mon_reg_spacing,
    mon_reg_subcarrier,
    mon_upd_valid,
    mon_upd_tag,
    mon_upd_apply,
    mon_upd_tau,
    mon_upd_rate,
    mon_upd_step,
    mon_bank_load,
    mon_bank_valid,
    mon_bank_start,
    mon_bank_dump,
    mon_bank_pp,
    mon_bank_wi,
    mon_bank_wq,
    mon_bank_sc_half,
    mon_bank_cos,
    mon_bank_chip_shift,
    mon_bank_spacing,
    mon_hdr_n_end,
    mon_hdr_channel,
    mon_hdr_gen,
    mon_hdr_len,
    mon_hdr_first,
    mon_hdr_pll_close,
    mon_hdr_sll_close,
    mon_hdr_marked,
    mon_hdr_phi,
    mon_hdr_tag,
    mon_running,
    mon_waiting,
    mon_break_event,
    mon_tap_snapshot,
    mon_tap_pick
);

  `include "jnd_defs.vh"

  localparam integer ABORT_DIFF_W = 16;
  `include "jnd_regs.vh"


  input wire clk;
  input wire rst_n;

  input wire tb_tick;
  // Only the 48 bits that the record carries are kept
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [63:0] tb_sample_count;
  /* verilator lint_on UNUSEDSIGNAL */

  input wire [MAX_INPUTS*CS_W-1:0] cond_i;
  input wire [MAX_INPUTS*CS_W-1:0] cond_q;
  input wire [MAX_INPUTS-1:0] cond_blank;

  input wire [NUM_ENGINES-1:0] eng_tap_valid;
  input wire [3*NUM_ENGINES-1:0] eng_tap_slot;
  input wire [TAP_W*NUM_ENGINES-1:0] eng_tap_data;

  input wire loop_lock_loss;
  input wire [5:0] loop_lock_loss_ch;

  input wire mon_run_write;
  input wire [31:0] mon_reg_ctrl;
  input wire [31:0] mon_reg_aid;
  input wire [15:0] mon_reg_chip_ratio;
  input wire [15:0] mon_reg_carr_ratio;
  input wire [31:0] mon_reg_code_offset;
  input wire [31:0] mon_reg_carr_offset;
  input wire [31:0] mon_reg_spacing;
  input wire [31:0] mon_reg_subcarrier;

  input wire mon_upd_valid;
  input wire [7:0] mon_upd_tag;
  input wire [31:0] mon_upd_apply;
  input wire [31:0] mon_upd_tau;
  input wire [47:0] mon_upd_rate;
  input wire [47:0] mon_upd_step;

  output reg mon_bank_load;
  output reg mon_bank_valid;
  output reg mon_bank_start;
  output reg mon_bank_dump;
  output reg [31:0] mon_bank_pp;
  output reg [10:0] mon_bank_wi;
  output reg [10:0] mon_bank_wq;
  output wire [5:0] mon_bank_sc_half;
  output wire mon_bank_cos;
  output wire [3:0] mon_bank_chip_shift;
  output wire [31:0] mon_bank_spacing;

  output reg [47:0] mon_hdr_n_end;
  output reg [5:0] mon_hdr_channel;
  output reg [7:0] mon_hdr_gen;
  output reg [4:0] mon_hdr_len;
  output reg mon_hdr_first;
  output reg mon_hdr_pll_close;
  output reg mon_hdr_sll_close;
  output reg mon_hdr_marked;
  output reg [47:0] mon_hdr_phi;
  output reg [7:0] mon_hdr_tag;

  output wire mon_running;
  output wire mon_waiting;
  output reg mon_break_event;

  output wire mon_tap_snapshot;
  output wire mon_tap_pick;


  // Sample schedule. The tap of slot s for sample n reaches the hold register
  // TAP_LATENCY + s + 2 cycles after tick n, so a snapshot TAP_LATENCY + 9
  // cycles after the tick holds sample n's tap for every slot, and slot 0 of
  // sample n + 1 overwrites it only in the cycle after.
  localparam integer CAPTURE_PHASE = 2;
  localparam integer SNAP_OFFSET = TAP_LATENCY + CLK_PER_SAMPLE + 1;
  localparam integer SNAP_PHASE_INT = SNAP_OFFSET % CLK_PER_SAMPLE;
  localparam [2:0] SNAP_PHASE = SNAP_PHASE_INT[2:0];
  localparam [2:0] CAPTURE_STEP = CAPTURE_PHASE[2:0];
  localparam [4:0] LEN_MAX = INT_LEN_MAX[4:0];
  localparam integer COND_LAG = (SNAP_OFFSET - CAPTURE_PHASE) / CLK_PER_SAMPLE;
  localparam integer HIST_DEPTH = COND_LAG + 1;
  localparam integer CAPTURE_W = 2 * MAX_INPUTS * CS_W + MAX_INPUTS;
  localparam integer SAMPLE_W = 48;
  localparam integer PICK_LEAD = TAP_LATENCY - 1;
  localparam integer PICK_PHASE_INT = PICK_LEAD % CLK_PER_SAMPLE;
  localparam [2:0] PICK_PHASE = PICK_PHASE_INT[2:0];
  localparam [31:0] PICK_LAG = PICK_LEAD / CLK_PER_SAMPLE;
  localparam [INPUT_SEL_W-1:0] INPUT_LIMIT = NUM_INPUTS[INPUT_SEL_W-1:0];
  localparam integer SELECTS = 1 << INPUT_SEL_W;
  localparam integer PAD_W = (SELECTS - MAX_INPUTS) * CS_W;

  // Phase of the sample grid, 0 in the tick cycle
  reg [2:0] mon_grid_phase;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mon_grid_phase <= 3'd0;
    end else begin
      mon_grid_phase <= tb_tick ? 3'd1 : mon_grid_phase + 1'b1;
    end
  end

  wire [2:0] mon_step = mon_grid_phase - SNAP_PHASE;
  wire mon_snap = (mon_step == 3'd0);

  // Run settings. A sample uses three copies of them, each changed only
  // where no sample of a run is using it: the pick channel before a sample's
  // first slot is compared, the snapshot settings at the decision of the
  // sample before, and the settings in force at the sample's own decision.
  reg [CHANNEL_W-1:0] pick_channel;
  reg [31:0] snap_ctrl;
  reg [31:0] snap_aid;
  reg [15:0] snap_chip_ratio;
  reg [15:0] snap_carr_ratio;
  reg [31:0] snap_code_offset;
  reg [31:0] snap_carr_offset;
  reg [31:0] snap_spacing;
  reg [31:0] snap_subcarrier;
  reg [31:0] inf_ctrl;
  reg [CHANNEL_W-1:0] inf_channel;
  reg [31:0] inf_code_offset;
  reg [31:0] inf_carr_offset;
  reg [31:0] inf_spacing;
  reg [31:0] inf_subcarrier;
  reg run_q;

  wire [ENGINE_W-1:0] pick_engine = pick_channel[CHANNEL_W-1:SLOT_W];
  wire [SLOT_W-1:0] pick_slot = pick_channel[SLOT_W-1:0];
  wire [4:0] inf_len_field = inf_ctrl[MON_CTRL_INT_LEN_LSB+:INT_LEN_W];
  wire [4:0] inf_len = (inf_len_field == 5'd0) ? 5'd1 :
      (inf_len_field > LEN_MAX) ? LEN_MAX : inf_len_field;

  // Tap of the aiding channel
  reg mon_pick_valid_s0;
  reg [TAP_W-1:0] mon_pick_data_s0;
  reg [TAP_W-1:0] mon_hold_data;
  reg mon_hold_fresh;
  reg mon_pick_hit;
  reg [TAP_W-1:0] mon_pick_data;
  integer eng;

  always @(*) begin
    mon_pick_hit  = 1'b0;
    mon_pick_data = {TAP_W{1'b0}};
    for (eng = 0; eng < NUM_ENGINES; eng = eng + 1) begin
      if (pick_engine == eng[ENGINE_W-1:0]) begin
        mon_pick_hit  = eng_tap_valid[eng] && (eng_tap_slot[SLOT_W*eng+:SLOT_W] == pick_slot);
        mon_pick_data = eng_tap_data[TAP_W*eng+:TAP_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mon_pick_valid_s0 <= 1'b0;
      mon_hold_fresh    <= 1'b0;
    end else begin
      mon_pick_valid_s0 <= mon_pick_hit;
      if (mon_pick_valid_s0) begin
        mon_hold_fresh <= 1'b1;
      end else if (mon_snap) begin
        mon_hold_fresh <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    mon_pick_data_s0 <= mon_pick_data;
    if (mon_pick_valid_s0) begin
      mon_hold_data <= mon_pick_data_s0;
    end
  end

  assign mon_tap_snapshot = mon_snap;
  assign mon_tap_pick     = mon_pick_valid_s0;

  // Conditioned samples and their sample counts
  reg [SAMPLE_W-1:0] mon_count_cap;
  reg [CAPTURE_W-1:0] mon_hist_sample[0:HIST_DEPTH-1];
  reg [SAMPLE_W-1:0] mon_hist_count[0:HIST_DEPTH-1];
  integer hist;

  always @(posedge clk) begin
    if (mon_grid_phase == 3'd0) begin
      mon_count_cap <= tb_sample_count[SAMPLE_W-1:0];
    end
    if (mon_grid_phase == CAPTURE_STEP) begin
      mon_hist_sample[0] <= {cond_blank, cond_q, cond_i};
      mon_hist_count[0]  <= mon_count_cap;
      for (hist = 1; hist < HIST_DEPTH; hist = hist + 1) begin
        mon_hist_sample[hist] <= mon_hist_sample[hist-1];
        mon_hist_count[hist]  <= mon_hist_count[hist-1];
      end
    end
  end

  // The register and the engines refuse absent inputs, so a run never sees
  // one. Such a select still reads as blanked, and the captured sample is
  // padded to every select value so that the read stays within it.
  wire [CAPTURE_W-1:0] mon_cap = mon_hist_sample[COND_LAG];
  wire [SELECTS*CS_W-1:0] mon_cap_i = {{PAD_W{1'b0}}, mon_cap[0+:MAX_INPUTS*CS_W]};
  wire [SELECTS*CS_W-1:0] mon_cap_q = {{PAD_W{1'b0}}, mon_cap[MAX_INPUTS*CS_W+:MAX_INPUTS*CS_W]};
  wire [SELECTS-1:0] mon_cap_blank = {
    {(SELECTS - MAX_INPUTS) {1'b1}}, mon_cap[2*MAX_INPUTS*CS_W+:MAX_INPUTS]
  };
  wire [INPUT_SEL_W-1:0] mon_input = snap_aid[MON_AID_OWN_INPUT] ?
      snap_aid[MON_AID_INPUT_LSB+:INPUT_SEL_W] : mon_hold_data[TAP_INPUT_LSB+:INPUT_SEL_W];
  wire mon_input_present = (mon_input < INPUT_LIMIT);

  // Snapshot of one sample
  reg [SAMPLE_W-1:0] mon_n_s1;
  reg mon_fresh_s1;
  reg [TAP_W-1:0] mon_tap_s1;
  reg [CS_W-1:0] mon_si_s1;
  // Local copies of the ratios for the products, to keep their fanout low
  reg [15:0] mon_chip_ratio_s1;
  reg [15:0] mon_carr_ratio_s1;
  reg [CS_W-1:0] mon_sq_s1;
  reg mon_blank_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mon_fresh_s1 <= 1'b0;
    end else if (mon_snap) begin
      mon_fresh_s1 <= mon_hold_fresh;
    end
  end

  always @(posedge clk) begin
    if (mon_snap) begin
      mon_n_s1          <= mon_hist_count[COND_LAG];
      mon_chip_ratio_s1 <= snap_chip_ratio;
      mon_carr_ratio_s1 <= snap_carr_ratio;
      mon_tap_s1        <= mon_hold_data;
      mon_si_s1         <= mon_cap_i[CS_W*mon_input+:CS_W];
      mon_sq_s1         <= mon_cap_q[CS_W*mon_input+:CS_W];
      mon_blank_s1      <= mon_cap_blank[mon_input] || !mon_input_present;
    end
  end

  wire [CARR_PHASE_W-1:0] tap_phase = mon_tap_s1[TAP_CARR_PHASE_LSB+:CARR_PHASE_W];
  wire [ CARR_RATE_W-1:0] tap_rate = mon_tap_s1[TAP_CARR_RATE_LSB+:CARR_RATE_W];
  wire [            11:0] tap_chip = mon_tap_s1[TAP_CHIP_LSB+:12];
  wire [ CODE_FRAC_W-1:0] tap_frac = mon_tap_s1[TAP_CODE_FRAC_LSB+:CODE_FRAC_W];
  wire                    tap_epoch = mon_tap_s1[TAP_EPOCH_LSB];
  wire [  CH_STATE_W-1:0] tap_state = mon_tap_s1[TAP_STATE_LSB+:CH_STATE_W];
  wire [       GEN_W-1:0] tap_gen = mon_tap_s1[TAP_GEN_LSB+:GEN_W];

  // Run state and carrier phase of the next sample
  reg  [       GEN_W-1:0] mon_run_gen;
  reg  [             4:0] mon_epochs;
  reg                     mon_first;
  reg                     mon_marked;
  reg  [             7:0] mon_tag;
  wire [            47:0] mon_phi_next;

  // Sample index against the pending restart, start and update points (step 1)
  reg                     abort_pending;
  reg  [ABORT_DIFF_W-1:0] abort_at;
  reg                     start_wait;
  reg  [            31:0] start_after;
  reg                     upd_pending;
  reg  [             7:0] upd_tag;
  reg  [            31:0] upd_apply;
  reg  [            31:0] upd_tau;
  reg  [            47:0] upd_rate;
  reg  [            47:0] upd_step;

  reg                     mon_abort_due_s2;
  reg                     mon_abort_next_s2;
  reg                     mon_start_ok_s2;
  reg                     mon_apply_due_s2;
  reg                     mon_active_s2;
  reg                     mon_gen_ok_s2;

  // A pending abort point is never more than a few samples from the sample in
  // hand, so the low half of the difference gives its sign and we keep the
  // subtract short enough for one cycle
  wire [ABORT_DIFF_W-1:0] mon_abort_diff = mon_n_s1[ABORT_DIFF_W-1:0] - abort_at;
  // Only the sign of the difference is used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [            31:0] mon_start_diff = mon_n_s1[31:0] - start_after;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                    mon_abort_hit = abort_pending && !mon_abort_diff[ABORT_DIFF_W-1];
  wire                    mon_start_hit = !start_wait || !mon_start_diff[31];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mon_abort_due_s2  <= 1'b0;
      mon_abort_next_s2 <= 1'b0;
      mon_start_ok_s2   <= 1'b0;
      mon_apply_due_s2  <= 1'b0;
      mon_active_s2     <= 1'b0;
      mon_gen_ok_s2     <= 1'b0;
    end else if (mon_step == 3'd1) begin
      mon_abort_due_s2  <= mon_abort_hit;
      mon_abort_next_s2 <= abort_pending && (mon_abort_diff == {ABORT_DIFF_W{1'b1}});
      mon_start_ok_s2   <= mon_start_hit;
      mon_apply_due_s2  <= upd_pending && (upd_tag == mon_tag) && (upd_apply == mon_n_s1[31:0]);
      mon_active_s2     <= mon_fresh_s1 && (tap_state == CH_ACTIVE);
      mon_gen_ok_s2     <= (tap_gen == mon_run_gen);
    end
  end


  wire mon_enable = mon_reg_ctrl[MON_CTRL_ENABLE];
  wire mon_break = run_q && !mon_abort_due_s2 && (!mon_active_s2 || !mon_gen_ok_s2);
  wire mon_continue = run_q && !mon_abort_due_s2 && mon_active_s2 && mon_gen_ok_s2;
  wire [4:0] mon_epochs_next = mon_epochs + {4'd0, tap_epoch};
  wire mon_end = mon_continue && tap_epoch && (mon_epochs_next == inf_len);
  wire mon_restart = mon_end && mon_marked;
  wire mon_start = (!mon_continue || mon_restart) && mon_enable && mon_start_ok_s2 &&
      mon_active_s2 && tap_epoch;
  wire mon_keep = mon_continue && !mon_restart;
  wire mon_apply = mon_keep && mon_apply_due_s2;

  // Decisions (step 2)
  reg mon_valid_s3;
  reg mon_start_q;
  reg mon_dump_s3;
  reg mon_apply_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q           <= 1'b0;
      mon_valid_s3    <= 1'b0;
      mon_start_q     <= 1'b0;
      mon_dump_s3     <= 1'b0;
      mon_apply_s3    <= 1'b0;
      mon_break_event <= 1'b0;
      mon_epochs      <= 5'd0;
      mon_first       <= 1'b0;
      mon_tag         <= 8'd0;
      mon_run_gen     <= {GEN_W{1'b0}};
    end else begin
      mon_break_event <= 1'b0;
      if (mon_step == 3'd2) begin
        run_q           <= mon_keep || mon_start;
        // An end that cannot restart yet still passes its sample on, so the
        // sums dump and its record goes out
        mon_valid_s3    <= mon_keep || mon_start || mon_end;
        mon_start_q     <= mon_start;
        mon_dump_s3     <= mon_end;
        mon_apply_s3    <= mon_apply;
        mon_break_event <= mon_break || mon_restart;
        if (mon_start) begin
          mon_epochs  <= 5'd0;
          mon_first   <= 1'b1;
          mon_tag     <= mon_tag + 1'b1;
          mon_run_gen <= tap_gen;
        end else if (mon_end) begin
          mon_epochs <= 5'd0;
          mon_first  <= 1'b0;
        end else if (mon_continue) begin
          mon_epochs <= mon_epochs_next;
        end
      end
    end
  end

  // Pick channel, loaded before slot 0 of sample n is compared. The run
  // state then covers only samples up to n - 2, which is enough, because a
  // sample that starts a run follows no write by less than two samples.
  wire [ABORT_DIFF_W-1:0] pick_sample = tb_sample_count[ABORT_DIFF_W-1:0] - PICK_LAG[ABORT_DIFF_W-1:0];
  // Only the sign of the difference is used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ABORT_DIFF_W-1:0] pick_abort_diff = pick_sample - abort_at;
  /* verilator lint_on UNUSEDSIGNAL */
  wire pick_free = !run_q || (abort_pending && !pick_abort_diff[ABORT_DIFF_W-1]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_channel <= {CHANNEL_W{1'b0}};
    end else if ((mon_grid_phase == PICK_PHASE) && pick_free) begin
      pick_channel <= mon_reg_aid[MON_AID_CH_LSB+:CHANNEL_W];
    end
  end

  // Snapshot settings of the next sample, unless the run goes on into it
  wire snap_load = (mon_step == 3'd2) && (!(mon_keep || mon_start) || mon_abort_next_s2);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_ctrl        <= 32'd0;
      snap_aid         <= 32'd0;
      snap_chip_ratio  <= 16'd0;
      snap_carr_ratio  <= 16'd0;
      snap_code_offset <= 32'd0;
      snap_carr_offset <= 32'd0;
      snap_spacing     <= 32'd0;
      snap_subcarrier  <= 32'd0;
    end else if (snap_load) begin
      snap_ctrl        <= mon_reg_ctrl;
      snap_aid         <= mon_reg_aid;
      snap_chip_ratio  <= mon_reg_chip_ratio;
      snap_carr_ratio  <= mon_reg_carr_ratio;
      snap_code_offset <= mon_reg_code_offset;
      snap_carr_offset <= mon_reg_carr_offset;
      snap_spacing     <= mon_reg_spacing;
      snap_subcarrier  <= mon_reg_subcarrier;
    end
  end

  // Settings in force, taken from this sample's snapshot settings unless the
  // run goes on. The bank may still be visiting the sample before with them,
  // which matters only to an integration that an abort discards.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inf_ctrl        <= 32'd0;
      inf_channel     <= {CHANNEL_W{1'b0}};
      inf_code_offset <= 32'd0;
      inf_carr_offset <= 32'd0;
      inf_spacing     <= 32'd0;
      inf_subcarrier  <= 32'd0;
    end else if ((mon_step == 3'd2) && !mon_keep) begin
      inf_ctrl        <= snap_ctrl;
      inf_channel     <= snap_aid[MON_AID_CH_LSB+:CHANNEL_W];
      inf_code_offset <= snap_code_offset;
      inf_carr_offset <= snap_carr_offset;
      inf_spacing     <= snap_spacing;
      inf_subcarrier  <= snap_subcarrier;
    end
  end

  // Loss-of-lock mark of the integration in progress. A loss reported in the
  // decision cycle belongs to the run that goes on after that sample.
  wire mark_run = (mon_step == 3'd2) ? (mon_keep || mon_start) : run_q;
  wire [CHANNEL_W-1:0] mark_channel = ((mon_step == 3'd2) && !mon_keep) ?
      snap_aid[MON_AID_CH_LSB+:CHANNEL_W] : inf_channel;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mon_marked <= 1'b0;
    end else if (loop_lock_loss && mark_run && (loop_lock_loss_ch == mark_channel)) begin
      mon_marked <= 1'b1;
    end else if ((mon_step == 3'd2) && (mon_end || mon_start || !mon_continue)) begin
      mon_marked <= 1'b0;
    end
  end

  // Restart and start points from register writes. The write is answered in
  // this cycle, so m is the sample count now. A write in the cycle that takes
  // the pending abort sets the next one, so it is never lost.
  wire [31:0] mon_write_point = tb_sample_count[31:0] + 32'd2;
  wire mon_abort_take = (mon_step == 3'd1) && mon_abort_hit;
  wire mon_start_take = (mon_step == 3'd1) && mon_start_hit;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_pending <= 1'b0;
      abort_at      <= {ABORT_DIFF_W{1'b0}};
      start_wait    <= 1'b0;
      start_after   <= 32'd0;
    end else if (mon_run_write) begin
      if (!abort_pending || mon_abort_take) begin
        abort_at <= mon_write_point[ABORT_DIFF_W-1:0];
      end
      abort_pending <= 1'b1;
      start_wait    <= 1'b1;
      start_after   <= mon_write_point;
    end else begin
      if (mon_abort_take) begin
        abort_pending <= 1'b0;
      end
      if (mon_start_take) begin
        start_wait <= 1'b0;
      end
    end
  end

  // Loop update waiting for its sample
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_pending <= 1'b0;
      upd_tag     <= 8'd0;
      upd_apply   <= 32'd0;
      upd_tau     <= 32'd0;
      upd_rate    <= 48'd0;
      upd_step    <= 48'd0;
    end else if (mon_upd_valid) begin
      upd_pending <= 1'b1;
      upd_tag     <= mon_upd_tag;
      upd_apply   <= mon_upd_apply;
      upd_tau     <= mon_upd_tau;
      upd_rate    <= mon_upd_rate;
      upd_step    <= mon_upd_step;
    end else if ((mon_step == 3'd2) && (mon_apply || mon_start)) begin
      upd_pending <= 1'b0;
    end else if (upd_pending && (upd_tag != mon_tag)) begin
      upd_pending <= 1'b0;
    end
  end

  // Dump header, taken with the decisions of an integration end
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mon_hdr_n_end     <= {SAMPLE_W{1'b0}};
      mon_hdr_channel   <= 6'd0;
      mon_hdr_gen       <= 8'd0;
      mon_hdr_len       <= 5'd0;
      mon_hdr_first     <= 1'b0;
      mon_hdr_pll_close <= 1'b0;
      mon_hdr_sll_close <= 1'b0;
      mon_hdr_marked    <= 1'b0;
      mon_hdr_phi       <= 48'd0;
      mon_hdr_tag       <= 8'd0;
    end else if ((mon_step == 3'd2) && mon_end) begin
      mon_hdr_n_end     <= mon_n_s1;
      mon_hdr_channel   <= inf_channel;
      mon_hdr_gen       <= mon_run_gen;
      mon_hdr_len       <= inf_len;
      mon_hdr_first     <= mon_first;
      mon_hdr_pll_close <= inf_ctrl[MON_CTRL_PLL_CLOSE];
      mon_hdr_sll_close <= inf_ctrl[MON_CTRL_SLL_CLOSE];
      mon_hdr_marked    <= mon_marked;
      mon_hdr_phi       <= mon_phi_next;
      mon_hdr_tag       <= mon_tag;
    end
  end

  // Phase arithmetic and wipe-off
  wire [      31:0] mon_pp_s8;
  wire [WIPE_W-1:0] mon_wi_s8;
  wire [WIPE_W-1:0] mon_wq_s8;

  jnd_codeless_phase u_phase (
      .clk              (clk),
      .rst_n            (rst_n),
      .mon_step         (mon_step),
      .mon_chip_ratio_s1(mon_chip_ratio_s1),
      .mon_carr_ratio_s1(mon_carr_ratio_s1),
      .tap_phase        (tap_phase),
      .tap_rate         (tap_rate),
      .tap_chip         (tap_chip),
      .tap_frac         (tap_frac),
      .mon_si_s1        (mon_si_s1),
      .mon_sq_s1        (mon_sq_s1),
      .mon_blank_s1     (mon_blank_s1),
      .mon_start_q      (mon_start_q),
      .mon_apply_s3     (mon_apply_s3),
      .upd_tau          (upd_tau),
      .upd_rate         (upd_rate),
      .upd_step         (upd_step),
      .inf_code_offset  (inf_code_offset),
      .inf_carr_offset  (inf_carr_offset),
      .mon_pp_s8        (mon_pp_s8),
      .mon_wi_s8        (mon_wi_s8),
      .mon_wq_s8        (mon_wq_s8),
      .mon_phi_next     (mon_phi_next)
  );


  // Hand-over to the delay bank at the next snapshot
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mon_bank_load  <= 1'b0;
      mon_bank_valid <= 1'b0;
      mon_bank_start <= 1'b0;
      mon_bank_dump  <= 1'b0;
      mon_bank_pp    <= 32'd0;
      mon_bank_wi    <= {WIPE_W{1'b0}};
      mon_bank_wq    <= {WIPE_W{1'b0}};
    end else begin
      mon_bank_load <= mon_snap;
      if (mon_snap) begin
        mon_bank_valid <= mon_valid_s3;
        mon_bank_start <= mon_start_q;
        mon_bank_dump  <= mon_dump_s3;
        mon_bank_pp    <= mon_pp_s8;
        mon_bank_wi    <= mon_wi_s8;
        mon_bank_wq    <= mon_wq_s8;
      end
    end
  end

  assign mon_bank_sc_half    = inf_subcarrier[MON_SC_HALF_LSB+:MON_SC_HALF_W];
  assign mon_bank_cos        = inf_subcarrier[MON_SC_COS];
  assign mon_bank_chip_shift = inf_subcarrier[MON_CHIP_SHIFT_LSB+:MON_CHIP_SHIFT_W];
  assign mon_bank_spacing    = inf_spacing;
  assign mon_running         = run_q;
  assign mon_waiting         = !run_q && mon_enable;

endmodule
