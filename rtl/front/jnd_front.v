// Front-end chain of the NUM_INPUTS inputs: conditioning, pulse blanker and
// adaptive notch per input, or a delay of the notch latency in a build without
// notches. Every output bus carries MAX_INPUTS inputs, and the slices of absent
// inputs are constants (a blanked zero sample, no strobe, zero counters). The
// chain owns the blanker and notch register windows whole, so it also answers
// the slices that belong to no input, and ORs the answers of its units.
module jnd_front #(
    parameter integer NUM_INPUTS = 6,
    parameter integer NOTCH_EN   = 1
) (
    clk,
    rst_n,
    tb_tick,
    tb_phase,
    fe_strobe,
    fe_i,
    fe_q,
    host_cond_ctrl,
    host_cond_ctrl_wr,
    host_nco_rate,
    host_hist_addr,
    cond_strobe_phase,
    cond_strobe_seen,
    cond_miss_count,
    cond_double_count,
    cond_dc_i,
    cond_dc_q,
    cond_agc_sum_i,
    cond_agc_sum_q,
    cond_agc_seq,
    cond_hist_data,
    cond_ev_phase,
    cond_ev_miss,
    cond_ev_double,
    unit_req_valid,
    unit_req_sel,
    unit_req_write,
    unit_req_addr,
    unit_req_wdata,
    front_rsp_valid,
    front_rsp_err,
    front_rsp_rdata,
    blank_ev_sat,
    blank_out_i,
    blank_out_q,
    blank_out_flag,
    front_i,
    front_q,
    front_blank
);

  `include "jnd_defs.vh"
  `include "jnd_regs.vh"

  input wire clk;
  input wire rst_n;

  input wire tb_tick;
  input wire [SAMPLE_PHASE_W-1:0] tb_phase;

  input wire [NUM_INPUTS-1:0] fe_strobe;
  input wire [NUM_INPUTS*FE_W-1:0] fe_i;
  input wire [NUM_INPUTS*FE_W-1:0] fe_q;
  input wire [MAX_INPUTS*32-1:0] host_cond_ctrl;
  input wire [MAX_INPUTS-1:0] host_cond_ctrl_wr;
  input wire [MAX_INPUTS*COND_NCO_W-1:0] host_nco_rate;
  input wire [MAX_INPUTS*HIST_ADDR_W-1:0] host_hist_addr;

  output wire [STROBE_PHASES_W-1:0] cond_strobe_phase;
  output wire [MAX_INPUTS-1:0] cond_strobe_seen;
  output wire [MAX_INPUTS*STROBE_COUNT_W-1:0] cond_miss_count;
  output wire [MAX_INPUTS*STROBE_COUNT_W-1:0] cond_double_count;
  output wire [MAX_INPUTS*DC_ACC_W-1:0] cond_dc_i;
  output wire [MAX_INPUTS*DC_ACC_W-1:0] cond_dc_q;
  output wire [MAX_INPUTS*AGC_SUM_W-1:0] cond_agc_sum_i;
  output wire [MAX_INPUTS*AGC_SUM_W-1:0] cond_agc_sum_q;
  output wire [MAX_INPUTS*32-1:0] cond_agc_seq;
  output wire [MAX_INPUTS*HIST_COUNT_W-1:0] cond_hist_data;
  output wire [MAX_INPUTS-1:0] cond_ev_phase;
  output wire [MAX_INPUTS-1:0] cond_ev_miss;
  output wire [MAX_INPUTS-1:0] cond_ev_double;

  input wire unit_req_valid;
  input wire [UNIT_SEL_W-1:0] unit_req_sel;
  input wire unit_req_write;
  input wire [UNIT_ADDR_W-1:0] unit_req_addr;
  input wire [31:0] unit_req_wdata;
  output reg front_rsp_valid;
  output reg front_rsp_err;
  output reg [31:0] front_rsp_rdata;

  output wire [MAX_INPUTS-1:0] blank_ev_sat;

  // Blanker outputs, which only the front-end checker reads outside the chain
  output wire [MAX_INPUTS*CS_W-1:0] blank_out_i;
  output wire [MAX_INPUTS*CS_W-1:0] blank_out_q;
  output wire [MAX_INPUTS-1:0] blank_out_flag;

  output wire [MAX_INPUTS*CS_W-1:0] front_i;
  output wire [MAX_INPUTS*CS_W-1:0] front_q;
  output wire [MAX_INPUTS-1:0] front_blank;

  localparam [SAMPLE_PHASE_W-1:0] SAMPLE_LAST_PHASE = {SAMPLE_PHASE_W{1'b1}};

  localparam integer SLICE_INDEX_W = UNIT_ADDR_W - UNIT_SLICE_W;
  localparam [SLICE_INDEX_W:0] FIRST_ABSENT = NUM_INPUTS[SLICE_INDEX_W:0];

  generate
    if (NUM_INPUTS < 1 || NUM_INPUTS > MAX_INPUTS) begin : g_bad_inputs
      $error("jnd_front: NUM_INPUTS is %0d, outside 1 to %0d", NUM_INPUTS, MAX_INPUTS);
    end
  endgenerate

  // Chain of each input
  wire [   MAX_INPUTS-1:0] blank_rsp_valid;
  wire [   MAX_INPUTS-1:0] blank_rsp_err;
  wire [MAX_INPUTS*32-1:0] blank_rsp_rdata;
  wire [   MAX_INPUTS-1:0] notch_rsp_valid;
  wire [   MAX_INPUTS-1:0] notch_rsp_err;
  wire [MAX_INPUTS*32-1:0] notch_rsp_rdata;

  genvar gi;
  generate
    for (gi = 0; gi < MAX_INPUTS; gi = gi + 1) begin : g_input
      if (gi < NUM_INPUTS) begin : g_present
        wire [CS_W-1:0] cond_i;
        wire [CS_W-1:0] cond_q;
        wire            cond_blank;

        jnd_cond #(
            .OUT_DELAY(COND_DELAY)
        ) u_cond (
            .clk              (clk),
            .rst_n            (rst_n),
            .tb_tick          (tb_tick),
            .tb_phase         (tb_phase),
            .fe_strobe        (fe_strobe[gi]),
            .fe_i             (fe_i[FE_W*gi+:FE_W]),
            .fe_q             (fe_q[FE_W*gi+:FE_W]),
            .host_cond_ctrl   (host_cond_ctrl[32*gi+:32]),
            .host_cond_ctrl_wr(host_cond_ctrl_wr[gi]),
            .host_nco_rate    (host_nco_rate[COND_NCO_W*gi+:COND_NCO_W]),
            .host_hist_addr   (host_hist_addr[HIST_ADDR_W*gi+:HIST_ADDR_W]),
            .cond_i           (cond_i),
            .cond_q           (cond_q),
            .cond_blank       (cond_blank),
            .cond_strobe_phase(cond_strobe_phase[SAMPLE_PHASE_W*gi+:SAMPLE_PHASE_W]),
            .cond_strobe_seen (cond_strobe_seen[gi]),
            .cond_miss_count  (cond_miss_count[STROBE_COUNT_W*gi+:STROBE_COUNT_W]),
            .cond_double_count(cond_double_count[STROBE_COUNT_W*gi+:STROBE_COUNT_W]),
            .cond_dc_i        (cond_dc_i[DC_ACC_W*gi+:DC_ACC_W]),
            .cond_dc_q        (cond_dc_q[DC_ACC_W*gi+:DC_ACC_W]),
            .cond_agc_sum_i   (cond_agc_sum_i[AGC_SUM_W*gi+:AGC_SUM_W]),
            .cond_agc_sum_q   (cond_agc_sum_q[AGC_SUM_W*gi+:AGC_SUM_W]),
            .cond_agc_seq     (cond_agc_seq[32*gi+:32]),
            .cond_hist_data   (cond_hist_data[HIST_COUNT_W*gi+:HIST_COUNT_W]),
            .cond_ev_phase    (cond_ev_phase[gi]),
            .cond_ev_miss     (cond_ev_miss[gi]),
            .cond_ev_double   (cond_ev_double[gi])
        );

        jnd_blanker #(
            .INPUT(gi)
        ) u_blanker (
            .clk            (clk),
            .rst_n          (rst_n),
            .tb_tick        (tb_tick),
            .cond_i         (cond_i),
            .cond_q         (cond_q),
            .cond_blank     (cond_blank),
            .unit_req_valid (unit_req_valid),
            .unit_req_sel   (unit_req_sel),
            .unit_req_write (unit_req_write),
            .unit_req_addr  (unit_req_addr),
            .unit_req_wdata (unit_req_wdata),
            .blank_rsp_valid(blank_rsp_valid[gi]),
            .blank_rsp_err  (blank_rsp_err[gi]),
            .blank_rsp_rdata(blank_rsp_rdata[32*gi+:32]),
            .blank_out_i    (blank_out_i[CS_W*gi+:CS_W]),
            .blank_out_q    (blank_out_q[CS_W*gi+:CS_W]),
            .blank_out_flag (blank_out_flag[gi]),
            .blank_ev_sat   (blank_ev_sat[gi])
        );

        if (NOTCH_EN != 0) begin : g_notch
          jnd_notch #(
              .INPUT(gi)
          ) u_notch (
              .clk            (clk),
              .rst_n          (rst_n),
              .tb_tick        (tb_tick),
              .blank_out_i    (blank_out_i[CS_W*gi+:CS_W]),
              .blank_out_q    (blank_out_q[CS_W*gi+:CS_W]),
              .blank_out_flag (blank_out_flag[gi]),
              .unit_req_valid (unit_req_valid),
              .unit_req_sel   (unit_req_sel),
              .unit_req_write (unit_req_write),
              .unit_req_addr  (unit_req_addr),
              .unit_req_wdata (unit_req_wdata),
              .notch_rsp_valid(notch_rsp_valid[gi]),
              .notch_rsp_err  (notch_rsp_err[gi]),
              .notch_rsp_rdata(notch_rsp_rdata[32*gi+:32]),
              .notch_out_i    (front_i[CS_W*gi+:CS_W]),
              .notch_out_q    (front_q[CS_W*gi+:CS_W]),
              .notch_out_flag (front_blank[gi])
          );
        end else begin : g_notch_delay
          // Same latency as the two notch sections, one sample each, loaded
          // in the last phase so that the output changes on the tick
          reg     [2*CS_W:0] delay_q[0:NOTCH_DELAY-1];
          integer            stage;

          always @(posedge clk or negedge rst_n) begin
            if (!rst_n) begin
              for (stage = 0; stage < NOTCH_DELAY; stage = stage + 1) begin
                delay_q[stage] <= {1'b1, {(2 * CS_W) {1'b0}}};
              end
            end else if (tb_phase == SAMPLE_LAST_PHASE) begin
              delay_q[0] <= {
                blank_out_flag[gi], blank_out_i[CS_W*gi+:CS_W], blank_out_q[CS_W*gi+:CS_W]
              };
              for (stage = 1; stage < NOTCH_DELAY; stage = stage + 1) begin
                delay_q[stage] <= delay_q[stage-1];
              end
            end
          end

          assign {front_blank[gi], front_i[CS_W*gi+:CS_W], front_q[CS_W*gi+:CS_W]} = delay_q[NOTCH_DELAY-1];
          assign notch_rsp_valid[gi] = 1'b0;
          assign notch_rsp_err[gi] = 1'b0;
          assign notch_rsp_rdata[32*gi+:32] = 32'd0;
        end
      end else begin : g_absent
        // Absent input: a blanked zero sample on every tick, no strobe and
        // zero statistics. Its host controls go nowhere.
        wire unused_host_controls = ^{
          host_cond_ctrl[32*gi+:32],
          host_cond_ctrl_wr[gi],
          host_nco_rate[COND_NCO_W*gi+:COND_NCO_W],
          host_hist_addr[HIST_ADDR_W*gi+:HIST_ADDR_W]
        };

        assign cond_strobe_phase[SAMPLE_PHASE_W*gi+:SAMPLE_PHASE_W] = {SAMPLE_PHASE_W{1'b0}};
        assign cond_strobe_seen[gi] = 1'b0;
        assign cond_miss_count[STROBE_COUNT_W*gi+:STROBE_COUNT_W] = {STROBE_COUNT_W{1'b0}};
        assign cond_double_count[STROBE_COUNT_W*gi+:STROBE_COUNT_W] = {STROBE_COUNT_W{1'b0}};
        assign cond_dc_i[DC_ACC_W*gi+:DC_ACC_W] = {DC_ACC_W{1'b0}};
        assign cond_dc_q[DC_ACC_W*gi+:DC_ACC_W] = {DC_ACC_W{1'b0}};
        assign cond_agc_sum_i[AGC_SUM_W*gi+:AGC_SUM_W] = {AGC_SUM_W{1'b0}};
        assign cond_agc_sum_q[AGC_SUM_W*gi+:AGC_SUM_W] = {AGC_SUM_W{1'b0}};
        assign cond_agc_seq[32*gi+:32] = 32'd0;
        assign cond_hist_data[HIST_COUNT_W*gi+:HIST_COUNT_W] = {HIST_COUNT_W{1'b0}};
        assign cond_ev_phase[gi] = 1'b0;
        assign cond_ev_miss[gi] = 1'b0;
        assign cond_ev_double[gi] = 1'b0;

        assign blank_rsp_valid[gi] = 1'b0;
        assign blank_rsp_err[gi] = 1'b0;
        assign blank_rsp_rdata[32*gi+:32] = 32'd0;
        assign blank_out_i[CS_W*gi+:CS_W] = {CS_W{1'b0}};
        assign blank_out_q[CS_W*gi+:CS_W] = {CS_W{1'b0}};
        assign blank_out_flag[gi] = 1'b1;
        assign blank_ev_sat[gi] = 1'b0;

        assign notch_rsp_valid[gi] = 1'b0;
        assign notch_rsp_err[gi] = 1'b0;
        assign notch_rsp_rdata[32*gi+:32] = 32'd0;
        assign front_i[CS_W*gi+:CS_W] = {CS_W{1'b0}};
        assign front_q[CS_W*gi+:CS_W] = {CS_W{1'b0}};
        assign front_blank[gi] = 1'b1;
      end
    end
  endgenerate

  // Slices of the blanker and notch windows from NUM_INPUTS up belong to no
  // input: offsets 0xC0 to 0xFF, and 0x80 to 0xFF in the four-input build
  reg     front_spare_q;
  wire    front_spare_slice;
  integer unit;

  assign front_spare_slice = {1'b0, unit_req_addr[UNIT_ADDR_W-1:UNIT_SLICE_W]} >= FIRST_ABSENT;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      front_spare_q <= 1'b0;
    end else begin
      front_spare_q <= unit_req_valid && front_spare_slice &&
          (unit_req_sel == UNIT_SEL_BLANKER || (unit_req_sel == UNIT_SEL_NOTCH && NOTCH_EN != 0));
    end
  end

  // Answers of the units, OR-ed; only the addressed one answers
  always @(*) begin
    front_rsp_valid = front_spare_q;
    front_rsp_err   = front_spare_q;
    front_rsp_rdata = 32'd0;
    for (unit = 0; unit < MAX_INPUTS; unit = unit + 1) begin
      front_rsp_valid = front_rsp_valid | blank_rsp_valid[unit] | notch_rsp_valid[unit];
      front_rsp_err = front_rsp_err | blank_rsp_err[unit] | notch_rsp_err[unit];
      front_rsp_rdata = front_rsp_rdata | blank_rsp_rdata[32*unit+:32] | notch_rsp_rdata[32*unit+:32];
    end
  end

endmodule
