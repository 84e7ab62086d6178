// One correlator engine with its code generator and the mailbox RAM macros cut
// out, so their outputs are free. The shadow RAM is the macro's simulation
// model. Three properties are proved whatever commands, updates and mailbox
// reads do: every slot takes each sample exactly once and an active slot
// accumulates it five cycles later (context swaps lose or duplicate no sample),
// a commit, restart or stage change applies only on the sample of a pilot dump
// that the channel has posted (shadow contexts apply only at dump boundaries),
// and no active slot selects an input that the build does not have.
module engine_context (
    input logic         clk,
    input logic [ 35:0] cond_i,
    input logic [ 35:0] cond_q,
    input logic [  5:0] cond_blank,
    input logic         epoch_in,
    input logic         ctx_wr_valid,
    input logic [  5:0] ctx_wr_ch,
    input logic [  4:0] ctx_wr_word,
    input logic [ 31:0] ctx_wr_data,
    input logic         ctx_rd_valid,
    input logic [  5:0] ctx_rd_ch,
    input logic [  4:0] ctx_rd_word,
    input logic         cmd_valid,
    input logic [  5:0] cmd_ch,
    input logic [  2:0] cmd_op,
    input logic         mbox_rd_valid,
    input logic [  2:0] mbox_rd_slot,
    input logic         upd_valid,
    input logic [127:0] upd_data,
    input logic         cap_rd_valid,
    input logic [  2:0] cap_rd_slot
);

  `include "jnd_defs.vh"

  // Reset in the first cycle, then the sample grid from cycle 0
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  wire rst_n = started;

  logic [15:0] cycle = '0;
  always_ff @(posedge clk) if (rst_n) cycle <= cycle + 1'b1;
  wire tb_tick = rst_n && (cycle[2:0] == 3'd0);
  wire [63:0] tb_sample_count = {51'd0, cycle[15:3]};

  wire eng_ctx_wr_done;
  wire eng_ctx_wr_refused;
  wire eng_ctx_rd_done;
  wire [31:0] eng_ctx_rd_data;
  wire eng_cmd_done;
  wire eng_cmd_refused;
  wire [7:0] eng_mbox_full;
  wire [DR_W-1:0] eng_mbox_rd_data;
  wire [MC_W-1:0] eng_cap_rd_data;
  wire eng_late;
  wire eng_stale;
  wire eng_sat;
  wire eng_mbox_overrun;
  wire mc_req_valid;
  wire [MCODE_ADDR_W-1:0] mc_req_addr;
  wire [4:0] mc_req_tag;
  wire sc_req_valid;
  wire [6:0] sc_req_addr;
  wire [4:0] sc_req_tag;

  jnd_corr_engine #(
      .ENGINE(0)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .tb_tick           (tb_tick),
      .tb_sample_count   (tb_sample_count),
      .tb_epoch          (epoch_in),
      .cond_i            (cond_i),
      .cond_q            (cond_q),
      .cond_blank        (cond_blank),
      .ctx_wr_valid      (ctx_wr_valid),
      .ctx_wr_ch         (ctx_wr_ch),
      .ctx_wr_word       (ctx_wr_word),
      .ctx_wr_data       (ctx_wr_data),
      .eng_ctx_wr_done   (eng_ctx_wr_done),
      .eng_ctx_wr_refused(eng_ctx_wr_refused),
      .ctx_rd_valid      (ctx_rd_valid),
      .ctx_rd_ch         (ctx_rd_ch),
      .ctx_rd_word       (ctx_rd_word),
      .eng_ctx_rd_done   (eng_ctx_rd_done),
      .eng_ctx_rd_data   (eng_ctx_rd_data),
      .cmd_valid         (cmd_valid),
      .cmd_ch            (cmd_ch),
      .cmd_op            (cmd_op),
      .eng_cmd_done      (eng_cmd_done),
      .eng_cmd_refused   (eng_cmd_refused),
      .eng_mbox_full     (eng_mbox_full),
      .mbox_rd_valid     (mbox_rd_valid),
      .mbox_rd_slot      (mbox_rd_slot),
      .eng_mbox_rd_data  (eng_mbox_rd_data),
      .upd_valid         (upd_valid),
      .upd_data          (upd_data),
      .cap_rd_valid      (cap_rd_valid),
      .cap_rd_slot       (cap_rd_slot),
      .eng_cap_rd_data   (eng_cap_rd_data),
      .eng_late          (eng_late),
      .eng_stale         (eng_stale),
      .eng_sat           (eng_sat),
      .eng_mbox_overrun  (eng_mbox_overrun),
      .mc_req_valid      (mc_req_valid),
      .mc_req_addr       (mc_req_addr),
      .mc_req_tag        (mc_req_tag),
      .mc_req_ready      (1'b1),
      .mc_rsp_valid      (1'b0),
      .mc_rsp_tag        (5'd0),
      .mc_rsp_data       (64'd0),
      .sc_req_valid      (sc_req_valid),
      .sc_req_addr       (sc_req_addr),
      .sc_req_tag        (sc_req_tag),
      .sc_req_ready      (1'b1),
      .sc_rsp_valid      (1'b0),
      .sc_rsp_tag        (5'd0),
      .sc_rsp_data       (64'd0)
  );

  // The host serializes: no shadow access while a command is being decided
  always_comb begin
    if (u_dut.u_ctl.u_cmd.eng_cmd_state != 3'd0) assume (!ctx_wr_valid && !ctx_rd_valid);
  end

  // Slot rotation: every slot reaches stage 0 exactly eight cycles after its
  // last visit, with exactly one sample latch in between, so each slot sees
  // every sample once
  wire [2:0] rd_slot = u_dut.eng_slot_s0;
  wire s0_read = u_dut.eng_valid_s0;
  wire s0_go = s0_read && u_dut.u_pipe.eng_active_s0;
  logic [3:0] since_read[8];
  logic [1:0] latches[8];
  logic [7:0] seen = '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen <= '0;
    end else begin
      for (int slot = 0; slot < 8; slot++) begin
        if (s0_read && rd_slot == slot) begin
          if (seen[slot]) begin
            assert (since_read[slot] == 4'd7);
            assert (latches[slot] == 2'd1 || (latches[slot] == 2'd0 && u_dut.eng_latch));
          end
          seen[slot] <= 1'b1;
          since_read[slot] <= '0;
          latches[slot] <= '0;
        end else begin
          if (since_read[slot] != 4'd15) since_read[slot] <= since_read[slot] + 4'd1;
          if (u_dut.eng_latch && latches[slot] != 2'd3) latches[slot] <= latches[slot] + 2'd1;
        end
      end
    end
  end

  // Stage 5 comes exactly five cycles after an active stage 0, for the same slot,
  // and never without one
  logic [ 4:0] s0_go_q;
  logic [14:0] s0_slot_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s0_go_q <= '0;
    end else begin
      s0_go_q <= {s0_go_q[3:0], s0_go};
      assert (u_dut.u_pipe.eng_active_s5 == s0_go_q[4]);
      if (u_dut.u_pipe.eng_active_s5) assert (u_dut.u_pipe.eng_slot_s5 == s0_slot_q[14:12]);
    end
    s0_slot_q <= {s0_slot_q[11:0], rd_slot};
  end

  // A pilot dump record posted to the mailbox reaches the slot's next stage 0,
  // which is the dump sample; a commit, restart or stage change applies only there
  logic [7:0] posted = '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      posted <= '0;
    end else begin
      if (s0_read) posted[rd_slot] <= 1'b0;
      if (u_dut.eng_mbox_wr_valid && u_dut.eng_mbox_wr_data[DR_PILOT_DONE]) begin
        posted[u_dut.eng_mbox_wr_slot] <= 1'b1;
      end
    end
  end

  wire apply = u_dut.eng_commit_apply_s0 || u_dut.eng_restart_apply_s0 || u_dut.eng_stage_apply_s0;

  always_comb begin
    if (rst_n && apply) assert (posted[rd_slot]);
  end

  // The engine is built with six inputs, so inputs 6 and 7 are absent, and
  // START, COMMIT and RESTART naming them are refused
  always_comb begin
    if (rst_n && s0_go) assert (u_dut.u_pipe.eng_input_s0 < 3'd6);
  end

endmodule

// Cut-outs: the code generator and the mailbox RAM macros, outputs left free.
// The shadow RAM keeps its model, because with its output left free the flow
// gave a trace in which two readers of one shadow word saw different values.
module jnd_code_gen (
    input logic clk,
    input logic rst_n,
    input logic cg_load_valid,
    input logic [2:0] cg_load_slot,
    input logic [31:0] cg_load_cfg,
    input logic [24:0] cg_load_code_len,
    input logic [24:0] cg_load_pilot_a_taps,
    input logic [24:0] cg_load_pilot_b_taps,
    input logic [24:0] cg_load_pilot_a_init,
    input logic [24:0] cg_load_pilot_b_init,
    input logic [31:0] cg_load_pilot_gen,
    input logic [24:0] cg_load_data_a_taps,
    input logic [24:0] cg_load_data_b_taps,
    input logic [24:0] cg_load_data_a_init,
    input logic [24:0] cg_load_data_b_init,
    input logic [31:0] cg_load_data_gen,
    input logic [31:0] cg_load_sec,
    input logic [31:0] cg_load_a_short,
    output logic [7:0] cg_ready,
    input logic cg_op_valid,
    input logic [2:0] cg_op_slot,
    input logic cg_op_first,
    input logic [1:0] cg_op_advance,
    input logic [6:0] cg_op_pilot_pos,
    input logic [6:0] cg_op_data_pos,
    output logic cg_out_valid,
    output logic [2:0] cg_out_slot,
    output logic [4:0] cg_win_pilot,
    output logic [4:0] cg_win_pilot_valid,
    output logic [4:0] cg_win_data,
    output logic [4:0] cg_win_data_valid,
    output logic cg_sec_pilot,
    output logic cg_sec_data,
    output logic [24:0] cg_chip,
    output logic cg_epoch,
    output logic mc_req_valid,
    output logic [11:0] mc_req_addr,
    output logic [4:0] mc_req_tag,
    input logic mc_req_ready,
    input logic mc_rsp_valid,
    input logic [4:0] mc_rsp_tag,
    input logic [63:0] mc_rsp_data,
    output logic sc_req_valid,
    output logic [6:0] sc_req_addr,
    output logic [4:0] sc_req_tag,
    input logic sc_req_ready,
    input logic sc_rsp_valid,
    input logic [4:0] sc_rsp_tag,
    input logic [63:0] sc_rsp_data
);
endmodule

module fakeregfile_64x64 (
    input  logic        rclk,
    input  logic        wclk,
    output logic [63:0] rdata_out,
    input  logic        wen_in,
    input  logic        ren_in,
    input  logic [ 5:0] raddr_in,
    input  logic [ 5:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);
endmodule
