// Drives one jnd_ram_1r1w shape and checks it against a reference array
module ram_1r1w_exerciser #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 256,
    parameter int RANDOM_OPS = 4000
) (
    input  logic clk,
    input  logic start,
    output logic done,
    output int   errors,
    output int   checks,
    output int   collisions
);

  localparam int ADDR_W = $clog2(DEPTH);

  typedef enum int {
    PHASE_IDLE,
    PHASE_FILL,
    PHASE_READ_BACK,
    PHASE_RANDOM,
    PHASE_DRAIN,
    PHASE_DONE
  } phase_t;

  typedef struct {
    bit               valid;
    bit               known;
    logic [WIDTH-1:0] word;
  } read_t;

  logic              ram_rd_en;
  logic [ADDR_W-1:0] ram_rd_addr;
  logic [ WIDTH-1:0] ram_rd_data;
  logic              ram_wr_en;
  logic [ADDR_W-1:0] ram_wr_addr;
  logic [ WIDTH-1:0] ram_wr_data;

  jnd_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk        (clk),
      .ram_rd_en  (ram_rd_en),
      .ram_rd_addr(ram_rd_addr),
      .ram_rd_data(ram_rd_data),
      .ram_wr_en  (ram_wr_en),
      .ram_wr_addr(ram_wr_addr),
      .ram_wr_data(ram_wr_data)
  );

  // Reference
  logic   [WIDTH-1:0] model         [DEPTH];
  bit                 written       [DEPTH];
  read_t              issued;
  read_t              sampled;
  logic   [WIDTH-1:0] held_word;
  bit                 held_known;
  bit                 held_valid;
  phase_t             phase;
  int                 position;
  int                 unknown_reads;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH+31:0] word;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word[bit_index+:32] = $urandom;
    end
    return word[WIDTH-1:0];
  endfunction

  function automatic int random_addr();
    int edge_base;
    if ($urandom_range(0, 3) == 0) begin
      edge_base = $urandom_range(0, DEPTH / 32) * 32;
      return (edge_base + $urandom_range(0, 1) - 1 + DEPTH) % DEPTH;
    end
    return $urandom_range(0, DEPTH - 1);
  endfunction

  // The read is looked up before the write lands, which is the old-data rule
  task automatic issue(input bit read_enable, input int read_addr, input bit write_enable,
                       input int write_addr, output read_t op);
    logic [WIDTH-1:0] word;
    word = random_word();
    op   = '{valid: read_enable, known: 1'b0, word: '0};
    ram_rd_en   <= read_enable;
    ram_rd_addr <= ADDR_W'(read_addr);
    ram_wr_en   <= write_enable;
    ram_wr_addr <= ADDR_W'(write_addr);
    ram_wr_data <= word;
    if (read_enable) begin
      op.known = written[read_addr];
      op.word  = model[read_addr];
    end
    if (write_enable) begin
      model[write_addr]   = word;
      written[write_addr] = 1'b1;
    end
    if (read_enable && write_enable && read_addr == write_addr && op.known) begin
      collisions++;
    end
  endtask

  initial begin
    ram_rd_en = 1'b0;
    ram_rd_addr = '0;
    ram_wr_en = 1'b0;
    ram_wr_addr = '0;
    ram_wr_data = '0;
    phase = PHASE_IDLE;
    position = 0;
    done = 1'b0;
    errors = 0;
    checks = 0;
    collisions = 0;
    unknown_reads = 0;
    issued = '{valid: 1'b0, known: 1'b0, word: '0};
    sampled = issued;
    held_valid = 1'b0;
    held_known = 1'b0;
    held_word = '0;
  end

  always @(posedge clk) begin
    read_t next_op;
    int    read_addr;
    int    write_addr;
    bit    read_enable;
    bit    write_enable;

    // Output now shows every read up to the one sampled at the last edge
    if (sampled.valid) begin
      held_valid = 1'b1;
      held_known = sampled.known;
      held_word  = sampled.word;
      if (!sampled.known) begin
        unknown_reads++;
      end
    end
    if (held_valid && held_known) begin
      checks++;
      if (ram_rd_data !== held_word) begin
        errors++;
        $error("ram_1r1w %0dx%0d: read data %h, expected %h", DEPTH, WIDTH, ram_rd_data, held_word);
      end
    end
    sampled = issued;

    // Next requests
    case (phase)
      PHASE_IDLE: begin
        issue(1'b0, 0, 1'b0, 0, next_op);
        if (start) begin
          phase = PHASE_FILL;
          position = 0;
        end
      end
      PHASE_FILL: begin
        // Reads trail the writes by one word, so each reads a word written the cycle before
        issue(position > 0, (position + DEPTH - 1) % DEPTH, 1'b1, position, next_op);
        position++;
        if (position == DEPTH) begin
          phase = PHASE_READ_BACK;
          position = 0;
        end
      end
      PHASE_READ_BACK: begin
        issue(1'b1, position, 1'b0, $urandom_range(0, DEPTH - 1), next_op);
        position++;
        if (position == DEPTH) begin
          phase = PHASE_RANDOM;
          position = 0;
        end
      end
      PHASE_RANDOM: begin
        read_enable = $urandom_range(0, 99) < 70;
        write_enable = $urandom_range(0, 99) < 70;
        write_addr = random_addr();
        read_addr = ($urandom_range(0, 3) == 0) ? write_addr : random_addr();
        issue(read_enable, read_addr, write_enable, write_addr, next_op);
        position++;
        if (position == RANDOM_OPS) begin
          phase = PHASE_DRAIN;
          position = 0;
        end
      end
      PHASE_DRAIN: begin
        issue(1'b0, 0, 1'b0, 0, next_op);
        position++;
        if (position == 3) begin
          phase = PHASE_DONE;
        end
      end
      default: begin
        issue(1'b0, 0, 1'b0, 0, next_op);
        done <= 1'b1;
      end
    endcase
    issued = next_op;
  end

  final begin
    $display("ram_1r1w %0dx%0d: %0d checks, %0d errors, %0d same-address collisions checked",
             DEPTH, WIDTH, checks, errors, collisions);
  end

endmodule
