// Interrupt status, event counters and the four interrupt lines
module jnd_host_events (
    clk,
    rst_n,
    eng_late,
    eng_stale,
    eng_sat,
    eng_spacing,
    meas_drop,
    loop_lock_loss,
    loop_lock_loss_ch,
    loop_dd_fallback,
    loop_dd_fallback_ch,
    cond_ev_phase,
    cond_ev_miss,
    cond_ev_double,
    blank_ev_sat,
    mon_ev_alarm,
    tb_tmark_event,
    dma_q_done,
    dma_q_full_event,
    dma_axi_error,
    seq_cmd_refused,
    regs_int_clear_q,
    regs_int_clear_bits_q,
    regs_int_enable_q,
    ev_int_status,
    ev_late_count,
    ev_stale_count,
    ev_refused_count,
    ev_epoch_drop_count,
    ev_lock_loss_count,
    ev_lock_loss_channel,
    ev_spacing_count,
    ev_dd_fallback_count,
    ev_dd_fallback_channel,
    irq
);

  parameter integer NUM_ENGINES = 8;

  `include "jnd_defs.vh"
  `include "jnd_regs.vh"

  input wire clk;
  input wire rst_n;

  input wire [NUM_ENGINES-1:0] eng_late;
  input wire [NUM_ENGINES-1:0] eng_stale;
  input wire [NUM_ENGINES-1:0] eng_sat;
  input wire [NUM_ENGINES-1:0] eng_spacing;
  input wire meas_drop;
  input wire loop_lock_loss;
  input wire [CHANNEL_W-1:0] loop_lock_loss_ch;
  input wire loop_dd_fallback;
  input wire [CHANNEL_W-1:0] loop_dd_fallback_ch;
  input wire [MAX_INPUTS-1:0] cond_ev_phase;
  input wire [MAX_INPUTS-1:0] cond_ev_miss;
  input wire [MAX_INPUTS-1:0] cond_ev_double;
  input wire [MAX_INPUTS-1:0] blank_ev_sat;
  input wire mon_ev_alarm;
  input wire tb_tmark_event;
  input wire [NUM_QUEUES-1:0] dma_q_done;
  input wire dma_q_full_event;
  input wire dma_axi_error;
  input wire seq_cmd_refused;

  input wire regs_int_clear_q;
  input wire [AXIL_DATA_W-1:0] regs_int_clear_bits_q;
  input wire [AXIL_DATA_W-1:0] regs_int_enable_q;

  output wire [AXIL_DATA_W-1:0] ev_int_status;
  output wire [AXIL_DATA_W-1:0] ev_late_count;
  output wire [AXIL_DATA_W-1:0] ev_stale_count;
  output wire [AXIL_DATA_W-1:0] ev_refused_count;
  output wire [AXIL_DATA_W-1:0] ev_epoch_drop_count;
  output wire [AXIL_DATA_W-1:0] ev_lock_loss_count;
  output wire [CHANNEL_W-1:0] ev_lock_loss_channel;
  output wire [AXIL_DATA_W-1:0] ev_spacing_count;
  output wire [AXIL_DATA_W-1:0] ev_dd_fallback_count;
  output wire [CHANNEL_W-1:0] ev_dd_fallback_channel;
  output reg [NUM_IRQ-1:0] irq;

  localparam integer POP_W = $clog2(NUM_ENGINES + 1);

  // Event counts, registered before the counters add them
  reg                 ev_meas_drop_q;
  reg                 ev_lock_loss_q;
  reg                 ev_dd_fallback_q;
  reg     [POP_W-1:0] ev_late_pop_q;
  reg     [POP_W-1:0] ev_stale_pop_q;
  reg     [POP_W-1:0] ev_spacing_pop_q;
  reg     [POP_W-1:0] ev_late_pop;
  reg     [POP_W-1:0] ev_stale_pop;
  reg     [POP_W-1:0] ev_spacing_pop;
  integer             engine;

  always @(*) begin
    ev_late_pop = {POP_W{1'b0}};
    ev_stale_pop = {POP_W{1'b0}};
    ev_spacing_pop = {POP_W{1'b0}};
    for (engine = 0; engine < NUM_ENGINES; engine = engine + 1) begin
      ev_late_pop = ev_late_pop + {{(POP_W - 1) {1'b0}}, eng_late[engine]};
      ev_stale_pop = ev_stale_pop + {{(POP_W - 1) {1'b0}}, eng_stale[engine]};
      ev_spacing_pop = ev_spacing_pop + {{(POP_W - 1) {1'b0}}, eng_spacing[engine]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_meas_drop_q <= 1'b0;
      ev_lock_loss_q <= 1'b0;
      ev_dd_fallback_q <= 1'b0;
      ev_late_pop_q <= {POP_W{1'b0}};
      ev_stale_pop_q <= {POP_W{1'b0}};
      ev_spacing_pop_q <= {POP_W{1'b0}};
    end else begin
      ev_meas_drop_q <= meas_drop;
      ev_lock_loss_q <= loop_lock_loss;
      ev_dd_fallback_q <= loop_dd_fallback;
      ev_late_pop_q <= ev_late_pop;
      ev_stale_pop_q <= ev_stale_pop;
      ev_spacing_pop_q <= ev_spacing_pop;
    end
  end

  // Saturating counters
  jnd_host_counter #(
      .INC_W(POP_W)
  ) u_late_count (
      .clk  (clk),
      .rst_n(rst_n),
      .inc  (ev_late_pop_q),
      .count(ev_late_count)
  );

  jnd_host_counter #(
      .INC_W(POP_W)
  ) u_stale_count (
      .clk  (clk),
      .rst_n(rst_n),
      .inc  (ev_stale_pop_q),
      .count(ev_stale_count)
  );

  jnd_host_counter #(
      .INC_W(POP_W)
  ) u_spacing_count (
      .clk  (clk),
      .rst_n(rst_n),
      .inc  (ev_spacing_pop_q),
      .count(ev_spacing_count)
  );

  jnd_host_counter #(
      .INC_W(1)
  ) u_refused_count (
      .clk  (clk),
      .rst_n(rst_n),
      .inc  (seq_cmd_refused),
      .count(ev_refused_count)
  );

  jnd_host_counter #(
      .INC_W(1)
  ) u_epoch_drop_count (
      .clk  (clk),
      .rst_n(rst_n),
      .inc  (ev_meas_drop_q),
      .count(ev_epoch_drop_count)
  );

  jnd_host_counter #(
      .INC_W(1)
  ) u_lock_loss_count (
      .clk  (clk),
      .rst_n(rst_n),
      .inc  (ev_lock_loss_q),
      .count(ev_lock_loss_count)
  );

  jnd_host_counter #(
      .INC_W(1)
  ) u_dd_fallback_count (
      .clk  (clk),
      .rst_n(rst_n),
      .inc  (ev_dd_fallback_q),
      .count(ev_dd_fallback_count)
  );

  // Channels of the last loop events
  reg [5:0] ev_lock_loss_channel_q;
  reg [5:0] ev_dd_fallback_channel_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_lock_loss_channel_q <= 6'd0;
    end else if (loop_lock_loss) begin
      ev_lock_loss_channel_q <= loop_lock_loss_ch;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_dd_fallback_channel_q <= 6'd0;
    end else if (loop_dd_fallback) begin
      ev_dd_fallback_channel_q <= loop_dd_fallback_ch;
    end
  end

  assign ev_lock_loss_channel   = ev_lock_loss_channel_q;
  assign ev_dd_fallback_channel = ev_dd_fallback_channel_q;

  // Status bits. An event in the cycle of a clear keeps its bit set.
  reg  [INT_BITS-1:0] ev_status_q;
  wire [INT_BITS-1:0] ev_events;

  assign ev_events[INT_MEAS] = dma_q_done[Q_MEAS];
  assign ev_events[INT_SYMBOL] = dma_q_done[Q_SYM];
  assign ev_events[INT_ACQ] = dma_q_done[Q_ACQ];
  assign ev_events[7:3] = 5'd0;
  assign ev_events[INT_STROBE_PHASE] = |cond_ev_phase;
  assign ev_events[INT_STROBE_MISS] = |cond_ev_miss;
  assign ev_events[INT_STROBE_DOUBLE] = |cond_ev_double;
  assign ev_events[INT_CMD_REFUSED] = seq_cmd_refused;
  assign ev_events[INT_LATE_UPDATE] = |eng_late;
  assign ev_events[INT_EPOCH_DROP] = meas_drop;
  assign ev_events[INT_QUEUE_FULL] = dma_q_full_event;
  assign ev_events[INT_AXI_ERROR] = dma_axi_error;
  assign ev_events[INT_LOCK_LOSS] = loop_lock_loss;
  assign ev_events[INT_TIME_MARK] = tb_tmark_event;
  assign ev_events[INT_SATURATION] = |eng_sat;
  assign ev_events[INT_DUMP_SPACING] = |eng_spacing;
  assign ev_events[INT_BLANK_SATURATION] = |blank_ev_sat;
  assign ev_events[INT_MONITOR_ALARM] = mon_ev_alarm;
  assign ev_events[INT_DD_FALLBACK] = loop_dd_fallback;

  wire [INT_BITS-1:0] ev_clear_bits = regs_int_clear_q ? regs_int_clear_bits_q[INT_BITS-1:0] :
      {INT_BITS{1'b0}};
  wire [INT_BITS-1:0] ev_pending = ev_status_q & regs_int_enable_q[INT_BITS-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_status_q <= {INT_BITS{1'b0}};
      irq <= 4'd0;
    end else begin
      ev_status_q <= ((ev_status_q & ~ev_clear_bits) | ev_events) & INT_MASK;
      irq[0] <= ev_pending[INT_MEAS];
      irq[1] <= ev_pending[INT_SYMBOL];
      irq[2] <= ev_pending[INT_ACQ];
      irq[IRQ_EVENT] <= |(ev_pending & INT_EVENT_MASK);
    end
  end

  assign ev_int_status = {{(32 - INT_BITS) {1'b0}}, ev_status_q};

  // Only the named bits are stored, the rest of the words are dropped here
  wire ev_unused_bits = (^regs_int_clear_bits_q[31:INT_BITS]) ^ (^regs_int_enable_q[31:INT_BITS]);

endmodule
