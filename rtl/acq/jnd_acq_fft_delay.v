// Feedback delay line of one SDF stage: every push stores one point and
// returns the point pushed exactly L pushes earlier, with L a power of two
// given one-hot in dl_delay. The returned point comes from a register that is
// loaded on the push before. Lines of up to 4,096 bits are a shift register
// with a tap per possible L. Larger lines sit in a single-port RAM of two
// points per word, written on even pushes and read on odd ones, three pushes
// ahead of use so that the RAM output is registered.
module jnd_acq_fft_delay #(
    parameter integer POINT_W = 32,
    parameter integer DELAY_MAX_LOG2 = 14,
    parameter integer DELAY_MIN_LOG2 = 11,
    parameter integer DELAY_W = 15
) (
    input  wire               clk,
    // Only the RAM line has control state, and only some delays are possible
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire               rst_n,
    input  wire [DELAY_W-1:0] dl_delay,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire               dl_push,
    input  wire [POINT_W-1:0] dl_din,
    output wire [POINT_W-1:0] dl_dout
);

  localparam integer DELAY_MAX = 1 << DELAY_MAX_LOG2;
  localparam integer MAX_FLOP_BITS = 4096;
  localparam integer RAM_MIN_DELAY_LOG2 = 3;
  localparam integer TAP_MIN_LOG2 = (DELAY_MIN_LOG2 > 0) ? DELAY_MIN_LOG2 : 1;

  reg [POINT_W-1:0] dl_pop_q;

  assign dl_dout = dl_pop_q;

  generate
    if (POINT_W * DELAY_MAX <= MAX_FLOP_BITS) begin : g_flops
      // Point pushed k + 1 pushes before the current one in entry k; the pop
      // register takes entry L - 2, or the point being pushed when L is 1
      reg [POINT_W-1:0] dl_tap;

      if (DELAY_MAX > 1) begin : g_line
        reg [POINT_W-1:0] dl_line_q[0:DELAY_MAX-2];
        integer index;

        always @(posedge clk) begin
          if (dl_push) begin
            dl_line_q[0] <= dl_din;
            for (index = 1; index < DELAY_MAX - 1; index = index + 1) begin
              dl_line_q[index] <= dl_line_q[index-1];
            end
          end
        end

        always @(*) begin
          dl_tap = (DELAY_MIN_LOG2 == 0 && dl_delay[0]) ? dl_din : {POINT_W{1'b0}};
          for (index = TAP_MIN_LOG2; index <= DELAY_MAX_LOG2; index = index + 1) begin
            if (dl_delay[index]) begin
              dl_tap = dl_tap | dl_line_q[(1<<index)-2];
            end
          end
        end
      end else begin : g_single
        always @(*) begin
          dl_tap = dl_delay[0] ? dl_din : {POINT_W{1'b0}};
        end
      end

      always @(posedge clk) begin
        if (dl_push) begin
          dl_pop_q <= dl_tap;
        end
      end
    end else if (DELAY_MIN_LOG2 < RAM_MIN_DELAY_LOG2) begin : g_bad_delay
      $error(
          "jnd_acq_fft_delay: a RAM line needs a delay of at least %0d", 1 << RAM_MIN_DELAY_LOG2
      );
    end else begin : g_ram
      localparam integer WORD_W = 2 * POINT_W;
      localparam integer WORDS = DELAY_MAX / 2;
      localparam integer ADDR_W = DELAY_MAX_LOG2 - 1;
      localparam [ADDR_W-1:0] ADDR_ONE = {{(ADDR_W - 1) {1'b0}}, 1'b1};
      localparam [ADDR_W-1:0] ADDR_TWO = {{(ADDR_W - 2) {1'b0}}, 2'b10};

      reg  [DELAY_MAX_LOG2-1:0] dl_count_q;
      reg  [        ADDR_W-1:0] dl_addr_q;
      reg  [       POINT_W-1:0] dl_din_q;
      reg  [       POINT_W-1:0] dl_hold_q;
      reg  [        WORD_W-1:0] dl_fetch_q;
      reg  [       POINT_W-1:0] dl_high_q;
      wire [        WORD_W-1:0] dl_rdata;

      // Push count: bit 0 picks write or read, the rest is the word
      wire                      dl_odd = dl_count_q[0];
      wire [        ADDR_W-1:0] dl_word = dl_count_q[DELAY_MAX_LOG2-1:1];

      // Words in use are L/2
      wire [        ADDR_W-1:0] dl_addr_mask;
      wire [          ADDR_W:0] dl_words = dl_delay[DELAY_MAX_LOG2:1];
      /* verilator lint_off UNUSEDSIGNAL */
      wire [          ADDR_W:0] dl_words_less = dl_words - {1'b0, ADDR_ONE};
      /* verilator lint_on UNUSEDSIGNAL */

      assign dl_addr_mask = dl_words_less[ADDR_W-1:0];

      // Word k-1 is written on push 2k, word j+2 is read on push 2j+1
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          dl_count_q <= {DELAY_MAX_LOG2{1'b0}};
          dl_addr_q  <= {ADDR_W{1'b0}};
        end else if (dl_push) begin
          dl_count_q <= dl_count_q + {{(DELAY_MAX_LOG2 - 1) {1'b0}}, 1'b1};
          dl_addr_q  <= dl_odd ? dl_word : dl_word + ADDR_TWO;
        end
      end

      jnd_ram_sp #(
          .WIDTH(WORD_W),
          .DEPTH(WORDS)
      ) u_ram (
          .clk      (clk),
          .ram_en   (dl_push),
          .ram_we   (!dl_odd),
          .ram_addr (dl_addr_q & dl_addr_mask),
          .ram_wdata({dl_din_q, dl_hold_q}),
          .ram_rdata(dl_rdata)
      );

      // Write pair, and the read word on its way to the pop register: word j
      // arrives on push 2j-2, its low point pops on push 2j and its high point
      // on push 2j+1
      always @(posedge clk) begin
        if (dl_push) begin
          dl_din_q <= dl_din;
          if (dl_odd) begin
            dl_hold_q <= dl_din_q;
            dl_high_q <= dl_fetch_q[WORD_W-1:POINT_W];
            dl_pop_q  <= dl_fetch_q[POINT_W-1:0];
          end else begin
            dl_fetch_q <= dl_rdata;
            dl_pop_q   <= dl_high_q;
          end
        end
      end
    end
  endgenerate

endmodule
