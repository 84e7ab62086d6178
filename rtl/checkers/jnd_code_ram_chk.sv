// Checker bound into every jnd_code_ram_bank
module jnd_code_ram_chk #(
    parameter int REQUESTERS = 9,
    parameter int TAG_W = 5,
    parameter int LATENCY = 2
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  bank_live,
    input logic [REQUESTERS-1:0] bank_req_valid,
    input logic [REQUESTERS-1:0] bank_req_write,
    input logic [REQUESTERS-1:0] bank_req_ready,
    input logic [     TAG_W-1:0] bank_tag_mux,
    input logic [REQUESTERS-1:0] bank_rsp_valid,
    input logic [     TAG_W-1:0] bank_rsp_tag,
    input logic                  bank_write_event
);

  logic [REQUESTERS-1:0] read_grant;
  logic                  write_grant;
  logic                  out_of_reset;

  assign read_grant  = bank_req_ready & ~bank_req_write;
  assign write_grant = |(bank_req_ready & bank_req_write);

  always_ff @(posedge clk) begin
    out_of_reset <= rst_n;
  end

  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(bank_req_ready))
  else $error("code RAM %m: more than one grant");

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (bank_req_ready & ~bank_req_valid) == '0)
  else $error("code RAM %m: grant without a request");

  a_grant_when_requested :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_of_reset && |bank_req_valid |-> |bank_req_ready)
  else $error("code RAM %m: requests waiting with the RAM idle");

  a_response :
  assert property (@(posedge clk) disable iff (!rst_n) ##LATENCY bank_rsp_valid == $past(
      read_grant, LATENCY
  ))
  else
    $error(
        "code RAM %m: response valid %b, not %0d cycles after the read grant",
        bank_rsp_valid,
        LATENCY
    );

  a_response_tag :
  assert property (@(posedge clk) disable iff (!rst_n) |bank_rsp_valid |-> bank_rsp_tag == $past(
      bank_tag_mux, LATENCY
  ))
  else $error("code RAM %m: response tag %h differs from the granted tag", bank_rsp_tag);

  a_write_event :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 bank_write_event == $past(write_grant))
  else $error("code RAM %m: write event out of step with the write grant");

  // Round robin: a held request waits at most for every other requester once,
  // and one cycle more when it was already held as the bank left reset
  for (genvar requester = 0; requester < REQUESTERS; requester++) begin : g_wait
    int waited;
    bit held_at_start;
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        waited <= 0;
        held_at_start <= 1'b0;
      end else if (bank_req_valid[requester] && !bank_req_ready[requester]) begin
        waited <= waited + 1;
        if (!bank_live) begin
          held_at_start <= 1'b1;
        end
      end else begin
        waited <= 0;
        held_at_start <= 1'b0;
      end
    end

    a_wait_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        waited < REQUESTERS + (held_at_start ? 1 : 0))
    else $error("code RAM %m: requester %0d waited %0d cycles", requester, waited);
  end

endmodule
