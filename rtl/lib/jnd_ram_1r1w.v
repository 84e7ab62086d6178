// Two-port RAM wrapper with one read and one write port on the same clock.
// Arrays of up to 4,096 bits stay in flops, and larger ones are tiled from ASAP7
// fakeregfile macros (fakeregfile_64x64 up to 64 words, fakeregfile_128x64 up
// to 512). Read data appears the cycle after a read and holds until the next
// read. A read and a write of one address in one cycle return the old word.
module jnd_ram_1r1w #(
    parameter integer WIDTH = 32,
    parameter integer DEPTH = 256
) (
    input  wire                     clk,
    input  wire                     ram_rd_en,
    input  wire [$clog2(DEPTH)-1:0] ram_rd_addr,
    output wire [        WIDTH-1:0] ram_rd_data,
    input  wire                     ram_wr_en,
    input  wire [$clog2(DEPTH)-1:0] ram_wr_addr,
    input  wire [        WIDTH-1:0] ram_wr_data
);

  // Mapping
  localparam integer ADDR_W = $clog2(DEPTH);
  localparam integer BITS = WIDTH * DEPTH;
  localparam integer MAX_FLOP_BITS = 4096;
  localparam integer MAX_DEPTH = 512;
  localparam integer MAX_TILES = 64;
  localparam integer TILE_DEPTH = (DEPTH <= 64) ? 64 : 128;
  localparam integer TILE_WIDTH = 64;
  localparam integer TILE_ADDR_W = $clog2(TILE_DEPTH);
  localparam integer ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam integer COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam integer PADDED_W = COLUMNS * TILE_WIDTH;
  localparam integer ROW_ADDR_W = (ADDR_W > TILE_ADDR_W) ? ADDR_W - TILE_ADDR_W : 1;

  generate
    if (DEPTH < 2 || WIDTH < 1) begin : g_bad_shape
      $error("jnd_ram_1r1w: shape %0d x %0d is not supported", DEPTH, WIDTH);
    end else if (BITS <= MAX_FLOP_BITS) begin : g_flops
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_q;

      always @(posedge clk) begin
        if (ram_wr_en) begin
          mem[ram_wr_addr] <= ram_wr_data;
        end
      end

      always @(posedge clk) begin
        if (ram_rd_en) begin
          rd_data_q <= mem[ram_rd_addr];
        end
      end

      assign ram_rd_data = rd_data_q;
    end else if (DEPTH > MAX_DEPTH || ROWS * COLUMNS > MAX_TILES) begin : g_too_large
      $error(
          "jnd_ram_1r1w: shape %0d x %0d is not supported (at most %0d words and %0d macros)",
          DEPTH,
          WIDTH,
          MAX_DEPTH,
          MAX_TILES
      );
    end else begin : g_macros
      wire [   PADDED_W-1:0] wr_data_padded;
      wire [TILE_ADDR_W-1:0] tile_rd_addr;
      wire [TILE_ADDR_W-1:0] tile_wr_addr;
      wire [   PADDED_W-1:0] rd_data_merge[0:ROWS];

      // Write data and addresses
      assign wr_data_padded[WIDTH-1:0] = ram_wr_data;
      if (PADDED_W > WIDTH) begin : g_pad
        assign wr_data_padded[PADDED_W-1:WIDTH] = {(PADDED_W - WIDTH) {1'b0}};
      end

      if (ADDR_W >= TILE_ADDR_W) begin : g_addr_cut
        assign tile_rd_addr = ram_rd_addr[TILE_ADDR_W-1:0];
        assign tile_wr_addr = ram_wr_addr[TILE_ADDR_W-1:0];
      end else begin : g_addr_extend
        assign tile_rd_addr = {{(TILE_ADDR_W - ADDR_W) {1'b0}}, ram_rd_addr};
        assign tile_wr_addr = {{(TILE_ADDR_W - ADDR_W) {1'b0}}, ram_wr_addr};
      end

      // Tile rows
      assign rd_data_merge[0] = {PADDED_W{1'b0}};

      genvar row;
      genvar column;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        localparam [ROW_ADDR_W-1:0] ROW_INDEX = row;
        wire                rd_hit;
        wire                wr_hit;
        wire                tile_rd_en;
        wire                tile_wr_en;
        wire                row_read;
        wire [PADDED_W-1:0] tile_rd_data;

        if (ROWS == 1) begin : g_single
          assign rd_hit   = 1'b1;
          assign wr_hit   = 1'b1;
          assign row_read = 1'b1;
        end else begin : g_select
          reg row_read_q;

          assign rd_hit = (ram_rd_addr[ADDR_W-1:TILE_ADDR_W] == ROW_INDEX);
          assign wr_hit = (ram_wr_addr[ADDR_W-1:TILE_ADDR_W] == ROW_INDEX);

          // Row select moves on reads only, so the output holds as the macro does
          always @(posedge clk) begin
            if (ram_rd_en) begin
              row_read_q <= rd_hit;
            end
          end

          assign row_read = row_read_q;
        end
        assign tile_rd_en = ram_rd_en && rd_hit;
        assign tile_wr_en = ram_wr_en && wr_hit;

        for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
          if (TILE_DEPTH == 64) begin : g_64x64
            fakeregfile_64x64 u_tile (
                .rclk     (clk),
                .wclk     (clk),
                .rdata_out(tile_rd_data[column*TILE_WIDTH+:TILE_WIDTH]),
                .wen_in   (tile_wr_en),
                .ren_in   (tile_rd_en),
                .raddr_in (tile_rd_addr),
                .waddr_in (tile_wr_addr),
                .wdata_in (wr_data_padded[column*TILE_WIDTH+:TILE_WIDTH]),
                .wmask_in ({TILE_WIDTH{1'b1}})
            );
          end else begin : g_128x64
            fakeregfile_128x64 u_tile (
                .rclk     (clk),
                .wclk     (clk),
                .rdata_out(tile_rd_data[column*TILE_WIDTH+:TILE_WIDTH]),
                .wen_in   (tile_wr_en),
                .ren_in   (tile_rd_en),
                .raddr_in (tile_rd_addr),
                .waddr_in (tile_wr_addr),
                .wdata_in (wr_data_padded[column*TILE_WIDTH+:TILE_WIDTH]),
                .wmask_in ({TILE_WIDTH{1'b1}})
            );
          end
        end

        assign rd_data_merge[row+1] = rd_data_merge[row] | (tile_rd_data & {PADDED_W{row_read}});
      end

      assign ram_rd_data = rd_data_merge[ROWS][WIDTH-1:0];
    end
  endgenerate

endmodule
