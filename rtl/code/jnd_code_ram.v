// Memory-code and secondary-code RAMs shared by the engines, the host, the
// acquisition engine and the loop's sync engine. Each RAM grants one request
// per cycle in round-robin order and answers with the requester's tag, the
// memory-code RAM three cycles after the grant and the secondary RAM two.
module jnd_code_ram #(
    parameter integer NUM_ENGINES = 8
) (
    clk,
    rst_n,
    mc_req_valid,
    mc_req_addr,
    mc_req_tag,
    mc_req_ready,
    mc_rsp_valid,
    mc_rsp_tag,
    mc_rsp_data,
    sc_req_valid,
    sc_req_addr,
    sc_req_tag,
    sc_req_ready,
    sc_rsp_valid,
    sc_rsp_tag,
    sc_rsp_data,
    sync_sc_req_valid,
    sync_sc_req_addr,
    sync_sc_req_ready,
    sync_sc_rsp_valid,
    sync_sc_rsp_data,
    host_mc_valid,
    host_mc_write,
    host_mc_addr,
    host_mc_wdata,
    host_mc_ready,
    host_mc_rsp_valid,
    host_mc_rdata,
    host_sc_valid,
    host_sc_write,
    host_sc_addr,
    host_sc_wdata,
    host_sc_ready,
    host_sc_rsp_valid,
    host_sc_rdata,
    acq_mc_req_valid,
    acq_mc_req_addr,
    acq_mc_req_tag,
    acq_mc_req_ready,
    acq_mc_rsp_valid,
    acq_mc_rsp_data,
    mc_host_write_event
);

  `include "jnd_defs.vh"

  localparam integer TAG_W = 5;

  input wire clk;
  input wire rst_n;

  // Engine memory-code ports
  input wire [NUM_ENGINES-1:0] mc_req_valid;
  input wire [MCODE_ADDR_W*NUM_ENGINES-1:0] mc_req_addr;
  input wire [TAG_W*NUM_ENGINES-1:0] mc_req_tag;
  output wire [NUM_ENGINES-1:0] mc_req_ready;
  output wire [NUM_ENGINES-1:0] mc_rsp_valid;
  output wire [TAG_W-1:0] mc_rsp_tag;
  output wire [MCODE_WORD_W-1:0] mc_rsp_data;

  // Engine secondary-code ports
  input wire [NUM_ENGINES-1:0] sc_req_valid;
  input wire [SCODE_ADDR_W*NUM_ENGINES-1:0] sc_req_addr;
  input wire [TAG_W*NUM_ENGINES-1:0] sc_req_tag;
  output wire [NUM_ENGINES-1:0] sc_req_ready;
  output wire [NUM_ENGINES-1:0] sc_rsp_valid;
  output wire [TAG_W-1:0] sc_rsp_tag;
  output wire [SCODE_WORD_W-1:0] sc_rsp_data;

  // Loop sync engine
  input wire sync_sc_req_valid;
  input wire [SCODE_ADDR_W-1:0] sync_sc_req_addr;
  output wire sync_sc_req_ready;
  output wire sync_sc_rsp_valid;
  output wire [SCODE_WORD_W-1:0] sync_sc_rsp_data;

  // Host windows
  input wire host_mc_valid;
  input wire host_mc_write;
  input wire [MCODE_ADDR_W-1:0] host_mc_addr;
  input wire [MCODE_WORD_W-1:0] host_mc_wdata;
  output wire host_mc_ready;
  output wire host_mc_rsp_valid;
  output wire [MCODE_WORD_W-1:0] host_mc_rdata;
  input wire host_sc_valid;
  input wire host_sc_write;
  input wire [SCODE_ADDR_W-1:0] host_sc_addr;
  input wire [SCODE_WORD_W-1:0] host_sc_wdata;
  output wire host_sc_ready;
  output wire host_sc_rsp_valid;
  output wire [SCODE_WORD_W-1:0] host_sc_rdata;

  // Acquisition memory-code port
  input wire acq_mc_req_valid;
  input wire [MCODE_ADDR_W-1:0] acq_mc_req_addr;
  input wire [TAG_W-1:0] acq_mc_req_tag;
  output wire acq_mc_req_ready;
  output wire acq_mc_rsp_valid;
  output wire [MCODE_WORD_W-1:0] acq_mc_rsp_data;

  output wire mc_host_write_event;

  localparam integer MC_REQUESTERS = NUM_ENGINES + 2;
  localparam integer SC_REQUESTERS = NUM_ENGINES + 2;

  // Memory-code RAM: engines, then the host, then the acquisition engine. Its
  // read data is registered after the bank's row multiplexer, because the two
  // 2,048-word macro rows and the fan-out to every generator do not fit in the
  // cycle after the macro.
  wire [MC_REQUESTERS-1:0] mc_bank_ready;
  wire [MC_REQUESTERS-1:0] mc_bank_rsp_valid;

  jnd_code_ram_bank #(
      .REQUESTERS(MC_REQUESTERS),
      .DEPTH     (MCODE_DEPTH),
      .ADDR_W    (MCODE_ADDR_W),
      .WIDTH     (MCODE_WORD_W),
      .TAG_W     (TAG_W),
      .RSP_REG   (1)
  ) u_mc_bank (
      .clk(clk),
      .rst_n(rst_n),
      .bank_req_valid({acq_mc_req_valid, host_mc_valid, mc_req_valid}),
      .bank_req_addr({acq_mc_req_addr, host_mc_addr, mc_req_addr}),
      .bank_req_tag({acq_mc_req_tag, {TAG_W{1'b0}}, mc_req_tag}),
      .bank_req_write({1'b0, host_mc_write, {NUM_ENGINES{1'b0}}}),
      .bank_req_wdata({{MCODE_WORD_W{1'b0}}, host_mc_wdata, {(NUM_ENGINES * MCODE_WORD_W) {1'b0}}}),
      .bank_req_ready(mc_bank_ready),
      .bank_rsp_valid(mc_bank_rsp_valid),
      .bank_rsp_tag(mc_rsp_tag),
      .bank_rsp_data(mc_rsp_data),
      .bank_write_event(mc_host_write_event)
  );

  assign mc_req_ready = mc_bank_ready[NUM_ENGINES-1:0];
  assign host_mc_ready = mc_bank_ready[NUM_ENGINES];
  assign mc_rsp_valid = mc_bank_rsp_valid[NUM_ENGINES-1:0];
  assign host_mc_rsp_valid = mc_bank_rsp_valid[NUM_ENGINES];
  assign host_mc_rdata = mc_rsp_data;
  assign acq_mc_req_ready = mc_bank_ready[NUM_ENGINES+1];
  assign acq_mc_rsp_valid = mc_bank_rsp_valid[NUM_ENGINES+1];
  assign acq_mc_rsp_data = mc_rsp_data;

  // Secondary RAM: engines, then the host, then the sync engine
  wire [SC_REQUESTERS-1:0] sc_bank_ready;
  wire [SC_REQUESTERS-1:0] sc_bank_rsp_valid;

  // Host writes to the secondary RAM raise no event
  /* verilator lint_off PINCONNECTEMPTY */
  jnd_code_ram_bank #(
      .REQUESTERS(SC_REQUESTERS),
      .DEPTH     (SCODE_DEPTH),
      .ADDR_W    (SCODE_ADDR_W),
      .WIDTH     (SCODE_WORD_W),
      .TAG_W     (TAG_W),
      .RSP_REG   (0)
  ) u_sc_bank (
      .clk(clk),
      .rst_n(rst_n),
      .bank_req_valid({sync_sc_req_valid, host_sc_valid, sc_req_valid}),
      .bank_req_addr({sync_sc_req_addr, host_sc_addr, sc_req_addr}),
      .bank_req_tag({{(2 * TAG_W) {1'b0}}, sc_req_tag}),
      .bank_req_write({1'b0, host_sc_write, {NUM_ENGINES{1'b0}}}),
      .bank_req_wdata({{SCODE_WORD_W{1'b0}}, host_sc_wdata, {(NUM_ENGINES * SCODE_WORD_W) {1'b0}}}),
      .bank_req_ready(sc_bank_ready),
      .bank_rsp_valid(sc_bank_rsp_valid),
      .bank_rsp_tag(sc_rsp_tag),
      .bank_rsp_data(sc_rsp_data),
      .bank_write_event()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign sc_req_ready = sc_bank_ready[NUM_ENGINES-1:0];
  assign host_sc_ready = sc_bank_ready[NUM_ENGINES];
  assign sync_sc_req_ready = sc_bank_ready[NUM_ENGINES+1];
  assign sc_rsp_valid = sc_bank_rsp_valid[NUM_ENGINES-1:0];
  assign host_sc_rsp_valid = sc_bank_rsp_valid[NUM_ENGINES];
  assign sync_sc_rsp_valid = sc_bank_rsp_valid[NUM_ENGINES+1];
  assign host_sc_rdata = sc_rsp_data;
  assign sync_sc_rsp_data = sc_rsp_data;

endmodule
