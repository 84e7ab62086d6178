// Unit bench monitor: prints every cycle in which a host template access and
// a handoff template read both want the one RAM port, so a case can tell that
// a write and a copy of the same word really met
module acq_tpl_meet (
    input logic        clk,
    input logic        rst_n,
    input logic        tpl_host,
    input logic        rq_write_s1,
    input logic [ 5:0] tpl_addr,
    input logic [31:0] rq_wdata_s1,
    input logic        ho_tpl_rd_valid,
    input logic [ 5:0] ho_tpl_rd_addr
);

  // Copies numbered from 1 at the first word of each
  int   copies = 0;
  logic ho_valid_q = 1'b0;
  logic copy_start;

  assign copy_start = rst_n && ho_tpl_rd_valid && !ho_valid_q && ho_tpl_rd_addr[3:0] == 4'd0;

  always @(posedge clk) begin
    ho_valid_q <= ho_tpl_rd_valid;
    copies <= copies + int'(copy_start);
    if (rst_n && tpl_host && ho_tpl_rd_valid) begin
      $display("TEMPLATE MEET %0d %s %0d %0d %08h", copies + int'(copy_start),
               rq_write_s1 ? "W" : "R", tpl_addr, ho_tpl_rd_addr, rq_wdata_s1);
    end
  end

endmodule

bind jnd_acq_regs acq_tpl_meet u_tpl_meet (
    .clk            (clk),
    .rst_n          (rst_n),
    .tpl_host       (tpl_host),
    .rq_write_s1    (rq_write_s1),
    .tpl_addr       (tpl_addr),
    .rq_wdata_s1    (rq_wdata_s1),
    .ho_tpl_rd_valid(ho_tpl_rd_valid),
    .ho_tpl_rd_addr (ho_tpl_rd_addr)
);
