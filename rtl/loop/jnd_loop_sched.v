// Loop scheduler: one full mailbox issued per eight-cycle frame, in rotating order.
// The request vector is sampled two cycles before the frame starts, split into
// the part at or above the rotation pointer and the whole, and both are priority
// encoded, so the issue cycle only selects between two registered picks. The
// channel issued last is held out of the next pick because its mailbox flag
// may still read full for a few cycles after the read.
module jnd_loop_sched #(
    parameter integer CHANNELS  = 64,
    parameter integer CHANNEL_W = 6
) (
    input  wire                 clk,
    input  wire                 rst_n,
    input  wire [ CHANNELS-1:0] mbox_full,
    output wire                 sched_issue,
    output wire [CHANNEL_W-1:0] sched_ch,
    output wire [          2:0] sched_phase
);

  reg     [          2:0] sched_phase_q;
  reg     [CHANNEL_W-1:0] sched_ptr_q;
  reg     [ CHANNELS-1:0] sched_last_q;
  reg     [ CHANNELS-1:0] sched_req_q;
  reg     [ CHANNELS-1:0] sched_req_high_q;
  reg                     sched_any_q;
  reg                     sched_any_high_q;
  reg     [CHANNEL_W-1:0] sched_pick_q;
  reg     [CHANNEL_W-1:0] sched_pick_high_q;
  reg                     sched_issue_q;
  reg     [CHANNEL_W-1:0] sched_ch_q;

  // Channels at or above the pointer
  reg     [ CHANNELS-1:0] sched_above;
  integer                 mask_index;
  always @(*) begin
    for (mask_index = 0; mask_index < CHANNELS; mask_index = mask_index + 1) begin
      sched_above[mask_index] = (mask_index >= sched_ptr_q);
    end
  end

  // Lowest set bit of each request vector
  reg [CHANNEL_W-1:0] sched_first;
  reg [CHANNEL_W-1:0] sched_first_high;
  integer pick_index;
  always @(*) begin
    sched_first      = {CHANNEL_W{1'b0}};
    sched_first_high = {CHANNEL_W{1'b0}};
    for (pick_index = CHANNELS - 1; pick_index >= 0; pick_index = pick_index - 1) begin
      if (sched_req_q[pick_index]) begin
        sched_first = pick_index[CHANNEL_W-1:0];
      end
      if (sched_req_high_q[pick_index]) begin
        sched_first_high = pick_index[CHANNEL_W-1:0];
      end
    end
  end

  wire [CHANNEL_W-1:0] sched_next = sched_any_high_q ? sched_pick_high_q : sched_pick_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_phase_q     <= 3'd0;
      sched_ptr_q       <= {CHANNEL_W{1'b0}};
      sched_last_q      <= {CHANNELS{1'b0}};
      sched_req_q       <= {CHANNELS{1'b0}};
      sched_req_high_q  <= {CHANNELS{1'b0}};
      sched_any_q       <= 1'b0;
      sched_any_high_q  <= 1'b0;
      sched_pick_q      <= {CHANNEL_W{1'b0}};
      sched_pick_high_q <= {CHANNEL_W{1'b0}};
      sched_issue_q     <= 1'b0;
      sched_ch_q        <= {CHANNEL_W{1'b0}};
    end else begin
      sched_phase_q <= sched_phase_q + 3'd1;
      sched_issue_q <= 1'b0;

      // Sample requests
      if (sched_phase_q == 3'd5) begin
        sched_req_q      <= mbox_full & ~sched_last_q;
        sched_req_high_q <= mbox_full & ~sched_last_q & sched_above;
      end

      // Encode
      if (sched_phase_q == 3'd6) begin
        sched_any_q       <= |sched_req_q;
        sched_any_high_q  <= |sched_req_high_q;
        sched_pick_q      <= sched_first;
        sched_pick_high_q <= sched_first_high;
      end

      // Issue on frame phase 0
      if (sched_phase_q == 3'd7) begin
        sched_last_q <= {CHANNELS{1'b0}};
        if (sched_any_q) begin
          sched_issue_q <= 1'b1;
          sched_ch_q    <= sched_next;
          sched_ptr_q   <= sched_next + 1'b1;
          sched_last_q  <= {{(CHANNELS - 1) {1'b0}}, 1'b1} << sched_next;
        end
      end
    end
  end

  assign sched_issue = sched_issue_q;
  assign sched_ch    = sched_ch_q;
  assign sched_phase = sched_phase_q;

endmodule
