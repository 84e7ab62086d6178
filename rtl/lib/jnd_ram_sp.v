// Single-port RAM wrapper. Arrays of up to 4,096 bits stay in flops, and larger
// ones are tiled from ASAP7 fakeram macros chosen by depth (fakeram7_64x256 up
// to 64 words, fakeram7_128x64 up to 128, fakeram_256x64 up to 1,024 and
// fakeram7_2048x39 beyond). Read data appears the cycle after a read and holds
// until the next read. A shape that needs more than 64 macros stops elaboration.
module jnd_ram_sp #(
    parameter integer WIDTH = 32,
    parameter integer DEPTH = 256
) (
    input  wire                     clk,
    input  wire                     ram_en,
    input  wire                     ram_we,
    input  wire [$clog2(DEPTH)-1:0] ram_addr,
    input  wire [        WIDTH-1:0] ram_wdata,
    output wire [        WIDTH-1:0] ram_rdata
);

  // Mapping
  localparam integer ADDR_W = $clog2(DEPTH);
  localparam integer BITS = WIDTH * DEPTH;
  localparam integer MAX_FLOP_BITS = 4096;
  localparam integer MAX_TILES = 64;
  localparam integer TILE_DEPTH = (DEPTH <= 64) ? 64 : (DEPTH <= 128) ? 128 : (DEPTH <= 1024) ? 256 : 2048;
  localparam integer TILE_WIDTH = (DEPTH <= 64) ? 256 : (DEPTH <= 1024) ? 64 : 39;
  localparam integer TILE_ADDR_W = $clog2(TILE_DEPTH);
  localparam integer ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam integer COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam integer PADDED_W = COLUMNS * TILE_WIDTH;
  localparam integer ROW_ADDR_W = (ADDR_W > TILE_ADDR_W) ? ADDR_W - TILE_ADDR_W : 1;

  generate
    if (DEPTH < 2 || WIDTH < 1) begin : g_bad_shape
      $error("jnd_ram_sp: shape %0d x %0d is not supported", DEPTH, WIDTH);
    end else if (BITS <= MAX_FLOP_BITS) begin : g_flops
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_q;

      always @(posedge clk) begin
        if (ram_en) begin
          if (ram_we) begin
            mem[ram_addr] <= ram_wdata;
          end else begin
            rdata_q <= mem[ram_addr];
          end
        end
      end

      assign ram_rdata = rdata_q;
    end else if (ROWS * COLUMNS > MAX_TILES) begin : g_too_large
      $error(
          "jnd_ram_sp: shape %0d x %0d needs %0d macros, more than %0d, so it is not supported",
          DEPTH,
          WIDTH,
          ROWS * COLUMNS,
          MAX_TILES
      );
    end else begin : g_macros
      wire [PADDED_W-1:0] wdata_padded;
      wire [TILE_ADDR_W-1:0] tile_addr;
      wire [PADDED_W-1:0] rdata_merge[0:ROWS];

      // Write data and address
      assign wdata_padded[WIDTH-1:0] = ram_wdata;
      if (PADDED_W > WIDTH) begin : g_pad
        assign wdata_padded[PADDED_W-1:WIDTH] = {(PADDED_W - WIDTH) {1'b0}};
      end

      if (ADDR_W >= TILE_ADDR_W) begin : g_addr_cut
        assign tile_addr = ram_addr[TILE_ADDR_W-1:0];
      end else begin : g_addr_extend
        assign tile_addr = {{(TILE_ADDR_W - ADDR_W) {1'b0}}, ram_addr};
      end

      // Tile rows
      assign rdata_merge[0] = {PADDED_W{1'b0}};

      genvar row;
      genvar column;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        localparam [ROW_ADDR_W-1:0] ROW_INDEX = row;
        wire row_hit;
        wire tile_en;
        wire row_read;
        wire [PADDED_W-1:0] tile_rdata;

        if (ROWS == 1) begin : g_single
          assign row_hit  = 1'b1;
          assign row_read = 1'b1;
        end else begin : g_select
          reg row_read_q;

          assign row_hit = (ram_addr[ADDR_W-1:TILE_ADDR_W] == ROW_INDEX);

          // Row select moves on reads only, so the output holds as the macro does
          always @(posedge clk) begin
            if (ram_en && !ram_we) begin
              row_read_q <= row_hit;
            end
          end

          assign row_read = row_read_q;
        end
        assign tile_en = ram_en && row_hit;

        for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
          if (TILE_DEPTH == 64) begin : g_64x256
            fakeram7_64x256 u_tile (
                .clk    (clk),
                .ce_in  (tile_en),
                .we_in  (ram_we),
                .addr_in(tile_addr),
                .wd_in  (wdata_padded[column*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (tile_rdata[column*TILE_WIDTH+:TILE_WIDTH])
            );
          end else if (TILE_DEPTH == 128) begin : g_128x64
            fakeram7_128x64 u_tile (
                .clk    (clk),
                .ce_in  (tile_en),
                .we_in  (ram_we),
                .addr_in(tile_addr),
                .wd_in  (wdata_padded[column*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (tile_rdata[column*TILE_WIDTH+:TILE_WIDTH])
            );
          end else if (TILE_DEPTH == 256) begin : g_256x64
            fakeram_256x64 u_tile (
                .clk    (clk),
                .ce_in  (tile_en),
                .we_in  (ram_we),
                .addr_in(tile_addr),
                .wd_in  (wdata_padded[column*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (tile_rdata[column*TILE_WIDTH+:TILE_WIDTH])
            );
          end else begin : g_2048x39
            fakeram7_2048x39 u_tile (
                .clk    (clk),
                .ce_in  (tile_en),
                .we_in  (ram_we),
                .addr_in(tile_addr),
                .wd_in  (wdata_padded[column*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (tile_rdata[column*TILE_WIDTH+:TILE_WIDTH])
            );
          end
        end

        assign rdata_merge[row+1] = rdata_merge[row] | (tile_rdata & {PADDED_W{row_read}});
      end

      assign ram_rdata = rdata_merge[ROWS][WIDTH-1:0];
    end
  endgenerate

endmodule
