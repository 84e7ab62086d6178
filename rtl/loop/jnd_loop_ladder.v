// Tracking ladder of one issue: the lock and loss counts, the sign histories,
// the sync result and the stage that the update requests, all decided in cycle
// 43 from the issue's values of cycle 3 and the lock, FLL and sync results.
// In cycle 47 the discriminator choice gives the new DDU and DN and the
// fallback event. The decisions wait for the update in cycle 99 in eight-entry
// arrays.
module jnd_loop_ladder (
    input wire clk,

    // Issue valid and tag of every cycle, of which this unit reads its own
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [ 99:0] ladder_valid,
    input wire [399:0] ladder_tag_flat,
    /* verilator lint_on UNUSEDSIGNAL */

    // Issue values in cycle 3
    input wire         dp_prev_s3,
    input wire [  1:0] dp_ladder_s3,
    input wire         dp_spol_s3,
    input wire [  6:0] dp_spoff_s3,
    input wire [  6:0] dp_sdoff_s3,
    input wire [  7:0] dp_count_s3,
    input wire [  7:0] dp_fill_s3,
    input wire [127:0] dp_hp_s3,
    input wire [127:0] dp_hd_s3,
    input wire         dp_pilot_s3,
    input wire         dp_wipe_s3,
    input wire         dp_long_s3,
    input wire         dp_pol_s3,
    input wire [  6:0] dp_poff_s3,
    input wire [  6:0] dp_doff_s3,
    input wire [  7:0] dp_gen_s3,
    input wire         dp_sign_p_s3,
    input wire         dp_sign_d_s3,
    input wire         dp_ddu_s3,
    input wire [  7:0] dp_dn_s3,

    // Lock, FLL and sync results
    input wire        lock_pll_ind,
    input wire [ 7:0] lock_cn0,
    input wire        disc_fll_ind_s43,
    input wire [15:0] disc_lock_counts_s42,
    input wire        sync_look_done,
    input wire        sync_look_found,
    input wire [ 6:0] sync_look_poff,
    input wire [ 6:0] sync_look_doff,
    input wire        sync_look_pol,
    input wire [ 7:0] sync_look_gen,
    input wire        sync_look_busy,
    input wire        disc_dd_sel_s47,

    output reg         ladder_fll_run_s42,
    output reg [  1:0] ladder_state_s99,
    output reg [  7:0] ladder_count_s99,
    output reg [  7:0] ladder_fill_s99,
    output reg [127:0] ladder_hp_s99,
    output reg [127:0] ladder_hd_s99,
    output reg         ladder_prev_s99,
    output reg         ladder_spol_s99,
    output reg [  6:0] ladder_spoff_s99,
    output reg [  6:0] ladder_sdoff_s99,
    output reg         ladder_loss_s99,
    output reg         ladder_launch_s99,
    output reg [ 15:0] ladder_status_s99,
    output reg [ 15:0] ladder_stage_s99,
    output reg         ladder_pilot_s99,
    output reg [  6:0] ladder_poff_s99,
    output reg [  6:0] ladder_doff_s99,
    output reg [  7:0] ladder_gen_s99,
    output reg         ladder_ddu_s99,
    output reg [  7:0] ladder_dn_s99,
    output reg         ladder_fallback_s99
);

  `include "jnd_defs.vh"

  wire [3:0] ladder_tag16[0:99];
  wire [2:0] ladder_tag8 [0:99];
  genvar tag_index;
  generate
    for (tag_index = 0; tag_index < 100; tag_index = tag_index + 1) begin : g_tag
      assign ladder_tag16[tag_index] = ladder_tag_flat[tag_index*4+:4];
      assign ladder_tag8[tag_index]  = ladder_tag_flat[tag_index*4+:3];
    end
  endgenerate

  // ---------------------------------------------------------------------
  // Cycle 3: values of the issue
  reg lp_prev_tag_s4[0:7];
  reg lp_prev_s4;
  reg lp_prev_s43;
  reg [1:0] lp_ladder_tag_s4[0:7];
  reg [1:0] lp_ladder_s4;
  reg [1:0] lp_ladder_s43;
  reg lp_spol_tag_s4[0:7];
  reg lp_spol_s4;
  reg lp_spol_s43;
  reg [6:0] lp_spoff_tag_s4[0:7];
  reg [6:0] lp_spoff_s4;
  reg [6:0] lp_spoff_s43;
  reg [6:0] lp_sdoff_tag_s4[0:7];
  reg [6:0] lp_sdoff_s4;
  reg [6:0] lp_sdoff_s43;
  reg [7:0] lp_count_tag_s4[0:7];
  reg [7:0] lp_count_s4;
  reg [7:0] lp_count_s43;
  reg [7:0] lp_fill_tag_s4[0:7];
  reg [7:0] lp_fill_s4;
  reg [7:0] lp_fill_s43;
  reg [127:0] lp_hp_tag_s4[0:7];
  reg [127:0] lp_hp_s4;
  reg [127:0] lp_hp_s43;
  reg [127:0] lp_hd_tag_s4[0:7];
  reg [127:0] lp_hd_s4;
  reg [127:0] lp_hd_s43;
  reg lp_pilot_tag_s4[0:15];
  reg lp_pilot_s4;
  reg lp_pilot_s43;
  reg lp_wipe_tag_s4[0:7];
  reg lp_wipe_s4;
  reg lp_wipe_s43;
  reg lp_long_tag_s4[0:7];
  reg lp_long_s4;
  reg lp_long_s43;
  reg lp_pol_tag_s4[0:7];
  reg lp_pol_s4;
  reg lp_pol_s43;
  reg [6:0] lp_poff_tag_s4[0:15];
  reg [6:0] lp_poff_s4;
  reg [6:0] lp_poff_s43;
  reg [6:0] lp_doff_tag_s4[0:15];
  reg [6:0] lp_doff_s4;
  reg [6:0] lp_doff_s43;
  reg [7:0] lp_gen_tag_s4[0:15];
  reg [7:0] lp_gen_s4;
  reg [7:0] lp_gen_s43;
  reg lp_sign_p_tag_s4[0:7];
  reg lp_sign_p_s4;
  reg lp_sign_p_s43;
  reg lp_sign_d_tag_s4[0:7];
  reg lp_sign_d_s4;
  reg lp_sign_d_s43;
  reg lp_fll_run_tag_s8[0:7];
  reg lp_fll_run_s8;
  reg lp_ddu_tag_s4[0:7];
  reg lp_ddu_s4;
  reg lp_ddu_s47;
  reg [7:0] lp_dn_tag_s4[0:7];
  reg [7:0] lp_dn_s4;
  reg [7:0] lp_dn_s47;

  always @(posedge clk) begin
    if (ladder_valid[3]) begin
      lp_prev_s4 <= dp_prev_s3;
      lp_ladder_s4 <= dp_ladder_s3;
      lp_spol_s4 <= dp_spol_s3;
      lp_spoff_s4 <= dp_spoff_s3;
      lp_sdoff_s4 <= dp_sdoff_s3;
      lp_count_s4 <= dp_count_s3;
      lp_fill_s4 <= dp_fill_s3;
      lp_hp_s4 <= dp_hp_s3;
      lp_hd_s4 <= dp_hd_s3;
      lp_pilot_s4 <= dp_pilot_s3;
      lp_wipe_s4 <= dp_wipe_s3;
      lp_long_s4 <= dp_long_s3;
      lp_pol_s4 <= dp_pol_s3;
      lp_poff_s4 <= dp_poff_s3;
      lp_doff_s4 <= dp_doff_s3;
      lp_gen_s4 <= dp_gen_s3;
      lp_sign_p_s4 <= dp_sign_p_s3;
      lp_sign_d_s4 <= dp_sign_d_s3;
      lp_ddu_s4 <= dp_ddu_s3;
      lp_dn_s4 <= dp_dn_s3;
    end
    // The FLL runs in pull-in from the second pilot dump on
    if (ladder_valid[7]) begin
      lp_fll_run_s8 <= lp_pilot_s4 && (lp_ladder_s4 == LADDER_PULL_IN) && lp_prev_s4;
    end
  end

  // ---------------------------------------------------------------------
  // Cycle 43: tracking ladder, histories and sync
  reg [1:0] lp_ladder_tag_s44[0:7];
  reg [1:0] lp_ladder_s44;
  reg [7:0] lp_count_tag_s44[0:7];
  reg [7:0] lp_count_s44;
  reg [7:0] lp_fill_tag_s44[0:7];
  reg [7:0] lp_fill_s44;
  reg [127:0] lp_hp_tag_s44[0:7];
  reg [127:0] lp_hp_s44;
  reg [127:0] lp_hd_tag_s44[0:7];
  reg [127:0] lp_hd_s44;
  reg lp_prev_tag_s44[0:7];
  reg lp_prev_s44;
  reg lp_spol_tag_s44[0:7];
  reg lp_spol_s44;
  reg [6:0] lp_spoff_tag_s44[0:7];
  reg [6:0] lp_spoff_s44;
  reg [6:0] lp_sdoff_tag_s44[0:7];
  reg [6:0] lp_sdoff_s44;
  reg lp_loss_tag_s44[0:7];
  reg lp_loss_s44;
  reg lp_launch_tag_s44[0:7];
  reg lp_launch_s44;
  reg [15:0] lp_status_tag_s44[0:7];
  reg [15:0] lp_status_s44;
  reg [15:0] lp_stage_tag_s44[0:7];
  reg [15:0] lp_stage_s44;

  wire [7:0] ladder_lock_raw_s43 = disc_lock_counts_s42[7:0];
  wire [7:0] ladder_loss_raw_s43 = disc_lock_counts_s42[15:8];
  wire [7:0] ladder_lock_count_s43 = (ladder_lock_raw_s43 == 8'd0) ? 8'd1 : ladder_lock_raw_s43;
  wire [7:0] ladder_loss_count_s43 = (ladder_loss_raw_s43 == 8'd0) ? 8'd1 : ladder_loss_raw_s43;

  // Next state of the issue, decided in cycle 43
  reg [1:0] ladder_state_s43;
  reg [7:0] ladder_count_s43;
  reg [7:0] ladder_fill_s43;
  reg [127:0] ladder_hp_s43;
  reg [127:0] ladder_hd_s43;
  reg ladder_prev_s43;
  reg ladder_spol_s43;
  reg [6:0] ladder_spoff_s43;
  reg [6:0] ladder_sdoff_s43;
  reg ladder_loss_s43;
  reg ladder_launch_s43;
  reg [7:0] ladder_count_up_s43;
  reg ladder_sync_ready_s43;
  reg ladder_synced_s43;
  reg [6:0] ladder_req_poff_s43;
  reg [6:0] ladder_req_doff_s43;
  reg ladder_req_pol_s43;
  reg ladder_req_valid_s43;

  always @(*) begin
    ladder_state_s43 = lp_ladder_s43;
    ladder_count_s43 = lp_count_s43;
    ladder_fill_s43 = lp_fill_s43;
    ladder_hp_s43 = lp_hp_s43;
    ladder_hd_s43 = lp_hd_s43;
    ladder_prev_s43 = lp_prev_s43;
    ladder_spol_s43 = lp_spol_s43;
    ladder_spoff_s43 = lp_spoff_s43;
    ladder_sdoff_s43 = lp_sdoff_s43;
    ladder_loss_s43 = 1'b0;
    ladder_launch_s43 = 1'b0;
    ladder_count_up_s43 = (lp_count_s43 == 8'd255) ? 8'd255 : lp_count_s43 + 8'd1;
    ladder_sync_ready_s43 = sync_look_done && sync_look_found && (sync_look_gen == lp_gen_s43);

    if (lp_pilot_s43) begin
      ladder_prev_s43 = 1'b1;
      if (lp_ladder_s43 == LADDER_PULL_IN) begin
        ladder_count_s43 = lock_pll_ind ? ladder_count_up_s43 : 8'd0;
        if (ladder_count_s43 >= ladder_lock_count_s43) begin
          ladder_state_s43 = LADDER_PHASE_LOCK;
          ladder_count_s43 = 8'd0;
          ladder_fill_s43  = 8'd0;
          ladder_hp_s43    = 128'd0;
          ladder_hd_s43    = 128'd0;
        end
      end else begin
        ladder_count_s43 = lock_pll_ind ? 8'd0 : ladder_count_up_s43;
        if (ladder_count_s43 >= ladder_loss_count_s43) begin
          ladder_state_s43 = LADDER_PULL_IN;
          ladder_count_s43 = 8'd0;
          ladder_fill_s43  = 8'd0;
          ladder_hp_s43    = 128'd0;
          ladder_hd_s43    = 128'd0;
          ladder_prev_s43  = 1'b0;
          ladder_spol_s43  = 1'b0;
          ladder_loss_s43  = 1'b1;
        end else if (lp_ladder_s43 == LADDER_PHASE_LOCK) begin
          if (ladder_sync_ready_s43) begin
            ladder_state_s43 = LADDER_SYNC;
            ladder_spoff_s43 = sync_look_poff;
            ladder_sdoff_s43 = sync_look_doff;
            ladder_spol_s43  = sync_look_pol;
          end else begin
            ladder_hp_s43 = {lp_hp_s43[126:0], lp_sign_p_s43};
            ladder_hd_s43 = {lp_hd_s43[126:0], lp_sign_d_s43};
            ladder_fill_s43 = (lp_fill_s43 >= 8'd128) ? 8'd128 : lp_fill_s43 + 8'd1;
            ladder_launch_s43 = (ladder_fill_s43 == 8'd128) && !sync_look_busy;
          end
        end else if (lp_ladder_s43 == LADDER_SYNC) begin
          if (lp_wipe_s43 && lp_long_s43) begin
            ladder_state_s43 = LADDER_LOCKED;
          end
        end
      end
    end

    // Requested stage
    ladder_synced_s43 = ladder_state_s43[1];
    ladder_req_poff_s43 = ladder_synced_s43 ? ladder_spoff_s43 : lp_poff_s43;
    ladder_req_doff_s43 = ladder_synced_s43 ? ladder_sdoff_s43 : lp_doff_s43;
    ladder_req_pol_s43 = ladder_synced_s43 ? ladder_spol_s43 : 1'b0;
    ladder_req_valid_s43 = (ladder_req_poff_s43 != lp_poff_s43) ||
        (ladder_req_doff_s43 != lp_doff_s43) || (ladder_req_pol_s43 != lp_pol_s43) ||
        (ladder_synced_s43 != lp_wipe_s43) || (ladder_synced_s43 != lp_long_s43);
  end

  always @(posedge clk) begin
    if (ladder_valid[43]) begin
      lp_ladder_s44 <= ladder_state_s43;
      lp_count_s44 <= ladder_count_s43;
      lp_fill_s44 <= ladder_fill_s43;
      lp_hp_s44 <= ladder_hp_s43;
      lp_hd_s44 <= ladder_hd_s43;
      lp_prev_s44 <= ladder_prev_s43;
      lp_spol_s44 <= ladder_spol_s43;
      lp_spoff_s44 <= ladder_spoff_s43;
      lp_sdoff_s44 <= ladder_sdoff_s43;
      lp_loss_s44 <= ladder_loss_s43;
      lp_launch_s44 <= ladder_launch_s43;
      lp_status_s44 <= {
        lock_cn0,
        ladder_synced_s43,
        ladder_synced_s43,
        ladder_synced_s43,
        ladder_req_pol_s43,
        disc_fll_ind_s43,
        lock_pll_ind,
        ladder_state_s43
      };
      lp_stage_s44 <= {
        ladder_req_valid_s43, ladder_req_poff_s43, ladder_req_doff_s43, ladder_req_pol_s43
      };
    end
  end

  // ---------------------------------------------------------------------
  // Cycle 47: double-delta in use, locked count and fallback
  reg lp_ddu_tag_s48[0:7];
  reg lp_ddu_s48;
  reg [7:0] lp_dn_tag_s48[0:7];
  reg [7:0] lp_dn_s48;
  reg lp_fallback_tag_s48[0:7];
  reg lp_fallback_s48;
  reg lp_synced_tag_s48[0:7];
  reg lp_synced_s48;

  wire ladder_locked_s47 = (lp_ladder_s44 == LADDER_LOCKED);
  wire ladder_ddu_s47 = disc_dd_sel_s47 && ladder_locked_s47;

  always @(posedge clk) begin
    if (ladder_valid[47]) begin
      lp_ddu_s48 <= ladder_ddu_s47;
      if (!ladder_locked_s47) begin
        lp_dn_s48 <= 8'd0;
      end else if (lp_dn_s47 == 8'd255) begin
        lp_dn_s48 <= 8'd255;
      end else begin
        lp_dn_s48 <= lp_dn_s47 + 8'd1;
      end
      lp_fallback_s48 <= lp_pilot_s43 && lp_ddu_s47 && !ladder_ddu_s47;
      lp_synced_s48   <= (lp_ladder_s44 == LADDER_SYNC) || (ladder_locked_s47 && !ladder_ddu_s47);
    end
  end

  // Values read more than eight cycles on: tag arrays, and fetches a cycle ahead of use
  always @(posedge clk) begin
    if (ladder_valid[4]) begin
      lp_prev_tag_s4[ladder_tag8[4]] <= lp_prev_s4;
      lp_ladder_tag_s4[ladder_tag8[4]] <= lp_ladder_s4;
      lp_spol_tag_s4[ladder_tag8[4]] <= lp_spol_s4;
      lp_spoff_tag_s4[ladder_tag8[4]] <= lp_spoff_s4;
      lp_sdoff_tag_s4[ladder_tag8[4]] <= lp_sdoff_s4;
      lp_count_tag_s4[ladder_tag8[4]] <= lp_count_s4;
      lp_fill_tag_s4[ladder_tag8[4]] <= lp_fill_s4;
      lp_hp_tag_s4[ladder_tag8[4]] <= lp_hp_s4;
      lp_hd_tag_s4[ladder_tag8[4]] <= lp_hd_s4;
      lp_pilot_tag_s4[ladder_tag16[4]] <= lp_pilot_s4;
      lp_wipe_tag_s4[ladder_tag8[4]] <= lp_wipe_s4;
      lp_long_tag_s4[ladder_tag8[4]] <= lp_long_s4;
      lp_pol_tag_s4[ladder_tag8[4]] <= lp_pol_s4;
      lp_poff_tag_s4[ladder_tag16[4]] <= lp_poff_s4;
      lp_doff_tag_s4[ladder_tag16[4]] <= lp_doff_s4;
      lp_gen_tag_s4[ladder_tag16[4]] <= lp_gen_s4;
      lp_sign_p_tag_s4[ladder_tag8[4]] <= lp_sign_p_s4;
      lp_sign_d_tag_s4[ladder_tag8[4]] <= lp_sign_d_s4;
      lp_ddu_tag_s4[ladder_tag8[4]] <= lp_ddu_s4;
      lp_dn_tag_s4[ladder_tag8[4]] <= lp_dn_s4;
    end
    if (ladder_valid[46]) begin
      lp_ddu_s47 <= lp_ddu_tag_s4[ladder_tag8[46]];
      lp_dn_s47  <= lp_dn_tag_s4[ladder_tag8[46]];
    end
    if (ladder_valid[48]) begin
      lp_ddu_tag_s48[ladder_tag8[48]] <= lp_ddu_s48;
      lp_dn_tag_s48[ladder_tag8[48]] <= lp_dn_s48;
      lp_fallback_tag_s48[ladder_tag8[48]] <= lp_fallback_s48;
      lp_synced_tag_s48[ladder_tag8[48]] <= lp_synced_s48;
    end
    if (ladder_valid[8]) begin
      lp_fll_run_tag_s8[ladder_tag8[8]] <= lp_fll_run_s8;
    end
    if (ladder_valid[41]) begin
      ladder_fll_run_s42 <= lp_fll_run_tag_s8[ladder_tag8[41]];
    end
    if (ladder_valid[42]) begin
      lp_prev_s43 <= lp_prev_tag_s4[ladder_tag8[42]];
      lp_ladder_s43 <= lp_ladder_tag_s4[ladder_tag8[42]];
      lp_spol_s43 <= lp_spol_tag_s4[ladder_tag8[42]];
      lp_spoff_s43 <= lp_spoff_tag_s4[ladder_tag8[42]];
      lp_sdoff_s43 <= lp_sdoff_tag_s4[ladder_tag8[42]];
      lp_count_s43 <= lp_count_tag_s4[ladder_tag8[42]];
      lp_fill_s43 <= lp_fill_tag_s4[ladder_tag8[42]];
      lp_hp_s43 <= lp_hp_tag_s4[ladder_tag8[42]];
      lp_hd_s43 <= lp_hd_tag_s4[ladder_tag8[42]];
      lp_pilot_s43 <= lp_pilot_tag_s4[ladder_tag16[42]];
      lp_wipe_s43 <= lp_wipe_tag_s4[ladder_tag8[42]];
      lp_long_s43 <= lp_long_tag_s4[ladder_tag8[42]];
      lp_pol_s43 <= lp_pol_tag_s4[ladder_tag8[42]];
      lp_poff_s43 <= lp_poff_tag_s4[ladder_tag16[42]];
      lp_doff_s43 <= lp_doff_tag_s4[ladder_tag16[42]];
      lp_gen_s43 <= lp_gen_tag_s4[ladder_tag16[42]];
      lp_sign_p_s43 <= lp_sign_p_tag_s4[ladder_tag8[42]];
      lp_sign_d_s43 <= lp_sign_d_tag_s4[ladder_tag8[42]];
    end
    if (ladder_valid[44]) begin
      lp_ladder_tag_s44[ladder_tag8[44]] <= lp_ladder_s44;
      lp_count_tag_s44[ladder_tag8[44]] <= lp_count_s44;
      lp_fill_tag_s44[ladder_tag8[44]] <= lp_fill_s44;
      lp_hp_tag_s44[ladder_tag8[44]] <= lp_hp_s44;
      lp_hd_tag_s44[ladder_tag8[44]] <= lp_hd_s44;
      lp_prev_tag_s44[ladder_tag8[44]] <= lp_prev_s44;
      lp_spol_tag_s44[ladder_tag8[44]] <= lp_spol_s44;
      lp_spoff_tag_s44[ladder_tag8[44]] <= lp_spoff_s44;
      lp_sdoff_tag_s44[ladder_tag8[44]] <= lp_sdoff_s44;
      lp_loss_tag_s44[ladder_tag8[44]] <= lp_loss_s44;
      lp_launch_tag_s44[ladder_tag8[44]] <= lp_launch_s44;
      lp_status_tag_s44[ladder_tag8[44]] <= lp_status_s44;
      lp_stage_tag_s44[ladder_tag8[44]] <= lp_stage_s44;
    end
    if (ladder_valid[98]) begin
      ladder_state_s99 <= lp_ladder_tag_s44[ladder_tag8[98]];
      ladder_count_s99 <= lp_count_tag_s44[ladder_tag8[98]];
      ladder_fill_s99 <= lp_fill_tag_s44[ladder_tag8[98]];
      ladder_hp_s99 <= lp_hp_tag_s44[ladder_tag8[98]];
      ladder_hd_s99 <= lp_hd_tag_s44[ladder_tag8[98]];
      ladder_prev_s99 <= lp_prev_tag_s44[ladder_tag8[98]];
      ladder_spol_s99 <= lp_spol_tag_s44[ladder_tag8[98]];
      ladder_spoff_s99 <= lp_spoff_tag_s44[ladder_tag8[98]];
      ladder_sdoff_s99 <= lp_sdoff_tag_s44[ladder_tag8[98]];
      ladder_loss_s99 <= lp_loss_tag_s44[ladder_tag8[98]];
      ladder_launch_s99 <= lp_launch_tag_s44[ladder_tag8[98]];
      ladder_status_s99 <= {
        lp_status_tag_s44[ladder_tag8[98]][15:8],
        lp_synced_tag_s48[ladder_tag8[98]],
        lp_status_tag_s44[ladder_tag8[98]][6:0]
      };
      ladder_stage_s99 <= lp_stage_tag_s44[ladder_tag8[98]];
      ladder_pilot_s99 <= lp_pilot_tag_s4[ladder_tag16[98]];
      ladder_poff_s99 <= lp_poff_tag_s4[ladder_tag16[98]];
      ladder_doff_s99 <= lp_doff_tag_s4[ladder_tag16[98]];
      ladder_gen_s99 <= lp_gen_tag_s4[ladder_tag16[98]];
      ladder_ddu_s99 <= lp_ddu_tag_s48[ladder_tag8[98]];
      ladder_dn_s99 <= lp_dn_tag_s48[ladder_tag8[98]];
      ladder_fallback_s99 <= lp_fallback_tag_s48[ladder_tag8[98]];
    end
  end

endmodule
