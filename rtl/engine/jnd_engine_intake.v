// Loop update intake of an engine. An update for one of the engine's channels
// passes three stages: the first finds its apply sample from the slot's last
// pilot dump and marks it late, all three reduce its secondary offsets modulo
// the code's lengths, and the last drops it as stale on a generation change or
// an inactive channel. The slot registers take the rest of the update.
module jnd_engine_intake (
    clk,
    rst_n,
    upd_valid,
    upd_data,
    tb_sample_lo,
    eng_state_flat,
    eng_gen_flat,
    eng_held_valid_flat,
    eng_staged_sec_flat,
    eng_dump_lo_flat,
    eng_valid_s0,
    eng_slot_s0,
    eng_restart_apply_s0,
    eng_hold_apply,
    eng_hold_slot,
    eng_hold_op,
    eng_intake_write,
    eng_intake_slot_s2,
    eng_intake_data_s2,
    eng_intake_due_s2,
    eng_intake_pilot_step_s2,
    eng_intake_data_step_s2,
    eng_late,
    eng_stale
);

  parameter integer ENGINE = 0;

  `include "jnd_defs.vh"

  localparam integer DUE_W = 16;
  localparam [ENGINE_W-1:0] ENGINE_ID = ENGINE[ENGINE_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire upd_valid;
  input wire [UP_W-1:0] upd_data;
  input wire [DUE_W-1:0] tb_sample_lo;
  input wire [SLOTS_PER_ENGINE*CH_STATE_W-1:0] eng_state_flat;
  input wire [SLOTS_PER_ENGINE*GEN_W-1:0] eng_gen_flat;
  input wire [SLOTS_PER_ENGINE-1:0] eng_held_valid_flat;
  input wire [SLOTS_PER_ENGINE*32-1:0] eng_staged_sec_flat;
  input wire [SLOTS_PER_ENGINE*DUE_W-1:0] eng_dump_lo_flat;
  input wire eng_valid_s0;
  input wire [SLOT_W-1:0] eng_slot_s0;
  input wire eng_restart_apply_s0;
  input wire eng_hold_apply;
  input wire [SLOT_W-1:0] eng_hold_slot;
  input wire [CMD_W-1:0] eng_hold_op;
  output wire eng_intake_write;
  output wire [SLOT_W-1:0] eng_intake_slot_s2;
  output reg [UP_W-1:0] eng_intake_data_s2;
  output reg [DUE_W-1:0] eng_intake_due_s2;
  output wire [SEC_POS_W-1:0] eng_intake_pilot_step_s2;
  output wire [SEC_POS_W-1:0] eng_intake_data_step_s2;
  output reg eng_late;
  output reg eng_stale;

  // Secondary offset reduction, one restoring step
  function [SEC_POS_W-1:0] reduce_step;
    input [SEC_POS_W-1:0] value;
    input [SEC_LEN_W-1:0] length;
    input [2:0] shift;
    reg [15:0] scaled;
    begin
      scaled = {8'd0, length} << shift;
      if ({9'd0, value} >= scaled) begin
        reduce_step = value - scaled[SEC_POS_W-1:0];
      end else begin
        reduce_step = value;
      end
    end
  endfunction

  function [SEC_LEN_W-1:0] sec_length;
    input [SEC_LEN_W-1:0] field;
    begin
      sec_length = ((field == 8'd0) || (field > 8'd128)) ? 8'd128 : field;
    end
  endfunction

  reg eng_intake_valid_s0;
  reg [UP_W-1:0] eng_intake_data_s0;
  reg [DUE_W-1:0] eng_intake_sample_s0;
  reg eng_intake_valid_s1;
  reg [UP_W-1:0] eng_intake_data_s1;
  reg [DUE_W-1:0] eng_intake_due_s1;
  reg eng_intake_late_s1;
  reg [SEC_POS_W-1:0] eng_intake_pilot_red_s1;
  reg [SEC_POS_W-1:0] eng_intake_data_red_s1;
  reg eng_intake_valid_s2;
  reg eng_intake_late_s2;
  reg [SEC_POS_W-1:0] eng_intake_pilot_red_s2;
  reg [SEC_POS_W-1:0] eng_intake_data_red_s2;
  wire eng_intake_drop;

  wire [SLOT_W-1:0] eng_intake_slot_s0 = eng_intake_data_s0[UP_CHANNEL_LSB+:SLOT_W];
  wire [SLOT_W-1:0] eng_intake_slot_s1 = eng_intake_data_s1[UP_CHANNEL_LSB+:SLOT_W];

  assign eng_intake_slot_s2 = eng_intake_data_s2[UP_CHANNEL_LSB+:SLOT_W];

  // Update intake stage 0: register and pick our channels
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_intake_valid_s0 <= 1'b0;
    end else begin
      eng_intake_valid_s0 <= upd_valid && (upd_data[UP_CHANNEL_LSB+SLOT_W+:ENGINE_W] == ENGINE_ID);
    end
  end

  always @(posedge clk) begin
    if (upd_valid) begin
      eng_intake_data_s0   <= upd_data;
      eng_intake_sample_s0 <= tb_sample_lo;
    end
  end

  // Stage 1: lateness against the last pilot dump, first reduction steps
  wire [SEC_LEN_W-1:0] eng_intake_pilot_len_s0 = sec_length(
      eng_staged_sec_flat[32*eng_intake_slot_s0+SEC_PILOT_LEN_LSB+:SEC_LEN_W]
  );
  wire [SEC_LEN_W-1:0] eng_intake_data_len_s0 = sec_length(
      eng_staged_sec_flat[32*eng_intake_slot_s0+SEC_DATA_LEN_LSB+:SEC_LEN_W]
  );
  wire [DUE_W-1:0] eng_intake_dump_lo_s0 = eng_dump_lo_flat[DUE_W*eng_intake_slot_s0+:DUE_W];
  wire [DUE_W-1:0] eng_intake_age_s0 = eng_intake_sample_s0 - eng_intake_dump_lo_s0;
  wire eng_intake_late_s0 = (eng_intake_age_s0 >= UPDATE_DELAY[DUE_W-1:0]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_intake_valid_s1 <= 1'b0;
      eng_intake_valid_s2 <= 1'b0;
    end else begin
      eng_intake_valid_s1 <= eng_intake_valid_s0;
      eng_intake_valid_s2 <= eng_intake_valid_s1;
    end
  end

  always @(posedge clk) begin
    eng_intake_data_s1 <= eng_intake_data_s0;
    eng_intake_late_s1 <= eng_intake_late_s0;
    eng_intake_due_s1 <= eng_intake_late_s0 ? eng_intake_sample_s0 + 1'b1 : eng_intake_dump_lo_s0 + UPDATE_DELAY[DUE_W-1:0];
    eng_intake_pilot_red_s1 <= reduce_step(
        reduce_step(
            eng_intake_data_s0[UP_PILOT_OFF_LSB+:SEC_POS_W], eng_intake_pilot_len_s0, 3'd6
        ),
        eng_intake_pilot_len_s0,
        3'd5
    );
    eng_intake_data_red_s1 <= reduce_step(
        reduce_step(
            eng_intake_data_s0[UP_DATA_OFF_LSB+:SEC_POS_W], eng_intake_data_len_s0, 3'd6
        ),
        eng_intake_data_len_s0,
        3'd5
    );
  end

  // Stage 2: middle reduction steps
  wire [SEC_LEN_W-1:0] eng_intake_pilot_len_s1 = sec_length(
      eng_staged_sec_flat[32*eng_intake_slot_s1+SEC_PILOT_LEN_LSB+:SEC_LEN_W]
  );
  wire [SEC_LEN_W-1:0] eng_intake_data_len_s1 = sec_length(
      eng_staged_sec_flat[32*eng_intake_slot_s1+SEC_DATA_LEN_LSB+:SEC_LEN_W]
  );

  always @(posedge clk) begin
    eng_intake_data_s2 <= eng_intake_data_s1;
    eng_intake_late_s2 <= eng_intake_late_s1;
    eng_intake_due_s2 <= eng_intake_due_s1;
    eng_intake_pilot_red_s2 <= reduce_step(
        reduce_step(
            reduce_step(
                eng_intake_pilot_red_s1, eng_intake_pilot_len_s1, 3'd4
            ),
            eng_intake_pilot_len_s1,
            3'd3
        ),
        eng_intake_pilot_len_s1,
        2
    );
    eng_intake_data_red_s2 <= reduce_step(
        reduce_step(
            reduce_step(
                eng_intake_data_red_s1, eng_intake_data_len_s1, 3'd4
            ),
            eng_intake_data_len_s1,
            3'd3
        ),
        eng_intake_data_len_s1,
        2
    );
  end

  // Stage 3: last step (in the slot register), generation check and write.
  // An update that meets a start or a restart apply of its slot in the same cycle is stale.
  wire [SEC_LEN_W-1:0] eng_intake_pilot_len_s2 = sec_length(
      eng_staged_sec_flat[32*eng_intake_slot_s2+SEC_PILOT_LEN_LSB+:SEC_LEN_W]
  );
  wire [SEC_LEN_W-1:0] eng_intake_data_len_s2 = sec_length(
      eng_staged_sec_flat[32*eng_intake_slot_s2+SEC_DATA_LEN_LSB+:SEC_LEN_W]
  );
  assign eng_intake_pilot_step_s2 = reduce_step(
      eng_intake_pilot_red_s2, eng_intake_pilot_len_s2, 3'd1
  );
  assign eng_intake_data_step_s2 = reduce_step(
      eng_intake_data_red_s2, eng_intake_data_len_s2, 3'd1
  );
  wire eng_intake_gen_ok_s2 = (eng_intake_data_s2[UP_GEN_LSB+:GEN_W] == eng_gen_flat[GEN_W*eng_intake_slot_s2+:GEN_W]);
  wire eng_intake_active_s2 = (eng_state_flat[CH_STATE_W*eng_intake_slot_s2+:CH_STATE_W] == CH_ACTIVE);
  wire eng_intake_gen_move_s2 = (eng_valid_s0 && eng_restart_apply_s0 && (eng_slot_s0 == eng_intake_slot_s2)) ||
      (eng_hold_apply && (eng_hold_slot == eng_intake_slot_s2) && (eng_hold_op == CMD_START));

  // An update of the stop's sample m is held when the stop takes effect on m + 1,
  // so the stop discards it without a stale count
  wire eng_intake_stop_s2 = eng_hold_apply && (eng_hold_slot == eng_intake_slot_s2) &&
      (eng_hold_op == CMD_STOP);
  assign eng_intake_drop  = eng_intake_valid_s2 && !(eng_intake_gen_ok_s2 && eng_intake_active_s2 && !eng_intake_gen_move_s2);
  assign eng_intake_write = eng_intake_valid_s2 && !eng_intake_drop && !eng_intake_stop_s2;

  // Stale events: dropped at the intake, or held and then overtaken by a restart.
  // Both can happen in one cycle, so they drain through a small backlog.
  wire eng_restart_drop = eng_valid_s0 && eng_restart_apply_s0 && eng_held_valid_flat[eng_slot_s0];
  reg [2:0] eng_stale_backlog;
  wire [2:0] eng_stale_total = eng_stale_backlog + {2'b00, eng_intake_drop} + {2'b00, eng_restart_drop};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_late <= 1'b0;
      eng_stale <= 1'b0;
      eng_stale_backlog <= 3'd0;
    end else begin
      eng_late <= eng_intake_write && eng_intake_late_s2;
      eng_stale <= (eng_stale_total != 3'd0);
      eng_stale_backlog <= (eng_stale_total != 3'd0) ? eng_stale_total - 1'b1 : 3'd0;
    end
  end

endmodule
