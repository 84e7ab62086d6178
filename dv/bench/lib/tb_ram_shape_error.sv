// Shapes that the RAM wrappers must refuse at elaboration
module tb_ram_shape_error #(
    parameter int SHAPE = 0
);

  logic clk = 1'b0;

  if (SHAPE == 0) begin : g_sp_too_many_macros
    logic [63:0] rdata;
    jnd_ram_sp #(
        .WIDTH(64),
        .DEPTH(131072)
    ) u_ram (
        .clk      (clk),
        .ram_en   (1'b0),
        .ram_we   (1'b0),
        .ram_addr ('0),
        .ram_wdata('0),
        .ram_rdata(rdata)
    );
  end else if (SHAPE == 1) begin : g_1r1w_too_deep
    logic [63:0] rd_data;
    jnd_ram_1r1w #(
        .WIDTH(64),
        .DEPTH(1024)
    ) u_ram (
        .clk        (clk),
        .ram_rd_en  (1'b0),
        .ram_rd_addr('0),
        .ram_rd_data(rd_data),
        .ram_wr_en  (1'b0),
        .ram_wr_addr('0),
        .ram_wr_data('0)
    );
  end else if (SHAPE == 2) begin : g_sp_one_word
    logic [7:0] rdata;
    jnd_ram_sp #(
        .WIDTH(8),
        .DEPTH(1)
    ) u_ram (
        .clk      (clk),
        .ram_en   (1'b0),
        .ram_we   (1'b0),
        .ram_addr ('0),
        .ram_wdata('0),
        .ram_rdata(rdata)
    );
  end else begin : g_1r1w_too_many_macros
    logic [4095:0] rd_data;
    jnd_ram_1r1w #(
        .WIDTH(4096),
        .DEPTH(256)
    ) u_ram (
        .clk        (clk),
        .ram_rd_en  (1'b0),
        .ram_rd_addr('0),
        .ram_rd_data(rd_data),
        .ram_wr_en  (1'b0),
        .ram_wr_addr('0),
        .ram_wr_data('0)
    );
  end

  initial begin
    $display("elaborated shape case %0d", SHAPE);
    $finish;
  end

endmodule
