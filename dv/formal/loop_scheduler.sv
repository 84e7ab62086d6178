// Loop scheduler at four channels, with mailboxes that fill at will and empty
// two cycles after their read. Every dump is issued exactly once, within
// 8*4+16 cycles of the mailbox filling, and issues are eight cycles apart.
module loop_scheduler (
    input logic       clk,
    input logic [3:0] dump_in
);

  localparam int CHANNELS = 4;
  localparam int BOUND = 8 * CHANNELS + 16;

  // Reset in the first cycle only
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  wire        rst_n = started;

  logic [3:0] mbox_full = '0;
  wire        sched_issue;
  wire  [1:0] sched_ch;
  wire  [2:0] sched_phase;

  jnd_loop_sched #(
      .CHANNELS (CHANNELS),
      .CHANNEL_W(2)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .mbox_full  (mbox_full),
      .sched_issue(sched_issue),
      .sched_ch   (sched_ch),
      .sched_phase(sched_phase)
  );

  // Mailboxes: a dump lands only in an empty one, a read clears it two cycles later
  logic       read_d1 = 1'b0;
  logic       read_d2 = 1'b0;
  logic [1:0] read_ch_d1 = '0;
  logic [1:0] read_ch_d2 = '0;

  always_ff @(posedge clk) begin
    read_d1    <= sched_issue && rst_n;
    read_ch_d1 <= sched_ch;
    read_d2    <= read_d1;
    read_ch_d2 <= read_ch_d1;
    for (int ch = 0; ch < CHANNELS; ch++) begin
      if (read_d2 && read_ch_d2 == ch) begin
        mbox_full[ch] <= 1'b0;
      end else if (dump_in[ch] && !mbox_full[ch] && !(read_d1 && read_ch_d1 == ch)) begin
        mbox_full[ch] <= 1'b1;
      end
    end
  end

  // Bookkeeping
  logic [3:0] served = '0;
  logic [3:0] full_q = '0;
  logic [6:0] wait_cycles[CHANNELS] = '{default: '0};
  logic [3:0] since_issue = 4'd8;

  always_ff @(posedge clk) begin
    full_q <= mbox_full;
    since_issue <= (sched_issue && rst_n) ? 4'd1 : (since_issue == 4'd8 ? 4'd8 : since_issue + 4'd1);
    for (int ch = 0; ch < CHANNELS; ch++) begin
      if (mbox_full[ch] && !full_q[ch]) begin
        served[ch] <= 1'b0;
        wait_cycles[ch] <= '0;
      end else if (mbox_full[ch] && !served[ch] && wait_cycles[ch] != 7'd127) begin
        wait_cycles[ch] <= wait_cycles[ch] + 7'd1;
      end
    end
    if (sched_issue && rst_n) begin
      served[sched_ch] <= 1'b1;
    end
  end

  // Properties
  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (sched_issue) begin
        a_issue_full : assert (mbox_full[sched_ch]);
        a_issue_once : assert (!served[sched_ch]);
        a_issue_interval : assert (since_issue == 4'd8);
      end
      for (int ch = 0; ch < CHANNELS; ch++) begin
        assert (wait_cycles[ch] <= BOUND);
      end
    end
  end

endmodule
