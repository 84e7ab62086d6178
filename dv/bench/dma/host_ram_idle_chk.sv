// Code RAM requests of the host interface stay low in reset and until the first host access
module jnd_host_ram_idle_chk (
    input logic clk,
    input logic rst_n,
    input logic s_axil_awvalid,
    input logic s_axil_awready,
    input logic s_axil_arvalid,
    input logic s_axil_arready,
    input logic host_mc_valid,
    input logic host_sc_valid
);

  // No host access since the last reset
  logic quiet;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) quiet <= 1'b1;
    else if ((s_axil_awvalid && s_axil_awready) || (s_axil_arvalid && s_axil_arready))
      quiet <= 1'b0;
  end

  a_no_ram_request_in_reset :
  assert property (@(posedge clk) !rst_n |-> !host_mc_valid && !host_sc_valid)
  else $error("jnd_host %m: code RAM request in reset");

  a_no_ram_request_unasked :
  assert property (@(posedge clk) disable iff (!rst_n) quiet |-> !host_mc_valid && !host_sc_valid)
  else $error("jnd_host %m: code RAM request before any host access");

  a_request_known :
  assert property (@(posedge clk) !$isunknown({host_mc_valid, host_sc_valid}))
  else $error("jnd_host %m: code RAM request unknown");

endmodule

bind jnd_host jnd_host_ram_idle_chk u_ram_idle_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .host_mc_valid (host_mc_valid),
    .host_sc_valid (host_sc_valid)
);
