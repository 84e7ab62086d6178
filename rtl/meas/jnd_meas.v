// Measurement record sets. On an epoch tick with no set still in flight we
// latch the header, copy the 64 channel captures into a local buffer in record
// layout, and stream the 260 words to the DMA as the buffer fills. An epoch
// that finds the previous set unsent is dropped whole, so every set that is
// sent holds exactly the state of its own epoch sample.
module jnd_meas #(
    parameter integer CAP_WAIT = 16
) (
    clk,
    rst_n,
    tb_epoch_tick,
    tb_sample_count,
    tb_cycle_count,
    tb_tmark_cycle,
    tb_tmark_count,
    cond_strobe_phase,
    cap_rd_valid,
    cap_rd_ch,
    cap_rd_data,
    meas_valid,
    meas_data,
    meas_last,
    meas_ready,
    meas_drop
);

  `include "jnd_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire tb_epoch_tick;
  input wire [SAMPLE_COUNT_W-1:0] tb_sample_count;
  input wire [CYCLE_COUNT_W-1:0] tb_cycle_count;
  input wire [CYCLE_COUNT_W-1:0] tb_tmark_cycle;
  input wire [31:0] tb_tmark_count;
  input wire [STROBE_PHASES_W-1:0] cond_strobe_phase;
  output wire cap_rd_valid;
  output wire [CHANNEL_W-1:0] cap_rd_ch;
  input wire [MC_W-1:0] cap_rd_data;
  output wire meas_valid;
  output wire [REC_WORD_W-1:0] meas_data;
  output wire meas_last;
  input wire meas_ready;
  output wire meas_drop;

  localparam integer LINE_W = MEAS_CH_WORDS * REC_WORD_W;
  localparam integer WORD_INDEX_W = 9;
  localparam integer WAIT_W = 8;
  localparam [31:0] LAST_WORD_FULL = MEAS_SET_WORDS - 1;
  localparam [31:0] HEADER_END_FULL = MEAS_HDR_WORDS;
  localparam [31:0] WAIT_FULL = CAP_WAIT;
  localparam [31:0] LAST_CHANNEL_FULL = NUM_CHANNELS - 1;
  localparam [WORD_INDEX_W-1:0] LAST_WORD = LAST_WORD_FULL[WORD_INDEX_W-1:0];
  localparam [WORD_INDEX_W-1:0] HEADER_END = HEADER_END_FULL[WORD_INDEX_W-1:0];
  localparam [WAIT_W-1:0] WAIT_CYCLES = WAIT_FULL[WAIT_W-1:0];
  localparam [CHANNEL_W:0] LAST_CHANNEL = LAST_CHANNEL_FULL[CHANNEL_W:0];

  generate
    if (MC_W != 250) begin : g_bad_capture_width
      $error("jnd_meas: cap_rd_data is 250 bits but MC_W is %0d", MC_W);
    end
    if (CAP_WAIT < 1 || CAP_WAIT > 255) begin : g_bad_wait
      $error("jnd_meas: CAP_WAIT %0d is outside 1 to 255", CAP_WAIT);
    end
  endgenerate

  // Epoch acceptance
  reg         busy_q;
  reg         drop_q;
  reg  [31:0] sequence_q;
  reg  [63:0] header_q     [0:MEAS_HDR_WORDS-1];
  reg         out_valid_q;
  reg  [63:0] out_data_q;
  reg         out_last_q;
  wire        set_done;
  wire        epoch_accept;

  // Header word 0. Inputs 0 to 3 keep their bits of release 1.0, and inputs 4
  // and up take the spare bits below them.
  localparam integer PHASES_LO_W = 4 * SAMPLE_PHASE_W;
  localparam integer PHASES_HI_W = STROBE_PHASES_W - PHASES_LO_W;

  reg [REC_WORD_W-1:0] header_word0;

  always @(*) begin
    header_word0 = {REC_WORD_W{1'b0}};
    header_word0[7:0] = REC_TYPE_MEAS;
    header_word0[MEAS_HDR_PHASE_HI_LSB+:PHASES_HI_W] = cond_strobe_phase[PHASES_LO_W+:PHASES_HI_W];
    header_word0[MEAS_HDR_PHASE_LO_LSB+:PHASES_LO_W] = cond_strobe_phase[0+:PHASES_LO_W];
    header_word0[MEAS_HDR_TMARK] = (tb_tmark_count != 32'd0);
    header_word0[63:32] = sequence_q;
  end

  assign set_done     = out_valid_q && meas_ready && out_last_q;
  assign epoch_accept = tb_epoch_tick && (!busy_q || set_done);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q      <= 1'b0;
      drop_q      <= 1'b0;
      sequence_q  <= 32'd0;
      header_q[0] <= 64'd0;
      header_q[1] <= 64'd0;
      header_q[2] <= 64'd0;
      header_q[3] <= 64'd0;
    end else begin
      drop_q <= tb_epoch_tick && !epoch_accept;
      if (tb_epoch_tick) begin
        sequence_q <= sequence_q + 32'd1;
      end

      if (epoch_accept) begin
        busy_q <= 1'b1;
        header_q[0] <= header_word0;
        header_q[1] <= tb_sample_count;
        header_q[2] <= tb_cycle_count;
        header_q[3] <= tb_tmark_cycle;
      end else if (set_done) begin
        busy_q <= 1'b0;
      end
    end
  end

  assign meas_drop = drop_q;

  // Capture reads, one channel per cycle after the engines have settled
  reg  [   WAIT_W-1:0] wait_q;
  reg                  gather_q;
  reg  [  CHANNEL_W:0] request_q;
  reg                  response_valid_q[0:1];
  reg  [CHANNEL_W-1:0] response_ch_q   [0:1];
  reg  [  CHANNEL_W:0] written_q;
  wire [   LINE_W-1:0] capture_line;
  wire [CHANNEL_W-1:0] write_ch;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q              <= {WAIT_W{1'b0}};
      gather_q            <= 1'b0;
      request_q           <= {(CHANNEL_W + 1) {1'b0}};
      response_valid_q[0] <= 1'b0;
      response_valid_q[1] <= 1'b0;
      response_ch_q[0]    <= {CHANNEL_W{1'b0}};
      response_ch_q[1]    <= {CHANNEL_W{1'b0}};
      written_q           <= {(CHANNEL_W + 1) {1'b0}};
    end else begin
      if (epoch_accept) begin
        wait_q    <= WAIT_CYCLES;
        gather_q  <= 1'b0;
        request_q <= {(CHANNEL_W + 1) {1'b0}};
        written_q <= {(CHANNEL_W + 1) {1'b0}};
      end else begin
        if (wait_q != {WAIT_W{1'b0}}) begin
          wait_q <= wait_q - {{(WAIT_W - 1) {1'b0}}, 1'b1};
          if (wait_q == {{(WAIT_W - 1) {1'b0}}, 1'b1}) begin
            gather_q <= 1'b1;
          end
        end
        if (gather_q) begin
          request_q <= request_q + {{CHANNEL_W{1'b0}}, 1'b1};
          if (request_q == LAST_CHANNEL) begin
            gather_q <= 1'b0;
          end
        end
        if (response_valid_q[1]) begin
          written_q <= written_q + {{CHANNEL_W{1'b0}}, 1'b1};
        end
      end

      response_valid_q[0] <= gather_q && !epoch_accept;
      response_ch_q[0]    <= request_q[CHANNEL_W-1:0];
      response_valid_q[1] <= response_valid_q[0] && !epoch_accept;
      response_ch_q[1]    <= response_ch_q[0];
    end
  end

  assign cap_rd_valid = gather_q;
  assign cap_rd_ch = request_q[CHANNEL_W-1:0];
  assign write_ch = response_ch_q[1];

  // Record layout of one channel
  assign capture_line = {
    cap_rd_data[MC_STATUS_LSB+:STATUS_W],
    cap_rd_data[MC_CARR_RATE_LSB+:CARR_RATE_W],
    cap_rd_data[MC_CODE_RATE_LSB+:CODE_RATE_W],
    cap_rd_data[MC_CYCLES_LSB+:CARR_CYCLES_W],
    cap_rd_data[MC_STATE_LSB+:CH_STATE_W],
    write_ch,
    cap_rd_data[MC_GEN_LSB+:GEN_W],
    cap_rd_data[MC_PHASE_LSB+:CARR_PHASE_W],
    cap_rd_data[MC_POS_LSB+:SEC_POS_W],
    cap_rd_data[MC_CHIP_LSB+:CHIP_W],
    cap_rd_data[MC_FRAC_LSB+:CODE_FRAC_W]
  };

  // Record buffer, one line of four words per channel
  wire                 buffer_rd_en;
  wire [CHANNEL_W-1:0] buffer_rd_entry;
  wire [   LINE_W-1:0] buffer_rd_data;

  jnd_ram_1r1w #(
      .WIDTH(LINE_W),
      .DEPTH(NUM_CHANNELS)
  ) u_buffer (
      .clk        (clk),
      .ram_rd_en  (buffer_rd_en),
      .ram_rd_addr(buffer_rd_entry),
      .ram_rd_data(buffer_rd_data),
      .ram_wr_en  (response_valid_q[1]),
      .ram_wr_addr(write_ch),
      .ram_wr_data(capture_line)
  );

  // Stream
  reg  [WORD_INDEX_W-1:0] word_q;
  reg  [   CHANNEL_W-1:0] shown_entry_q;
  reg                     shown_valid_q;
  wire [WORD_INDEX_W-1:0] word_next;
  wire [WORD_INDEX_W-1:0] word_step;
  wire [   CHANNEL_W-1:0] word_entry;
  wire [   CHANNEL_W-1:0] stay_entry;
  wire [   CHANNEL_W-1:0] step_entry;
  wire                    stay_rd_en;
  wire                    step_rd_en;
  wire [   CHANNEL_W-1:0] next_entry;
  wire                    in_header;
  wire                    source_ready;
  wire [            63:0] source_word;
  wire                    load;
  reg                     skid_valid_q;
  reg  [            63:0] skid_data_q;
  reg                     skid_last_q;

  assign in_header = (word_q < HEADER_END);
  assign word_entry = word_q[WORD_INDEX_W-2:2] - {{(CHANNEL_W - 1) {1'b0}}, 1'b1};
  assign source_ready = in_header || (shown_valid_q && shown_entry_q == word_entry);
  assign source_word = in_header ? header_q[word_q[1:0]] :
      buffer_rd_data[word_q[1:0]*REC_WORD_W+:REC_WORD_W];
  assign load = busy_q && (word_q <= LAST_WORD) && source_ready && !skid_valid_q;

  // The next line is read in the cycle the last word of the current one is
  // loaded, since the buffer output holds until the next read. The read is
  // worked out for both outcomes of load and picked by it at the end, because
  // load itself settles late.
  assign word_step = word_q + {{(WORD_INDEX_W - 1) {1'b0}}, 1'b1};
  assign stay_entry = in_header ? {CHANNEL_W{1'b0}} : word_entry;
  assign step_entry = (word_step < HEADER_END) ? {CHANNEL_W{1'b0}} :
      word_step[WORD_INDEX_W-2:2] - {{(CHANNEL_W - 1) {1'b0}}, 1'b1};
  assign stay_rd_en = busy_q && (word_q <= LAST_WORD) && ({1'b0, stay_entry} < written_q) &&
      !(shown_valid_q && shown_entry_q == stay_entry);
  assign step_rd_en = busy_q && (word_step <= LAST_WORD) && ({1'b0, step_entry} < written_q) &&
      !(shown_valid_q && shown_entry_q == step_entry);
  assign word_next = load ? word_step : word_q;
  assign next_entry = load ? step_entry : stay_entry;
  assign buffer_rd_en = load ? step_rd_en : stay_rd_en;
  assign buffer_rd_entry = next_entry;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_q        <= {WORD_INDEX_W{1'b0}};
      shown_entry_q <= {CHANNEL_W{1'b0}};
      shown_valid_q <= 1'b0;
      out_valid_q   <= 1'b0;
      out_data_q    <= 64'd0;
      out_last_q    <= 1'b0;
      skid_valid_q  <= 1'b0;
      skid_data_q   <= 64'd0;
      skid_last_q   <= 1'b0;
    end else begin
      if (epoch_accept) begin
        word_q        <= {WORD_INDEX_W{1'b0}};
        shown_valid_q <= 1'b0;
      end else begin
        word_q <= word_next;
        if (buffer_rd_en) begin
          shown_entry_q <= buffer_rd_entry;
          shown_valid_q <= 1'b1;
        end
      end

      // Output register with a skid word behind it. The stream loads only
      // while the skid word is free, so meas_ready, which arrives late from
      // the DMA queue, drives nothing but these two registers.
      if (!out_valid_q || meas_ready) begin
        if (skid_valid_q) begin
          out_valid_q  <= 1'b1;
          out_data_q   <= skid_data_q;
          out_last_q   <= skid_last_q;
          skid_valid_q <= 1'b0;
        end else if (load) begin
          out_valid_q <= 1'b1;
          out_data_q  <= source_word;
          out_last_q  <= (word_q == LAST_WORD);
        end else begin
          out_valid_q <= 1'b0;
        end
      end else if (load) begin
        skid_valid_q <= 1'b1;
        skid_data_q  <= source_word;
        skid_last_q  <= (word_q == LAST_WORD);
      end
    end
  end

  assign meas_valid = out_valid_q;
  assign meas_data  = out_data_q;
  assign meas_last  = out_last_q;

endmodule
