// One fixed level under a generated slot stream, checked slot by slot
// Case records carry fixed field widths, wider than the arrays and words they index, and
// whole records are copied where only some fields are checked.
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off UNUSEDSIGNAL */
module arl_tb_fixed_level_run #(
    parameter int unsigned Level = 1,
    parameter int unsigned Latency = arl_pkg::FixedLevelLatency,
    parameter int unsigned NodeDepth = 32,
    parameter int unsigned ActionDepth = 128,
    parameter string CycleFile = "",
    parameter string PostFile = ""
) (
    input  logic        clk,
    input  logic        rst_n,
    output logic        done,
    output int unsigned failures
);

  import arl_pkg::*;

  localparam int unsigned MaxCycles = 4096;
  localparam int unsigned MaxPosts = 1024;
  localparam int unsigned WalkInfoWidth = 2 + 1 + 5 + MaxBounds + NodeAddrWidth;
  localparam int unsigned InitLimit = 5000;

  typedef struct packed {
    logic valid;
    logic high;
    logic error;
    logic [4:0] branch;
    logic [MaxBounds-1:0] eq;
    logic [NodeAddrWidth-1:0] node_addr;
  } walk_info_t;

  typedef struct packed {
    logic           post_valid;
    logic [14:0]    post_index;
    slot_t          slot;
    action_result_t prev_action;
    logic           inject_valid;
    logic [1:0]     inject_mem;
    logic [15:0]    inject_addr;
    logic [9:0]     inject_bit0;
    logic [9:0]     inject_bit1;
    logic           inject_double;
    slot_t          exp_slot;
    action_result_t exp_action;
    walk_info_t     exp_walk;
    logic [1:0]     exp_corrected;
    logic [1:0]     exp_uncorrectable;
  } cycle_case_t;

  typedef struct packed {
    logic [TableWriteSeqWidth-1:0]  seq;
    logic [7:0]                     table_id;
    logic [TableWriteAddrWidth-1:0] addr;
    logic [TableWriteDataWidth-1:0] data;
  } post_case_t;

  cycle_case_t cycles[MaxCycles];
  post_case_t posts[MaxPosts];
  int unsigned cycle_count;
  int unsigned post_count;

  slot_t prev_slot;
  action_result_t prev_action;
  slot_t next_slot;
  action_result_t next_action;
  table_write_t cp_table_write;
  logic init_done;
  ecc_event_t ecc_event;
  logic [WalkInfoWidth-1:0] pe_walk_info;

  arl_fixed_level #(
      .Level      (Level),
      .NodeDepth  (NodeDepth),
      .ActionDepth(ActionDepth),
      .Latency    (Latency)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .prev_slot     (prev_slot),
      .prev_action   (prev_action),
      .next_slot     (next_slot),
      .next_action   (next_action),
      .cp_table_write(cp_table_write),
      .init_done     (init_done),
      .ecc_event     (ecc_event),
      .pe_walk_info  (pe_walk_info),
      .walker_walk_token  ('0),
      .walker_walk_control('0),
      .prev_walk_bound    ('0),
      .next_walk_bound    (),
      .walk_status        (),
      .walk_alloc_request (),
      .alloc_walk_response('0),
      .walk_alloc_free    (),
      .next_walk_amend    ('0),
      .prev_walk_amend    ()
  );

  task automatic load_cases();
    /*verilator no_inline_task*/
    int fd;
    string header;
    cycle_case_t cycle_record;
    post_case_t post_record;

    fd = $fopen(CycleFile, "r");
    if (fd == 0) $fatal(1, "TEST FAILED fixed_level: cannot open %s", CycleFile);
    void'($fgets(header, fd));
    cycle_count = 0;
    while (cycle_count < MaxCycles && $fscanf(
        fd, "%h\n", cycle_record
    ) == 1) begin
      cycles[cycle_count] = cycle_record;
      cycle_count++;
    end
    $fclose(fd);

    fd = $fopen(PostFile, "r");
    if (fd == 0) $fatal(1, "TEST FAILED fixed_level: cannot open %s", PostFile);
    void'($fgets(header, fd));
    post_count = 0;
    while (post_count < MaxPosts && $fscanf(
        fd, "%h\n", post_record
    ) == 1) begin
      posts[post_count] = post_record;
      post_count++;
    end
    $fclose(fd);
  endtask

  // Backdoor fault into the behavioral RAM model: one bit, or two bits of one granule
  task automatic inject_fault(cycle_case_t c);
    /*verilator no_inline_task*/
    case (c.inject_mem)
      2'd0: begin
        u_dut.u_mem.u_node_ram.gen_behavioral.mem[c.inject_addr][c.inject_bit0] ^= 1'b1;
        if (c.inject_double)
          u_dut.u_mem.u_node_ram.gen_behavioral.mem[c.inject_addr][c.inject_bit1] ^= 1'b1;
      end
      2'd1: begin
        u_dut.u_mem.u_length_ram.gen_behavioral.mem[c.inject_addr][c.inject_bit0] ^= 1'b1;
        if (c.inject_double)
          u_dut.u_mem.u_length_ram.gen_behavioral.mem[c.inject_addr][c.inject_bit1] ^= 1'b1;
      end
      2'd2: begin
        u_dut.u_mem.u_pointer_ram.gen_behavioral.mem[c.inject_addr][c.inject_bit0] ^= 1'b1;
        if (c.inject_double)
          u_dut.u_mem.u_pointer_ram.gen_behavioral.mem[c.inject_addr][c.inject_bit1] ^= 1'b1;
      end
      default: begin
        u_dut.u_mem.u_action_ram.gen_behavioral.mem[c.inject_addr][c.inject_bit0] ^= 1'b1;
        if (c.inject_double)
          u_dut.u_mem.u_action_ram.gen_behavioral.mem[c.inject_addr][c.inject_bit1] ^= 1'b1;
      end
    endcase
  endtask

  int unsigned reported;

  task automatic fail(string what, int unsigned line);
    /*verilator no_inline_task*/
    failures++;
    if (reported < 10) begin
      reported++;
      $display("level %0d: %s mismatch for stream line %0d (tag %h)", Level, what, line,
               cycles[line].slot.tag);
    end
  endtask

  task automatic check_slot(int unsigned line);
    /*verilator no_inline_task*/
    cycle_case_t c;
    walk_info_t  walk;
    c = cycles[line];
    walk = pe_walk_info;
    if (next_slot !== c.exp_slot) begin
      fail("next_slot", line);
      if (reported <= 3) $display("  got %h\n  exp %h", next_slot, c.exp_slot);
    end
    if (walk.valid !== c.exp_walk.valid) fail("walk valid", line);
    if (c.exp_walk.valid) begin
      if (walk.high !== c.exp_walk.high || walk.error !== c.exp_walk.error
          || walk.node_addr !== c.exp_walk.node_addr) begin
        fail("walk header", line);
      end
      if (!c.exp_walk.error && (walk.branch !== c.exp_walk.branch || walk.eq !== c.exp_walk.eq)) begin
        fail("walk branch", line);
      end
    end
  endtask

  task automatic check_action(int unsigned line);
    /*verilator no_inline_task*/
    cycle_case_t c;
    c = cycles[line];
    if (next_action.valid !== c.exp_action.valid) begin
      fail("next_action valid", line);
    end else if (c.exp_action.valid) begin
      if (next_action.error !== c.exp_action.error) fail("next_action error", line);
      if (!c.exp_action.error && next_action.action !== c.exp_action.action) begin
        fail("next_action value", line);
      end
    end
  endtask

  int unsigned expected_corrected;
  int unsigned expected_uncorrectable;
  int unsigned seen_corrected;
  int unsigned seen_uncorrectable;

  initial begin
    done = 1'b0;
    failures = 0;
    reported = 0;
    prev_slot = '0;
    prev_action = '0;
    cp_table_write = '0;
    expected_corrected = 0;
    expected_uncorrectable = 0;
    seen_corrected = 0;
    seen_uncorrectable = 0;
    load_cases();
    if (cycle_count == 0 || post_count == 0) begin
      $fatal(1, "TEST FAILED fixed_level: no stream for level %0d", Level);
    end

    @(posedge rst_n);
    for (int unsigned wait_cycles = 0; !init_done; wait_cycles++) begin
      if (wait_cycles == InitLimit) $fatal(1, "TEST FAILED fixed_level: init_done never rose");
      @(negedge clk);
    end
    @(negedge clk);

    // Line n drives its slot in cycle n and its prev_action in cycle n + 2. Its next_slot is
    // checked in cycle n + Latency and its next_action two cycles later.
    for (int unsigned cycle = 0; cycle < cycle_count + Latency + ActionLag + 1; cycle++) begin
      if (cycle < cycle_count) begin
        if (cycles[cycle].inject_valid) inject_fault(cycles[cycle]);
        prev_slot = cycles[cycle].slot;
        cp_table_write = '0;
        if (cycles[cycle].post_valid) begin
          cp_table_write.valid = 1'b1;
          cp_table_write.seq = posts[cycles[cycle].post_index].seq;
          cp_table_write.table_id = posts[cycles[cycle].post_index].table_id;
          cp_table_write.addr = posts[cycles[cycle].post_index].addr;
          cp_table_write.data = posts[cycles[cycle].post_index].data;
        end
        expected_corrected += cycles[cycle].exp_corrected;
        expected_uncorrectable += cycles[cycle].exp_uncorrectable;
      end else begin
        prev_slot = '0;
        cp_table_write = '0;
      end
      prev_action = (cycle >= ActionLag && cycle - ActionLag < cycle_count)
          ? cycles[cycle-ActionLag].prev_action : '0;

      if (cycle >= Latency && cycle - Latency < cycle_count) check_slot(cycle - Latency);
      if (cycle >= Latency + ActionLag && cycle - Latency - ActionLag < cycle_count) begin
        check_action(cycle - Latency - ActionLag);
      end
      if (ecc_event.corrected) seen_corrected++;
      if (ecc_event.uncorrectable) seen_uncorrectable++;
      @(negedge clk);
    end

    if (seen_corrected != expected_corrected || seen_uncorrectable != expected_uncorrectable) begin
      failures++;
      $display("level %0d: ECC events corrected %0d uncorrectable %0d, expected %0d and %0d", Level,
               seen_corrected, seen_uncorrectable, expected_corrected, expected_uncorrectable);
    end
    $display(
        "level %0d: %0d stream lines, %0d table writes, %0d corrected and %0d uncorrectable reads",
        Level, cycle_count, post_count, seen_corrected, seen_uncorrectable);
    done = 1'b1;
  end

endmodule
