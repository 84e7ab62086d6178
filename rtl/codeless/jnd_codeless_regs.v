// Register window of the codeless monitor on the unit register bus.
// A request is decoded in the cycle after it arrives and answered in the cycle
// after that. Writes of the run settings also pulse mon_run_write in the
// answer cycle, which the front end uses to restart the monitor. A MON_AID
// write that names an absent input of its own is refused and only counted.
module jnd_codeless_regs #(
    parameter integer NUM_INPUTS = 6
) (
    input wire clk,
    input wire rst_n,

    input  wire        unit_req_valid,
    input  wire [ 1:0] unit_req_sel,
    input  wire        unit_req_write,
    input  wire [ 7:0] unit_req_addr,
    input  wire [31:0] unit_req_wdata,
    output reg         mon_rsp_valid,
    output reg         mon_rsp_err,
    output reg  [31:0] mon_rsp_rdata,

    output wire        mon_run_write,
    output wire [31:0] mon_reg_ctrl,
    output wire [31:0] mon_reg_aid,
    output wire [15:0] mon_reg_chip_ratio,
    output wire [15:0] mon_reg_carr_ratio,
    output wire [31:0] mon_reg_code_offset,
    output wire [31:0] mon_reg_carr_offset,
    output wire [31:0] mon_reg_spacing,
    output wire [31:0] mon_reg_subcarrier,
    output wire [20:0] mon_reg_pll_k1,
    output wire [20:0] mon_reg_pll_k2,
    output wire [20:0] mon_reg_sll_k1,
    output wire [ 3:0] mon_reg_sll_tap,
    output wire [15:0] mon_reg_pres_thr,
    output wire [15:0] mon_reg_asym_thr,
    output wire [31:0] mon_reg_power_min,
    output wire [ 4:0] mon_reg_alarm_mask,

    input wire       mon_running,
    input wire       mon_waiting,
    input wire [7:0] mon_next_seq,
    input wire [4:0] mon_last_flags,
    input wire       mon_record_taken,
    input wire       mon_record_drop,
    input wire       mon_break_event
);

  `include "jnd_defs.vh"
  `include "jnd_regs.vh"

  localparam [1:0] MON_WINDOW_SEL = 2'd3;
  localparam [INPUT_SEL_W-1:0] INPUT_LIMIT = NUM_INPUTS[INPUT_SEL_W-1:0];

  // Request stage
  reg        reg_req_valid_s1;
  reg        reg_req_write_s1;
  reg [ 7:0] reg_req_addr_s1;
  reg [31:0] reg_req_wdata_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_req_valid_s1 <= 1'b0;
      reg_req_write_s1 <= 1'b0;
      reg_req_addr_s1  <= 8'd0;
      reg_req_wdata_s1 <= 32'd0;
    end else begin
      reg_req_valid_s1 <= unit_req_valid && (unit_req_sel == MON_WINDOW_SEL);
      reg_req_write_s1 <= unit_req_write;
      reg_req_addr_s1  <= unit_req_addr;
      reg_req_wdata_s1 <= unit_req_wdata;
    end
  end

  // Register file
  reg [31:0] reg_ctrl;
  reg [31:0] reg_aid;
  reg [15:0] reg_chip_ratio;
  reg [15:0] reg_carr_ratio;
  reg [31:0] reg_code_offset;
  reg [31:0] reg_carr_offset;
  reg [31:0] reg_spacing;
  reg [31:0] reg_subcarrier;
  reg [20:0] reg_pll_k1;
  reg [20:0] reg_pll_k2;
  reg [20:0] reg_sll_k1;
  reg [3:0] reg_sll_tap;
  reg [15:0] reg_pres_thr;
  reg [15:0] reg_asym_thr;
  reg [31:0] reg_power_min;
  reg [4:0] reg_alarm_mask;
  reg [31:0] reg_record_count;
  reg [31:0] reg_break_count;
  reg [31:0] reg_drop_count;
  reg [31:0] reg_refused_count;

  // Own input of a MON_AID write
  wire reg_aid_absent = reg_req_wdata_s1[MON_AID_OWN_INPUT] &&
      (reg_req_wdata_s1[MON_AID_INPUT_LSB+:INPUT_SEL_W] >= INPUT_LIMIT);

  // Decode
  reg reg_mapped;
  reg reg_writable;
  reg [31:0] reg_read_value;

  always @(*) begin
    reg_mapped     = 1'b1;
    reg_writable   = 1'b1;
    reg_read_value = 32'd0;
    case (reg_req_addr_s1)
      MON_CTRL:        reg_read_value = reg_ctrl;
      MON_AID: begin
        reg_writable   = !reg_aid_absent;
        reg_read_value = reg_aid;
      end
      MON_CHIP_RATIO:  reg_read_value = {16'd0, reg_chip_ratio};
      MON_CARR_RATIO:  reg_read_value = {16'd0, reg_carr_ratio};
      MON_CODE_OFFSET: reg_read_value = reg_code_offset;
      MON_CARR_OFFSET: reg_read_value = reg_carr_offset;
      MON_SPACING:     reg_read_value = reg_spacing;
      MON_SUBCARRIER:  reg_read_value = reg_subcarrier;
      MON_PLL_K1:      reg_read_value = {11'd0, reg_pll_k1};
      MON_PLL_K2:      reg_read_value = {11'd0, reg_pll_k2};
      MON_SLL_K1:      reg_read_value = {11'd0, reg_sll_k1};
      MON_SLL_TAP:     reg_read_value = {28'd0, reg_sll_tap};
      MON_PRES_THR:    reg_read_value = {16'd0, reg_pres_thr};
      MON_ASYM_THR:    reg_read_value = {16'd0, reg_asym_thr};
      MON_POWER_MIN:   reg_read_value = reg_power_min;
      MON_ALARM_MASK:  reg_read_value = {27'd0, reg_alarm_mask};
      MON_STATUS: begin
        reg_writable = 1'b0;
        reg_read_value[MON_STATUS_RUNNING] = mon_running;
        reg_read_value[MON_STATUS_WAITING] = mon_waiting;
        reg_read_value[MON_STATUS_SEQ_LSB+:MON_SEQ_W] = mon_next_seq;
        reg_read_value[MON_STATUS_FLAGS_LSB+:MON_FLAGS_W] = mon_last_flags;
      end
      MON_RECORD_COUNT: begin
        reg_writable   = 1'b0;
        reg_read_value = reg_record_count;
      end
      MON_BREAK_COUNT: begin
        reg_writable   = 1'b0;
        reg_read_value = reg_break_count;
      end
      MON_DROP_COUNT: begin
        reg_writable   = 1'b0;
        reg_read_value = reg_drop_count;
      end
      MON_REFUSED_COUNT: begin
        reg_writable   = 1'b0;
        reg_read_value = reg_refused_count;
      end
      default: begin
        reg_mapped   = 1'b0;
        reg_writable = 1'b0;
      end
    endcase
  end

  wire reg_write_ok = reg_req_valid_s1 && reg_req_write_s1 && reg_writable;
  wire reg_run_setting = (reg_req_addr_s1 <= MON_RUN_LAST);
  wire [31:0] reg_wdata = reg_req_wdata_s1;
  wire reg_aid_refused = reg_req_valid_s1 && reg_req_write_s1 && (reg_req_addr_s1 == MON_AID) &&
      reg_aid_absent;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_ctrl        <= 32'd0;
      reg_aid         <= 32'd0;
      reg_chip_ratio  <= 16'd0;
      reg_carr_ratio  <= 16'd0;
      reg_code_offset <= 32'd0;
      reg_carr_offset <= 32'd0;
      reg_spacing     <= 32'd0;
      reg_subcarrier  <= 32'd0;
      reg_pll_k1      <= 21'd0;
      reg_pll_k2      <= 21'd0;
      reg_sll_k1      <= 21'd0;
      reg_sll_tap     <= 4'd0;
      reg_pres_thr    <= 16'd0;
      reg_asym_thr    <= 16'd0;
      reg_power_min   <= 32'd0;
      reg_alarm_mask  <= 5'd0;
    end else if (reg_write_ok) begin
      case (reg_req_addr_s1)
        MON_CTRL:        reg_ctrl <= reg_wdata & MON_CTRL_MASK;
        MON_AID:         reg_aid <= reg_wdata & MON_AID_MASK;
        MON_CHIP_RATIO:  reg_chip_ratio <= reg_wdata[15:0];
        MON_CARR_RATIO:  reg_carr_ratio <= reg_wdata[15:0];
        MON_CODE_OFFSET: reg_code_offset <= reg_wdata;
        MON_CARR_OFFSET: reg_carr_offset <= reg_wdata;
        MON_SPACING:     reg_spacing <= reg_wdata;
        MON_SUBCARRIER:  reg_subcarrier <= reg_wdata & MON_SUBCARRIER_MASK;
        MON_PLL_K1:      reg_pll_k1 <= reg_wdata[20:0];
        MON_PLL_K2:      reg_pll_k2 <= reg_wdata[20:0];
        MON_SLL_K1:      reg_sll_k1 <= reg_wdata[20:0];
        MON_SLL_TAP:     reg_sll_tap <= reg_wdata[3:0];
        MON_PRES_THR:    reg_pres_thr <= reg_wdata[15:0];
        MON_ASYM_THR:    reg_asym_thr <= reg_wdata[15:0];
        MON_POWER_MIN:   reg_power_min <= reg_wdata;
        MON_ALARM_MASK:  reg_alarm_mask <= reg_wdata[MON_FLAGS_W-1:0];
        default:         ;
      endcase
    end
  end

  // Counters
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_record_count <= 32'd0;
      reg_break_count  <= 32'd0;
      reg_drop_count    <= 32'd0;
      reg_refused_count <= 32'd0;
    end else begin
      if (mon_record_taken && (reg_record_count != 32'hFFFF_FFFF)) begin
        reg_record_count <= reg_record_count + 1'b1;
      end
      if (mon_break_event && (reg_break_count != 32'hFFFF_FFFF)) begin
        reg_break_count <= reg_break_count + 1'b1;
      end
      if (mon_record_drop && (reg_drop_count != 32'hFFFF_FFFF)) begin
        reg_drop_count <= reg_drop_count + 1'b1;
      end
      if (reg_aid_refused && (reg_refused_count != 32'hFFFF_FFFF)) begin
        reg_refused_count <= reg_refused_count + 1'b1;
      end
    end
  end

  // Answer
  reg reg_run_write_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mon_rsp_valid    <= 1'b0;
      mon_rsp_err      <= 1'b0;
      mon_rsp_rdata    <= 32'd0;
      reg_run_write_s2 <= 1'b0;
    end else begin
      mon_rsp_valid <= reg_req_valid_s1;
      mon_rsp_err <= reg_req_valid_s1 && (reg_req_write_s1 ? !reg_writable : !reg_mapped);
      mon_rsp_rdata    <= (reg_req_valid_s1 && !reg_req_write_s1 && reg_mapped) ? reg_read_value : 32'd0;
      reg_run_write_s2 <= reg_write_ok && reg_run_setting;
    end
  end

  assign mon_run_write       = reg_run_write_s2;
  assign mon_reg_ctrl        = reg_ctrl;
  assign mon_reg_aid         = reg_aid;
  assign mon_reg_chip_ratio  = reg_chip_ratio;
  assign mon_reg_carr_ratio  = reg_carr_ratio;
  assign mon_reg_code_offset = reg_code_offset;
  assign mon_reg_carr_offset = reg_carr_offset;
  assign mon_reg_spacing     = reg_spacing;
  assign mon_reg_subcarrier  = reg_subcarrier;
  assign mon_reg_pll_k1      = reg_pll_k1;
  assign mon_reg_pll_k2      = reg_pll_k2;
  assign mon_reg_sll_k1      = reg_sll_k1;
  assign mon_reg_sll_tap     = reg_sll_tap;
  assign mon_reg_pres_thr    = reg_pres_thr;
  assign mon_reg_asym_thr    = reg_asym_thr;
  assign mon_reg_power_min   = reg_power_min;
  assign mon_reg_alarm_mask  = reg_alarm_mask;

endmodule
