// Two-flop synchronizer for signals from another clock or none
module jnd_sync #(
    parameter integer             WIDTH       = 1,
    parameter         [WIDTH-1:0] RESET_VALUE = {WIDTH{1'b0}}
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire [WIDTH-1:0] sync_d,
    output wire [WIDTH-1:0] sync_q
);

  // Each bit is synchronized alone, so a bus must be Gray coded or held stable
  // for more than two cycles before it is read.
  reg [WIDTH-1:0] sync_meta_q;
  reg [WIDTH-1:0] sync_out_q;

  // The first flop has no reset and keeps sampling through reset, so the first
  // edge after the release loads the output with the input of the last edge in
  // reset. It holds no control state.
  always @(posedge clk) begin
    sync_meta_q <= sync_d;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_out_q <= RESET_VALUE;
    end else begin
      sync_out_q <= sync_meta_q;
    end
  end

  assign sync_q = sync_out_q;

endmodule
