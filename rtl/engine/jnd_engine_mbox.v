// Dump mailboxes and measurement captures of one engine, one entry per slot.
module jnd_engine_mbox (
    clk,
    rst_n,
    eng_mbox_wr_valid,
    eng_mbox_wr_slot,
    eng_mbox_wr_data,
    eng_cap_wr_valid,
    eng_cap_wr_slot,
    eng_cap_wr_data,
    eng_mbox_full,
    mbox_rd_valid,
    mbox_rd_slot,
    eng_mbox_rd_data,
    cap_rd_valid,
    cap_rd_slot,
    eng_cap_rd_data,
    eng_mbox_overrun
);

  `include "jnd_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire eng_mbox_wr_valid;
  input wire [SLOT_W-1:0] eng_mbox_wr_slot;
  input wire [DR_W-1:0] eng_mbox_wr_data;
  input wire eng_cap_wr_valid;
  input wire [SLOT_W-1:0] eng_cap_wr_slot;
  input wire [MC_W-1:0] eng_cap_wr_data;
  output reg [SLOTS_PER_ENGINE-1:0] eng_mbox_full;
  input wire mbox_rd_valid;
  input wire [SLOT_W-1:0] mbox_rd_slot;
  output wire [DR_W-1:0] eng_mbox_rd_data;
  input wire cap_rd_valid;
  input wire [SLOT_W-1:0] cap_rd_slot;
  output wire [MC_W-1:0] eng_cap_rd_data;
  output reg eng_mbox_overrun;

  wire [DR_W-1:0] eng_mbox_ram_data;
  wire [MC_W-1:0] eng_cap_ram_data;
  reg eng_mbox_rd_done;
  reg eng_cap_rd_done;

  jnd_ram_1r1w #(
      .WIDTH(DR_W),
      .DEPTH(SLOTS_PER_ENGINE)
  ) u_mbox_ram (
      .clk        (clk),
      .ram_rd_en  (mbox_rd_valid),
      .ram_rd_addr(mbox_rd_slot),
      .ram_rd_data(eng_mbox_ram_data),
      .ram_wr_en  (eng_mbox_wr_valid),
      .ram_wr_addr(eng_mbox_wr_slot),
      .ram_wr_data(eng_mbox_wr_data)
  );

  jnd_ram_1r1w #(
      .WIDTH(MC_W),
      .DEPTH(SLOTS_PER_ENGINE)
  ) u_cap_ram (
      .clk        (clk),
      .ram_rd_en  (cap_rd_valid),
      .ram_rd_addr(cap_rd_slot),
      .ram_rd_data(eng_cap_ram_data),
      .ram_wr_en  (eng_cap_wr_valid),
      .ram_wr_addr(eng_cap_wr_slot),
      .ram_wr_data(eng_cap_wr_data)
  );

  // Full flags: a read clears, a new dump sets; a read in the same cycle empties first
  wire [SLOTS_PER_ENGINE-1:0] eng_mbox_clear = mbox_rd_valid ? (8'd1 << mbox_rd_slot) : 8'd0;
  wire [SLOTS_PER_ENGINE-1:0] eng_mbox_set = eng_mbox_wr_valid ? (8'd1 << eng_mbox_wr_slot) : 8'd0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_mbox_full <= {SLOTS_PER_ENGINE{1'b0}};
      eng_mbox_overrun <= 1'b0;
      eng_mbox_rd_done <= 1'b0;
      eng_cap_rd_done <= 1'b0;
    end else begin
      eng_mbox_full <= (eng_mbox_full & ~eng_mbox_clear) | eng_mbox_set;
      eng_mbox_overrun <= |(eng_mbox_full & ~eng_mbox_clear & eng_mbox_set);
      eng_mbox_rd_done <= mbox_rd_valid;
      eng_cap_rd_done <= cap_rd_valid;
    end
  end

  // Read buses are OR-ed over engines, so they stay 0 unless this engine was read
  assign eng_mbox_rd_data = eng_mbox_rd_done ? eng_mbox_ram_data : {DR_W{1'b0}};
  assign eng_cap_rd_data  = eng_cap_rd_done ? eng_cap_ram_data : {MC_W{1'b0}};

endmodule
