// 32-bit event counter that saturates and clears only at reset
module jnd_host_counter #(
    parameter integer INC_W = 1
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire [INC_W-1:0] inc,
    output wire [     31:0] count
);

  reg  [31:0] count_q;
  wire [32:0] sum = {1'b0, count_q} + {{(33 - INC_W) {1'b0}}, inc};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= 32'd0;
    end else if (sum[32]) begin
      count_q <= 32'hFFFF_FFFF;
    end else begin
      count_q <= sum[31:0];
    end
  end

  assign count = count_q;

endmodule
