// Checker bound into jnd_meas
module jnd_meas_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        tb_epoch_tick,
    input logic [17:0] cond_strobe_phase,
    input logic        cap_rd_valid,
    input logic [ 5:0] cap_rd_ch,
    input logic        meas_valid,
    input logic [63:0] meas_data,
    input logic        meas_last,
    input logic        meas_ready,
    input logic        meas_drop
);

  localparam int SET_WORDS = 260;
  localparam int CHANNELS = 64;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Stream handshake
  a_valid_held :
  assert property (meas_valid && !meas_ready |=> meas_valid && $stable(
      meas_data
  ) && $stable(
      meas_last
  ))
  else $error("jnd_meas %m: stream word changed or withdrawn before it was taken");

  a_control_known :
  assert property (!$isunknown({meas_valid, meas_drop, cap_rd_valid}))
  else $error("jnd_meas %m: stream control unknown");

  a_data_known :
  assert property (meas_valid |-> !$isunknown({meas_data, meas_last}))
  else $error("jnd_meas %m: stream data unknown while valid");

  // One set of exactly SET_WORDS words per accepted epoch, in order of epochs
  int   words_sent;
  int   sets_open;
  int   reads_done;
  logic tick_q;
  logic accepted;
  logic word_taken;

  assign word_taken = meas_valid && meas_ready;
  assign accepted   = tick_q && !meas_drop;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      words_sent <= 0;
      sets_open  <= 0;
      reads_done <= 0;
      tick_q     <= 1'b0;
    end else begin
      tick_q <= tb_epoch_tick;
      if (word_taken) begin
        words_sent <= meas_last ? 0 : words_sent + 1;
      end
      sets_open <= sets_open + (accepted ? 1 : 0) - ((word_taken && meas_last) ? 1 : 0);
      if (accepted) begin
        reads_done <= 0;
      end else if (cap_rd_valid) begin
        reads_done <= reads_done + 1;
      end
    end
  end

  a_last_on_final_word :
  assert property (word_taken |-> meas_last == (words_sent == SET_WORDS - 1))
  else $error("jnd_meas %m: last flag %b on word %0d of a set", meas_last, words_sent);

  a_words_belong_to_set :
  assert property (word_taken |-> sets_open == 1 || (sets_open == 0 && accepted))
  else $error("jnd_meas %m: stream word with no accepted epoch open");

  a_at_most_one_set :
  assert property (sets_open <= 1)
  else $error("jnd_meas %m: %0d record sets open at once", sets_open);

  a_drop_only_when_busy :
  assert property (meas_drop |-> $past(tb_epoch_tick) && sets_open == 1)
  else $error("jnd_meas %m: epoch dropped while no set was in flight");

  a_accept_when_free :
  assert property (accepted |-> sets_open == 0)
  else $error("jnd_meas %m: epoch accepted on top of an unsent set");

  // Header word 0 carries the six strobe phases of its epoch tick: inputs 0 to
  // 3 in [27:16], input 4 in [10:8] and input 5 in [13:11], type 0x4D, and
  // zeros in the spare bits
  logic [17:0] tick_phases_q;
  logic [17:0] set_phases_q;

  always_ff @(posedge clk) begin
    if (tb_epoch_tick) tick_phases_q <= cond_strobe_phase;
    if (accepted) set_phases_q <= tick_phases_q;
  end

  a_header_phases :
  assert property (word_taken && words_sent == 0 |->
                   meas_data[27:16] == set_phases_q[11:0] && meas_data[10:8] == set_phases_q[14:12] &&
                   meas_data[13:11] == set_phases_q[17:15] && meas_data[7:0] == 8'h4D &&
                   meas_data[15:14] == 2'b00 && meas_data[31:29] == 3'b000)
  else
    $error(
        "jnd_meas %m: header word 0 %h does not carry the strobe phases %h of its epoch",
        $sampled(
            meas_data[31:0]
        ),
        $sampled(
            set_phases_q
        )
    );

  a_capture_order :
  assert property (cap_rd_valid |-> !accepted && int'(cap_rd_ch) == reads_done &&
                   reads_done < CHANNELS && sets_open == 1)
  else $error("jnd_meas %m: capture read of channel %0d out of order", cap_rd_ch);

endmodule
