// Dump log: every mailbox read of the loop processor, as the loop receives it
module tb_dump_probe #(
    parameter int WIDTH = 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic             rd_valid,
    input logic [      5:0] rd_ch,
    input logic [WIDTH-1:0] rd_data
);

  timeunit 1ps; timeprecision 1ps;
  import tb_pkg::*;

  // Mailbox data reaches the loop two cycles after its request
  localparam int READ_LATENCY = 2;

  int         dump_file;
  logic [5:0] channel_pipe[READ_LATENCY];
  logic       valid_pipe  [READ_LATENCY];

  initial begin
    #1ps;
    dump_file = $fopen(case_path("dumps.txt"), "w");
    if (dump_file == 0) $fatal(1, "cannot open dumps.txt");
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < READ_LATENCY; stage++) valid_pipe[stage] <= 1'b0;
    end else begin
      valid_pipe[0]   <= rd_valid;
      channel_pipe[0] <= rd_ch;
      for (int stage = 1; stage < READ_LATENCY; stage++) begin
        valid_pipe[stage]   <= valid_pipe[stage-1];
        channel_pipe[stage] <= channel_pipe[stage-1];
      end
    end
  end

  // Logged with the front-end cycle, so the checker can find the reset period
  always @(negedge clk) begin
    if (rst_n && reset_applied && valid_pipe[READ_LATENCY-1]) begin
      $fwrite(dump_file, "%0d %0d %h\n", tb_top.abs_cycle, channel_pipe[READ_LATENCY-1], rd_data);
      $fflush(dump_file);
    end
  end

endmodule

bind jnd_loop tb_dump_probe #(
    .WIDTH($bits(mbox_rd_data))
) u_dump_probe (
    .clk     (clk),
    .rst_n   (rst_n),
    .rd_valid(mbox_rd_valid),
    .rd_ch   (mbox_rd_ch),
    .rd_data (mbox_rd_data)
);
