// One fixed level under generated update passes, with the allocator played back from the stream
// Case records carry fixed field widths, wider than the arrays and words they index, and
// whole records are copied where only some fields are checked.
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off UNUSEDSIGNAL */
module arl_tb_fixed_level_walk #(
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
  import arl_walk_pkg::*;

  localparam int unsigned MaxCycles = 8192;
  localparam int unsigned MaxPosts = 2048;
  localparam int unsigned WalkInfoWidth = 2 + 1 + 5 + MaxBounds + NodeAddrWidth;
  localparam int unsigned InitLimit = 5000;
  localparam int unsigned ResponseDelay = 2;

  typedef struct packed {
    logic           post_valid;
    logic [14:0]    post_index;
    slot_t          slot;
    logic           inject_valid;
    logic [1:0]     inject_mem;
    logic [15:0]    inject_addr;
    logic [9:0]     inject_bit0;
    logic [9:0]     inject_bit1;
    logic           inject_double;
    walk_token_t    token;
    logic           start;
    logic           drop;
    walk_bound_t    prev_high;
    walk_bound_t    prev_low;
    logic           amend_low;
    logic           amend_high;
    logic           answer_push;
    alloc_answer_e  answer;
    logic [12:0]    answer_block;
    slot_t          exp_slot;
    action_result_t exp_action;
    logic [1:0]     exp_corrected;
    logic [1:0]     exp_uncorrectable;
    logic           check_bound;
    logic           check_node_high;
    logic           check_node_low;
    walk_bound_t    exp_high;
    walk_bound_t    exp_low;
    logic           check_status;
    walk_status_t   exp_status;
    logic           request_push;
    owner_tag_t     exp_request;
    logic           free_push;
    logic [12:0]    exp_free_block;
    owner_tag_t     exp_free_tag;
    logic           end_of_case;
  } walk_case_t;

  typedef struct packed {
    logic [TableWriteSeqWidth-1:0]  seq;
    logic [7:0]                     table_id;
    logic [TableWriteAddrWidth-1:0] addr;
    logic [TableWriteDataWidth-1:0] data;
  } post_case_t;

  walk_case_t cycles[MaxCycles];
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
  walk_token_t walker_walk_token;
  walk_control_t walker_walk_control;
  walk_bound_t [1:0] prev_walk_bound;
  walk_bound_t [1:0] next_walk_bound;
  walk_status_t walk_status;
  alloc_request_t walk_alloc_request;
  alloc_response_t alloc_walk_response;
  alloc_free_t walk_alloc_free;
  walk_amend_t next_walk_amend;
  walk_amend_t prev_walk_amend;

  arl_fixed_level #(
      .Level      (Level),
      .NodeDepth  (NodeDepth),
      .ActionDepth(ActionDepth),
      .Latency    (Latency)
  ) u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .prev_slot          (prev_slot),
      .prev_action        (prev_action),
      .next_slot          (next_slot),
      .next_action        (next_action),
      .cp_table_write     (cp_table_write),
      .init_done          (init_done),
      .ecc_event          (ecc_event),
      .pe_walk_info       (pe_walk_info),
      .walker_walk_token  (walker_walk_token),
      .walker_walk_control(walker_walk_control),
      .prev_walk_bound    (prev_walk_bound),
      .next_walk_bound    (next_walk_bound),
      .walk_status        (walk_status),
      .walk_alloc_request (walk_alloc_request),
      .alloc_walk_response(alloc_walk_response),
      .walk_alloc_free    (walk_alloc_free),
      .next_walk_amend    (next_walk_amend),
      .prev_walk_amend    (prev_walk_amend)
  );

  task automatic load_cases();
    /*verilator no_inline_task*/
    int fd;
    string header;
    walk_case_t cycle_record;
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
  task automatic inject_fault(walk_case_t c);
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
    if (reported < 20) begin
      reported++;
      $display("level %0d walk: %s mismatch at stream line %0d", Level, what, line);
    end
  endtask

  task automatic check_slot(int unsigned line);
    /*verilator no_inline_task*/
    walk_case_t c;
    c = cycles[line];
    if (next_slot !== c.exp_slot) begin
      fail("next_slot", line);
      if (reported <= 3) $display("  got %h\n  exp %h", next_slot, c.exp_slot);
    end
  endtask

  task automatic check_action(int unsigned line);
    /*verilator no_inline_task*/
    walk_case_t c;
    c = cycles[line];
    if (next_action.valid !== c.exp_action.valid) begin
      fail("next_action valid", line);
    end else if (c.exp_action.valid) begin
      if (next_action.error !== c.exp_action.error) fail("next_action error", line);
      if (!c.exp_action.error && next_action.action !== c.exp_action.action) begin
        fail("next_action value", line);
        if (reported <= 6) $display("  got %h exp %h", next_action.action, c.exp_action.action);
      end
    end
  endtask

  task automatic check_bound(walk_bound_t got, walk_bound_t exp, logic check_node, string name,
                             int unsigned line);
    /*verilator no_inline_task*/
    walk_bound_t got_masked;
    got_masked = got;
    if (!check_node) got_masked.node = exp.node;
    if (got_masked !== exp) begin
      fail({name, " bound"}, line);
      $display("  got present %0d path %0d node %0d len %0d found %0d placed %0d", got.present,
               got.path, got.node, got.remembered_len, got.found, got.placed);
      $display("  exp present %0d path %0d node %0d len %0d found %0d placed %0d", exp.present,
               exp.path, exp.node, exp.remembered_len, exp.found, exp.placed);
    end
  endtask

  // Allocator stand-in: answers in stream order, two cycles after each request
  alloc_response_t answers[$];
  owner_tag_t expected_requests[$];
  alloc_free_t expected_frees[$];
  alloc_response_t response_pipe[ResponseDelay];

  int unsigned expected_corrected;
  int unsigned expected_uncorrectable;
  int unsigned seen_corrected;
  int unsigned seen_uncorrectable;
  int unsigned seen_requests;
  int unsigned seen_frees;
  int unsigned bound_checks;
  int unsigned status_checks;

  initial begin
    done = 1'b0;
    failures = 0;
    reported = 0;
    prev_slot = '0;
    prev_action = '0;
    cp_table_write = '0;
    walker_walk_token = '0;
    walker_walk_control = '0;
    prev_walk_bound = '0;
    alloc_walk_response = '0;
    next_walk_amend = '0;
    expected_corrected = 0;
    expected_uncorrectable = 0;
    seen_corrected = 0;
    seen_uncorrectable = 0;
    seen_requests = 0;
    seen_frees = 0;
    bound_checks = 0;
    status_checks = 0;
    for (int unsigned stage = 0; stage < ResponseDelay; stage++) response_pipe[stage] = '0;
    load_cases();
    if (cycle_count == MaxCycles || post_count == MaxPosts) begin
      $fatal(1, "TEST FAILED fixed_level: walk stream of level %0d longer than the arrays", Level);
    end
    if (cycle_count == 0 || post_count == 0) begin
      $fatal(1, "TEST FAILED fixed_level: no walk stream for level %0d", Level);
    end

    @(posedge rst_n);
    for (int unsigned wait_cycles = 0; !init_done; wait_cycles++) begin
      if (wait_cycles == InitLimit) $fatal(1, "TEST FAILED fixed_level: init_done never rose");
      @(negedge clk);
    end
    @(negedge clk);

    // Line n drives its inputs in cycle n. Its next_slot is checked in cycle n + Latency, and the
    // bound and status checks of a line look at the registered outputs in cycle n.
    for (int unsigned cycle = 0; cycle < cycle_count + Latency + ActionLag + 1; cycle++) begin
      walk_case_t c;
      c = cycle < cycle_count ? cycles[cycle] : '0;

      if (cycle < cycle_count) begin
        if (c.inject_valid) inject_fault(c);
        prev_slot = c.slot;
        cp_table_write = '0;
        if (c.post_valid) begin
          cp_table_write.valid = 1'b1;
          cp_table_write.seq = posts[c.post_index].seq;
          cp_table_write.table_id = posts[c.post_index].table_id;
          cp_table_write.addr = posts[c.post_index].addr;
          cp_table_write.data = posts[c.post_index].data;
        end
        walker_walk_token = c.token;
        walker_walk_control.start = c.start;
        walker_walk_control.drop = c.drop;
        prev_walk_bound[0] = c.prev_low;
        prev_walk_bound[1] = c.prev_high;
        next_walk_amend.low = c.amend_low;
        next_walk_amend.high = c.amend_high;
        if (c.answer_push) begin
          alloc_response_t answer;
          answer.valid  = 1'b1;
          answer.answer = c.answer;
          answer.block  = c.answer_block;
          answers.push_back(answer);
        end
        if (c.request_push) expected_requests.push_back(c.exp_request);
        if (c.free_push) begin
          alloc_free_t free;
          free.valid = 1'b1;
          free.block = c.exp_free_block;
          free.tag   = c.exp_free_tag;
          expected_frees.push_back(free);
        end
        expected_corrected += c.exp_corrected;
        expected_uncorrectable += c.exp_uncorrectable;
      end else begin
        prev_slot = '0;
        cp_table_write = '0;
        walker_walk_control = '0;
        next_walk_amend = '0;
      end

      // Allocator: a request seen now is answered two cycles later
      alloc_walk_response = response_pipe[ResponseDelay-1];
      for (int stage = ResponseDelay - 1; stage > 0; stage--) begin
        response_pipe[stage] = response_pipe[stage-1];
      end
      response_pipe[0] = '0;
      if (walk_alloc_request.valid) begin
        seen_requests++;
        if (expected_requests.size() == 0) begin
          fail("unexpected block request", cycle);
        end else begin
          owner_tag_t expected;
          expected = expected_requests.pop_front();
          if (walk_alloc_request.tag !== expected) begin
            fail("block request tag", cycle);
            $display("  got %h exp %h", walk_alloc_request.tag, expected);
          end
        end
        if (answers.size() == 0) begin
          fail("request without an answer", cycle);
        end else begin
          response_pipe[0] = answers.pop_front();
        end
      end

      if (walk_alloc_free.valid) begin
        seen_frees++;
        if (expected_frees.size() == 0) begin
          fail("unexpected free", cycle);
        end else begin
          alloc_free_t expected;
          expected = expected_frees.pop_front();
          if (walk_alloc_free.block !== expected.block || walk_alloc_free.tag !== expected.tag) begin
            fail("free", cycle);
            $display("  got %h %h exp %h %h", walk_alloc_free.block, walk_alloc_free.tag,
                     expected.block, expected.tag);
          end
        end
      end

      if (c.check_bound) begin
        bound_checks++;
        check_bound(next_walk_bound[0], c.exp_low, c.check_node_low, "low", cycle);
        check_bound(next_walk_bound[1], c.exp_high, c.check_node_high, "high", cycle);
      end
      if (c.check_status) begin
        status_checks++;
        if (walk_status !== c.exp_status) begin
          fail("status", cycle);
          $display("  got %b exp %b (ecc_abort rebuild bad retry no_root)", walk_status,
                   c.exp_status);
        end
      end
      if (c.end_of_case) begin
        if (expected_requests.size() != 0) fail("missing block request", cycle);
        if (expected_frees.size() != 0) fail("missing free", cycle);
        if (answers.size() != 0) fail("unused allocator answer", cycle);
        expected_requests.delete();
        expected_frees.delete();
        answers.delete();
      end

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
      $display("level %0d walk: ECC events corrected %0d uncorrectable %0d, expected %0d and %0d",
               Level, seen_corrected, seen_uncorrectable, expected_corrected,
               expected_uncorrectable);
    end
    if (bound_checks == 0 || status_checks == 0) begin
      failures++;
      $display("level %0d walk: the stream checked no bound or no status", Level);
    end
    $display(
        "level %0d walk: %0d stream lines, %0d bound and %0d status checks, %0d requests, %0d frees",
        Level, cycle_count, bound_checks, status_checks, seen_requests, seen_frees);
    done = 1'b1;
  end

endmodule
