// AXI4-Lite slave protocol checker, bound on jnd_host
module jnd_axil_chk #(
    parameter int FAIR_BOUND = 520
) (
    input logic        clk,
    input logic        rst_n,
    input logic        s_axil_awvalid,
    input logic        s_axil_awready,
    input logic        s_axil_wvalid,
    input logic        s_axil_wready,
    input logic [ 1:0] s_axil_bresp,
    input logic        s_axil_bvalid,
    input logic        s_axil_bready,
    input logic        s_axil_arvalid,
    input logic        s_axil_arready,
    input logic [31:0] s_axil_rdata,
    input logic [ 1:0] s_axil_rresp,
    input logic        s_axil_rvalid,
    input logic        s_axil_rready
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Nothing is accepted or answered in reset
  always @(posedge clk) begin
    if (!rst_n) begin
      a_quiet_in_reset :
      assert ({s_axil_awready, s_axil_wready, s_axil_arready, s_axil_bvalid, s_axil_rvalid} === 5'd0)
      else $error("jnd_axil_chk %m: a ready or response valid is high in reset");
    end
  end

  // Responses hold until taken
  a_b_stable :
  assert property (s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp))
  else $error("jnd_axil_chk %m: write response changed or dropped before bready");

  a_r_stable :
  assert property (s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rresp
  ) && $stable(
      s_axil_rdata
  ))
  else $error("jnd_axil_chk %m: read response changed or dropped before rready");

  a_bresp_code :
  assert property (s_axil_bvalid |-> s_axil_bresp inside {2'b00, 2'b10})
  else $error("jnd_axil_chk %m: write response other than OKAY or SLVERR");

  a_rresp_code :
  assert property (s_axil_rvalid |-> s_axil_rresp inside {2'b00, 2'b10})
  else $error("jnd_axil_chk %m: read response other than OKAY or SLVERR");

  a_outputs_known :
  assert property (!$isunknown(
      {s_axil_awready, s_axil_wready, s_axil_arready, s_axil_bvalid, s_axil_rvalid}
  ))
  else $error("jnd_axil_chk %m: unknown ready or valid");

  a_rdata_known :
  assert property (s_axil_rvalid |-> !$isunknown({s_axil_rdata, s_axil_rresp}))
  else $error("jnd_axil_chk %m: unknown read data");

  // Each response answers one accepted request, within the bound. Cycles that
  // the master alone holds up are not counted: a response waiting for its
  // ready, and a write of which only one half has been accepted.
  int   aw_count;
  int   w_count;
  int   ar_count;
  int   b_count;
  int   r_count;
  int   write_wait;
  int   read_wait;
  logic master_stall;

  assign master_stall = (s_axil_bvalid && !s_axil_bready) || (s_axil_rvalid && !s_axil_rready) ||
      (aw_count != w_count);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_count <= 0;
      w_count <= 0;
      ar_count <= 0;
      b_count <= 0;
      r_count <= 0;
      write_wait <= 0;
      read_wait <= 0;
    end else begin
      aw_count <= aw_count + int'(s_axil_awvalid && s_axil_awready);
      w_count <= w_count + int'(s_axil_wvalid && s_axil_wready);
      ar_count <= ar_count + int'(s_axil_arvalid && s_axil_arready);
      b_count <= b_count + int'(s_axil_bvalid && s_axil_bready);
      r_count <= r_count + int'(s_axil_rvalid && s_axil_rready);
      write_wait <= (aw_count > b_count && w_count > b_count && !s_axil_bvalid) ?
          write_wait + int'(!master_stall) : 0;
      read_wait <= (ar_count > r_count && !s_axil_rvalid) ? read_wait + int'(!master_stall) : 0;
    end
  end

  a_b_after_request :
  assert property (s_axil_bvalid |-> aw_count > b_count && w_count > b_count)
  else $error("jnd_axil_chk %m: write response without a complete write");

  a_r_after_request :
  assert property (s_axil_rvalid |-> ar_count > r_count)
  else $error("jnd_axil_chk %m: read response without a read");

  a_one_write_held :
  assert property (aw_count - b_count <= 1 && w_count - b_count <= 1)
  else $error("jnd_axil_chk %m: more than one write address or data held");

  a_write_bound :
  assert property (write_wait < FAIR_BOUND)
  else $error("jnd_axil_chk %m: write not answered within %0d cycles", FAIR_BOUND);

  a_read_bound :
  assert property (read_wait < FAIR_BOUND)
  else $error("jnd_axil_chk %m: read not answered within %0d cycles", FAIR_BOUND);

  c_slverr_write :
  cover property (s_axil_bvalid && s_axil_bready && s_axil_bresp == 2'b10);
  c_slverr_read :
  cover property (s_axil_rvalid && s_axil_rready && s_axil_rresp == 2'b10);
  c_read_write_together :
  cover property (s_axil_arvalid && s_axil_arready && s_axil_awvalid && s_axil_awready);

endmodule
