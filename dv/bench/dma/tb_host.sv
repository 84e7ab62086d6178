// Host register bench: AXI4-Lite accesses of every register class against a
// reference of the register map, with stub models of the units behind it.
// UNIT_MASK gives the units present (bit 0 acquisition, 1 blankers, 2 notches,
// 3 codeless monitor), and NUM_INPUTS the build's inputs (6 or 4).
module tb_host
  import host_bench_pkg::*;
#(
    parameter int NUM_INPUTS  = 6,
    parameter int NUM_ENGINES = 8,
    parameter int UNIT_MASK   = 4'b0101
) ();

  localparam int WATCHDOG_CYCLES = 400000;
  localparam int RESPONSE_BOUND = 300;
  // Bounds of the interface specification: a read or write offered into a
  // stream of the other kind, and a handoff load
  localparam int FAIR_BOUND = 520;
  localparam int HO_LOAD_BOUND = 290;
  localparam int HO_QUIET_BOUND = 145;
  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;
  localparam int IRQ_EVENT_LINE = 3;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  longint cycle = 0;
  int errors = 0;
  int checks = 0;

  initial begin
    #1 rst_n = 1'b0;
    #1;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: no finish after %0d cycles", WATCHDOG_CYCLES);
  end

  // DUT ports
  logic [15:0] s_axil_awaddr = '0;
  logic [2:0] s_axil_awprot = '0;
  logic s_axil_awvalid = 1'b0;
  logic s_axil_awready;
  logic [31:0] s_axil_wdata = '0;
  logic [3:0] s_axil_wstrb = '0;
  logic s_axil_wvalid = 1'b0;
  logic s_axil_wready;
  logic [1:0] s_axil_bresp;
  logic s_axil_bvalid;
  logic s_axil_bready = 1'b0;
  logic [15:0] s_axil_araddr = '0;
  logic [2:0] s_axil_arprot = '0;
  logic s_axil_arvalid = 1'b0;
  logic s_axil_arready;
  logic [31:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic s_axil_rvalid;
  logic s_axil_rready = 1'b0;
  logic [3:0] irq;
  logic [63:0] host_epoch_start;
  logic [31:0] host_epoch_period;
  logic host_epoch_enable;
  logic host_epoch_arm;
  logic [1:0] host_pps_next_wr;
  logic [31:0] host_pps_wdata;
  logic [31:0] host_pps_period;
  logic [31:0] host_pps_width;
  logic host_pps_enable;
  logic [63:0] tb_sample_count;
  logic [63:0] tb_cycle_count;
  logic [63:0] tb_tmark_cycle;
  logic [31:0] tb_tmark_count;
  logic tb_tmark_event = 1'b0;
  logic [63:0] tb_pps_next;
  logic [MAX_INPUTS*AXIL_DATA_W-1:0] host_cond_ctrl;
  logic [MAX_INPUTS-1:0] host_cond_ctrl_wr;
  logic [MAX_INPUTS*COND_NCO_W-1:0] host_nco_rate;
  logic [MAX_INPUTS*HIST_ADDR_W-1:0] host_hist_addr;
  logic [STROBE_PHASES_W-1:0] cond_strobe_phase;
  logic [MAX_INPUTS-1:0] cond_strobe_seen;
  logic [MAX_INPUTS*STROBE_COUNT_W-1:0] cond_miss_count;
  logic [MAX_INPUTS*STROBE_COUNT_W-1:0] cond_double_count;
  logic [MAX_INPUTS*DC_ACC_W-1:0] cond_dc_i;
  logic [MAX_INPUTS*DC_ACC_W-1:0] cond_dc_q;
  logic [MAX_INPUTS*AGC_SUM_W-1:0] cond_agc_sum_i;
  logic [MAX_INPUTS*AGC_SUM_W-1:0] cond_agc_sum_q;
  logic [MAX_INPUTS*AXIL_DATA_W-1:0] cond_agc_seq;
  logic [MAX_INPUTS*HIST_COUNT_W-1:0] cond_hist_data;
  logic [MAX_INPUTS-1:0] cond_ev_phase = '0;
  logic [MAX_INPUTS-1:0] cond_ev_miss = '0;
  logic [MAX_INPUTS-1:0] cond_ev_double = '0;
  logic ctx_wr_valid;
  logic [5:0] ctx_wr_ch;
  logic [4:0] ctx_wr_word;
  logic [31:0] ctx_wr_data;
  logic eng_ctx_wr_done;
  logic eng_ctx_wr_refused;
  logic ctx_rd_valid;
  logic [5:0] ctx_rd_ch;
  logic [4:0] ctx_rd_word;
  logic eng_ctx_rd_done;
  logic [31:0] eng_ctx_rd_data;
  logic cmd_valid;
  logic [5:0] cmd_ch;
  logic [2:0] cmd_op;
  logic eng_cmd_done;
  logic eng_cmd_refused;
  logic [NUM_ENGINES-1:0] eng_late = '0;
  logic [NUM_ENGINES-1:0] eng_stale = '0;
  logic [NUM_ENGINES-1:0] eng_sat = '0;
  logic [NUM_ENGINES-1:0] eng_spacing = '0;
  logic [MAX_INPUTS-1:0] blank_ev_sat = '0;
  logic mon_ev_alarm = 1'b0;
  logic unit_req_valid;
  logic [1:0] unit_req_sel;
  logic unit_req_write;
  logic [7:0] unit_req_addr;
  logic [31:0] unit_req_wdata;
  logic unit_rsp_valid;
  logic unit_rsp_err;
  logic [31:0] unit_rsp_rdata;
  logic acq_ho_valid = 1'b0;
  logic [5:0] acq_ho_ch = '0;
  logic [767:0] acq_ho_words = '0;
  logic host_ho_done;
  logic [1:0] host_ho_result;
  logic host_mc_valid;
  logic host_mc_write;
  logic [MCODE_ADDR_W-1:0] host_mc_addr;
  logic [63:0] host_mc_wdata;
  logic host_mc_ready;
  logic host_mc_rsp_valid;
  logic [63:0] host_mc_rdata;
  logic host_sc_valid;
  logic host_sc_write;
  logic [6:0] host_sc_addr;
  logic [63:0] host_sc_wdata;
  logic host_sc_ready;
  logic host_sc_rsp_valid;
  logic [63:0] host_sc_rdata;
  logic prof_wr_valid;
  logic [6:0] prof_addr;
  logic [31:0] prof_wdata;
  logic [31:0] prof_rdata;
  logic dbg_rd_valid;
  logic [5:0] dbg_rd_ch;
  logic [7:0] dbg_rd_word;
  logic dbg_rd_done;
  logic [31:0] dbg_rd_data;
  logic loop_lock_loss = 1'b0;
  logic [5:0] loop_lock_loss_ch = '0;
  logic loop_dd_fallback = 1'b0;
  logic [5:0] loop_dd_fallback_ch = '0;
  logic meas_drop = 1'b0;
  logic [95:0] host_q_base;
  logic [95:0] host_q_size;
  logic [95:0] host_q_read_idx;
  logic [2:0] host_q_enable;
  logic [2:0] host_q_clear;
  logic [95:0] dma_q_write_idx;
  logic [2:0] dma_q_halted;
  logic [5:0] dma_q_bresp;
  logic [95:0] dma_q_drop_count;
  logic [2:0] dma_q_done = '0;
  logic dma_q_full_event = 1'b0;
  logic dma_axi_error = 1'b0;

  assign dma_q_write_idx = {32'h0000_0A40, 32'h0000_0130, 32'h0001_2340};
  assign dma_q_halted = 3'b010;
  assign dma_q_bresp = {2'b00, 2'b11, 2'b00};
  assign dma_q_drop_count = {32'd9, 32'd123, 32'd0};

  jnd_host #(
      .NUM_INPUTS   (NUM_INPUTS),
      .NUM_ENGINES  (NUM_ENGINES),
      .ACQ_EN       (UNIT_MASK[0]),
      .BLANKER_EN   (UNIT_MASK[1]),
      .NOTCH_EN     (UNIT_MASK[2]),
      .CODELESS_EN  (UNIT_MASK[3]),
      .ACQ_LOG2N_MAX(15)
  ) u_host (
      .*
  );

  host_stubs #(
      .NUM_INPUTS (NUM_INPUTS),
      .NUM_ENGINES(NUM_ENGINES)
  ) u_stubs (
      .clk               (clk),
      .rst_n             (rst_n),
      .tb_sample_count   (tb_sample_count),
      .tb_cycle_count    (tb_cycle_count),
      .tb_tmark_cycle    (tb_tmark_cycle),
      .tb_tmark_count    (tb_tmark_count),
      .tb_pps_next       (tb_pps_next),
      .host_pps_next_wr  (host_pps_next_wr),
      .host_pps_wdata    (host_pps_wdata),
      .host_hist_addr    (host_hist_addr),
      .cond_strobe_phase (cond_strobe_phase),
      .cond_strobe_seen  (cond_strobe_seen),
      .cond_miss_count   (cond_miss_count),
      .cond_double_count (cond_double_count),
      .cond_dc_i         (cond_dc_i),
      .cond_dc_q         (cond_dc_q),
      .cond_agc_sum_i    (cond_agc_sum_i),
      .cond_agc_sum_q    (cond_agc_sum_q),
      .cond_agc_seq      (cond_agc_seq),
      .cond_hist_data    (cond_hist_data),
      .ctx_wr_valid      (ctx_wr_valid),
      .ctx_wr_ch         (ctx_wr_ch),
      .ctx_wr_word       (ctx_wr_word),
      .ctx_wr_data       (ctx_wr_data),
      .eng_ctx_wr_done   (eng_ctx_wr_done),
      .eng_ctx_wr_refused(eng_ctx_wr_refused),
      .ctx_rd_valid      (ctx_rd_valid),
      .ctx_rd_ch         (ctx_rd_ch),
      .ctx_rd_word       (ctx_rd_word),
      .eng_ctx_rd_done   (eng_ctx_rd_done),
      .eng_ctx_rd_data   (eng_ctx_rd_data),
      .cmd_valid         (cmd_valid),
      .cmd_ch            (cmd_ch),
      .cmd_op            (cmd_op),
      .eng_cmd_done      (eng_cmd_done),
      .eng_cmd_refused   (eng_cmd_refused),
      .host_mc_valid     (host_mc_valid),
      .host_mc_write     (host_mc_write),
      .host_mc_addr      (host_mc_addr),
      .host_mc_wdata     (host_mc_wdata),
      .host_mc_ready     (host_mc_ready),
      .host_mc_rsp_valid (host_mc_rsp_valid),
      .host_mc_rdata     (host_mc_rdata),
      .host_sc_valid     (host_sc_valid),
      .host_sc_write     (host_sc_write),
      .host_sc_addr      (host_sc_addr),
      .host_sc_wdata     (host_sc_wdata),
      .host_sc_ready     (host_sc_ready),
      .host_sc_rsp_valid (host_sc_rsp_valid),
      .host_sc_rdata     (host_sc_rdata),
      .prof_wr_valid     (prof_wr_valid),
      .prof_addr         (prof_addr),
      .prof_wdata        (prof_wdata),
      .prof_rdata        (prof_rdata),
      .dbg_rd_valid      (dbg_rd_valid),
      .dbg_rd_ch         (dbg_rd_ch),
      .dbg_rd_word       (dbg_rd_word),
      .dbg_rd_done       (dbg_rd_done),
      .dbg_rd_data       (dbg_rd_data),
      .unit_req_valid    (unit_req_valid),
      .unit_req_sel      (unit_req_sel),
      .unit_req_write    (unit_req_write),
      .unit_req_addr     (unit_req_addr),
      .unit_req_wdata    (unit_req_wdata),
      .unit_rsp_valid    (unit_rsp_valid),
      .unit_rsp_err      (unit_rsp_err),
      .unit_rsp_rdata    (unit_rsp_rdata)
  );

  // ---------------------------------------------------------------------
  // Reference of the register map, written from the interface specification
  // ---------------------------------------------------------------------
  localparam int CH_LIMIT = 8 * NUM_ENGINES;

  logic [31:0] ref_rw[int];
  logic [31:0] ref_mask[int];
  logic [31:0] ref_shadow[64][24];
  logic [31:0] ref_prof[128];
  logic [63:0] ref_mcode[MCODE_DEPTH];
  logic [63:0] ref_scode[128];
  logic [31:0] ref_mc_wr_hi;
  logic [31:0] ref_mc_rd_hi;
  logic [31:0] ref_sc_wr_hi;
  logic [31:0] ref_sc_rd_hi;
  logic [31:0] ref_tmark_hi;
  logic [63:0] ref_pps_next;
  logic [31:0] ref_int_status;
  logic [31:0] ref_unit[4][64];
  longint ref_spacing;
  longint ref_late;
  longint ref_stale;
  longint ref_refused;
  longint ref_epoch_drop;
  longint ref_lock_loss;
  logic [5:0] ref_lock_ch;
  longint ref_dd_fallback;
  logic [5:0] ref_dd_ch;
  int ref_cmd_index;

  function automatic logic [31:0] bytes(logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  function automatic logic [31:0] sat32(longint value);
    return (value > 64'hFFFF_FFFF) ? 32'hFFFF_FFFF : value[31:0];
  endfunction

  function automatic void add_rw(int addr, logic [31:0] mask);
    ref_mask[addr] = mask;
    ref_rw[addr]   = 32'd0;
  endfunction

  function automatic void reset_reference();
    ref_rw.delete();
    ref_mask.delete();
    add_rw(32'h000C, 32'hFFFF_FFFF);
    add_rw(32'h0024, 32'h007F_FF07);
    add_rw(32'h0110, 32'hFFFF_FFFF);
    add_rw(32'h0114, 32'hFFFF_FFFF);
    add_rw(32'h0118, 32'hFFFF_FFFF);
    add_rw(32'h011C, 32'h0000_0001);
    add_rw(32'h0128, 32'hFFFF_FFFF);
    add_rw(32'h012C, 32'hFFFF_FFFF);
    add_rw(32'h0130, 32'h0000_0001);
    for (int unit = 0; unit < NUM_INPUTS; unit++) begin
      add_rw(32'h0200 + 32'h40 * unit, 32'h0000_1FF3);
      add_rw(32'h0204 + 32'h40 * unit, 32'hFFFF_FFFF);
      add_rw(32'h0228 + 32'h40 * unit, 32'h0000_001F);
    end
    add_rw(32'h0400, 32'h0000_0FFF);
    add_rw(32'h0410, 32'h0000_007F);
    add_rw(32'h0420, 32'h0000_FF3F);
    for (int queue = 0; queue < 3; queue++) begin
      add_rw(32'h0500 + 32'h20 * queue, 32'hFFFF_FFF8);
      add_rw(32'h0504 + 32'h20 * queue, 32'h01FF_FFF8);
      add_rw(32'h0508 + 32'h20 * queue, 32'h01FF_FFF8);
      add_rw(32'h0510 + 32'h20 * queue, 32'h0000_0001);
    end
    ref_mc_wr_hi = 0;
    ref_mc_rd_hi = 0;
    ref_sc_wr_hi = 0;
    ref_sc_rd_hi = 0;
    ref_tmark_hi = 0;
    ref_pps_next = 0;
    ref_int_status = 0;
    ref_late = 0;
    ref_stale = 0;
    ref_refused = 0;
    ref_epoch_drop = 0;
    ref_lock_loss = 0;
    ref_lock_ch = 0;
    ref_dd_fallback = 0;
    ref_dd_ch = 0;
    ref_spacing = 0;
  endfunction

  // Values the stub units present, in register form
  function automatic logic [31:0] cond_status(int unit, int offset);
    case (offset)
      8'h08:
      return {
        23'd0,
        u_stubs.cond_strobe_seen[unit],
        5'd0,
        u_stubs.cond_strobe_phase[SAMPLE_PHASE_W*unit+:SAMPLE_PHASE_W]
      };
      8'h0C: return {16'd0, u_stubs.cond_miss_count[STROBE_COUNT_W*unit+:STROBE_COUNT_W]};
      8'h10: return {16'd0, u_stubs.cond_double_count[STROBE_COUNT_W*unit+:STROBE_COUNT_W]};
      8'h14: return 32'(signed'(u_stubs.cond_dc_i[DC_ACC_W*unit+:DC_ACC_W]));
      8'h18: return 32'(signed'(u_stubs.cond_dc_q[DC_ACC_W*unit+:DC_ACC_W]));
      8'h1C: return u_stubs.cond_agc_sum_i[AGC_SUM_W*unit+:AGC_SUM_W];
      8'h20: return u_stubs.cond_agc_sum_q[AGC_SUM_W*unit+:AGC_SUM_W];
      8'h24: return u_stubs.cond_agc_seq[AXIL_DATA_W*unit+:AXIL_DATA_W];
      8'h2C: return u_stubs.hist_word(unit, int'(ref_rw[32'h0228+32'h40*unit]));
      default: return 32'hDEAD_BEEF;
    endcase
  endfunction

  typedef struct {
    logic [1:0] resp;
    logic [31:0] data;
    bit check_data;
  } outcome_t;

  // Expected outcome of one access, applied to the reference when it is a write
  function automatic outcome_t predict(int addr_in, bit write, logic [31:0] wdata,
                                       logic [3:0] strb);
    outcome_t result;
    int addr;
    bit full;
    logic [31:0] mask;
    addr   = addr_in & 32'hFFFC;
    full   = (strb == 4'hF);
    mask   = bytes(strb);
    result = '{OKAY, 32'd0, 1'b1};

    // Channel windows
    if (addr >= 32'h2000 && addr < 32'h4000) begin
      int channel = (addr - 32'h2000) / 32'h80;
      int word = (addr % 32'h80) / 4;
      if (channel >= CH_LIMIT) return '{SLVERR, 32'd0, 1'b1};
      if (write) begin
        if (word > 23 || !full || u_stubs.refuse_wr[channel]) return '{SLVERR, 32'd0, 1'b1};
        ref_shadow[channel][word] = wdata;
        return result;
      end
      if (word <= 23) return '{OKAY, ref_shadow[channel][word], 1'b1};
      if (word >= 28 && word <= 30) return '{OKAY, u_stubs.status_word(channel, word), 1'b1};
      return '{SLVERR, 32'd0, 1'b1};
    end

    // Loop profiles
    if (addr >= 32'h0C00 && addr < 32'h0E00) begin
      int word = (addr - 32'h0C00) / 4;
      if (write) begin
        ref_prof[word] = (ref_prof[word] & ~mask) | (wdata & mask);
        return result;
      end
      return '{OKAY, ref_prof[word], 1'b1};
    end

    // Unit windows: SLVERR without a request for an absent unit or a partial
    // write, otherwise the unit's own answer
    if (addr >= 32'h0600 && addr < 32'h0A00) begin
      int sel = (addr - 32'h0600) / 32'h100;
      int offset = addr % 32'h100;
      if (!UNIT_MASK[sel] || (write && !full)) return '{SLVERR, 32'd0, 1'b1};
      if (u_stubs.unit_error(sel, offset)) return '{SLVERR, 32'd0, 1'b1};
      if (write) begin
        ref_unit[sel][offset/4] = wdata;
        return result;
      end
      return '{OKAY, ref_unit[sel][offset/4], 1'b1};
    end

    // Plain read-write registers
    if (ref_mask.exists(addr)) begin
      bit queue_locked = 1'b0;
      if (addr >= 32'h0500 && addr < 32'h0560 && (addr % 32'h20) < 8) begin
        queue_locked = ref_rw[32'h0510+(addr-32'h0500)/32'h20*32'h20][0];
      end
      if (!write) return '{OKAY, ref_rw[addr], 1'b1};
      if (queue_locked) return '{SLVERR, 32'd0, 1'b1};
      ref_rw[addr] = ((ref_rw[addr] & ~mask) | (wdata & mask)) & ref_mask[addr];
      return result;
    end

    // Conditioning status of the build's inputs. The blocks of absent inputs,
    // and the two blocks past input 5, are unmapped.
    if (addr >= 32'h0200 && addr < 32'h0200 + 32'h40 * NUM_INPUTS) begin
      int unit = (addr - 32'h0200) / 32'h40;
      int offset = addr % 32'h40;
      if (offset inside {8'h08, 8'h0C, 8'h10, 8'h14, 8'h18, 8'h1C, 8'h20, 8'h24, 8'h2C}) begin
        if (write) return '{SLVERR, 32'd0, 1'b1};
        return '{OKAY, cond_status(unit, offset), 1'b1};
      end
      return '{SLVERR, 32'd0, 1'b1};
    end

    // Queue status
    if (addr >= 32'h0500 && addr < 32'h0560) begin
      int queue = (addr - 32'h0500) / 32'h20;
      int offset = addr % 32'h20;
      logic [31:0] value;
      case (offset)
        8'h0C:   value = dma_q_write_idx[32*queue+:32];
        8'h14:   value = {29'd0, dma_q_bresp[2*queue+:2], dma_q_halted[queue]};
        8'h18:   value = dma_q_drop_count[32*queue+:32];
        default: return '{SLVERR, 32'd0, 1'b1};
      endcase
      if (write) return '{SLVERR, 32'd0, 1'b1};
      return '{OKAY, value, 1'b1};
    end

    case (addr)
      32'h0000: if (!write) return '{OKAY, 32'h4A4E_4447, 1'b1};
      32'h0004: if (!write) return '{OKAY, 32'h0001_0000, 1'b1};
      32'h0008:
      if (!write) begin
        logic [31:0] caps = 32'(NUM_ENGINES) | 32'h0000_5300 | (32'(NUM_INPUTS) << 16);
        caps[4] = UNIT_MASK[2];
        caps[5] = UNIT_MASK[3];
        caps[6] = UNIT_MASK[0];
        caps[7] = UNIT_MASK[1];
        return '{OKAY, caps, 1'b1};
      end
      32'h0010: if (!write) return '{OKAY, 32'h0040_5484, 1'b1};
      32'h0020: begin
        if (write) begin
          ref_int_status &= ~(wdata & mask);
          return result;
        end
        return '{OKAY, ref_int_status, 1'b1};
      end
      32'h0030: if (!write) return '{OKAY, sat32(ref_late), 1'b1};
      32'h0034: if (!write) return '{OKAY, sat32(ref_stale), 1'b1};
      32'h0038: if (!write) return '{OKAY, sat32(ref_refused), 1'b1};
      32'h003C: if (!write) return '{OKAY, sat32(ref_epoch_drop), 1'b1};
      32'h0040: if (!write) return '{OKAY, sat32(ref_lock_loss), 1'b1};
      32'h0044: if (!write) return '{OKAY, {26'd0, ref_lock_ch}, 1'b1};
      32'h0048: if (!write) return '{OKAY, sat32(ref_spacing), 1'b1};
      32'h004C: if (!write) return '{OKAY, sat32(ref_dd_fallback), 1'b1};
      32'h0050: if (!write) return '{OKAY, {26'd0, ref_dd_ch}, 1'b1};
      32'h0080: begin
        int channel = wdata[5:0];
        int op = wdata[10:8];
        if (!write) return result;
        if (!full) return '{SLVERR, 32'd0, 1'b1};
        if (channel >= CH_LIMIT || op < 1 || op > 4) begin
          ref_refused++;
          ref_int_status[11] = 1'b1;
          return '{SLVERR, 32'd0, 1'b1};
        end
        if (u_stubs.cmd_refusal(ref_cmd_index, channel, op)) begin
          ref_cmd_index++;
          ref_refused++;
          ref_int_status[11] = 1'b1;
          return '{SLVERR, 32'd0, 1'b1};
        end
        ref_cmd_index++;
        return result;
      end
      32'h0100, 32'h0108: if (!write) return '{OKAY, 32'd0, 1'b0};
      32'h0104, 32'h010C: if (!write) return '{OKAY, 32'd0, 1'b0};
      32'h0120: begin
        if (write) begin
          ref_pps_next[31:0] = (ref_pps_next[31:0] & ~mask) | (wdata & mask);
          return result;
        end
        return '{OKAY, ref_pps_next[31:0], 1'b1};
      end
      32'h0124: begin
        if (write) begin
          ref_pps_next[63:32] = (ref_pps_next[63:32] & ~mask) | (wdata & mask);
          return result;
        end
        return '{OKAY, ref_pps_next[63:32], 1'b1};
      end
      32'h0138:
      if (!write) begin
        ref_tmark_hi = u_stubs.tb_tmark_cycle[63:32];
        return '{OKAY, u_stubs.tb_tmark_cycle[31:0], 1'b1};
      end
      32'h013C: if (!write) return '{OKAY, ref_tmark_hi, 1'b1};
      32'h0140: if (!write) return '{OKAY, u_stubs.tb_tmark_count, 1'b1};
      32'h0404: begin
        int word = ref_rw[32'h0400];
        if (write) begin
          if (!full) return '{SLVERR, 32'd0, 1'b1};
          ref_mcode[word]  = {ref_mc_wr_hi, wdata};
          ref_rw[32'h0400] = (word + 1) % MCODE_DEPTH;
          return result;
        end
        ref_mc_rd_hi = ref_mcode[word][63:32];
        return '{OKAY, ref_mcode[word][31:0], 1'b1};
      end
      32'h0408: begin
        if (write) begin
          if (!full) return '{SLVERR, 32'd0, 1'b1};
          ref_mc_wr_hi = wdata;
          return result;
        end
        ref_rw[32'h0400] = (ref_rw[32'h0400] + 1) % MCODE_DEPTH;
        return '{OKAY, ref_mc_rd_hi, 1'b1};
      end
      32'h0414: begin
        int word = ref_rw[32'h0410];
        if (write) begin
          if (!full) return '{SLVERR, 32'd0, 1'b1};
          ref_scode[word]  = {ref_sc_wr_hi, wdata};
          ref_rw[32'h0410] = (word + 1) % 128;
          return result;
        end
        ref_sc_rd_hi = ref_scode[word][63:32];
        return '{OKAY, ref_scode[word][31:0], 1'b1};
      end
      32'h0418: begin
        if (write) begin
          if (!full) return '{SLVERR, 32'd0, 1'b1};
          ref_sc_wr_hi = wdata;
          return result;
        end
        ref_rw[32'h0410] = (ref_rw[32'h0410] + 1) % 128;
        return '{OKAY, ref_sc_rd_hi, 1'b1};
      end
      32'h0424: begin
        if (!write)
          return '{OKAY, u_stubs.debug_word(ref_rw[32'h0420][5:0], ref_rw[32'h0420][15:8]), 1'b1};
      end
      default: ;
    endcase
    return '{SLVERR, 32'd0, 1'b1};
  endfunction

  // ---------------------------------------------------------------------
  // AXI4-Lite master
  // ---------------------------------------------------------------------
  int ready_delay_max = 3;
  int valid_delay_max = 3;
  longint last_bvalid_cycle;

  task automatic raw_write(int addr, logic [31:0] data, logic [3:0] strb, output logic [1:0] resp);
    int order = $urandom_range(2);
    fork
      begin
        if (order == 1) repeat ($urandom_range(valid_delay_max)) @(negedge clk);
        s_axil_awaddr  = addr[15:0];
        s_axil_awprot  = 3'($urandom);
        s_axil_awvalid = 1'b1;
        do @(posedge clk); while (!s_axil_awready);
        @(negedge clk);
        s_axil_awvalid = 1'b0;
        s_axil_awaddr  = 16'($urandom);
      end
      begin
        if (order == 2) repeat ($urandom_range(valid_delay_max)) @(negedge clk);
        s_axil_wdata  = data;
        s_axil_wstrb  = strb;
        s_axil_wvalid = 1'b1;
        do @(posedge clk); while (!s_axil_wready);
        @(negedge clk);
        s_axil_wvalid = 1'b0;
        s_axil_wdata  = 32'($urandom);
      end
    join
    while (!s_axil_bvalid) @(negedge clk);
    last_bvalid_cycle = cycle;
    repeat ($urandom_range(ready_delay_max)) @(negedge clk);
    s_axil_bready = 1'b1;
    @(posedge clk);
    resp = s_axil_bresp;
    @(negedge clk);
    s_axil_bready = 1'b0;
  endtask

  task automatic raw_read(int addr, output logic [1:0] resp, output logic [31:0] data);
    s_axil_araddr  = addr[15:0];
    s_axil_arprot  = 3'($urandom);
    s_axil_arvalid = 1'b1;
    do @(posedge clk); while (!s_axil_arready);
    @(negedge clk);
    s_axil_arvalid = 1'b0;
    while (!s_axil_rvalid) @(negedge clk);
    repeat ($urandom_range(ready_delay_max)) @(negedge clk);
    s_axil_rready = 1'b1;
    @(posedge clk);
    resp = s_axil_rresp;
    data = s_axil_rdata;
    @(negedge clk);
    s_axil_rready = 1'b0;
  endtask

  function automatic void expect_outcome(string what, int addr, outcome_t want, logic [1:0] resp,
                                         logic [31:0] data);
    checks++;
    if (resp !== want.resp || (want.check_data && data !== want.data)) begin
      errors++;
      $error("%s %h: response %b data %h, expected %b data %h", what, addr, resp, data, want.resp,
             want.data);
    end
  endfunction

  task automatic write(int addr, logic [31:0] data, logic [3:0] strb = 4'hF);
    outcome_t want;
    logic [1:0] resp;
    want = predict(addr, 1'b1, data, strb);
    raw_write(addr, data, strb, resp);
    expect_outcome("write", addr, '{want.resp, 32'd0, 1'b0}, resp, 32'd0);
  endtask

  task automatic read(int addr, output logic [31:0] data);
    outcome_t want;
    logic [1:0] resp;
    want = predict(addr, 1'b0, 32'd0, 4'h0);
    raw_read(addr, resp, data);
    expect_outcome("read", addr, want, resp, data);
  endtask

  task automatic check_read(int addr);
    logic [31:0] data;
    read(addr, data);
  endtask

  // Interrupt lines follow the enabled status bits of their groups
  task automatic check_irq();
    logic [31:0] pending;
    repeat (3) @(negedge clk);
    pending = ref_int_status & ref_rw[32'h0024];
    checks++;
    if (irq !== {|pending[22:8], pending[2], pending[1], pending[0]}) begin
      errors++;
      $error("irq %b with status %h and enable %h", irq, ref_int_status, ref_rw[32'h0024]);
    end
  endtask

  // Control write pulses of each input, and none ever to an absent input
  int cond_write_count[MAX_INPUTS];

  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      for (int unit = 0; unit < MAX_INPUTS; unit++) begin
        if (host_cond_ctrl_wr[unit] === 1'b1) cond_write_count[unit]++;
      end
      if (host_cond_ctrl_wr >> NUM_INPUTS != '0) begin
        errors++;
        $error("control write pulse %b to an absent input", host_cond_ctrl_wr);
      end
    end
  end

  // The conditioning outputs of every input against the reference: each
  // present input's registers, and 0 in the slices of absent inputs
  task automatic check_cond_outputs();
    for (int unit = 0; unit < MAX_INPUTS; unit++) begin
      logic [31:0] ctrl = 32'd0;
      logic [31:0] rate = 32'd0;
      logic [31:0] bin = 32'd0;
      if (unit < NUM_INPUTS) begin
        ctrl = ref_rw[32'h0200+32'h40*unit];
        rate = ref_rw[32'h0204+32'h40*unit];
        bin  = ref_rw[32'h0228+32'h40*unit];
      end
      checks++;
      if (host_cond_ctrl[AXIL_DATA_W*unit+:AXIL_DATA_W] !== ctrl ||
          host_nco_rate[COND_NCO_W*unit+:COND_NCO_W] !== rate ||
          host_hist_addr[HIST_ADDR_W*unit+:HIST_ADDR_W] !== bin[HIST_ADDR_W-1:0]) begin
        errors++;
        $error("input %0d: control %h rate %h bin %h at the outputs, expected %h %h %h", unit,
               host_cond_ctrl[AXIL_DATA_W*unit+:AXIL_DATA_W],
               host_nco_rate[COND_NCO_W*unit+:COND_NCO_W],
               host_hist_addr[HIST_ADDR_W*unit+:HIST_ADDR_W], ctrl, rate, bin);
      end
    end
  endtask

  // ---------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------
  int mapped  [$];
  int unmapped[$];

  task automatic list_addresses();
    int fixed[] = '{
        32'h0000,
        32'h0004,
        32'h0008,
        32'h000C,
        32'h0010,
        32'h0020,
        32'h0024,
        32'h0030,
        32'h0034,
        32'h0038,
        32'h003C,
        32'h0040,
        32'h0044,
        32'h0048,
        32'h004C,
        32'h0050,
        32'h0080,
        32'h0110,
        32'h0114,
        32'h0118,
        32'h011C,
        32'h0120,
        32'h0124,
        32'h0128,
        32'h012C,
        32'h0130,
        32'h0138,
        32'h013C,
        32'h0140,
        32'h0400,
        32'h0408,
        32'h0410,
        32'h0418,
        32'h0420,
        32'h0424
    };
    mapped.delete();
    unmapped.delete();
    foreach (fixed[i]) mapped.push_back(fixed[i]);
    // Conditioning blocks: the registers of present inputs are mapped, and
    // every word of an absent input's block and of the two blocks that the
    // three-bit input number names past input 5 is unmapped
    for (int unit = 0; unit < 8; unit++) begin
      for (int offset = 0; offset < 32'h40; offset += 4) begin
        if (unit < NUM_INPUTS && offset < 32'h30)
          mapped.push_back(32'h0200 + 32'h40 * unit + offset);
        else unmapped.push_back(32'h0200 + 32'h40 * unit + offset);
      end
    end
    for (int queue = 0; queue < 3; queue++) begin
      for (int offset = 0; offset < 32'h1C; offset += 4)
      mapped.push_back(32'h0500 + 32'h20 * queue + offset);
      unmapped.push_back(32'h051C + 32'h20 * queue);
    end
    for (int offset = 0; offset < 32'h20; offset += 4) unmapped.push_back(32'h0560 + offset);
    foreach (fixed[i]) begin
      if (fixed[i] + 4 < 32'h0144 && !(fixed[i] + 4 inside {fixed}))
        unmapped.push_back(fixed[i] + 4);
    end
    unmapped.push_back(32'h0014);
    unmapped.push_back(32'h0084);
    unmapped.push_back(32'h0134);
    unmapped.push_back(32'h0144);
    unmapped.push_back(32'h01FC);
    unmapped.push_back(32'h040C);
    unmapped.push_back(32'h0428);
    unmapped.push_back(32'h04FC);
    for (int addr = 32'h0A00; addr < 32'h0C00; addr += 32'h7C) unmapped.push_back(addr);
    unmapped.push_back(32'h0E00);
    unmapped.push_back(32'h1FFC);
    unmapped.push_back(32'h4000);
    unmapped.push_back(32'hFFFC);
    for (int word = 24; word < 32; word++) begin
      if (word < 28 || word == 31) unmapped.push_back(32'h2000 + 32'h80 * 5 + 4 * word);
    end
  endtask

  task automatic test_reset_values();
    foreach (mapped[i]) begin
      if (mapped[i] != 32'h0404 && mapped[i] != 32'h0414 && mapped[i] != 32'h0424)
        check_read(mapped[i]);
    end
  endtask

  task automatic test_read_write();
    foreach (ref_mask[addr]) begin
      int target = addr;
      if (target == 32'h0510 || target == 32'h0530 || target == 32'h0550) continue;
      write(target, $urandom);
      check_read(target);
      write(target, $urandom, 4'($urandom_range(1, 14)));
      check_read(target);
    end
    write(32'h0120, 32'h8765_4321);
    check_read(32'h0120);
    write(32'h0120, 32'h0000_AB00, 4'b0010);
    check_read(32'h0120);
    write(32'h0124, 32'h0000_0042);
    check_read(32'h0124);
  endtask

  task automatic test_read_only_and_unmapped();
    foreach (mapped[i]) begin
      int addr = mapped[i];
      if (!ref_mask.exists(
              addr
          ) && !(addr inside {32'h0020, 32'h0080, 32'h0120, 32'h0124, 32'h0404, 32'h0408, 32'h0414,
                              32'h0418, 32'h0424})) begin
        write(addr, $urandom);
        check_read(addr);
      end
    end
    foreach (unmapped[i]) begin
      write(unmapped[i], $urandom, 4'($urandom_range(1, 15)));
      check_read(unmapped[i]);
      check_read(unmapped[i] + 1);
    end
  endtask

  task automatic pulse_events(logic [22:0] which, logic [5:0] lock_channel = 6'd37,
                              logic [5:0] dd_channel = 6'd21);
    @(negedge clk);
    dma_q_done = which[2:0];
    cond_ev_phase = MAX_INPUTS'(which[8]);
    cond_ev_miss = MAX_INPUTS'(which[9]) << 3;
    cond_ev_double = MAX_INPUTS'(which[10]) << 2;
    eng_late = which[12] ? NUM_ENGINES'(5) : '0;
    meas_drop = which[13];
    dma_q_full_event = which[14];
    dma_axi_error = which[15];
    loop_lock_loss = which[16];
    loop_lock_loss_ch = lock_channel;
    loop_dd_fallback = which[22];
    loop_dd_fallback_ch = dd_channel;
    tb_tmark_event = which[17];
    eng_sat = which[18] ? NUM_ENGINES'(2) : '0;
    eng_stale = which[12] ? NUM_ENGINES'(3) : '0;
    eng_spacing = which[19] ? NUM_ENGINES'(6) : '0;
    blank_ev_sat = MAX_INPUTS'(which[20]) << 2;
    mon_ev_alarm = which[21];
    @(negedge clk);
    {dma_q_done, cond_ev_phase, cond_ev_miss, cond_ev_double, eng_late, eng_stale, eng_sat} = '0;
    {meas_drop, dma_q_full_event, dma_axi_error, loop_lock_loss, tb_tmark_event} = '0;
    {eng_spacing, blank_ev_sat, mon_ev_alarm, loop_dd_fallback} = '0;
    loop_lock_loss_ch = 6'($urandom);
    loop_dd_fallback_ch = 6'($urandom);
    ref_int_status |= {9'd0, which & 23'h7F_F707};
    if (which[19]) ref_spacing += 2;
    if (which[12]) begin
      ref_late += 2;
      ref_stale += 2;
    end
    if (which[13]) ref_epoch_drop++;
    if (which[16]) begin
      ref_lock_loss++;
      ref_lock_ch = lock_channel;
    end
    if (which[22]) begin
      ref_dd_fallback++;
      ref_dd_ch = dd_channel;
    end
    repeat (3) @(negedge clk);
  endtask

  task automatic test_interrupts();
    write(32'h0024, 32'hFFFF_FFFF);
    check_irq();
    for (int bit_index = 0; bit_index < 23; bit_index++) begin
      if (!(bit_index inside {0, 1, 2, 8, 9, 10, 12, 13, 14, 15, 16, 17, 18, 19, 20, 21, 22}))
        continue;
      pulse_events(23'(1) << bit_index);
      check_read(32'h0020);
      check_irq();
      write(32'h0020, 32'h007F_FF07 & ~(32'(1) << bit_index));
      check_read(32'h0020);
      check_irq();
      write(32'h0024, 32'h007F_FF07 & ~(32'(1) << bit_index));
      check_irq();
      write(32'h0020, 32'(1) << bit_index, 4'(1) << (bit_index / 8));
      check_read(32'h0020);
      check_irq();
      write(32'h0024, 32'h007F_FFFF);
    end
    pulse_events(23'h7F_F707);
    check_irq();
    write(32'h0020, 32'h0000_0F00, 4'b0010);
    check_read(32'h0020);
    check_irq();
    write(32'h0020, 32'hFFFF_FFFF);
    check_read(32'h0020);
    check_irq();
    for (int addr = 32'h0030; addr <= 32'h0050; addr += 4) check_read(addr);

    // An event in the cycle of the clear keeps its bit
    pulse_events(23'h00_0002);
    fork
      write(32'h0020, 32'h0000_0002);
      begin
        repeat (40) begin
          @(negedge clk);
          dma_q_done = 3'b010;
        end
        @(negedge clk);
        dma_q_done = 3'b000;
      end
    join
    ref_int_status[1] = 1'b1;
    check_read(32'h0020);
    write(32'h0020, 32'h0000_0002);
    check_read(32'h0020);
  endtask

  // One strobe or blanker event on the given inputs, for one cycle
  localparam int INPUT_EVENT_BITS[4] = '{8, 9, 10, 20};

  task automatic pulse_input_event(int kind, logic [MAX_INPUTS-1:0] inputs);
    @(negedge clk);
    case (kind)
      0: cond_ev_phase = inputs;
      1: cond_ev_miss = inputs;
      2: cond_ev_double = inputs;
      default: blank_ev_sat = inputs;
    endcase
    @(negedge clk);
    {cond_ev_phase, cond_ev_miss, cond_ev_double, blank_ev_sat} = '0;
    ref_int_status[INPUT_EVENT_BITS[kind]] = 1'b1;
    repeat (3) @(negedge clk);
  endtask

  // Strobe events and blanker saturation of each input alone, then of every
  // input in one cycle. The front end ties the events of absent inputs to 0,
  // so the four-input build drives inputs 0 to 3 only.
  task automatic test_input_events();
    logic [MAX_INPUTS-1:0] present = MAX_INPUTS'((1 << NUM_INPUTS) - 1);
    write(32'h0020, 32'hFFFF_FFFF);
    write(32'h0024, 32'h0010_0700);
    for (int unit = 0; unit < NUM_INPUTS; unit++) begin
      for (int kind = 0; kind < 4; kind++) begin
        pulse_input_event(kind, MAX_INPUTS'(1) << unit);
        check_read(32'h0020);
        check_irq();
        expect_event_line($sformatf("event bit %0d of input %0d", INPUT_EVENT_BITS[kind], unit),
                          1'b1);
        write(32'h0020, 32'(1) << INPUT_EVENT_BITS[kind]);
        check_read(32'h0020);
        check_irq();
      end
    end
    for (int kind = 0; kind < 4; kind++) pulse_input_event(kind, present);
    check_read(32'h0020);
    check_irq();
    write(32'h0020, 32'hFFFF_FFFF);
    check_read(32'h0020);
    write(32'h0024, 32'h0000_0000);
    check_irq();
  endtask

  // The checker follows each loop event counter from cycle to cycle, so its
  // assertions are off while the bench presets a count
  task automatic preset_loop_counts(logic [31:0] lock_loss, logic [31:0] dd_fallback);
    $assertoff(0, u_host.u_host_chk.a_lock_loss_count, u_host.u_host_chk.a_dd_fallback_count);
    u_host.u_events.u_lock_loss_count.count_q = lock_loss;
    u_host.u_events.u_dd_fallback_count.count_q = dd_fallback;
    ref_lock_loss = lock_loss;
    ref_dd_fallback = dd_fallback;
    repeat (3) @(negedge clk);
    $asserton(0, u_host.u_host_chk.a_lock_loss_count, u_host.u_host_chk.a_dd_fallback_count);
  endtask

  task automatic test_counters_saturate();
    u_host.u_events.u_late_count.count_q = 32'hFFFF_FFFE;
    u_host.u_events.u_spacing_count.count_q = 32'hFFFF_FFFE;
    ref_late = 64'hFFFF_FFFE;
    ref_spacing = 64'hFFFF_FFFE;
    preset_loop_counts(32'hFFFF_FFFF, 32'hFFFF_FFFE);
    pulse_events(23'h49_1000);
    check_read(32'h0030);
    check_read(32'h0040);
    check_read(32'h0048);
    check_read(32'h004C);
    pulse_events(23'h40_0000);
    check_read(32'h004C);
    check_read(32'h0050);
    write(32'h0020, 32'hFFFF_FFFF);
  endtask

  function automatic void expect_event_line(string what, bit want);
    checks++;
    if (irq[IRQ_EVENT_LINE] !== want) begin
      errors++;
      $error("%s: irq[3] %b, expected %b", what, irq[IRQ_EVENT_LINE], want);
    end
  endfunction

  // Double-delta fallback events, alone and beside losses of lock
  task automatic test_dd_fallback();
    write(32'h0020, 32'hFFFF_FFFF);
    write(32'h0024, 32'h0040_0000);
    check_irq();
    expect_event_line("fallback enabled, none pending", 1'b0);

    // One fallback on its own
    pulse_events(23'h40_0000, 6'd37, 6'd13);
    for (int addr = 32'h0040; addr <= 32'h0050; addr += 4) check_read(addr);
    check_read(32'h0020);
    check_irq();
    expect_event_line("one fallback", 1'b1);
    write(32'h0024, 32'h003F_FF07);
    check_irq();
    expect_event_line("fallback pending but not enabled", 1'b0);
    write(32'h0024, 32'h0040_0000);
    check_irq();
    write(32'h0020, 32'h0040_0000, 4'b0100);
    check_read(32'h0020);
    check_irq();
    expect_event_line("fallback cleared", 1'b0);

    // A loss of lock alone leaves the fallback registers as they are
    pulse_events(23'h01_0000, 6'd5, 6'd44);
    for (int addr = 32'h0040; addr <= 32'h0050; addr += 4) check_read(addr);
    check_read(32'h0020);
    check_irq();
    expect_event_line("loss of lock with only the fallback enabled", 1'b0);
    write(32'h0020, 32'hFFFF_FFFF);

    // One update that loses lock and falls back raises both events
    pulse_events(23'h41_0000, 6'd50, 6'd50);
    for (int addr = 32'h0040; addr <= 32'h0050; addr += 4) check_read(addr);
    check_read(32'h0020);
    check_irq();
    write(32'h0020, 32'h0001_0000);
    check_read(32'h0020);
    check_irq();
    expect_event_line("lock loss cleared, fallback still set", 1'b1);
    write(32'h0020, 32'hFFFF_FFFF);

    // Both events in one cycle from two channels
    pulse_events(23'h41_0000, 6'd2, 6'd63);
    for (int addr = 32'h0040; addr <= 32'h0050; addr += 4) check_read(addr);
    check_read(32'h0020);

    // Fallbacks in consecutive cycles, the second beside a loss of lock
    @(negedge clk);
    loop_dd_fallback = 1'b1;
    loop_dd_fallback_ch = 6'd7;
    @(negedge clk);
    loop_dd_fallback_ch = 6'd8;
    loop_lock_loss = 1'b1;
    loop_lock_loss_ch = 6'd9;
    @(negedge clk);
    loop_dd_fallback = 1'b0;
    loop_lock_loss   = 1'b0;
    ref_dd_fallback += 2;
    ref_dd_ch = 6'd8;
    ref_lock_loss++;
    ref_lock_ch = 6'd9;
    ref_int_status[16] = 1'b1;
    ref_int_status[22] = 1'b1;
    repeat (3) @(negedge clk);
    for (int addr = 32'h0040; addr <= 32'h0050; addr += 4) check_read(addr);
    check_read(32'h0020);
    check_irq();
    write(32'h0020, 32'hFFFF_FFFF);
    write(32'h0024, 32'h0000_0000);
  endtask

  task automatic test_latches();
    logic [31:0] low;
    logic [31:0] high;
    logic [1:0] resp;
    longint low_bound;
    longint high_bound;
    longint seen;
    // Each round starts the count just below a 2^32 boundary, so the upper
    // half moves between the two reads for some offsets
    for (int round = 0; round < 16; round++) begin
      @(negedge clk);
      u_stubs.tb_sample_count = {32'h0000_0005 + 32'(round), 32'hFFFF_FFFF};
      repeat (round % 8) @(negedge clk);
      low_bound = u_stubs.tb_sample_count;
      raw_read(32'h0100, resp, low);
      high_bound = u_stubs.tb_sample_count;
      repeat (10 + $urandom_range(10)) @(negedge clk);
      raw_read(32'h0104, resp, high);
      seen = {high, low};
      checks++;
      if (seen < low_bound || seen > high_bound) begin
        errors++;
        $error("sample count read as %h, between %h and %h expected", seen, low_bound, high_bound);
      end
      @(negedge clk);
      u_stubs.tb_cycle_count = {32'h0000_0009 + 32'(round), 32'hFFFF_FFF0 + 32'(round)};
      low_bound = u_stubs.tb_cycle_count;
      raw_read(32'h0108, resp, low);
      high_bound = u_stubs.tb_cycle_count;
      repeat (20) @(negedge clk);
      raw_read(32'h010C, resp, high);
      seen = {high, low};
      checks++;
      if (seen < low_bound || seen > high_bound) begin
        errors++;
        $error("cycle count read as %h, between %h and %h expected", seen, low_bound, high_bound);
      end
    end
    check_read(32'h013C);
    check_read(32'h0138);
    check_read(32'h013C);
    check_read(32'h0140);
  endtask

  task automatic test_commands();
    int commands_before;
    for (int round = 0; round < 40; round++) begin
      int channel = $urandom_range(63);
      int op = $urandom_range(1, 4);
      write(32'h0080, {21'd0, 3'(op), 2'd0, 6'(channel)});
      if (channel < CH_LIMIT) begin
        checks++;
        if (last_bvalid_cycle != u_stubs.cmd_done_cycle + 1) begin
          errors++;
          $error("command answered in cycle %0d, engine decided in %0d", last_bvalid_cycle,
                 u_stubs.cmd_done_cycle);
        end
      end
    end
    commands_before = u_stubs.cmd_count;
    write(32'h0080, {21'd0, 3'd0, 2'd0, 6'd1});
    write(32'h0080, {21'd0, 3'd5, 2'd0, 6'd1});
    write(32'h0080, {21'd0, 3'd7, 2'd0, 6'd1});
    write(32'h0080, {21'd0, 3'd1, 2'd0, 6'd63});
    write(32'h0080, {21'd0, 3'd1, 2'd0, 6'd2}, 4'b0111);
    checks++;
    if (u_stubs.cmd_count != commands_before + ((CH_LIMIT > 63) ? 1 : 0)) begin
      errors++;
      $error("commands that the host must refuse reached the engines");
    end
    check_read(32'h0080);
    check_read(32'h0038);
    check_read(32'h0020);
    write(32'h0020, 32'hFFFF_FFFF);
  endtask

  task automatic test_channels();
    int writes_before;
    for (int round = 0; round < 120; round++) begin
      int channel = $urandom_range(63);
      int word = $urandom_range(31);
      int addr = 32'h2000 + 32'h80 * channel + 4 * word;
      if ($urandom_range(1)) begin
        write(addr, $urandom, ($urandom_range(4) == 0) ? 4'($urandom_range(1, 14)) : 4'hF);
      end else begin
        check_read(addr);
      end
    end
    writes_before = u_stubs.ctx_wr_count;
    write(32'h2000 + 4 * 3, 32'h1234_5678, 4'b1110);
    write(32'h2000 + 4 * 28, 32'h1234_5678);
    checks++;
    if (u_stubs.ctx_wr_count != writes_before) begin
      errors++;
      $error("partial or read-only context writes reached the engines");
    end
  endtask

  // Six memory-code words written from `first` on and read back
  task automatic mcode_words(int first);
    write(32'h0400, first);
    for (int word = 0; word < 6; word++) begin
      write(32'h0408, $urandom);
      write(32'h0404, $urandom);
    end
    check_read(32'h0400);
    write(32'h0400, first);
    for (int word = 0; word < 6; word++) begin
      check_read(32'h0404);
      check_read(32'h0408);
    end
    check_read(32'h0400);
  endtask

  // Every word of the stub RAM against the reference, which catches a word
  // stored at the wrong address even where reads would alias the same way
  task automatic compare_mcode();
    int wrong = 0;
    for (int word = 0; word < MCODE_DEPTH; word++) begin
      if (u_stubs.mcode[word] !== ref_mcode[word]) begin
        if (wrong == 0)
          $error(
              "memory-code word %0d holds %h, expected %h",
              word,
              u_stubs.mcode[word],
              ref_mcode[word]
          );
        wrong++;
      end
    end
    checks++;
    if (wrong != 0) begin
      errors++;
      $error("%0d memory-code words differ from the reference", wrong);
    end
  endtask

  task automatic test_code_windows();
    logic [31:0] data;
    // Across the top of the RAM, where the address wraps from 4,095 to 0, with
    // the RAM answering three cycles after the grant
    u_stubs.mc_latency = 3;
    write(32'h0400, 32'h0000_0FFE);
    for (int word = 0; word < 6; word++) begin
      write(32'h0408, $urandom);
      write(32'h0404, $urandom);
    end
    check_read(32'h0400);
    write(32'h0404, 32'h1, 4'b0001);
    write(32'h0408, 32'h1, 4'b0011);
    write(32'h0400, 32'h0000_0002, 4'b0001);
    check_read(32'h0400);
    write(32'h0400, 32'h0000_0FFE);
    for (int word = 0; word < 6; word++) begin
      check_read(32'h0404);
      check_read(32'h0408);
    end
    check_read(32'h0400);

    // Across the end of the 1,024-word RAM of release 1.0, which the address
    // must pass without wrapping, with the RAM answering after two cycles.
    // Words 0 to 3 keep what the first run wrote there.
    u_stubs.mc_latency = 2;
    mcode_words(32'h0000_03FE);
    write(32'h0400, 32'h0000_0000);
    for (int word = 0; word < 4; word++) begin
      check_read(32'h0404);
      check_read(32'h0408);
    end
    mcode_words(32'h0000_07FC);
    u_stubs.mc_latency = 3;
    mcode_words(32'h0000_0BFF);

    // The address field takes bits 11:8 from byte lane 1 and drops the rest
    write(32'h0400, 32'hFFFF_F5FF, 4'b0010);
    check_read(32'h0400);
    write(32'h0400, 32'hFFFF_FFFF);
    check_read(32'h0400);
    compare_mcode();

    write(32'h0410, 32'h0000_007F);
    for (int word = 0; word < 4; word++) begin
      write(32'h0418, $urandom);
      write(32'h0414, $urandom);
    end
    write(32'h0414, 32'h1, 4'b1000);
    write(32'h0410, 32'h0000_007F);
    for (int word = 0; word < 4; word++) begin
      check_read(32'h0414);
      check_read(32'h0418);
    end
    check_read(32'h0410);
  endtask

  task automatic test_loop_windows();
    for (int round = 0; round < 40; round++) begin
      int addr = 32'h0C00 + 4 * $urandom_range(127);
      if ($urandom_range(1)) write(addr, $urandom, 4'($urandom_range(1, 15)));
      else check_read(addr);
    end
    for (int round = 0; round < 6; round++) begin
      write(32'h0420, $urandom);
      check_read(32'h0424);
    end
    write(32'h0424, 32'h1);
  endtask

  task automatic test_unit_pulses();
    logic [1:0] resp;
    fork
      write(32'h011C, 32'h0000_0001);
      begin
        @(posedge host_epoch_arm);
        checks++;
      end
    join
    fork
      write(32'h0240, 32'h0000_1FF3);
      begin
        @(posedge host_cond_ctrl_wr[1]);
        checks++;
        @(negedge clk);
        if (host_cond_ctrl[63:32] !== 32'h0000_1FF3) begin
          errors++;
          $error("conditioning control of input 1 is %h", host_cond_ctrl[63:32]);
        end
      end
    join
    // Inputs 4 and 5 pulse their own slice, or in the four-input build answer
    // SLVERR with no pulse at all
    for (int unit = 4; unit < MAX_INPUTS; unit++) begin
      logic [31:0] value = 32'h0000_1A02 + 32'(unit << 4);
      int pulses_before = cond_write_count[unit];
      if (unit < NUM_INPUTS) begin
        fork
          write(32'h0200 + 32'h40 * unit, value);
          begin
            @(posedge host_cond_ctrl_wr[unit]);
            checks++;
            @(negedge clk);
            if (host_cond_ctrl[AXIL_DATA_W*unit+:AXIL_DATA_W] !== value) begin
              errors++;
              $error("conditioning control of input %0d is %h", unit,
                     host_cond_ctrl[AXIL_DATA_W*unit+:AXIL_DATA_W]);
            end
          end
        join
      end else begin
        write(32'h0200 + 32'h40 * unit, value);
        repeat (4) @(negedge clk);
      end
      checks++;
      if (cond_write_count[unit] - pulses_before != ((unit < NUM_INPUTS) ? 1 : 0)) begin
        errors++;
        $error("control write to input %0d gave %0d pulses", unit,
               cond_write_count[unit] - pulses_before);
      end
    end
    check_cond_outputs();
    write(32'h0530, 32'h0000_0001);
    write(32'h0520, 32'h0001_0000);
    write(32'h0524, 32'h0000_0100);
    write(32'h0528, 32'h0000_0040);
    check_read(32'h0520);
    fork
      write(32'h0530, 32'h0000_0003);
      begin
        @(posedge host_q_clear[1]);
        checks++;
      end
    join
    check_read(32'h0530);
    checks++;
    if (host_q_enable !== 3'b010 || host_q_read_idx[63:32] !== 32'h40) begin
      errors++;
      $error("queue outputs enable %b read index %h", host_q_enable, host_q_read_idx[63:32]);
    end
    write(32'h0530, 32'h0000_0000);
    write(32'h0520, 32'h0001_0008);
    check_read(32'h0520);
  endtask

  task automatic test_read_with_write();
    logic [ 1:0] write_resp;
    logic [ 1:0] read_resp;
    logic [31:0] data;
    logic [31:0] value;
    valid_delay_max = 0;
    for (int round = 0; round < 8; round++) begin
      value = $urandom;
      void'(predict(32'h000C, 1'b1, value, 4'hF));
      @(negedge clk);
      s_axil_araddr  = 16'h000C;
      s_axil_arvalid = 1'b1;
      fork
        raw_write(32'h000C, value, 4'hF, write_resp);
        begin
          do @(posedge clk); while (!s_axil_arready);
          @(negedge clk);
          s_axil_arvalid = 1'b0;
          while (!s_axil_rvalid) @(negedge clk);
          s_axil_rready = 1'b1;
          @(posedge clk);
          read_resp = s_axil_rresp;
          data = s_axil_rdata;
          @(negedge clk);
          s_axil_rready = 1'b0;
        end
      join
      checks++;
      if (write_resp !== OKAY || read_resp !== OKAY || data !== value) begin
        errors++;
        $error("read with a write: read %h (%b), written %h (%b)", data, read_resp, value,
               write_resp);
      end
    end
    valid_delay_max = 3;

    // Read address together with the write address, write data later
    for (int round = 0; round < 4; round++) begin
      value = $urandom;
      void'(predict(32'h000C, 1'b1, value, 4'hF));
      @(negedge clk);
      s_axil_araddr  = 16'h000C;
      s_axil_arvalid = 1'b1;
      s_axil_awaddr  = 16'h000C;
      s_axil_awvalid = 1'b1;
      @(posedge clk);
      @(negedge clk);
      s_axil_arvalid = 1'b0;
      s_axil_awvalid = 1'b0;
      repeat (2 + round) @(negedge clk);
      s_axil_wdata  = value;
      s_axil_wstrb  = 4'hF;
      s_axil_wvalid = 1'b1;
      @(posedge clk);
      @(negedge clk);
      s_axil_wvalid = 1'b0;
      s_axil_bready = 1'b1;
      s_axil_rready = 1'b1;
      while (!s_axil_rvalid) begin
        @(posedge clk);
        if (s_axil_bvalid) write_resp = s_axil_bresp;
        @(negedge clk);
      end
      @(posedge clk);
      read_resp = s_axil_rresp;
      data = s_axil_rdata;
      @(negedge clk);
      s_axil_bready = 1'b0;
      s_axil_rready = 1'b0;
      checks++;
      if (write_resp !== OKAY || read_resp !== OKAY || data !== value) begin
        errors++;
        $error("read behind a write without data: read %h (%b), written %h (%b)", data, read_resp,
               value, write_resp);
      end
    end
  endtask

  task automatic test_timeout();
    logic [1:0] resp;
    logic [31:0] data;
    longint start;
    u_stubs.dbg_mute = 1'b1;
    start = cycle;
    raw_read(32'h0424, resp, data);
    checks++;
    if (resp !== SLVERR || cycle - start > RESPONSE_BOUND) begin
      errors++;
      $error("silent unit: response %b after %0d cycles", resp, cycle - start);
    end
    u_stubs.dbg_mute = 1'b0;
    repeat (40) @(negedge clk);
  endtask

  // Channel of a command that the engine stub accepts as the next command
  function automatic int accepted_channel(int first, int op);
    for (int channel = first; channel < first + 5; channel++)
    if (!u_stubs.cmd_refusal(u_stubs.cmd_count, channel, op)) return channel;
    return first;
  endfunction

  // A context access that waits for the port behind a timed-out command, with
  // the port freed in each cycle around the access's own time-out. Whichever
  // way the access ends, a later read of the shadow must get its own answer.
  task automatic test_timeout_at_grant();
    localparam int CTX_TIMEOUT = 255;
    logic [1:0] resp;
    logic [31:0] data;
    for (int free_at = CTX_TIMEOUT - 3; free_at <= CTX_TIMEOUT + 2; free_at++) begin
      logic [31:0] value = $urandom | 32'd1;
      int read_channel = 9;
      int held_channel;
      int late_channel;
      bit late_issued = 1'b0;
      while (u_stubs.refuse_wr[read_channel]) read_channel++;
      write(32'h2000 + 32'h80 * read_channel, value);

      // A command held by the engine past its time-out keeps the port busy
      held_channel = accepted_channel(1, 2);
      fork
        raw_write(32'h0080, {21'd0, 3'd2, 2'd0, 6'(held_channel)}, 4'hF, resp);
        begin
          do @(posedge clk); while (!cmd_valid);
          @(negedge clk);
          u_stubs.cmd_wait = 1_000_000;
        end
      join
      checks++;
      if (resp !== SLVERR) begin
        errors++;
        $error("held command: response %b, time-out expected", resp);
      end

      // The next command waits for the port, which the held command frees
      // when it answers in the wait cycle free_at - 1
      late_channel = accepted_channel(17, 2);
      fork
        raw_write(32'h0080, {21'd0, 3'd2, 2'd0, 6'(late_channel)}, 4'hF, resp);
        begin
          do @(negedge clk);
          while (!(u_host.u_seq.seq_state_q == 2'd2 && u_host.u_seq.seq_wait_q == 8'(free_at - 2)));
          u_stubs.cmd_wait = 0;
          repeat (6) begin
            @(posedge clk);
            if (cmd_valid) begin
              late_issued = 1'b1;
              break;
            end
          end

          // Leave on a falling edge. The shadow read below raises its valid at
          // once, and one raised at a rising edge races the block's sampling of
          // it, so the handshake could be missed by the bench.
          @(negedge clk);

          // A command that reaches the engine answers after 40 cycles
          if (late_issued) u_stubs.cmd_wait = 40;
        end
      join

      $display("timeout at grant: port free in wait cycle %0d, command %s, response %b", free_at,
               late_issued ? "issued" : "not issued", resp);

      // The shadow reads back as written
      raw_read(32'h2000 + 32'h80 * read_channel, resp, data);
      checks++;
      if (resp !== OKAY || data !== value) begin
        errors++;
        $error("port free in wait cycle %0d: shadow read %h (%b), written %h", free_at, data, resp,
               value);
      end
      repeat (80) @(negedge clk);
      ref_cmd_index = u_stubs.cmd_count;
    end
  endtask

  task automatic test_random(int count);
    for (int round = 0; round < count; round++) begin
      int addr;
      case ($urandom_range(
          4
      ))
        0: addr = mapped[$urandom_range(mapped.size()-1)];
        1: addr = unmapped[$urandom_range(unmapped.size()-1)];
        2: addr = 32'h2000 + 4 * $urandom_range(2047);
        3: addr = 32'h0600 + 4 * $urandom_range(255);
        default: addr = 32'h0C00 + 4 * $urandom_range(127);
      endcase
      if (addr inside {32'h0100, 32'h0104, 32'h0108, 32'h010C}) continue;
      if ($urandom_range(1))
        write(addr, $urandom, ($urandom_range(3) == 0) ? 4'($urandom_range(15)) : 4'hF);
      else check_read(addr);
    end
  endtask

  // ---------------------------------------------------------------------
  // Unit register bus
  // ---------------------------------------------------------------------
  task automatic test_unit_bus();
    int requests_before[4];
    logic [1:0] resp;
    logic [31:0] data;
    longint start;
    // Every latency the bus allows, on every window, with the time of a read
    for (int latency = 1; latency <= UNIT_RSP_MAX; latency++) begin
      u_stubs.unit_latency = latency;
      for (int sel = 0; sel < 4; sel++) begin
        int addr = 32'h0600 + 32'h100 * sel + 4 * $urandom_range(55);
        outcome_t want;
        foreach (requests_before[i]) requests_before[i] = u_stubs.unit_req_count[i];
        write(addr, $urandom);
        want = predict(addr, 1'b0, 32'd0, 4'h0);
        @(negedge clk);
        start = cycle;
        raw_read(addr, resp, data);
        expect_outcome("unit read", addr, want, resp, data);
        checks++;
        if (cycle - start > 8 + latency + ready_delay_max) begin
          errors++;
          $error("unit read at latency %0d took %0d cycles", latency, cycle - start);
        end
        checks++;
        for (int other = 0; other < 4; other++) begin
          int requests = u_stubs.unit_req_count[other] - requests_before[other];
          if (requests != ((other == sel && UNIT_MASK[sel]) ? 2 : 0)) begin
            errors++;
            $error("window %0d: %0d unit requests after two accesses to window %0d", other,
                   requests, sel);
          end
        end
      end
    end

    // Error answers, partial writes and absent windows
    u_stubs.unit_latency = 3;
    for (int sel = 0; sel < 4; sel++) begin
      int base = 32'h0600 + 32'h100 * sel;
      requests_before[sel] = u_stubs.unit_req_count[sel];
      write(base + 32'hE0 + 4 * $urandom_range(7), $urandom);
      check_read(base + 32'hFC);
      if (sel == 1) check_read(base + 32'h44);
      write(base + 32'h10, $urandom, 4'b0011);
      write(base + 32'h14, $urandom, 4'b1000);
      check_read(base + 32'h10);
      check_read(base + 32'h14);
      checks++;
      if (u_stubs.unit_req_count[sel] - requests_before[sel] != (UNIT_MASK[sel] ? (sel == 1 ? 5 : 4) : 0)) begin
        errors++;
        $error("window %0d: partial writes or an absent unit reached the bus", sel);
      end
    end

    // The blanker and notch slices of inputs 4 and 5 (offsets 0x80 to 0xBF)
    // reach the unit like any other offset, and a four-input unit answers
    // them with an error
    for (int sel = 1; sel <= 2; sel++) begin
      for (int unit = 4; unit < MAX_INPUTS; unit++) begin
        int addr = 32'h0600 + 32'h100 * sel + 32'h20 * unit + 4 * $urandom_range(7);
        requests_before[sel] = u_stubs.unit_req_count[sel];
        write(addr, $urandom);
        check_read(addr);
        checks++;
        if (u_stubs.unit_req_count[sel] - requests_before[sel] != (UNIT_MASK[sel] ? 2 : 0)) begin
          errors++;
          $error("window %0d: %0d unit requests for two accesses to the slice of input %0d", sel,
                 u_stubs.unit_req_count[sel] - requests_before[sel], unit);
        end
      end
    end
    u_stubs.unit_latency = 1;
  endtask

  // ---------------------------------------------------------------------
  // Fairness between reads and writes
  // ---------------------------------------------------------------------
  typedef struct {
    int addr;
    logic [31:0] data;
    bit check_resp;
    logic [1:0] resp;
  } stream_item_t;

  longint stream_take_cycle  [$];
  longint stream_answer_cycle[$];

  // Writes with AW, W and bready held high from one write to the next
  task automatic write_stream(stream_item_t items[$]);
    stream_take_cycle.delete();
    stream_answer_cycle.delete();
    s_axil_bready = 1'b1;
    fork
      begin
        foreach (items[i]) begin
          s_axil_awaddr  = items[i].addr[15:0];
          s_axil_awvalid = 1'b1;
          do @(posedge clk); while (!s_axil_awready);
          stream_take_cycle.push_back(cycle);
          @(negedge clk);
        end
        s_axil_awvalid = 1'b0;
      end
      begin
        foreach (items[i]) begin
          s_axil_wdata  = items[i].data;
          s_axil_wstrb  = 4'hF;
          s_axil_wvalid = 1'b1;
          do @(posedge clk); while (!s_axil_wready);
          @(negedge clk);
        end
        s_axil_wvalid = 1'b0;
      end
      begin
        foreach (items[i]) begin
          do @(posedge clk); while (!s_axil_bvalid);
          stream_answer_cycle.push_back(cycle);
          checks++;
          if (items[i].check_resp && s_axil_bresp !== items[i].resp) begin
            errors++;
            $error("stream write %0d to %h answered %b, expected %b", i, items[i].addr,
                   s_axil_bresp, items[i].resp);
          end
        end
      end
    join
    @(negedge clk);
    s_axil_bready = 1'b0;
  endtask

  // Reads with AR and rready held high from one read to the next
  task automatic read_stream(stream_item_t items[$]);
    stream_take_cycle.delete();
    stream_answer_cycle.delete();
    s_axil_rready = 1'b1;
    fork
      begin
        foreach (items[i]) begin
          s_axil_araddr  = items[i].addr[15:0];
          s_axil_arvalid = 1'b1;
          do @(posedge clk); while (!s_axil_arready);
          stream_take_cycle.push_back(cycle);
          @(negedge clk);
        end
        s_axil_arvalid = 1'b0;
      end
      begin
        foreach (items[i]) begin
          do @(posedge clk); while (!s_axil_rvalid);
          stream_answer_cycle.push_back(cycle);
          checks++;
          if (items[i].check_resp && (s_axil_rresp !== items[i].resp ||
                                      (s_axil_rresp === OKAY && s_axil_rdata !== items[i].data))) begin
            errors++;
            $error("stream read %0d of %h gave %h (%b), expected %h (%b)", i, items[i].addr,
                   s_axil_rdata, s_axil_rresp, items[i].data, items[i].resp);
          end
        end
      end
    join
    @(negedge clk);
    s_axil_rready = 1'b0;
  endtask

  // One access of the other kind, offered after `after` stream answers
  task automatic offered_access(bit write, stream_item_t item, int after, output longint taken,
                                output longint answered);
    while (stream_answer_cycle.size() < after) @(negedge clk);
    repeat ($urandom_range(3)) @(negedge clk);
    if (write) begin
      s_axil_awaddr = item.addr[15:0];
      s_axil_wdata  = item.data;
      s_axil_wstrb  = 4'hF;
      wait (s_axil_awvalid == 1'b0 || s_axil_awready == 1'b0);
      @(negedge clk);
    end else begin
      s_axil_araddr  = item.addr[15:0];
      s_axil_arvalid = 1'b1;
      do @(posedge clk); while (!s_axil_arready);
      taken = cycle;
      @(negedge clk);
      s_axil_arvalid = 1'b0;
      while (!s_axil_rvalid) @(negedge clk);
      answered = cycle;
      @(posedge clk);
      checks++;
      if (s_axil_rresp !== item.resp || (item.resp === OKAY && s_axil_rdata !== item.data)) begin
        errors++;
        $error("read of %h offered into writes gave %h (%b), expected %h (%b)", item.addr,
               s_axil_rdata, s_axil_rresp, item.data, item.resp);
      end
    end
  endtask

  // A read offered into a stream of writes is served within the bound, and no
  // write taken after the read is answered before it
  task automatic read_into_writes(string what, stream_item_t writes[$], stream_item_t read_item,
                                  int after, int min_wait);
    longint taken;
    longint answered;
    int overtaken;
    s_axil_rready = 1'b1;
    fork
      write_stream(writes);
      offered_access(1'b0, read_item, after, taken, answered);
    join
    s_axil_rready = 1'b0;
    overtaken = 0;
    foreach (stream_answer_cycle[i]) begin
      if (stream_take_cycle[i] > taken && stream_answer_cycle[i] < answered) overtaken++;
    end
    checks++;
    if (answered - taken > FAIR_BOUND || answered - taken < min_wait || overtaken != 0) begin
      errors++;
      $error(
          "%s: read answered %0d cycles after its address (bound %0d, at least %0d), %0d later writes went first",
          what, answered - taken, FAIR_BOUND, min_wait, overtaken);
    end
    $display("fairness %s: read answered %0d cycles after its address", what, answered - taken);
  endtask

  task automatic test_fairness();
    stream_item_t writes[$];
    stream_item_t reads[$];
    stream_item_t item;
    longint write_taken;
    longint write_answered;
    int overtaken;
    int channel;
    logic [31:0] period;

    period = $urandom;
    write(32'h0118, period);
    valid_delay_max = 0;

    // Local writes
    writes.delete();
    for (int i = 0; i < 40; i++) begin
      item = '{32'h000C, $urandom, 1'b1, OKAY};
      void'(predict(item.addr, 1'b1, item.data, 4'hF));
      writes.push_back(item);
    end
    read_into_writes("scratch writes", writes, '{32'h0118, period, 1'b1, OKAY}, 5, 0);

    // Channel commands, up to 64 cycles each in the engines
    writes.delete();
    for (int i = 0; i < 24; i++) begin
      channel = $urandom_range(CH_LIMIT - 1);
      item = '{32'h0080, {21'd0, 3'($urandom_range(1, 4)), 2'd0, 6'(channel)}, 1'b1, OKAY};
      item.resp = predict(item.addr, 1'b1, item.data, 4'hF).resp;
      writes.push_back(item);
    end
    read_into_writes("channel commands", writes, '{32'h0118, period, 1'b1, OKAY}, 3, 0);

    // Unit window writes at the longest unit latency, and a unit read
    if (UNIT_MASK[0]) begin
      u_stubs.unit_latency = UNIT_RSP_MAX;
      writes.delete();
      for (int i = 0; i < 30; i++) begin
        item = '{32'h0600 + 4 * $urandom_range(40), $urandom, 1'b1, OKAY};
        void'(predict(item.addr, 1'b1, item.data, 4'hF));
        writes.push_back(item);
      end
      item = '{32'h0600 + 4 * 50, 32'd0, 1'b1, OKAY};
      item.data = predict(item.addr, 1'b0, 32'd0, 4'h0).data;
      read_into_writes("unit writes", writes, item, 4, 0);
      u_stubs.unit_latency = 1;
    end

    // The slowest accesses: memory-code writes that time out behind a stalled
    // RAM, and a debug read that times out. The read waits for one of them.
    u_stubs.ram_stall_pct = 100;
    u_stubs.dbg_mute = 1'b1;
    writes.delete();
    for (int i = 0; i < 4; i++) writes.push_back('{32'h0404, $urandom, 1'b1, SLVERR});
    read_into_writes("time-outs", writes, '{32'h0424, 32'd0, 1'b1, SLVERR}, 1, 256);
    u_stubs.ram_stall_pct = 50;
    u_stubs.dbg_mute = 1'b0;
    repeat (40) @(negedge clk);

    // A write offered into a stream of reads
    reads.delete();
    for (int i = 0; i < 40; i++) begin
      item = ($urandom_range(3) == 0) ?
          '{32'h0424, 32'd0, 1'b1, OKAY} : '{32'h0118, period, 1'b1, OKAY};
      item.data = predict(item.addr, 1'b0, 32'd0, 4'h0).data;
      reads.push_back(item);
    end
    item = '{32'h000C, $urandom, 1'b1, OKAY};
    void'(predict(item.addr, 1'b1, item.data, 4'hF));
    s_axil_bready = 1'b1;
    fork
      read_stream(reads);
      begin
        while (stream_answer_cycle.size() < 6) @(negedge clk);
        s_axil_awaddr  = item.addr[15:0];
        s_axil_awvalid = 1'b1;
        s_axil_wdata   = item.data;
        s_axil_wstrb   = 4'hF;
        s_axil_wvalid  = 1'b1;
        do @(posedge clk); while (!(s_axil_awready && s_axil_wready));
        write_taken = cycle;
        @(negedge clk);
        s_axil_awvalid = 1'b0;
        s_axil_wvalid  = 1'b0;
        while (!s_axil_bvalid) @(negedge clk);
        write_answered = cycle;
        checks++;
        if (s_axil_bresp !== OKAY) begin
          errors++;
          $error("write offered into reads answered %b", s_axil_bresp);
        end
      end
    join
    s_axil_bready = 1'b0;
    overtaken = 0;
    foreach (stream_answer_cycle[i]) begin
      if (stream_take_cycle[i] > write_taken && stream_answer_cycle[i] < write_answered)
        overtaken++;
    end
    checks++;
    if (write_answered - write_taken > FAIR_BOUND || overtaken != 0) begin
      errors++;
      $error("write offered into reads answered after %0d cycles, %0d later reads went first",
             write_answered - write_taken, overtaken);
    end
    $display("fairness read stream: write answered %0d cycles after its data",
             write_answered - write_taken);
    check_read(32'h000C);
    valid_delay_max = 3;
  endtask

  // ---------------------------------------------------------------------
  // Handoff loads
  // ---------------------------------------------------------------------
  logic [31:0] ho_words[64][24];

  // Random template words on a present input
  task automatic fill_words(int channel);
    int input_sel = $urandom_range(NUM_INPUTS - 1);
    for (int word = 0; word < 24; word++) ho_words[channel][word] = $urandom;
    ho_words[channel][CTX_CFG][CFG_INPUT_HI] = input_sel[2];
    ho_words[channel][CTX_CFG][CFG_INPUT_LSB+:2] = input_sel[1:0];
  endtask

  task automatic handoff(int channel, output logic [1:0] result, output int cycles);
    longint start;
    @(negedge clk);
    acq_ho_ch = 6'(channel);
    for (int word = 0; word < 24; word++) acq_ho_words[32*word+:32] = ho_words[channel][word];
    acq_ho_valid = 1'b1;
    start = cycle;
    do @(posedge clk); while (!host_ho_done);
    result = host_ho_result;
    cycles = int'(cycle - start);
    @(negedge clk);
    acq_ho_valid = 1'b0;
    acq_ho_words = {24{$urandom}};
  endtask

  // The port operations on one channel since a log position
  function automatic void channel_ops(int channel, int from, ref port_op_t ops[$]);
    ops.delete();
    for (int i = from; i < u_stubs.port_log.size(); i++) begin
      if (u_stubs.port_log[i].ch == channel) ops.push_back(u_stubs.port_log[i]);
    end
  endfunction

  task automatic expect_handoff(string what, int channel, logic [1:0] result, int cycles,
                                logic [1:0] want, int from, int bound = HO_LOAD_BOUND);
    port_op_t ops[$];
    int want_ops;
    channel_ops(channel, from, ops);
    checks++;
    if (result !== want || cycles > bound) begin
      errors++;
      $error("%s: handoff to %0d gave %0d after %0d cycles, expected %0d within %0d", what,
             channel, result, cycles, want, bound);
    end
    // Read of STATE, then the 24 shadow words in order, then START. Host reads
    // of the channel may come in between and are left out here.
    for (int i = ops.size() - 1; i > 0; i--) begin
      if (ops[i].kind == 1) ops.delete(i);
    end
    want_ops = (want == 2'd1) ? 1 : (channel >= CH_LIMIT) ? 0 : 26;
    checks++;
    if (ops.size() != want_ops) begin
      errors++;
      $error("%s: %0d port operations on channel %0d, expected %0d", what, ops.size(), channel,
             want_ops);
    end else if (want_ops != 0) begin
      if (ops[0].kind != 1 || ops[0].word != 28) begin
        errors++;
        $error("%s: the load did not begin with a read of STATE", what);
      end
      for (int word = 0; word < 24 && want_ops == 26; word++) begin
        if (ops[1+word].kind != 0 || ops[1+word].word != word ||
            ops[1+word].data !== ho_words[channel][word]) begin
          errors++;
          $error("%s: load step %0d wrote word %0d with %h", what, word, ops[1+word].word,
                 ops[1+word].data);
        end
      end
      if (want_ops == 26 && (ops[25].kind != 2 || ops[25].word != 1)) begin
        errors++;
        $error("%s: the load did not end with START", what);
      end
    end
    $display("handoff %s: result %0d after %0d cycles", what, result, cycles);
  endtask

  task automatic expect_command(string what, int channel, int op, logic [1:0] want);
    logic [1:0] resp;
    raw_write(32'h0080, {21'd0, 3'(op), 2'd0, 6'(channel)}, 4'hF, resp);
    if (want == SLVERR) begin
      ref_refused++;
      ref_int_status[11] = 1'b1;
    end
    checks++;
    if (resp !== want) begin
      errors++;
      $error("%s: command %0d to channel %0d answered %b, expected %b", what, op, channel, resp,
             want);
    end
  endtask

  task automatic set_cfg_input(int channel, int input_sel);
    logic [31:0] cfg = 32'h0000_0024;
    logic [ 1:0] resp;
    cfg[CFG_INPUT_HI] = input_sel[2];
    cfg[CFG_INPUT_LSB+:2] = input_sel[1:0];
    raw_write(32'h2000 + 32'h80 * channel + 4 * CTX_CFG, cfg, 4'hF, resp);
    checks++;
    if (resp !== OKAY) begin
      errors++;
      $error("shadow CFG of channel %0d on input %0d answered %b", channel, input_sel, resp);
    end
  endtask

  // With the engine stubs' state model on
  task automatic test_absent_input_commands(int channel);
    int absent = (NUM_INPUTS < MAX_INPUTS) ? NUM_INPUTS : MAX_INPUTS;
    set_cfg_input(channel, absent);
    expect_command("START on an absent input", channel, 1, SLVERR);
    set_cfg_input(channel, 7);
    expect_command("START on input 7", channel, 1, SLVERR);
    checks++;
    if (u_stubs.ch_state[channel] != 0) begin
      errors++;
      $error("refused START left channel %0d in state %0d", channel, u_stubs.ch_state[channel]);
    end
    set_cfg_input(channel, NUM_INPUTS - 1);
    expect_command("START on the highest input", channel, 1, OKAY);

    // Active channel: COMMIT and RESTART on an absent input leave nothing pending
    u_stubs.ch_state[channel] = 2;
    set_cfg_input(channel, absent);
    expect_command("COMMIT on an absent input", channel, 3, SLVERR);
    expect_command("RESTART on an absent input", channel, 4, SLVERR);
    checks++;
    if (u_stubs.ch_state[channel] != 2 || u_stubs.ch_commit[channel] || u_stubs.ch_restart[channel])
    begin
      errors++;
      $error("refused COMMIT or RESTART changed channel %0d", channel);
    end
    set_cfg_input(channel, NUM_INPUTS - 1);
    expect_command("COMMIT on the highest input", channel, 3, OKAY);
    expect_command("STOP", channel, 2, OKAY);
    check_read(32'h0038);
    check_read(32'h0020);
    write(32'h0020, 32'hFFFF_FFFF);
  endtask

  task automatic test_handoff();
    logic [1:0] result;
    logic [1:0] resp;
    logic [31:0] data;
    int cycles;
    int from;
    int refused_before;
    int busy_ch;
    int other;
    longint ho_done_cycle;
    longint command_start;
    longint command_answer;

    u_stubs.state_model = 1'b1;
    for (int ch = 0; ch < 64; ch++) fill_words(ch);

    // Idle, armed and active targets
    from = u_stubs.port_log.size();
    handoff(3, result, cycles);
    expect_handoff("idle target", 3, result, cycles, 2'd0, from, HO_QUIET_BOUND);
    checks++;
    if (u_stubs.ch_state[3] != 1 || u_stubs.shadow[3] != ho_words[3]) begin
      errors++;
      $error("idle target: channel 3 not armed with the handed words");
    end
    from = u_stubs.port_log.size();
    handoff(3, result, cycles);
    expect_handoff("armed target", 3, result, cycles, 2'd1, from);
    u_stubs.ch_state[5] = 2;
    from = u_stubs.port_log.size();
    handoff(5, result, cycles);
    expect_handoff("active target", 5, result, cycles, 2'd1, from);
    checks++;
    if (u_stubs.shadow[5] == ho_words[5]) begin
      errors++;
      $error("busy target: shadow of channel 5 written");
    end

    // A start that the engine refuses, as inside the lead
    u_stubs.refuse_start[7] = 1'b1;
    from = u_stubs.port_log.size();
    handoff(7, result, cycles);
    expect_handoff("start refused", 7, result, cycles, 2'd2, from, HO_QUIET_BOUND);
    u_stubs.refuse_start[7] = 1'b0;

    // Templates whose CFG names an absent input: the engine refuses the START.
    // The highest present input loads.
    for (int input_sel = NUM_INPUTS - 1; input_sel < 8; input_sel++) begin
      int channel = 12 + input_sel;
      ho_words[channel][CTX_CFG][CFG_INPUT_HI] = input_sel[2];
      ho_words[channel][CTX_CFG][CFG_INPUT_LSB+:2] = input_sel[1:0];
      from = u_stubs.port_log.size();
      handoff(channel, result, cycles);
      expect_handoff($sformatf("template on input %0d", input_sel), channel, result, cycles,
                     (input_sel < NUM_INPUTS) ? 2'd0 : 2'd2, from, HO_QUIET_BOUND);
      checks++;
      if (u_stubs.ch_state[channel] != ((input_sel < NUM_INPUTS) ? 1 : 0)) begin
        errors++;
        $error("template on input %0d: channel %0d in state %0d", input_sel, channel,
               u_stubs.ch_state[channel]);
      end
    end

    // Commands on a shadow CFG that names an absent input are refused and
    // counted, and change nothing
    test_absent_input_commands(20);

    // A channel that the build does not have
    if (CH_LIMIT < 64) begin
      from = u_stubs.port_log.size();
      handoff(CH_LIMIT, result, cycles);
      expect_handoff("absent channel", CH_LIMIT, result, cycles, 2'd2, from);
    end

    // Host shadow write, command and STATE read on the loading channel
    busy_ch = 8;
    from = u_stubs.port_log.size();
    refused_before = ref_refused;
    fork
      begin
        handoff(busy_ch, result, cycles);
      end
      begin
        while (u_stubs.port_log.size() == from) @(negedge clk);
        raw_write(32'h2000 + 32'h80 * busy_ch + 4 * 5, 32'h1234_5678, 4'hF, resp);
        checks++;
        if (resp !== SLVERR) begin
          errors++;
          $error("shadow write during a load answered %b", resp);
        end
        raw_write(32'h0080, {21'd0, 3'd2, 2'd0, 6'(busy_ch)}, 4'hF, resp);
        checks++;
        if (resp !== SLVERR) begin
          errors++;
          $error("command during a load answered %b", resp);
        end
        ref_refused++;
        ref_int_status[11] = 1'b1;
        raw_read(32'h2000 + 32'h80 * busy_ch + 4 * 28, resp, data);
        checks++;
        if (resp !== OKAY || data[4] !== 1'b1 || host_ho_done) begin
          errors++;
          $error("STATE during a load read %h (%b)", data, resp);
        end
      end
    join
    expect_handoff("host accesses to the loading channel", busy_ch, result, cycles, 2'd0, from);
    raw_read(32'h2000 + 32'h80 * busy_ch + 4 * 28, resp, data);
    checks++;
    if (resp !== OKAY || data[4] !== 1'b0 || data[1:0] !== 2'd1) begin
      errors++;
      $error("STATE after a load read %h (%b)", data, resp);
    end
    check_read(32'h0038);
    check_read(32'h0020);

    // Host traffic to another channel keeps going during a load, except a
    // command, which waits for the load to end
    busy_ch = 9;
    other   = 10;
    set_cfg_input(other, $urandom_range(NUM_INPUTS - 1));
    from = u_stubs.port_log.size();
    fork
      begin
        handoff(busy_ch, result, cycles);
        ho_done_cycle = cycle - 1;
      end
      begin
        while (u_stubs.port_log.size() == from) @(negedge clk);
        command_start = cycle;
        raw_write(32'h0080, {21'd0, 3'd1, 2'd0, 6'(other)}, 4'hF, resp);
        command_answer = last_bvalid_cycle;
      end
    join
    checks++;
    if (resp !== OKAY || command_answer - command_start > FAIR_BOUND ||
        command_answer <= ho_done_cycle) begin
      errors++;
      $error("command to channel %0d during a load: %b in cycle %0d, load decided in cycle %0d",
             other, resp, command_answer, ho_done_cycle);
    end
    expect_handoff("host command to another channel", busy_ch, result, cycles, 2'd0, from);
    checks++;
    if (u_stubs.ch_state[other] != 1) begin
      errors++;
      $error("command to channel %0d during a load did not start it", other);
    end
    busy_ch = 11;
    from = u_stubs.port_log.size();
    fork
      begin
        handoff(busy_ch, result, cycles);
      end
      begin
        longint start;
        while (u_stubs.port_log.size() == from) @(negedge clk);
        for (int word = 0; word < 6; word++) begin
          start = cycle;
          raw_write(32'h2000 + 32'h80 * other + 4 * word, 32'hA000_0000 + word, 4'hF, resp);
          checks++;
          if (resp !== OKAY || cycle - start > FAIR_BOUND) begin
            errors++;
            $error("shadow write to channel %0d during a load: %b after %0d cycles", other, resp,
                   cycle - start);
          end
          raw_read(32'h2000 + 32'h80 * other + 4 * word, resp, data);
          checks++;
          if (resp !== OKAY || data !== 32'hA000_0000 + word) begin
            errors++;
            $error("shadow read of channel %0d during a load: %h (%b)", other, data, resp);
          end
        end
        raw_read(32'h2000 + 32'h80 * other + 4 * 28, resp, data);
        checks++;
        if (resp !== OKAY || data[4] !== 1'b0) begin
          errors++;
          $error("STATE of another channel during a load read %h (%b)", data, resp);
        end
        check_read(32'h0118);
      end
    join
    expect_handoff("host traffic to another channel", busy_ch, result, cycles, 2'd0, from);
    checks++;
    if (u_stubs.ch_state[other] != 1) begin
      errors++;
      $error("command to channel %0d during a load did not start it", other);
    end

    // Back to the plain engine stubs
    u_stubs.state_model = 1'b0;
    for (int ch = 0; ch < 64; ch++) begin
      ref_shadow[ch] = u_stubs.shadow[ch];
      u_stubs.ch_state[ch] = 0;
    end
    ref_cmd_index = u_stubs.cmd_count;
  endtask

  // A START of the target channel written around the cycle in which the host
  // takes a handoff load and around the load's end. Either the command reaches
  // the engine first and the load finds the channel busy, or the command is
  // refused (during the load, or by the engine after it) and the load starts
  // the channel. Nothing else is allowed.
  longint ho_take_cycle;
  longint cmd_request_cycle;

  always @(posedge clk) begin
    if (u_host.u_ctx.ctx_ho_take) ho_take_cycle <= cycle;
    if (u_host.u_seq.seq_ctx_req && u_host.u_seq.seq_state_q == 2'd1) cmd_request_cycle <= cycle;
  end

  task automatic test_handoff_edges();
    localparam int TARGET = 12;
    logic [1:0] result;
    logic [1:0] resp;
    int cycles;
    u_stubs.state_model = 1'b1;
    u_stubs.cmd_latency_max = 4;
    for (int delay = 0; delay < 160; delay += (delay < 16 || delay > 80) ? 1 : 8) begin
      u_stubs.ch_state[TARGET] = 0;
      u_stubs.ch_commit[TARGET] = 1'b0;
      u_stubs.ch_restart[TARGET] = 1'b0;
      u_stubs.refuse_start[TARGET] = 1'b0;
      fill_words(TARGET);
      fork
        begin
          repeat (8) @(negedge clk);
          handoff(TARGET, result, cycles);
        end
        begin
          repeat (delay) @(negedge clk);
          raw_write(32'h0080, {21'd0, 3'd1, 2'd0, 6'(TARGET)}, 4'hF, resp);
        end
      join
      if (resp === SLVERR) begin
        ref_refused++;
        ref_int_status[11] = 1'b1;
      end
      checks++;
      if (!((resp === OKAY && result === 2'd1) || (resp === SLVERR && result === 2'd0)) ||
          u_stubs.ch_state[TARGET] != 1) begin
        errors++;
        $error("START %0d cycles from the load's take: answered %b, load result %0d, state %0d",
               cmd_request_cycle - ho_take_cycle, resp, result, u_stubs.ch_state[TARGET]);
      end
      $display("handoff edge: START requested %0d cycles from the take, load done after %0d, answered %b, result %0d",
               cmd_request_cycle - ho_take_cycle, cycles, resp, result);
      repeat (10) @(negedge clk);
    end
    check_read(32'h0038);
    check_read(32'h0020);
    u_stubs.cmd_latency_max = 64;
    u_stubs.state_model = 1'b0;
    for (int ch = 0; ch < 64; ch++) begin
      ref_shadow[ch] = u_stubs.shadow[ch];
      u_stubs.ch_state[ch] = 0;
    end
    ref_cmd_index = u_stubs.cmd_count;
  endtask

  task automatic test_reset_in_traffic();
    logic [1:0] resp;
    logic [31:0] data;
    bit taken;
    write(32'h000C, 32'h5555_AAAA);
    @(negedge clk);
    s_axil_awaddr  = 16'h000C;
    s_axil_awvalid = 1'b1;
    s_axil_wdata   = 32'h1111_2222;
    s_axil_wstrb   = 4'hF;
    @(negedge clk);
    s_axil_awvalid = 1'b0;
    rst_n = 1'b0;
    repeat (3) begin
      @(negedge clk);
      s_axil_awvalid = 1'b1;
      s_axil_wvalid  = 1'b1;
      s_axil_arvalid = 1'b1;
      s_axil_araddr  = 16'h0000;
      checks++;
      if (s_axil_awready || s_axil_wready || s_axil_arready || s_axil_bvalid || s_axil_rvalid) begin
        errors++;
        $error("slave handshakes in reset");
      end
    end
    s_axil_awvalid = 1'b0;
    s_axil_wvalid  = 1'b0;
    reset_reference();
    ref_cmd_index = u_stubs.cmd_count;

    // A read in the first cycle after the reset
    rst_n = 1'b1;
    @(posedge clk);
    taken = s_axil_arready;
    @(negedge clk);
    s_axil_arvalid = 1'b0;
    checks++;
    if (!taken) begin
      errors++;
      $error("read not accepted in the first cycle after reset");
    end
    while (!s_axil_rvalid) @(negedge clk);
    s_axil_rready = 1'b1;
    @(posedge clk);
    resp = s_axil_rresp;
    data = s_axil_rdata;
    @(negedge clk);
    s_axil_rready = 1'b0;
    checks++;
    if (resp !== OKAY || data !== 32'h4A4E_4447) begin
      errors++;
      $error("first read after reset: %h (%b)", data, resp);
    end
    check_read(32'h000C);
    check_read(32'h0020);
    check_read(32'h0038);
  endtask

  // Fallback counts across a reset: a pulse held through the reset is lost,
  // a read in the first cycle after it finds the count cleared, and a pulse in
  // that first cycle counts
  task automatic test_reset_dd_fallback();
    logic [1:0] resp;
    logic [31:0] data;
    bit taken;
    pulse_events(23'h40_0000, 6'd37, 6'd29);
    check_read(32'h004C);

    @(negedge clk);
    rst_n = 1'b0;
    loop_dd_fallback = 1'b1;
    loop_dd_fallback_ch = 6'd33;
    s_axil_araddr = 16'h004C;
    s_axil_arvalid = 1'b1;
    repeat (3) @(negedge clk);
    loop_dd_fallback = 1'b0;
    reset_reference();
    ref_cmd_index = u_stubs.cmd_count;
    rst_n = 1'b1;
    @(posedge clk);
    taken = s_axil_arready;
    @(negedge clk);
    s_axil_arvalid = 1'b0;
    checks++;
    if (!taken) begin
      errors++;
      $error("DD_FALLBACK_COUNT read not accepted in the first cycle after reset");
    end
    while (!s_axil_rvalid) @(negedge clk);
    s_axil_rready = 1'b1;
    @(posedge clk);
    resp = s_axil_rresp;
    data = s_axil_rdata;
    @(negedge clk);
    s_axil_rready = 1'b0;
    checks++;
    if (resp !== OKAY || data !== 32'd0) begin
      errors++;
      $error("DD_FALLBACK_COUNT in the first cycle after reset: %h (%b)", data, resp);
    end
    check_read(32'h0050);
    check_read(32'h0020);

    @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    reset_reference();
    ref_cmd_index = u_stubs.cmd_count;
    rst_n = 1'b1;
    loop_dd_fallback = 1'b1;
    loop_dd_fallback_ch = 6'd45;
    @(negedge clk);
    loop_dd_fallback = 1'b0;
    ref_dd_fallback = 1;
    ref_dd_ch = 6'd45;
    ref_int_status[22] = 1'b1;
    repeat (3) @(negedge clk);
    check_read(32'h004C);
    check_read(32'h0050);
    check_read(32'h0020);
    write(32'h0024, 32'h0040_0000);
    check_irq();
    expect_event_line("fallback in the first cycle after reset", 1'b1);
    write(32'h0020, 32'hFFFF_FFFF);
    write(32'h0024, 32'h0000_0000);
  endtask

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) $display("seed %0d", seed);
    if (NUM_INPUTS != 4 && NUM_INPUTS != 6)
      $fatal(1, "NUM_INPUTS %0d, 4 or 6 expected", NUM_INPUTS);
    for (int ch = 0; ch < 64; ch++)
    for (int word = 0; word < 24; word++) begin
      ref_shadow[ch][word] = 32'd0;
      u_stubs.shadow[ch][word] = 32'd0;
    end
    for (int word = 0; word < MCODE_DEPTH; word++) begin
      ref_mcode[word] = 64'd0;
      u_stubs.mcode[word] = 64'd0;
    end
    for (int word = 0; word < 128; word++) begin
      ref_scode[word] = 64'd0;
      u_stubs.scode[word] = 64'd0;
      ref_prof[word] = 32'hC0DE_0000 + word;
    end
    reset_reference();
    ref_cmd_index = 0;
    list_addresses();
    repeat (4) @(negedge clk);
    ref_unit = u_stubs.unit_regs;
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    test_reset_values();
    test_read_write();
    check_cond_outputs();
    test_read_only_and_unmapped();
    check_cond_outputs();
    test_interrupts();
    test_input_events();
    test_counters_saturate();
    test_dd_fallback();
    test_latches();
    test_commands();
    test_channels();
    test_code_windows();
    test_loop_windows();
    test_unit_pulses();
    test_read_with_write();
    test_timeout();
    test_timeout_at_grant();
    test_unit_bus();
    test_fairness();
    test_handoff();
    test_handoff_edges();
    test_random(600);
    test_reset_in_traffic();
    check_cond_outputs();
    test_reset_dd_fallback();
    test_random(200);
    compare_mcode();

    $display("host bench: %0d checks, %0d errors, NUM_ENGINES %0d, NUM_INPUTS %0d", checks, errors,
             NUM_ENGINES, NUM_INPUTS);
    if (errors == 0 && checks > 1000) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED: %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
