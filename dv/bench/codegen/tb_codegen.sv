// Code generator and code RAM bench, driven by a script and checked from its window log
module tb_codegen;

  localparam int NUM_ENGINES = 8;
  localparam int SLOTS = 8;
  localparam int MC_DEPTH = 4096;
  localparam int MC_ADDR_W = 12;
  localparam int SC_DEPTH = 128;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  longint watchdog;
  int errors = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog) begin
      $fatal(1, "watchdog: no end of script after %0d cycles", watchdog);
    end
  end

  // Engine-side signals
  logic                      cg_load_valid            [NUM_ENGINES];
  logic [               2:0] cg_load_slot             [NUM_ENGINES];
  logic [              31:0] cg_load_cfg              [NUM_ENGINES];
  logic [              24:0] cg_load_code_len         [NUM_ENGINES];
  logic [              24:0] cg_load_pilot_a_taps     [NUM_ENGINES];
  logic [              24:0] cg_load_pilot_b_taps     [NUM_ENGINES];
  logic [              24:0] cg_load_pilot_a_init     [NUM_ENGINES];
  logic [              24:0] cg_load_pilot_b_init     [NUM_ENGINES];
  logic [              31:0] cg_load_pilot_gen        [NUM_ENGINES];
  logic [              24:0] cg_load_data_a_taps      [NUM_ENGINES];
  logic [              24:0] cg_load_data_b_taps      [NUM_ENGINES];
  logic [              24:0] cg_load_data_a_init      [NUM_ENGINES];
  logic [              24:0] cg_load_data_b_init      [NUM_ENGINES];
  logic [              31:0] cg_load_data_gen         [NUM_ENGINES];
  logic [              31:0] cg_load_sec              [NUM_ENGINES];
  logic [              31:0] cg_load_a_short          [NUM_ENGINES];
  logic [               7:0] cg_ready                 [NUM_ENGINES];
  logic                      cg_op_valid              [NUM_ENGINES];
  logic [               2:0] cg_op_slot               [NUM_ENGINES];
  logic                      cg_op_first              [NUM_ENGINES];
  logic [               1:0] cg_op_advance            [NUM_ENGINES];
  logic [               6:0] cg_op_pilot_pos          [NUM_ENGINES];
  logic [               6:0] cg_op_data_pos           [NUM_ENGINES];
  logic                      cg_out_valid             [NUM_ENGINES];
  logic [               2:0] cg_out_slot              [NUM_ENGINES];
  logic [               4:0] cg_win_pilot             [NUM_ENGINES];
  logic [               4:0] cg_win_pilot_valid       [NUM_ENGINES];
  logic [               4:0] cg_win_data              [NUM_ENGINES];
  logic [               4:0] cg_win_data_valid        [NUM_ENGINES];
  logic                      cg_sec_pilot             [NUM_ENGINES];
  logic                      cg_sec_data              [NUM_ENGINES];
  logic [              24:0] cg_chip                  [NUM_ENGINES];
  logic                      cg_epoch                 [NUM_ENGINES];

  logic [   NUM_ENGINES-1:0] mc_req_valid;
  logic [MC_ADDR_W*NUM_ENGINES-1:0] mc_req_addr;
  logic [ 5*NUM_ENGINES-1:0] mc_req_tag;
  logic [   NUM_ENGINES-1:0] mc_req_ready;
  logic [   NUM_ENGINES-1:0] mc_rsp_valid;
  logic [               4:0] mc_rsp_tag;
  logic [              63:0] mc_rsp_data;
  logic [   NUM_ENGINES-1:0] sc_req_valid;
  logic [ 7*NUM_ENGINES-1:0] sc_req_addr;
  logic [ 5*NUM_ENGINES-1:0] sc_req_tag;
  logic [   NUM_ENGINES-1:0] sc_req_ready;
  logic [   NUM_ENGINES-1:0] sc_rsp_valid;
  logic [               4:0] sc_rsp_tag;
  logic [              63:0] sc_rsp_data;

  // Acquisition port: reads at random while hammering, as the acquisition
  // engine's memory-code replica would compete with the engines
  logic                      acq_mc_req_valid = 1'b0;
  logic [     MC_ADDR_W-1:0] acq_mc_req_addr = '0;
  logic                      acq_mc_req_ready;
  logic                      acq_mc_rsp_valid;
  logic [              63:0] acq_mc_rsp_data;

  // Host and sync ports
  logic                      host_mc_valid = 1'b0;
  logic                      host_mc_write = 1'b0;
  logic [     MC_ADDR_W-1:0] host_mc_addr = '0;
  logic [              63:0] host_mc_wdata = '0;
  logic                      host_mc_ready;
  logic                      host_mc_rsp_valid;
  logic [              63:0] host_mc_rdata;
  logic                      host_sc_valid = 1'b0;
  logic                      host_sc_write = 1'b0;
  logic [               6:0] host_sc_addr = '0;
  logic [              63:0] host_sc_wdata = '0;
  logic                      host_sc_ready;
  logic                      host_sc_rsp_valid;
  logic [              63:0] host_sc_rdata;
  logic                      sync_sc_req_valid = 1'b0;
  logic [               6:0] sync_sc_req_addr = '0;
  logic                      sync_sc_req_ready;
  logic                      sync_sc_rsp_valid;
  logic [              63:0] sync_sc_rsp_data;
  logic                      mc_host_write_event;

  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_engine
    jnd_code_gen u_gen (
        .clk                 (clk),
        .rst_n               (rst_n),
        .cg_load_valid       (cg_load_valid[engine]),
        .cg_load_slot        (cg_load_slot[engine]),
        .cg_load_cfg         (cg_load_cfg[engine]),
        .cg_load_code_len    (cg_load_code_len[engine]),
        .cg_load_pilot_a_taps(cg_load_pilot_a_taps[engine]),
        .cg_load_pilot_b_taps(cg_load_pilot_b_taps[engine]),
        .cg_load_pilot_a_init(cg_load_pilot_a_init[engine]),
        .cg_load_pilot_b_init(cg_load_pilot_b_init[engine]),
        .cg_load_pilot_gen   (cg_load_pilot_gen[engine]),
        .cg_load_data_a_taps (cg_load_data_a_taps[engine]),
        .cg_load_data_b_taps (cg_load_data_b_taps[engine]),
        .cg_load_data_a_init (cg_load_data_a_init[engine]),
        .cg_load_data_b_init (cg_load_data_b_init[engine]),
        .cg_load_data_gen    (cg_load_data_gen[engine]),
        .cg_load_sec         (cg_load_sec[engine]),
        .cg_load_a_short     (cg_load_a_short[engine]),
        .cg_ready            (cg_ready[engine]),
        .cg_op_valid         (cg_op_valid[engine]),
        .cg_op_slot          (cg_op_slot[engine]),
        .cg_op_first         (cg_op_first[engine]),
        .cg_op_advance       (cg_op_advance[engine]),
        .cg_op_pilot_pos     (cg_op_pilot_pos[engine]),
        .cg_op_data_pos      (cg_op_data_pos[engine]),
        .cg_out_valid        (cg_out_valid[engine]),
        .cg_out_slot         (cg_out_slot[engine]),
        .cg_win_pilot        (cg_win_pilot[engine]),
        .cg_win_pilot_valid  (cg_win_pilot_valid[engine]),
        .cg_win_data         (cg_win_data[engine]),
        .cg_win_data_valid   (cg_win_data_valid[engine]),
        .cg_sec_pilot        (cg_sec_pilot[engine]),
        .cg_sec_data         (cg_sec_data[engine]),
        .cg_chip             (cg_chip[engine]),
        .cg_epoch            (cg_epoch[engine]),
        .mc_req_valid        (mc_req_valid[engine]),
        .mc_req_addr         (mc_req_addr[MC_ADDR_W*engine+:MC_ADDR_W]),
        .mc_req_tag          (mc_req_tag[5*engine+:5]),
        .mc_req_ready        (mc_req_ready[engine]),
        .mc_rsp_valid        (mc_rsp_valid[engine]),
        .mc_rsp_tag          (mc_rsp_tag),
        .mc_rsp_data         (mc_rsp_data),
        .sc_req_valid        (sc_req_valid[engine]),
        .sc_req_addr         (sc_req_addr[7*engine+:7]),
        .sc_req_tag          (sc_req_tag[5*engine+:5]),
        .sc_req_ready        (sc_req_ready[engine]),
        .sc_rsp_valid        (sc_rsp_valid[engine]),
        .sc_rsp_tag          (sc_rsp_tag),
        .sc_rsp_data         (sc_rsp_data)
    );
  end

  jnd_code_ram #(
      .NUM_ENGINES(NUM_ENGINES)
  ) u_ram (
      .clk                (clk),
      .rst_n              (rst_n),
      .mc_req_valid       (mc_req_valid),
      .mc_req_addr        (mc_req_addr),
      .mc_req_tag         (mc_req_tag),
      .mc_req_ready       (mc_req_ready),
      .mc_rsp_valid       (mc_rsp_valid),
      .mc_rsp_tag         (mc_rsp_tag),
      .mc_rsp_data        (mc_rsp_data),
      .sc_req_valid       (sc_req_valid),
      .sc_req_addr        (sc_req_addr),
      .sc_req_tag         (sc_req_tag),
      .sc_req_ready       (sc_req_ready),
      .sc_rsp_valid       (sc_rsp_valid),
      .sc_rsp_tag         (sc_rsp_tag),
      .sc_rsp_data        (sc_rsp_data),
      .sync_sc_req_valid  (sync_sc_req_valid),
      .sync_sc_req_addr   (sync_sc_req_addr),
      .sync_sc_req_ready  (sync_sc_req_ready),
      .sync_sc_rsp_valid  (sync_sc_rsp_valid),
      .sync_sc_rsp_data   (sync_sc_rsp_data),
      .host_mc_valid      (host_mc_valid),
      .host_mc_write      (host_mc_write),
      .host_mc_addr       (host_mc_addr),
      .host_mc_wdata      (host_mc_wdata),
      .host_mc_ready      (host_mc_ready),
      .host_mc_rsp_valid  (host_mc_rsp_valid),
      .host_mc_rdata      (host_mc_rdata),
      .host_sc_valid      (host_sc_valid),
      .host_sc_write      (host_sc_write),
      .host_sc_addr       (host_sc_addr),
      .host_sc_wdata      (host_sc_wdata),
      .host_sc_ready      (host_sc_ready),
      .host_sc_rsp_valid  (host_sc_rsp_valid),
      .host_sc_rdata      (host_sc_rdata),
      .acq_mc_req_valid   (acq_mc_req_valid),
      .acq_mc_req_addr    (acq_mc_req_addr),
      .acq_mc_req_tag     (5'd0),
      .acq_mc_req_ready   (acq_mc_req_ready),
      .acq_mc_rsp_valid   (acq_mc_rsp_valid),
      .acq_mc_rsp_data    (acq_mc_rsp_data),
      .mc_host_write_event(mc_host_write_event)
  );

  // Slot bookkeeping
  bit          armed        [NUM_ENGINES] [SLOTS];
  bit          stop_after_op[NUM_ENGINES] [SLOTS];
  bit          running      [NUM_ENGINES] [SLOTS];
  int          run_id       [NUM_ENGINES] [SLOTS];
  int          op_index     [NUM_ENGINES] [SLOTS];
  logic [31:0] code_rate    [NUM_ENGINES] [SLOTS];
  logic [31:0] code_frac    [NUM_ENGINES] [SLOTS];
  bit   [ 1:0] idle_ops     [NUM_ENGINES];
  int          log_fd;

  typedef struct {
    bit         valid;
    bit         logged;
    logic [2:0] slot;
    int         run;
    int         index;
    logic [6:0] pilot_pos;
    logic [6:0] data_pos;
  } issued_t;

  issued_t issued[NUM_ENGINES][3];

  // Slot operations: slot (cycle mod 8) in every engine
  logic [2:0] op_phase = '0;

  always @(posedge clk) begin
    if (rst_n) begin
      op_phase <= op_phase + 3'd1;
    end
  end

  always @(posedge clk) begin
    #0.2;
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      issued_t op;
      logic [33:0] sum;
      int slot;
      slot = op_phase;
      op = '{default: '0};
      op.slot = op_phase;
      cg_op_slot[engine] = op_phase;
      cg_op_pilot_pos[engine] = 7'($urandom_range(0, 127));
      cg_op_data_pos[engine] = 7'($urandom_range(0, 127));
      op.pilot_pos = cg_op_pilot_pos[engine];
      op.data_pos = cg_op_data_pos[engine];
      if (!rst_n) begin
        cg_op_valid[engine]   = 1'b0;
        cg_op_first[engine]   = 1'b0;
        cg_op_advance[engine] = 2'd0;
      end else if (armed[engine][slot] || running[engine][slot]) begin
        if (armed[engine][slot] && cg_ready[engine][slot] !== 1'b1) begin
          errors++;
          $error("engine %0d slot %0d: start with the slot not ready", engine, slot);
        end
        sum = {2'b00, code_frac[engine][slot]} + {code_rate[engine][slot], 2'b00};
        cg_op_valid[engine] = 1'b1;
        cg_op_first[engine] = armed[engine][slot];
        cg_op_advance[engine] = 2'(sum >> 32);
        code_frac[engine][slot] = sum[31:0];
        op.valid = 1'b1;
        op.logged = 1'b1;
        op.run = run_id[engine][slot];
        op.index = op_index[engine][slot];
        op_index[engine][slot]++;
        if (armed[engine][slot]) begin
          armed[engine][slot]   = 1'b0;
          running[engine][slot] = 1'b1;
        end
        if (stop_after_op[engine][slot]) begin
          stop_after_op[engine][slot] = 1'b0;
          running[engine][slot] = 1'b0;
        end
      end else begin
        // Idle operations: none, every cycle, or on random cycles
        cg_op_valid[engine] = idle_ops[engine] == 2'd1 ||
            (idle_ops[engine] == 2'd2 && $urandom_range(0, 1) == 1);
        cg_op_first[engine] = 1'b0;
        cg_op_advance[engine] = 2'($urandom_range(0, 2));
        op.valid = cg_op_valid[engine];
      end
      issued[engine][2] = issued[engine][1];
      issued[engine][1] = issued[engine][0];
      issued[engine][0] = op;
    end
  end

  // Outputs two cycles after each operation
  always @(posedge clk) begin
    if (rst_n) begin
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        issued_t op;
        op = issued[engine][2];
        if (cg_out_valid[engine] !== op.valid) begin
          errors++;
          $error("engine %0d: cg_out_valid %b, but an operation %0s issued two cycles before",
                 engine, cg_out_valid[engine], op.valid ? "was" : "was not");
        end else if (op.valid && cg_out_slot[engine] !== op.slot) begin
          errors++;
          $error("engine %0d: cg_out_slot %0d, expected %0d", engine, cg_out_slot[engine], op.slot);
        end
        if (op.logged) begin
          $fdisplay(log_fd, "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", engine,
                    op.slot, op.run, op.index, cg_chip[engine], cg_epoch[engine],
                    cg_win_pilot[engine], cg_win_pilot_valid[engine], cg_win_data[engine],
                    cg_win_data_valid[engine], cg_sec_pilot[engine], cg_sec_data[engine],
                    op.pilot_pos, op.data_pos);
        end
      end
    end
  end

  // Host ports: scripted writes first, otherwise random traffic when hammering
  logic [63:0] mc_shadow         [MC_DEPTH];
  bit          mc_known          [MC_DEPTH];
  logic [63:0] sc_shadow         [SC_DEPTH];
  bit          sc_known          [SC_DEPTH];
  logic [MC_ADDR_W+63:0] mc_script[$];
  logic [70:0] sc_script         [       $];
  bit          hammer = 1'b0;
  int          hammer_reads = 0;
  int          hammer_writes = 0;
  int          sync_reads = 0;
  logic [MC_ADDR_W-1:0] mc_read_addr[3];
  bit          mc_read_busy      [       3];
  logic [ 6:0] sc_read_addr      [       3];
  bit          sc_read_busy      [       3];
  logic [ 6:0] sync_read_addr    [       3];
  bit          sync_read_busy    [       3];
  logic [MC_ADDR_W-1:0] acq_read_addr[3];
  bit          acq_read_busy     [       3];
  int          acq_reads = 0;

  task automatic pick_mc();
    if (mc_script.size() > 0) begin
      logic [MC_ADDR_W+63:0] entry;
      entry = mc_script.pop_front();
      host_mc_valid = 1'b1;
      host_mc_write = 1'b1;
      host_mc_addr = entry[MC_ADDR_W+63:64];
      host_mc_wdata = entry[63:0];
    end else if (hammer) begin
      int address;
      address = $urandom_range(0, MC_DEPTH - 1);
      host_mc_valid = 1'b1;
      host_mc_addr = MC_ADDR_W'(address);
      host_mc_write = mc_known[address] && ($urandom_range(0, 1) == 1);
      host_mc_wdata = mc_shadow[address];
    end else begin
      host_mc_valid = 1'b0;
      host_mc_write = 1'b0;
    end
  endtask

  task automatic pick_sc();
    if (sc_script.size() > 0) begin
      logic [70:0] entry;
      entry = sc_script.pop_front();
      host_sc_valid = 1'b1;
      host_sc_write = 1'b1;
      host_sc_addr = entry[70:64];
      host_sc_wdata = entry[63:0];
    end else if (hammer) begin
      int address;
      address = $urandom_range(0, SC_DEPTH - 1);
      host_sc_valid = 1'b1;
      host_sc_addr = 7'(address);
      host_sc_write = sc_known[address] && ($urandom_range(0, 1) == 1);
      host_sc_wdata = sc_shadow[address];
    end else begin
      host_sc_valid = 1'b0;
      host_sc_write = 1'b0;
    end
  endtask

  always @(posedge clk) begin
    bit mc_granted;
    bit sc_granted;
    bit sync_granted;
    bit acq_granted;
    mc_granted   = host_mc_valid && host_mc_ready;
    acq_granted  = acq_mc_req_valid && acq_mc_req_ready;
    sc_granted   = host_sc_valid && host_sc_ready;
    sync_granted = sync_sc_req_valid && sync_sc_req_ready;

    // Read responses three cycles after the grant for the memory-code RAM, two
    // for the secondary RAM
    if (!rst_n) begin
      // Nothing is checked in reset
    end else if (host_mc_rsp_valid !== mc_read_busy[2]) begin
      errors++;
      $error("host memory-code response valid %b, expected %b", host_mc_rsp_valid, mc_read_busy[2]);
    end else if (mc_read_busy[2] && mc_known[mc_read_addr[2]] &&
                 host_mc_rdata !== mc_shadow[mc_read_addr[2]]) begin
      errors++;
      $error("host memory-code read of %0d returned %h, written %h", mc_read_addr[2],
             host_mc_rdata, mc_shadow[mc_read_addr[2]]);
    end
    if (!rst_n) begin
      // Nothing is checked in reset
    end else if (host_sc_rsp_valid !== sc_read_busy[1]) begin
      errors++;
      $error("host secondary response valid %b, expected %b", host_sc_rsp_valid, sc_read_busy[1]);
    end else if (sc_read_busy[1] && sc_known[sc_read_addr[1]] &&
                 host_sc_rdata !== sc_shadow[sc_read_addr[1]]) begin
      errors++;
      $error("host secondary read of %0d returned %h, written %h", sc_read_addr[1], host_sc_rdata,
             sc_shadow[sc_read_addr[1]]);
    end
    if (!rst_n) begin
      // Nothing is checked in reset
    end else if (sync_sc_rsp_valid !== sync_read_busy[1]) begin
      errors++;
      $error("sync response valid %b, expected %b", sync_sc_rsp_valid, sync_read_busy[1]);
    end else if (sync_read_busy[1] && sc_known[sync_read_addr[1]] &&
                 sync_sc_rsp_data !== sc_shadow[sync_read_addr[1]]) begin
      errors++;
      $error("sync read of %0d returned %h, written %h", sync_read_addr[1], sync_sc_rsp_data,
             sc_shadow[sync_read_addr[1]]);
    end
    if (!rst_n) begin
      // Nothing is checked in reset
    end else if (acq_mc_rsp_valid !== acq_read_busy[2]) begin
      errors++;
      $error("acquisition response valid %b, expected %b", acq_mc_rsp_valid, acq_read_busy[2]);
    end else if (acq_read_busy[2] && mc_known[acq_read_addr[2]] &&
                 acq_mc_rsp_data !== mc_shadow[acq_read_addr[2]]) begin
      errors++;
      $error("acquisition read of %0d returned %h, written %h", acq_read_addr[2],
             acq_mc_rsp_data, mc_shadow[acq_read_addr[2]]);
    end
    if (!rst_n) begin
      mc_granted   = 1'b0;
      sc_granted   = 1'b0;
      sync_granted = 1'b0;
      acq_granted  = 1'b0;
    end
    acq_read_busy[2]  = acq_read_busy[1];
    acq_read_addr[2]  = acq_read_addr[1];
    acq_read_busy[1]  = acq_read_busy[0];
    acq_read_addr[1]  = acq_read_addr[0];
    acq_read_busy[0]  = acq_granted;
    acq_read_addr[0]  = acq_mc_req_addr;
    if (acq_granted) begin
      acq_reads++;
    end
    mc_read_busy[2]   = mc_read_busy[1];
    mc_read_addr[2]   = mc_read_addr[1];
    mc_read_busy[1]   = mc_read_busy[0];
    mc_read_addr[1]   = mc_read_addr[0];
    mc_read_busy[0]   = mc_granted && !host_mc_write;
    mc_read_addr[0]   = host_mc_addr;
    sc_read_busy[1]   = sc_read_busy[0];
    sc_read_addr[1]   = sc_read_addr[0];
    sc_read_busy[0]   = sc_granted && !host_sc_write;
    sc_read_addr[0]   = host_sc_addr;
    sync_read_busy[1] = sync_read_busy[0];
    sync_read_addr[1] = sync_read_addr[0];
    sync_read_busy[0] = sync_granted;
    sync_read_addr[0] = sync_sc_req_addr;

    if (mc_granted) begin
      if (host_mc_write) begin
        mc_shadow[host_mc_addr] = host_mc_wdata;
        mc_known[host_mc_addr]  = 1'b1;
        hammer_writes++;
      end else begin
        hammer_reads++;
      end
    end
    if (sc_granted) begin
      if (host_sc_write) begin
        sc_shadow[host_sc_addr] = host_sc_wdata;
        sc_known[host_sc_addr]  = 1'b1;
        hammer_writes++;
      end else begin
        hammer_reads++;
      end
    end
    if (sync_granted) begin
      sync_reads++;
    end

    #0.2;
    if (!rst_n) begin
      host_mc_valid = 1'b0;
      host_sc_valid = 1'b0;
      sync_sc_req_valid = 1'b0;
      acq_mc_req_valid = 1'b0;
    end else begin
      if (!host_mc_valid || mc_granted) begin
        pick_mc();
      end
      if (!host_sc_valid || sc_granted) begin
        pick_sc();
      end
      if (!sync_sc_req_valid || sync_granted) begin
        sync_sc_req_valid = hammer;
        sync_sc_req_addr  = 7'($urandom_range(0, SC_DEPTH - 1));
      end
      if (!acq_mc_req_valid || acq_granted) begin
        acq_mc_req_valid = hammer;
        acq_mc_req_addr  = MC_ADDR_W'($urandom_range(0, MC_DEPTH - 1));
      end
    end
  end

  // Host write events: one pulse per granted host write, a cycle later
  bit mc_write_granted_q;
  always @(posedge clk) begin
    if (rst_n && mc_host_write_event !== mc_write_granted_q) begin
      errors++;
      $error("mc_host_write_event %b, expected %b", mc_host_write_event, mc_write_granted_q);
    end
    mc_write_granted_q <= rst_n && host_mc_valid && host_mc_ready && host_mc_write;
  end

  // Script
  task automatic clear_loads();
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      cg_load_valid[engine] = 1'b0;
    end
  endtask

  task automatic step(int cycles);
    for (int count = 0; count < cycles; count++) begin
      @(posedge clk);
      #0.1;
      clear_loads();
    end
  endtask

  initial begin
    string script_path;
    string log_path;
    string command;
    int script_fd;
    int seed;
    int count;
    logic [63:0] values[16];

    if (!$value$plusargs("script=%s", script_path)) $fatal(1, "give +script=FILE");
    if (!$value$plusargs("log=%s", log_path)) $fatal(1, "give +log=FILE");
    if (!$value$plusargs("watchdog=%d", watchdog)) $fatal(1, "give +watchdog=CYCLES");
    if ($value$plusargs("seed=%d", seed)) begin
      $display("seed %0d", seed);
    end
    script_fd = $fopen(script_path, "r");
    if (script_fd == 0) begin
      $fatal(1, "cannot open %s", script_path);
    end
    log_fd = $fopen(log_path, "w");
    if (log_fd == 0) begin
      $fatal(1, "cannot open %s", log_path);
    end

    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      idle_ops[engine] = 2'd0;
      cg_load_valid[engine] = 1'b0;
      cg_load_slot[engine] = '0;
      cg_op_valid[engine] = 1'b0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        armed[engine][slot] = 1'b0;
        running[engine][slot] = 1'b0;
        run_id[engine][slot] = -1;
        stop_after_op[engine][slot] = 1'b0;
      end
      for (int depth = 0; depth < 3; depth++) begin
        issued[engine][depth] = '{default: '0};
      end
    end

    forever begin
      count = $fscanf(script_fd, "%s", command);
      if (count != 1) begin
        $fatal(1, "script ended without an end line");
      end
      case (command)
        "reset": begin
          void'($fscanf(script_fd, "%d", values[0]));
          for (int engine = 0; engine < NUM_ENGINES; engine++) begin
            for (int slot = 0; slot < SLOTS; slot++) begin
              armed[engine][slot]   = 1'b0;
              running[engine][slot] = 1'b0;
            end
          end
          rst_n = 1'b0;
          step(int'(values[0]));
          rst_n = 1'b1;
        end
        "wait": begin
          void'($fscanf(script_fd, "%d", values[0]));
          step(int'(values[0]));
        end
        "mw": begin
          void'($fscanf(script_fd, "%h %h", values[0], values[1]));
          mc_script.push_back({values[0][MC_ADDR_W-1:0], values[1]});
        end
        "sw": begin
          void'($fscanf(script_fd, "%h %h", values[0], values[1]));
          sc_script.push_back({values[0][6:0], values[1]});
        end
        "drain": begin
          while (mc_script.size() > 0 || sc_script.size() > 0 ||
                 host_mc_valid || host_sc_valid) begin
            step(1);
          end
          step(4);
        end
        "load", "loadsync": begin
          int engine;
          for (int field = 0; field < 16; field++) begin
            if (field < 2) begin
              void'($fscanf(script_fd, "%d", values[field]));
            end else begin
              void'($fscanf(script_fd, "%h", values[field]));
            end
          end
          engine = int'(values[0]);
          // A synchronized load meets the slot's own operation, which is its last one
          if (command == "loadsync") begin
            while (op_phase != values[1][2:0]) begin
              step(1);
            end
            stop_after_op[engine][int'(values[1])] = running[engine][int'(values[1])];
          end
          cg_load_valid[engine] = 1'b1;
          cg_load_slot[engine] = values[1][2:0];
          cg_load_cfg[engine] = values[2][31:0];
          cg_load_code_len[engine] = values[3][24:0];
          cg_load_pilot_a_taps[engine] = values[4][24:0];
          cg_load_pilot_b_taps[engine] = values[5][24:0];
          cg_load_pilot_a_init[engine] = values[6][24:0];
          cg_load_pilot_b_init[engine] = values[7][24:0];
          cg_load_pilot_gen[engine] = values[8][31:0];
          cg_load_data_a_taps[engine] = values[9][24:0];
          cg_load_data_b_taps[engine] = values[10][24:0];
          cg_load_data_a_init[engine] = values[11][24:0];
          cg_load_data_b_init[engine] = values[12][24:0];
          cg_load_data_gen[engine] = values[13][31:0];
          cg_load_sec[engine] = values[14][31:0];
          cg_load_a_short[engine] = values[15][31:0];
        end
        "start": begin
          int engine;
          int slot;
          void'($fscanf(script_fd, "%d %d %h %h", values[0], values[1], values[2], values[3]));
          engine = int'(values[0]);
          slot = int'(values[1]);
          armed[engine][slot] = 1'b1;
          running[engine][slot] = 1'b0;
          run_id[engine][slot]++;
          op_index[engine][slot]  = 0;
          code_rate[engine][slot] = values[2][31:0];
          code_frac[engine][slot] = values[3][31:0];
        end
        "stop": begin
          void'($fscanf(script_fd, "%d %d", values[0], values[1]));
          armed[int'(values[0])][int'(values[1])]   = 1'b0;
          running[int'(values[0])][int'(values[1])] = 1'b0;
        end
        "phase": begin
          // Wait for the cycle in which the given slot operates
          void'($fscanf(script_fd, "%d", values[0]));
          while (op_phase != values[0][2:0]) begin
            step(1);
          end
        end
        "idleops": begin
          void'($fscanf(script_fd, "%d %d", values[0], values[1]));
          idle_ops[int'(values[0])] = values[1][1:0];
        end
        "hammer": begin
          void'($fscanf(script_fd, "%d", values[0]));
          hammer = values[0][0];
        end
        "end": begin
          break;
        end
        default: begin
          $fatal(1, "unknown script command '%s'", command);
        end
      endcase
    end

    step(4);
    $fclose(log_fd);
    $display("host traffic: %0d reads, %0d writes, %0d sync reads", hammer_reads, hammer_writes,
             sync_reads);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
