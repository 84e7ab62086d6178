// Interrupt status, event counters and the four interrupt lines
module jnd_host_events #(
    parameter integer NUM_ENGINES = 8
) (
    input wire clk,
    input wire rst_n,

    input wire [NUM_ENGINES-1:0] eng_late,
    input wire [NUM_ENGINES-1:0] eng_stale,
    input wire [NUM_ENGINES-1:0] eng_sat,
    input wire                   meas_drop,
    input wire                   loop_lock_loss,
    input wire [            5:0] loop_lock_loss_ch,
    input wire [            3:0] cond_ev_phase,
    input wire [            3:0] cond_ev_miss,
    input wire [            3:0] cond_ev_double,
    input wire                   tb_tmark_event,
    input wire [            2:0] dma_q_done,
    input wire                   dma_q_full_event,
    input wire                   dma_axi_error,
    input wire                   cmd_refused,

    input wire        int_clear,
    input wire [31:0] int_clear_bits,
    input wire [31:0] int_enable,

    output wire [31:0] int_status,
    output wire [31:0] late_count,
    output wire [31:0] stale_count,
    output wire [31:0] refused_count,
    output wire [31:0] epoch_drop_count,
    output wire [31:0] lock_loss_count,
    output wire [ 5:0] lock_loss_channel,
    output reg  [ 3:0] irq
);

  `include "jnd_defs.vh"
  `include "jnd_regs.vh"

  localparam integer POP_W = $clog2(NUM_ENGINES + 1);

  // Engine event counts, registered before the counters add them
  reg [POP_W-1:0] late_pop_q;
  reg [POP_W-1:0] stale_pop_q;
  reg [POP_W-1:0] late_pop;
  reg [POP_W-1:0] stale_pop;
  integer engine;

  always @(*) begin
    late_pop  = {POP_W{1'b0}};
    stale_pop = {POP_W{1'b0}};
    for (engine = 0; engine < NUM_ENGINES; engine = engine + 1) begin
      late_pop  = late_pop + {{(POP_W - 1) {1'b0}}, eng_late[engine]};
      stale_pop = stale_pop + {{(POP_W - 1) {1'b0}}, eng_stale[engine]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_pop_q  <= {POP_W{1'b0}};
      stale_pop_q <= {POP_W{1'b0}};
    end else begin
      late_pop_q  <= late_pop;
      stale_pop_q <= stale_pop;
    end
  end

  // Saturating counters
  jnd_host_counter #(
      .INC_W(POP_W)
  ) u_late_count (
      .clk  (clk),
      .rst_n(rst_n),
      .inc  (late_pop_q),
      .count(late_count)
  );

  jnd_host_counter #(
      .INC_W(POP_W)
  ) u_stale_count (
      .clk  (clk),
      .rst_n(rst_n),
      .inc  (stale_pop_q),
      .count(stale_count)
  );

  jnd_host_counter #(
      .INC_W(1)
  ) u_refused_count (
      .clk  (clk),
      .rst_n(rst_n),
      .inc  (cmd_refused),
      .count(refused_count)
  );

  jnd_host_counter #(
      .INC_W(1)
  ) u_epoch_drop_count (
      .clk  (clk),
      .rst_n(rst_n),
      .inc  (meas_drop),
      .count(epoch_drop_count)
  );

  jnd_host_counter #(
      .INC_W(1)
  ) u_lock_loss_count (
      .clk  (clk),
      .rst_n(rst_n),
      .inc  (loop_lock_loss),
      .count(lock_loss_count)
  );

  reg [5:0] lock_loss_channel_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_loss_channel_q <= 6'd0;
    end else if (loop_lock_loss) begin
      lock_loss_channel_q <= loop_lock_loss_ch;
    end
  end

  assign lock_loss_channel = lock_loss_channel_q;

  // Status bits. An event in the cycle of a clear keeps its bit set.
  reg  [INT_BITS-1:0] status_q;
  wire [INT_BITS-1:0] events;

  assign events[INT_MEAS] = dma_q_done[Q_MEAS];
  assign events[INT_SYMBOL] = dma_q_done[Q_SYM];
  assign events[INT_ACQ] = dma_q_done[Q_ACQ];
  assign events[7:3] = 5'd0;
  assign events[INT_STROBE_PHASE] = |cond_ev_phase;
  assign events[INT_STROBE_MISS] = |cond_ev_miss;
  assign events[INT_STROBE_DOUBLE] = |cond_ev_double;
  assign events[INT_CMD_REFUSED] = cmd_refused;
  assign events[INT_LATE_UPDATE] = |eng_late;
  assign events[INT_EPOCH_DROP] = meas_drop;
  assign events[INT_QUEUE_FULL] = dma_q_full_event;
  assign events[INT_AXI_ERROR] = dma_axi_error;
  assign events[INT_LOCK_LOSS] = loop_lock_loss;
  assign events[INT_TIME_MARK] = tb_tmark_event;
  assign events[INT_SATURATION] = |eng_sat;

  wire [INT_BITS-1:0] clear_bits = int_clear ? int_clear_bits[INT_BITS-1:0] : {INT_BITS{1'b0}};
  wire [INT_BITS-1:0] pending = status_q & int_enable[INT_BITS-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_q <= {INT_BITS{1'b0}};
      irq <= 4'd0;
    end else begin
      status_q <= ((status_q & ~clear_bits) | events) & INT_MASK;
      irq[0] <= pending[INT_MEAS];
      irq[1] <= pending[INT_SYMBOL];
      irq[2] <= pending[INT_ACQ];
      irq[IRQ_EVENT] <= |(pending & INT_EVENT_MASK);
    end
  end

  assign int_status = {{(32 - INT_BITS) {1'b0}}, status_q};

  // Only the named bits are stored, the rest of the words are dropped here
  wire unused_bits = (^int_clear_bits[31:INT_BITS]) ^ (^int_enable[31:INT_BITS]);

endmodule
