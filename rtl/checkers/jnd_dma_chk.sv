// DMA queue checker, bound on every jnd_dma_queue
module jnd_dma_chk #(
    parameter int DEPTH_WORDS = 512,
    parameter int REC_BYTES = 2080,
    parameter int PTR_W = 10,
    parameter int IDX_W = 25,
    parameter int OUT_W = 4
) (
    input logic             clk,
    input logic             rst_n,
    input logic [PTR_W-1:0] wr_ptr,
    input logic [PTR_W-1:0] send_ptr,
    input logic [PTR_W-1:0] commit_ptr,
    input logic             running,
    input logic             halted,
    input logic [IDX_W-1:0] size_q,
    input logic [IDX_W-1:0] issue_idx,
    input logic [IDX_W-1:0] write_idx,
    input logic [IDX_W-1:0] host_read_idx,
    input logic             at_record_start,
    input logic [OUT_W-1:0] out_count,
    input logic             burst_offer,
    input logic             burst_take,
    input logic [      4:0] burst_len,
    input logic             b_valid,
    input logic             q_done
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic   [PTR_W-1:0] used;
  logic   [PTR_W-1:0] unsent;
  logic   [PTR_W-1:0] sent;
  longint             free_before;

  assign used   = wr_ptr - commit_ptr;
  assign unsent = wr_ptr - send_ptr;
  assign sent   = send_ptr - commit_ptr;

  // The FIFO never holds more than its depth, and sent words lie between
  // the committed and the written ones
  a_fifo_depth :
  assert property (int'(used) <= DEPTH_WORDS)
  else $error("jnd_dma_chk %m: %0d words held in a FIFO of %0d", used, DEPTH_WORDS);

  a_send_inside :
  assert property (int'(sent) + int'(unsent) == int'(used))
  else $error("jnd_dma_chk %m: send pointer outside the held words");

  // Offers and takes
  a_take_offered :
  assert property (burst_take |-> burst_offer)
  else $error("jnd_dma_chk %m: burst taken without an offer");

  a_halted_quiet :
  assert property (halted |-> !burst_offer)
  else $error("jnd_dma_chk %m: halted queue offers a burst");

  a_take_data :
  assert property (burst_take |-> int'(unsent) >= int'(burst_len) && burst_len != 0)
  else $error("jnd_dma_chk %m: burst of %0d beats with %0d words present", burst_len, unsent);

  a_b_counted :
  assert property (b_valid |-> out_count != 0)
  else $error("jnd_dma_chk %m: B response routed to a queue with nothing outstanding");

  // Ring indices stay inside the ring
  a_issue_inside :
  assert property (running && size_q != 0 |-> issue_idx < size_q)
  else $error("jnd_dma_chk %m: issue index %0d outside ring of %0d", issue_idx, size_q);

  a_write_inside :
  assert property (running && size_q != 0 |-> write_idx < size_q)
  else $error("jnd_dma_chk %m: write index %0d outside ring of %0d", write_idx, size_q);

  // A record starts only where it cannot reach data that software has not read
  always_comb begin
    longint used_bytes;
    used_bytes = longint'(issue_idx) - longint'(host_read_idx);
    if (used_bytes < 0) used_bytes += longint'(size_q);
    free_before = longint'(size_q) - used_bytes;
  end

  a_record_fits :
  assert property (burst_take && at_record_start |-> free_before > longint'(REC_BYTES))
  else
    $error(
        "jnd_dma_chk %m: record of %0d bytes started with %0d bytes free", REC_BYTES, free_before
    );

  c_done :
  cover property (q_done);
  c_halted :
  cover property (halted);
  c_ring_full :
  cover property (running && at_record_start && !halted && free_before <= longint'(REC_BYTES));
  c_fifo_full :
  cover property (int'(used) == DEPTH_WORDS);

endmodule
