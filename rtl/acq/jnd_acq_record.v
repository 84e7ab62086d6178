// Result record of a request, four words pushed to the DMA in one cycle.
module jnd_acq_record (
    input wire clk,
    input wire rst_n,

    input wire        ctl_rec_push,
    input wire [ 2:0] ctl_rec_status,
    input wire        ctl_rec_full,
    input wire        ctl_rec_stamp,
    input wire        ctl_rec_cached,
    input wire [15:0] ctl_seq,
    input wire [ 2:0] req_input,
    input wire [ 3:0] req_log2n,
    input wire [ 5:0] req_segments,
    input wire        req_ho_en,
    input wire [ 5:0] req_ho_channel,
    input wire [47:0] snap_stamp,
    input wire [39:0] accum_peak,
    input wire [39:0] accum_second,
    input wire [14:0] accum_lag,
    input wire [ 7:0] accum_fine,
    input wire [15:0] accum_shift,
    input wire [47:0] ho_start,

    output reg          acq_valid,
    output reg  [255:0] acq_data
);

  `include "jnd_defs.vh"

  // Shift that brings the peak below 2^32
  reg [3:0] value_shift;

  always @(*) begin
    casez (accum_peak[39:32])
      8'b1???????: value_shift = 4'd8;
      8'b01??????: value_shift = 4'd7;
      8'b001?????: value_shift = 4'd6;
      8'b0001????: value_shift = 4'd5;
      8'b00001???: value_shift = 4'd4;
      8'b000001??: value_shift = 4'd3;
      8'b0000001?: value_shift = 4'd2;
      8'b00000001: value_shift = 4'd1;
      default:     value_shift = 4'd0;
    endcase
  end

  // The shift brings the peak, and so the second peak, below 2^32
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ACQ_SURF_W-1:0] peak_shifted = accum_peak >> value_shift;
  wire [ACQ_SURF_W-1:0] second_shifted = accum_second >> value_shift;
  /* verilator lint_on UNUSEDSIGNAL */
  wire handoff_ran = ctl_rec_full && req_ho_en &&
      (ctl_rec_status == ACQ_FOUND || ctl_rec_status == ACQ_TARGET_BUSY ||
       ctl_rec_status == ACQ_REFUSED);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acq_valid <= 1'b0;
    end else begin
      acq_valid <= ctl_rec_push;
    end
  end

  always @(posedge clk) begin
    if (ctl_rec_push) begin
      acq_data <= {AREC_W{1'b0}};
      acq_data[AREC_TYPE_LSB+:8] <= REC_TYPE_ACQ;
      acq_data[AREC_STATUS_LSB+:ACQ_STATUS_W] <= ctl_rec_status;
      acq_data[AREC_HO_EN] <= req_ho_en;
      acq_data[AREC_INPUT_LSB+:INPUT_SEL_W-1] <= req_input[INPUT_SEL_W-2:0];
      acq_data[AREC_INPUT_HI] <= req_input[INPUT_SEL_W-1];
      acq_data[AREC_SEQ_LSB+:ACQ_SEQ_W] <= ctl_seq;
      acq_data[AREC_CHANNEL_LSB+:CHANNEL_W] <= req_ho_channel;
      acq_data[AREC_LOG2N_LSB+:ACQ_LOG2N_W] <= req_log2n;
      acq_data[AREC_SEGMENTS_LSB+:ACQ_SEGMENTS_W] <= req_segments;
      if (ctl_rec_stamp) begin
        acq_data[AREC_STAMP_LSB+:AREC_STAMP_W] <= snap_stamp;
      end
      if (ctl_rec_full) begin
        acq_data[AREC_CACHED] <= ctl_rec_cached;
        acq_data[AREC_SHIFT_LSB+:4] <= value_shift;
        acq_data[AREC_FINE_LSB+:8] <= accum_fine;
        acq_data[AREC_COARSE_LSB+:16] <= accum_shift;
        acq_data[AREC_PEAK_LSB+:32] <= peak_shifted[31:0];
        acq_data[AREC_SECOND_LSB+:32] <= second_shifted[31:0];
        acq_data[AREC_LAG_LSB+:ACQ_LAG_W] <= accum_lag;
      end
      if (handoff_ran) begin
        acq_data[AREC_START_LSB+:AREC_STAMP_W] <= ho_start;
      end
    end
  end

endmodule
