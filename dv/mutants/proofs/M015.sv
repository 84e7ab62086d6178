// Unchanged code RAM banks against the mutant whose response tag resets to all
// ones, with the shapes of the memory-code bank (registered response) and the
// secondary bank
module M015 (
    input logic clk,
    input logic rst_in_n,
    input logic [8:0] mc_req_valid,
    input logic [107:0] mc_req_addr,
    input logic [44:0] mc_req_tag,
    input logic [8:0] mc_req_write,
    input logic [575:0] mc_req_wdata,
    input logic [9:0] sc_req_valid,
    input logic [69:0] sc_req_addr,
    input logic [49:0] sc_req_tag,
    input logic [9:0] sc_req_write,
    input logic [639:0] sc_req_wdata
);

  // Reset in the first cycle, and again whenever the input asks
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  wire rst_n = started && rst_in_n;

  logic [8:0] ref_mc_req_ready;
  logic [8:0] ref_mc_rsp_valid;
  logic [4:0] ref_mc_rsp_tag;
  logic [63:0] ref_mc_rsp_data;
  logic ref_mc_write_event;
  logic [8:0] mut_mc_req_ready;
  logic [8:0] mut_mc_rsp_valid;
  logic [4:0] mut_mc_rsp_tag;
  logic [63:0] mut_mc_rsp_data;
  logic mut_mc_write_event;

  jnd_code_ram_bank #(
      .REQUESTERS(9),
      .DEPTH(4096),
      .ADDR_W(12),
      .WIDTH(64),
      .TAG_W(5),
      .RSP_REG(1)
  ) u_ref_mc (
      .clk(clk),
      .rst_n(rst_n),
      .bank_req_valid(mc_req_valid),
      .bank_req_addr(mc_req_addr),
      .bank_req_tag(mc_req_tag),
      .bank_req_write(mc_req_write),
      .bank_req_wdata(mc_req_wdata),
      .bank_req_ready(ref_mc_req_ready),
      .bank_rsp_valid(ref_mc_rsp_valid),
      .bank_rsp_tag(ref_mc_rsp_tag),
      .bank_rsp_data(ref_mc_rsp_data),
      .bank_write_event(ref_mc_write_event)
  );

  jnd_code_ram_bank_mutant #(
      .REQUESTERS(9),
      .DEPTH(4096),
      .ADDR_W(12),
      .WIDTH(64),
      .TAG_W(5),
      .RSP_REG(1)
  ) u_mut_mc (
      .clk(clk),
      .rst_n(rst_n),
      .bank_req_valid(mc_req_valid),
      .bank_req_addr(mc_req_addr),
      .bank_req_tag(mc_req_tag),
      .bank_req_write(mc_req_write),
      .bank_req_wdata(mc_req_wdata),
      .bank_req_ready(mut_mc_req_ready),
      .bank_rsp_valid(mut_mc_rsp_valid),
      .bank_rsp_tag(mut_mc_rsp_tag),
      .bank_rsp_data(mut_mc_rsp_data),
      .bank_write_event(mut_mc_write_event)
  );

  logic [9:0] ref_sc_req_ready;
  logic [9:0] ref_sc_rsp_valid;
  logic [4:0] ref_sc_rsp_tag;
  logic [63:0] ref_sc_rsp_data;
  logic ref_sc_write_event;
  logic [9:0] mut_sc_req_ready;
  logic [9:0] mut_sc_rsp_valid;
  logic [4:0] mut_sc_rsp_tag;
  logic [63:0] mut_sc_rsp_data;
  logic mut_sc_write_event;

  jnd_code_ram_bank #(
      .REQUESTERS(10),
      .DEPTH(128),
      .ADDR_W(7),
      .WIDTH(64),
      .TAG_W(5)
  ) u_ref_sc (
      .clk(clk),
      .rst_n(rst_n),
      .bank_req_valid(sc_req_valid),
      .bank_req_addr(sc_req_addr),
      .bank_req_tag(sc_req_tag),
      .bank_req_write(sc_req_write),
      .bank_req_wdata(sc_req_wdata),
      .bank_req_ready(ref_sc_req_ready),
      .bank_rsp_valid(ref_sc_rsp_valid),
      .bank_rsp_tag(ref_sc_rsp_tag),
      .bank_rsp_data(ref_sc_rsp_data),
      .bank_write_event(ref_sc_write_event)
  );

  jnd_code_ram_bank_mutant #(
      .REQUESTERS(10),
      .DEPTH(128),
      .ADDR_W(7),
      .WIDTH(64),
      .TAG_W(5)
  ) u_mut_sc (
      .clk(clk),
      .rst_n(rst_n),
      .bank_req_valid(sc_req_valid),
      .bank_req_addr(sc_req_addr),
      .bank_req_tag(sc_req_tag),
      .bank_req_write(sc_req_write),
      .bank_req_wdata(sc_req_wdata),
      .bank_req_ready(mut_sc_req_ready),
      .bank_rsp_valid(mut_sc_rsp_valid),
      .bank_rsp_tag(mut_sc_rsp_tag),
      .bank_rsp_data(mut_sc_rsp_data),
      .bank_write_event(mut_sc_write_event)
  );

  // RAMs: both copies read the same free word, so their ports must agree
  always_comb begin
    assume (u_ref_mc.u_ram.ram_rdata == u_mut_mc.u_ram.ram_rdata);
    assume (u_ref_sc.u_ram.ram_rdata == u_mut_sc.u_ram.ram_rdata);
    if (started) begin
      assert (u_ref_mc.u_ram.ram_en == u_mut_mc.u_ram.ram_en);
      if (u_ref_mc.u_ram.ram_en) begin
        assert (u_ref_mc.u_ram.ram_we == u_mut_mc.u_ram.ram_we);
        assert (u_ref_mc.u_ram.ram_addr == u_mut_mc.u_ram.ram_addr);
        if (u_ref_mc.u_ram.ram_we) begin
          assert (u_ref_mc.u_ram.ram_wdata == u_mut_mc.u_ram.ram_wdata);
        end
      end
      assert (u_ref_sc.u_ram.ram_en == u_mut_sc.u_ram.ram_en);
      if (u_ref_sc.u_ram.ram_en) begin
        assert (u_ref_sc.u_ram.ram_we == u_mut_sc.u_ram.ram_we);
        assert (u_ref_sc.u_ram.ram_addr == u_mut_sc.u_ram.ram_addr);
        if (u_ref_sc.u_ram.ram_we) begin
          assert (u_ref_sc.u_ram.ram_wdata == u_mut_sc.u_ram.ram_wdata);
        end
      end
    end
  end

  // Outputs. The response tag differs in the first cycle after a reset, while
  // no response is valid, and the code generators take a tag only with its valid.
  // The memory-code bank's read data register has no reset, so its word is
  // compared only with a valid response, the only time a requester takes it.
  always_comb begin
    if (started) begin
      assert (ref_mc_req_ready == mut_mc_req_ready);
      assert (ref_mc_rsp_valid == mut_mc_rsp_valid);
      assert (ref_mc_write_event == mut_mc_write_event);
      if (|ref_mc_rsp_valid) begin
        assert (ref_mc_rsp_tag == mut_mc_rsp_tag);
        assert (ref_mc_rsp_data == mut_mc_rsp_data);
      end
      assert (ref_sc_req_ready == mut_sc_req_ready);
      assert (ref_sc_rsp_valid == mut_sc_rsp_valid);
      assert (ref_sc_rsp_data == mut_sc_rsp_data);
      assert (ref_sc_write_event == mut_sc_write_event);
      if (|ref_sc_rsp_valid) begin
        assert (ref_sc_rsp_tag == mut_sc_rsp_tag);
      end
    end
  end

  // Register pairs, all but the response tag
  always_comb begin
    if (started) begin
      assert (u_ref_mc.bank_live == u_mut_mc.bank_live);
      assert (u_ref_mc.u_rr.rr_last == u_mut_mc.u_rr.rr_last);
      assert (u_ref_mc.bank_access_en == u_mut_mc.bank_access_en);
      assert (u_ref_mc.bank_access_we == u_mut_mc.bank_access_we);
      assert (u_ref_mc.bank_access_addr == u_mut_mc.bank_access_addr);
      assert (u_ref_mc.bank_access_wdata == u_mut_mc.bank_access_wdata);
      assert (u_ref_mc.bank_access_tag == u_mut_mc.bank_access_tag);
      assert (u_ref_mc.bank_access_reader == u_mut_mc.bank_access_reader);
      assert (u_ref_mc.bank_read_valid == u_mut_mc.bank_read_valid);
      assert (u_ref_mc.bank_rsp_valid == u_mut_mc.bank_rsp_valid);
      assert (u_ref_mc.bank_write_event == u_mut_mc.bank_write_event);
      assert (u_ref_sc.bank_live == u_mut_sc.bank_live);
      assert (u_ref_sc.u_rr.rr_last == u_mut_sc.u_rr.rr_last);
      assert (u_ref_sc.bank_access_en == u_mut_sc.bank_access_en);
      assert (u_ref_sc.bank_access_we == u_mut_sc.bank_access_we);
      assert (u_ref_sc.bank_access_addr == u_mut_sc.bank_access_addr);
      assert (u_ref_sc.bank_access_wdata == u_mut_sc.bank_access_wdata);
      assert (u_ref_sc.bank_access_tag == u_mut_sc.bank_access_tag);
      assert (u_ref_sc.bank_access_reader == u_mut_sc.bank_access_reader);
      assert (u_ref_sc.bank_rsp_valid == u_mut_sc.bank_rsp_valid);
      assert (u_ref_sc.bank_write_event == u_mut_sc.bank_write_event);
    end
  end

  // The tag is loaded from the access stage in every cycle out of reset, and
  // a response is valid only from the second cycle on
  always_comb begin
    if (started && |u_ref_mc.bank_read_valid) begin
      assert (u_ref_mc.bank_read_tag == u_mut_mc.bank_read_tag);
    end
    if (started && |u_ref_mc.bank_rsp_valid) begin
      assert (u_ref_mc.bank_rsp_tag == u_mut_mc.bank_rsp_tag);
      assert (u_ref_mc.bank_rsp_data == u_mut_mc.bank_rsp_data);
    end
    if (started && |u_ref_sc.bank_rsp_valid) begin
      assert (u_ref_sc.bank_rsp_tag == u_mut_sc.bank_rsp_tag);
    end
  end

endmodule

// Cut-out: the code RAMs, read data left free
module jnd_ram_sp #(
    parameter integer WIDTH = 32,
    parameter integer DEPTH = 256
) (
    input  logic                     clk,
    input  logic                     ram_en,
    input  logic                     ram_we,
    input  logic [$clog2(DEPTH)-1:0] ram_addr,
    input  logic [        WIDTH-1:0] ram_wdata,
    output logic [        WIDTH-1:0] ram_rdata
);
endmodule
