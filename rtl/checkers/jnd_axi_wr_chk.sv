// AXI4 write-master protocol checker, bound on jnd_dma
module jnd_axi_wr_chk #(
    parameter int MAX_OUTSTANDING = 8,
    parameter int MEAS_REC_WORDS  = 260
) (
    input logic        clk,
    input logic        rst_n,
    input logic [ 3:0] m_axi_awid,
    input logic [31:0] m_axi_awaddr,
    input logic [ 7:0] m_axi_awlen,
    input logic [ 2:0] m_axi_awsize,
    input logic [ 1:0] m_axi_awburst,
    input logic [ 3:0] m_axi_awcache,
    input logic [ 2:0] m_axi_awprot,
    input logic        m_axi_awvalid,
    input logic        m_axi_awready,
    input logic [63:0] m_axi_wdata,
    input logic [ 7:0] m_axi_wstrb,
    input logic        m_axi_wlast,
    input logic        m_axi_wvalid,
    input logic        m_axi_wready,
    input logic        m_axi_bvalid,
    input logic        m_axi_bready,
    input logic        meas_valid,
    input logic        meas_ready,
    input logic [63:0] meas_data,
    input logic        meas_last,
    input logic [ 2:0] beat_level,
    input logic        beat_push,
    input logic        beat_pop,
    input logic [ 7:0] oq_count,
    input logic        grant,
    input logic        b_accept
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Reset holds both valids low
  always @(posedge clk) begin
    if (!rst_n) begin
      a_aw_quiet_in_reset :
      assert (m_axi_awvalid === 1'b0)
      else $error("jnd_axi_wr_chk %m: awvalid high in reset");
      a_w_quiet_in_reset :
      assert (m_axi_wvalid === 1'b0)
      else $error("jnd_axi_wr_chk %m: wvalid high in reset");
      a_meas_quiet_in_reset :
      assert (meas_ready === 1'b0)
      else $error("jnd_axi_wr_chk %m: meas_ready high in reset");
    end
  end

  // Handshakes hold until accepted
  a_aw_stable :
  assert property (m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awlen
  ))
  else $error("jnd_axi_wr_chk %m: address changed or dropped before awready");

  a_w_stable :
  assert property (m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wlast
  ))
  else $error("jnd_axi_wr_chk %m: write data changed or dropped before wready");

  a_valids_known :
  assert property (!$isunknown({m_axi_awvalid, m_axi_wvalid, m_axi_bready}))
  else $error("jnd_axi_wr_chk %m: unknown handshake signal");

  // Burst shape
  a_aw_fields :
  assert property (m_axi_awvalid |-> m_axi_awid == 4'd0 && m_axi_awsize == 3'd3 &&
      m_axi_awburst == 2'b01 && m_axi_awcache == 4'b0011 && m_axi_awprot == 3'b000)
  else $error("jnd_axi_wr_chk %m: fixed address fields wrong");

  a_aw_len :
  assert property (m_axi_awvalid |-> m_axi_awlen <= 8'd15)
  else $error("jnd_axi_wr_chk %m: awlen %0d over 16 beats", m_axi_awlen);

  a_aw_aligned :
  assert property (m_axi_awvalid |-> m_axi_awaddr[2:0] == 3'd0)
  else $error("jnd_axi_wr_chk %m: awaddr %h not 8-byte aligned", m_axi_awaddr);

  a_aw_4k :
  assert property (m_axi_awvalid |-> ({1'b0, m_axi_awaddr[11:0]} + ({5'd0, m_axi_awlen} + 13'd1) * 13'd8) <= 13'd4096)
  else
    $error(
        "jnd_axi_wr_chk %m: burst at %h of %0d beats crosses 4 KB", m_axi_awaddr, m_axi_awlen + 1
    );

  a_wstrb :
  assert property (m_axi_wvalid |-> m_axi_wstrb == 8'hFF)
  else $error("jnd_axi_wr_chk %m: wstrb %h not all ones", m_axi_wstrb);

  // wlast on the awlen-th beat. Data may lead its address, so the lengths of
  // both sides are queued and compared in order.
  int aw_lens[$];
  int w_lens[$];
  int w_beat;
  int aw_count;
  int w_bursts;
  int b_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_lens.delete();
      w_lens.delete();
      w_beat   <= 0;
      aw_count <= 0;
      w_bursts <= 0;
      b_count  <= 0;
    end else begin
      if (m_axi_awvalid && m_axi_awready) begin
        aw_lens.push_back(int'(m_axi_awlen) + 1);
        aw_count <= aw_count + 1;
      end
      if (m_axi_wvalid && m_axi_wready) begin
        if (m_axi_wlast) begin
          w_lens.push_back(w_beat + 1);
          w_beat   <= 0;
          w_bursts <= w_bursts + 1;
        end else begin
          w_beat <= w_beat + 1;
          a_w_not_too_long :
          assert (w_beat + 1 < 16)
          else $error("jnd_axi_wr_chk %m: W burst runs past 16 beats without wlast");
        end
      end
      if (m_axi_bvalid && m_axi_bready) begin
        b_count <= b_count + 1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      while (aw_lens.size() > 0 && w_lens.size() > 0) begin
        a_wlast_position :
        assert (aw_lens[0] == w_lens[0])
        else
          $error(
              "jnd_axi_wr_chk %m: burst of %0d beats ended with wlast after %0d",
              aw_lens[0],
              w_lens[0]
          );
        void'(aw_lens.pop_front());
        void'(w_lens.pop_front());
      end
    end
  end

  // Outstanding bursts
  a_outstanding :
  assert property ((aw_count > w_bursts ? aw_count : w_bursts) - b_count <= MAX_OUTSTANDING)
  else $error("jnd_axi_wr_chk %m: more than %0d bursts outstanding", MAX_OUTSTANDING);

  a_b_expected :
  assert property (m_axi_bvalid && m_axi_bready |-> b_count < aw_count && b_count < w_bursts)
  else $error("jnd_axi_wr_chk %m: B response with no complete burst outstanding");

  // Measurement stream into the DMA
  int meas_words;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meas_words <= 0;
    end else if (meas_valid && meas_ready) begin
      meas_words <= meas_last ? 0 : meas_words + 1;
      a_meas_last_position :
      assert (meas_last == (meas_words == MEAS_REC_WORDS - 1))
      else
        $error(
            "jnd_axi_wr_chk %m: meas_last on word %0d of a %0d-word set", meas_words, MEAS_REC_WORDS
        );
    end
  end

  a_meas_stable :
  assert property (meas_valid && !meas_ready |=> meas_valid && $stable(
      meas_data
  ) && $stable(
      meas_last
  ))
  else $error("jnd_axi_wr_chk %m: measurement word changed or dropped before meas_ready");

  // Beat FIFO and outstanding-burst FIFO inside the DMA
  a_beat_level :
  assert property (beat_level <= 3'd4)
  else $error("jnd_axi_wr_chk %m: beat FIFO holds %0d of 4", beat_level);

  a_beat_no_overflow :
  assert property (beat_level == 3'd4 && beat_push |-> beat_pop)
  else $error("jnd_axi_wr_chk %m: beat pushed into a full FIFO");

  a_oq_bound :
  assert property (int'(oq_count) <= MAX_OUTSTANDING)
  else $error("jnd_axi_wr_chk %m: %0d bursts tracked, more than %0d", oq_count, MAX_OUTSTANDING);

  a_oq_no_overflow :
  assert property (int'(oq_count) == MAX_OUTSTANDING && grant |-> b_accept)
  else $error("jnd_axi_wr_chk %m: burst issued with the outstanding FIFO full");

  a_oq_no_underflow :
  assert property (b_accept |-> oq_count != 0)
  else $error("jnd_axi_wr_chk %m: B response with no burst tracked");

  c_four_outstanding :
  cover property ((aw_count - b_count) >= 4);
  c_w_before_aw :
  cover property (m_axi_wvalid && m_axi_wready && w_bursts >= aw_count);

endmodule
