// Unchanged measurement sets against the mutant whose skid word has no reset
module M008 (
    input logic         clk,
    input logic         rst_in_n,
    input logic         tb_epoch_tick,
    input logic [ 63:0] tb_sample_count,
    input logic [ 63:0] tb_cycle_count,
    input logic [ 63:0] tb_tmark_cycle,
    input logic [ 31:0] tb_tmark_count,
    input logic [ 11:0] cond_strobe_phase,
    input logic [249:0] cap_rd_data,
    input logic         meas_ready
);

  // Reset in the first cycle, and again whenever the input asks
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  wire         rst_n = started && rst_in_n;

  logic        ref_cap_rd_valid;
  logic [ 5:0] ref_cap_rd_ch;
  logic        ref_meas_valid;
  logic [63:0] ref_meas_data;
  logic        ref_meas_last;
  logic        ref_meas_drop;

  logic        mut_cap_rd_valid;
  logic [ 5:0] mut_cap_rd_ch;
  logic        mut_meas_valid;
  logic [63:0] mut_meas_data;
  logic        mut_meas_last;
  logic        mut_meas_drop;

  jnd_meas u_ref (
      .clk              (clk),
      .rst_n            (rst_n),
      .tb_epoch_tick    (tb_epoch_tick),
      .tb_sample_count  (tb_sample_count),
      .tb_cycle_count   (tb_cycle_count),
      .tb_tmark_cycle   (tb_tmark_cycle),
      .tb_tmark_count   (tb_tmark_count),
      .cond_strobe_phase(cond_strobe_phase),
      .cap_rd_valid     (ref_cap_rd_valid),
      .cap_rd_ch        (ref_cap_rd_ch),
      .cap_rd_data      (cap_rd_data),
      .meas_valid       (ref_meas_valid),
      .meas_data        (ref_meas_data),
      .meas_last        (ref_meas_last),
      .meas_ready       (meas_ready),
      .meas_drop        (ref_meas_drop)
  );

  jnd_meas_mutant u_mut (
      .clk              (clk),
      .rst_n            (rst_n),
      .tb_epoch_tick    (tb_epoch_tick),
      .tb_sample_count  (tb_sample_count),
      .tb_cycle_count   (tb_cycle_count),
      .tb_tmark_cycle   (tb_tmark_cycle),
      .tb_tmark_count   (tb_tmark_count),
      .cond_strobe_phase(cond_strobe_phase),
      .cap_rd_valid     (mut_cap_rd_valid),
      .cap_rd_ch        (mut_cap_rd_ch),
      .cap_rd_data      (cap_rd_data),
      .meas_valid       (mut_meas_valid),
      .meas_data        (mut_meas_data),
      .meas_last        (mut_meas_last),
      .meas_ready       (meas_ready),
      .meas_drop        (mut_meas_drop)
  );

  // Record buffer: both copies read the same free word, so their ports must agree
  always_comb begin
    assume (u_ref.u_buffer.ram_rd_data == u_mut.u_buffer.ram_rd_data);
    if (started) begin
      assert (u_ref.u_buffer.ram_wr_en == u_mut.u_buffer.ram_wr_en);
      assert (u_ref.u_buffer.ram_rd_en == u_mut.u_buffer.ram_rd_en);
      if (u_ref.u_buffer.ram_wr_en) begin
        assert (u_ref.u_buffer.ram_wr_addr == u_mut.u_buffer.ram_wr_addr);
        assert (u_ref.u_buffer.ram_wr_data == u_mut.u_buffer.ram_wr_data);
      end
      if (u_ref.u_buffer.ram_rd_en) begin
        assert (u_ref.u_buffer.ram_rd_addr == u_mut.u_buffer.ram_rd_addr);
      end
    end
  end

  // Outputs
  always_comb begin
    if (started) begin
      assert (ref_cap_rd_valid == mut_cap_rd_valid);
      assert (ref_cap_rd_ch == mut_cap_rd_ch);
      assert (ref_meas_valid == mut_meas_valid);
      assert (ref_meas_data == mut_meas_data);
      assert (ref_meas_last == mut_meas_last);
      assert (ref_meas_drop == mut_meas_drop);
    end
  end

  // Register pairs, all but the skid word
  always_comb begin
    if (started) begin
      assert (u_ref.busy_q == u_mut.busy_q);
      assert (u_ref.drop_q == u_mut.drop_q);
      assert (u_ref.sequence_q == u_mut.sequence_q);
      assert (u_ref.header_q[0] == u_mut.header_q[0]);
      assert (u_ref.header_q[1] == u_mut.header_q[1]);
      assert (u_ref.header_q[2] == u_mut.header_q[2]);
      assert (u_ref.header_q[3] == u_mut.header_q[3]);
      assert (u_ref.wait_q == u_mut.wait_q);
      assert (u_ref.gather_q == u_mut.gather_q);
      assert (u_ref.request_q == u_mut.request_q);
      assert (u_ref.response_valid_q[0] == u_mut.response_valid_q[0]);
      assert (u_ref.response_valid_q[1] == u_mut.response_valid_q[1]);
      assert (u_ref.response_ch_q[0] == u_mut.response_ch_q[0]);
      assert (u_ref.response_ch_q[1] == u_mut.response_ch_q[1]);
      assert (u_ref.written_q == u_mut.written_q);
      assert (u_ref.word_q == u_mut.word_q);
      assert (u_ref.shown_entry_q == u_mut.shown_entry_q);
      assert (u_ref.shown_valid_q == u_mut.shown_valid_q);
      assert (u_ref.out_valid_q == u_mut.out_valid_q);
      assert (u_ref.out_data_q == u_mut.out_data_q);
      assert (u_ref.out_last_q == u_mut.out_last_q);
      assert (u_ref.skid_valid_q == u_mut.skid_valid_q);
      assert (u_ref.skid_last_q == u_mut.skid_last_q);
    end
  end

  // The skid word is read only while the skid is valid, and every load sets both
  always_comb begin
    if (started && u_ref.skid_valid_q) begin
      assert (u_ref.skid_data_q == u_mut.skid_data_q);
    end
  end

endmodule

// Cut-out: the record buffer, read data left free
module jnd_ram_1r1w #(
    parameter integer WIDTH = 32,
    parameter integer DEPTH = 256
) (
    input  logic                     clk,
    input  logic                     ram_rd_en,
    input  logic [$clog2(DEPTH)-1:0] ram_rd_addr,
    output logic [        WIDTH-1:0] ram_rd_data,
    input  logic                     ram_wr_en,
    input  logic [$clog2(DEPTH)-1:0] ram_wr_addr,
    input  logic [        WIDTH-1:0] ram_wr_data
);
endmodule
