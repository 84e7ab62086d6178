// Code-FFT cache: a RAM of 2^LOG2N_MAX conjugated code transforms words in
// regions of 4,096 words, and one tag per region. The size of an entry is
// counted from 4,096 points, so 0 to 3 stand for log2 N of 12 to 15. A transform of N points
// takes N/4,096 aligned regions. A lookup compares the request's tag with
// every entry at once, and a miss allocates the slot at or after the
// replacement pointer and removes the entries that overlap it. The new entry
// becomes valid when its transform is committed, unless a memory-code write
// or a clear spoiled it in the meantime.
module jnd_acq_cache #(
    parameter integer LOG2N_MAX = 15,
    parameter integer TAG_W = 195
) (
    input wire clk,
    input wire rst_n,

    // Lookup and allocation
    input  wire             ctl_cache_lookup,
    input  wire [      1:0] ctl_cache_size,
    input  wire             ctl_cache_mem,
    input  wire [TAG_W-1:0] ctl_cache_tag,
    output reg              cache_lookup_done,
    output reg              cache_hit,
    output reg  [      2:0] cache_region,
    input  wire             ctl_cache_commit,
    input  wire             ctl_cache_drop,

    // Invalidation
    input wire mc_host_write_event,
    input wire regs_cache_clear,

    // RAM: writes from a transform, reads from a search
    input  wire                 prod_cache_wr_valid,
    input  wire [LOG2N_MAX-1:0] prod_cache_wr_addr,
    input  wire [         31:0] prod_cache_wr_data,
    input  wire                 prod_cache_rd_valid,
    input  wire [LOG2N_MAX-1:0] prod_cache_rd_addr,
    output reg  [         31:0] cache_rd_data,

    // Status
    output wire [7:0] cache_occupied,
    output wire [7:0] cache_memory,
    output wire       cache_transform_start,
    output wire       cache_transform_busy
);

  `include "jnd_defs.vh"

  localparam integer REGIONS = 1 << (LOG2N_MAX - ACQ_LOG2N_MIN);

  reg [      REGIONS-1:0] region_occupied;
  reg [      REGIONS-1:0] region_head;
  reg [      REGIONS-1:0] region_mem;
  reg [              1:0] region_size    [0:REGIONS-1];
  reg [        TAG_W-1:0] region_tag     [0:REGIONS-1];
  reg [              2:0] replace_ptr;

  reg                     build_valid;
  reg                     build_spoiled;
  reg                     build_mem;
  reg [              2:0] build_region;
  reg [              1:0] build_size;
  reg [        TAG_W-1:0] build_tag;

  // Lookup stage 1: compare every entry
  reg                     lookup_s1;
  reg [      REGIONS-1:0] match_s1;
  reg [              1:0] size_s1;
  reg                     mem_s1;
  integer                 region;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_s1 <= 1'b0;
    end else begin
      lookup_s1 <= ctl_cache_lookup;
    end
  end

  always @(posedge clk) begin
    if (ctl_cache_lookup) begin
      size_s1 <= ctl_cache_size;
      mem_s1  <= ctl_cache_mem;
      for (region = 0; region < REGIONS; region = region + 1) begin
        match_s1[region] <= (region_size[region] == ctl_cache_size) &&
            (region_tag[region] == ctl_cache_tag);
      end
      build_tag <= ctl_cache_tag;
    end
  end

  // Lookup stage 2: hit, or the slot for a new entry
  wire [REGIONS-1:0] kill_mem = region_mem & {REGIONS{mc_host_write_event}};
  wire [REGIONS-1:0] kill_all = {REGIONS{regs_cache_clear}};
  wire [REGIONS-1:0] hit_s2 = match_s1 & region_head & ~kill_mem & ~kill_all;
  wire [2:0] slot_regions = 3'd1 << size_s1;
  wire [2:0] region_mask = 3'd7 & (REGIONS[2:0] - 3'd1);
  wire [2:0] slot_first = (replace_ptr + slot_regions - 3'd1) & ~(slot_regions - 3'd1) & region_mask;
  reg  [2:0] hit_region;

  always @(*) begin
    hit_region = 3'd0;
    for (region = REGIONS - 1; region >= 0; region = region - 1) begin
      if (hit_s2[region]) begin
        hit_region = region[2:0];
      end
    end
  end

  // Regions that overlap the new slot: both aligned to the larger size
  function overlaps;
    input [2:0] index;
    input [1:0] index_size;
    input [2:0] first;
    input [1:0] first_size;
    reg [1:0] larger;
    begin
      larger   = (index_size > first_size) ? index_size : first_size;
      overlaps = ((index >> larger) == (first >> larger));
    end
  endfunction

  wire allocate = lookup_s1 && !(|hit_s2);
  wire spoil_now = regs_cache_clear || (mc_host_write_event && build_mem);
  wire keep_build = build_valid && ctl_cache_commit && !build_spoiled && !spoil_now;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cache_lookup_done <= 1'b0;
      cache_hit         <= 1'b0;
      cache_region      <= 3'd0;
      region_occupied   <= {REGIONS{1'b0}};
      region_head       <= {REGIONS{1'b0}};
      region_mem        <= {REGIONS{1'b0}};
      replace_ptr       <= 3'd0;
      build_valid       <= 1'b0;
      build_spoiled     <= 1'b0;
      build_mem         <= 1'b0;
      build_region      <= 3'd0;
      build_size        <= 2'd0;
    end else begin
      cache_lookup_done <= lookup_s1;

      // Invalidation
      region_occupied <= region_occupied & ~kill_mem & ~kill_all;
      region_head     <= region_head & ~kill_mem & ~kill_all;
      if (build_valid && spoil_now) begin
        build_spoiled <= 1'b1;
      end

      if (lookup_s1) begin
        cache_hit    <= |hit_s2;
        cache_region <= (|hit_s2) ? hit_region : slot_first;
      end

      // Allocation: overlapping entries go, the slot's regions are taken
      if (allocate) begin
        for (region = 0; region < REGIONS; region = region + 1) begin
          if (overlaps(region[2:0], region_size[region], slot_first, size_s1)) begin
            region_occupied[region] <= 1'b0;
            region_head[region]     <= 1'b0;
            region_mem[region]      <= 1'b0;
          end
          if ((region[2:0] & ~(slot_regions - 3'd1)) == slot_first) begin
            region_occupied[region] <= !(regs_cache_clear || (mc_host_write_event && mem_s1));
            region_mem[region]      <= mem_s1;
          end
        end
        replace_ptr   <= (slot_first + slot_regions) & region_mask;
        build_valid   <= 1'b1;
        build_spoiled <= regs_cache_clear || (mc_host_write_event && mem_s1);
        build_mem     <= mem_s1;
        build_region  <= slot_first;
        build_size    <= size_s1;
      end

      // Commit or drop of the entry being built
      if (build_valid && (ctl_cache_commit || ctl_cache_drop)) begin
        build_valid <= 1'b0;
        for (region = 0; region < REGIONS; region = region + 1) begin
          if ((region[2:0] & ~((3'd1 << build_size) - 3'd1)) == build_region) begin
            if (!keep_build) begin
              region_occupied[region] <= 1'b0;
              region_mem[region]      <= 1'b0;
            end
          end
        end
        for (region = 0; region < REGIONS; region = region + 1) begin
          if (keep_build && region[2:0] == build_region) begin
            region_head[region] <= 1'b1;
          end
        end
      end
    end
  end

  // Region sizes and tags need no reset: a region is read only while occupied
  always @(posedge clk) begin
    if (allocate) begin
      for (region = 0; region < REGIONS; region = region + 1) begin
        if ((region[2:0] & ~(slot_regions - 3'd1)) == slot_first) begin
          region_size[region] <= size_s1;
        end
      end
    end
    for (region = 0; region < REGIONS; region = region + 1) begin
      if (keep_build && region[2:0] == build_region) begin
        region_tag[region] <= build_tag;
      end
    end
  end

  assign cache_occupied = {{(8 - REGIONS) {1'b0}}, region_occupied};
  assign cache_memory = {{(8 - REGIONS) {1'b0}}, region_mem & region_occupied};
  assign cache_transform_start = allocate;
  assign cache_transform_busy = build_valid;

  // Transform RAM; writes and reads never overlap
  wire [31:0] ram_rdata;
  reg         read_s1;

  jnd_ram_sp #(
      .WIDTH(ACQ_CACHE_W),
      .DEPTH(1 << LOG2N_MAX)
  ) u_ram (
      .clk      (clk),
      .ram_en   (prod_cache_wr_valid || prod_cache_rd_valid),
      .ram_we   (prod_cache_wr_valid),
      .ram_addr (prod_cache_wr_valid ? prod_cache_wr_addr : prod_cache_rd_addr),
      .ram_wdata(prod_cache_wr_data),
      .ram_rdata(ram_rdata)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_s1 <= 1'b0;
    end else begin
      read_s1 <= prod_cache_rd_valid && !prod_cache_wr_valid;
    end
  end

  always @(posedge clk) begin
    if (read_s1) begin
      cache_rd_data <= ram_rdata;
    end
  end

endmodule
