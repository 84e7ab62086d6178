// Drives one jnd_ram_sp shape and checks it against a reference array
module ram_sp_exerciser #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 256,
    parameter int RANDOM_OPS = 4000
) (
    input  logic clk,
    input  logic start,
    output logic done,
    output int   errors,
    output int   checks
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
    bit               read;
    bit               known;
    logic [WIDTH-1:0] word;
  } op_t;

  logic              ram_en;
  logic              ram_we;
  logic [ADDR_W-1:0] ram_addr;
  logic [ WIDTH-1:0] ram_wdata;
  logic [ WIDTH-1:0] ram_rdata;

  jnd_ram_sp #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk      (clk),
      .ram_en   (ram_en),
      .ram_we   (ram_we),
      .ram_addr (ram_addr),
      .ram_wdata(ram_wdata),
      .ram_rdata(ram_rdata)
  );

  // Reference
  logic   [WIDTH-1:0] model         [DEPTH];
  bit                 written       [DEPTH];
  op_t                issued;
  op_t                sampled;
  logic   [WIDTH-1:0] held_word;
  bit                 held_known;
  bit                 held_valid;
  phase_t             phase;
  int                 position;
  int                 last_addr;
  int                 unknown_reads;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH+31:0] word;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word[bit_index+:32] = $urandom;
    end
    return word[WIDTH-1:0];
  endfunction

  // Addresses near tile edges are drawn more often than the rest
  function automatic int random_addr();
    int choice;
    int edge_base;
    choice = $urandom_range(0, 9);
    if (choice < 2) begin
      return last_addr;
    end else if (choice < 4) begin
      edge_base = $urandom_range(0, DEPTH / 32) * 32;
      return (edge_base + $urandom_range(0, 1) - 1 + DEPTH) % DEPTH;
    end
    return $urandom_range(0, DEPTH - 1);
  endfunction

  task automatic issue(input bit enable, input bit write, input int addr, output op_t op);
    logic [WIDTH-1:0] word;
    word = random_word();
    op   = '{valid: enable, read: enable && !write, known: 1'b0, word: '0};
    ram_en <= enable;
    ram_we <= write;
    ram_addr <= ADDR_W'(addr);
    ram_wdata <= word;
    if (enable) begin
      last_addr = addr;
      if (write) begin
        model[addr]   = word;
        written[addr] = 1'b1;
      end else begin
        op.known = written[addr];
        op.word  = model[addr];
      end
    end
  endtask

  initial begin
    ram_en = 1'b0;
    ram_we = 1'b0;
    ram_addr = '0;
    ram_wdata = '0;
    phase = PHASE_IDLE;
    position = 0;
    last_addr = 0;
    done = 1'b0;
    errors = 0;
    checks = 0;
    unknown_reads = 0;
    issued = '{valid: 1'b0, read: 1'b0, known: 1'b0, word: '0};
    sampled = issued;
    held_valid = 1'b0;
    held_known = 1'b0;
    held_word = '0;
  end

  always @(posedge clk) begin
    op_t next_op;
    int  choice;

    // Output now shows every read up to the one sampled at the last edge
    if (sampled.valid && sampled.read) begin
      held_valid = 1'b1;
      held_known = sampled.known;
      held_word  = sampled.word;
      if (!sampled.known) begin
        unknown_reads++;
      end
    end
    if (held_valid && held_known) begin
      checks++;
      if (ram_rdata !== held_word) begin
        errors++;
        $error("ram_sp %0dx%0d: read data %h, expected %h", DEPTH, WIDTH, ram_rdata, held_word);
      end
    end
    sampled = issued;

    // Next request
    case (phase)
      PHASE_IDLE: begin
        issue(1'b0, 1'b0, 0, next_op);
        if (start) begin
          phase = PHASE_FILL;
          position = 0;
        end
      end
      PHASE_FILL: begin
        issue(1'b1, 1'b1, position, next_op);
        position++;
        if (position == DEPTH) begin
          phase = PHASE_READ_BACK;
          position = 0;
        end
      end
      PHASE_READ_BACK: begin
        issue(1'b1, 1'b0, position, next_op);
        position++;
        if (position == DEPTH) begin
          phase = PHASE_RANDOM;
          position = 0;
        end
      end
      PHASE_RANDOM: begin
        choice = $urandom_range(0, 99);
        if (choice < 25) begin
          // Idle cycles carry random write enables, addresses and data
          issue(1'b0, 1'($urandom_range(0, 1)), $urandom_range(0, DEPTH - 1), next_op);
        end else begin
          issue(1'b1, choice < 60, random_addr(), next_op);
        end
        position++;
        if (position == RANDOM_OPS) begin
          phase = PHASE_DRAIN;
          position = 0;
        end
      end
      PHASE_DRAIN: begin
        issue(1'b0, 1'b0, 0, next_op);
        position++;
        if (position == 3) begin
          phase = PHASE_DONE;
        end
      end
      default: begin
        issue(1'b0, 1'b0, 0, next_op);
        done <= 1'b1;
      end
    endcase
    issued = next_op;
  end

  final begin
    $display("ram_sp %0dx%0d: %0d checks, %0d errors, %0d reads of unwritten words", DEPTH, WIDTH,
             checks, errors, unknown_reads);
  end

endmodule
