// M045: the resampler with its snapshot RAM cut out. A sample is added to the
// point sums only after a start since reset, and a start clears the sums, so the
// reset value that the row changes is never read.
module M045 (
    input logic        clk,
    input logic [35:0] cond_i,
    input logic [35:0] cond_q,
    input logic [ 5:0] cond_blank,
    input logic        ctl_snap_start,
    input logic        ctl_snap_stop,
    input logic [ 2:0] ctl_snap_input,
    input logic [ 2:0] ctl_snap_quant,
    input logic [31:0] ctl_snap_rate,
    input logic [17:0] ctl_snap_points,
    input logic        feed_rd_valid,
    input logic [14:0] feed_rd_addr
);

  // Reset in the first cycle, then the sample grid
  logic reset_done = 1'b0;
  always_ff @(posedge clk) reset_done <= 1'b1;
  wire rst_n = reset_done;

  logic [15:0] cycle = '0;
  always_ff @(posedge clk) if (rst_n) cycle <= cycle + 1'b1;
  wire tb_tick = rst_n && (cycle[2:0] == 3'd0);
  wire [63:0] tb_sample_count = {51'd0, cycle[15:3]};

  wire snap_busy;
  wire snap_done;
  wire [63:0] snap_stamp;
  wire [31:0] snap_rd_data;

  jnd_acq_snap u_snap (
      .clk            (clk),
      .rst_n          (rst_n),
      .tb_tick        (tb_tick),
      .tb_sample_count(tb_sample_count),
      .cond_i         (cond_i),
      .cond_q         (cond_q),
      .cond_blank     (cond_blank),
      .ctl_snap_start (ctl_snap_start),
      .ctl_snap_stop  (ctl_snap_stop),
      .ctl_snap_input (ctl_snap_input),
      .ctl_snap_quant (ctl_snap_quant),
      .ctl_snap_rate  (ctl_snap_rate),
      .ctl_snap_points(ctl_snap_points),
      .snap_busy      (snap_busy),
      .snap_done      (snap_done),
      .snap_stamp     (snap_stamp),
      .feed_rd_valid  (feed_rd_valid),
      .feed_rd_addr   (feed_rd_addr),
      .snap_rd_data   (snap_rd_data)
  );

  // A start has come since reset
  logic started = 1'b0;
  always_ff @(posedge clk) if (rst_n && ctl_snap_start) started <= 1'b1;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      a_sums_after_start : assert (!u_snap.add_s2 || started);
    end
  end

endmodule

// The snapshot macro, cut out: its read data is free
module fakeram7_2048x39 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [10:0] addr_in,
    input  logic [38:0] wd_in,
    output logic [38:0] rd_out
);
endmodule
