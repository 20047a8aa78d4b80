// Compare engine testbench: generated nodes and keys against full-value expectations
// Case records carry fixed field widths, wider than the arrays and words they index, and
// whole records are copied where only some fields are checked.
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off UNUSEDSIGNAL */
module arl_tb_fixed_pe;

  import arl_pkg::*;

  localparam int unsigned MaxNodes = 1024;
  localparam int unsigned MaxKeys = 16384;
  localparam int unsigned WalkInfoWidth = 2 + 1 + 5 + MaxBounds + NodeAddrWidth;
  localparam int unsigned EngineStages = 4;
  localparam int unsigned WatchdogCycles = MaxKeys + 1000;
  localparam string NodeFile = "dv/tests/cases/fixed_pe_nodes.hex";
  localparam string KeyFile = "dv/tests/cases/fixed_pe_keys.hex";

  typedef struct packed {
    fixed_node_t   node;
    leaf_ext_t     leaf_ext;
    length_word_t  length;
    pointer_word_t pointer;
  } node_case_t;

  typedef struct packed {
    logic [15:0]                node_index;
    logic [KeyWidth-1:0]        key;
    logic [2:0]                 kind;
    logic [LenWidth-1:0]        match_len;
    logic [ActionWidth-1:0]     match_action;
    logic                       action_valid;
    logic                       action_error;
    logic [ActionWidth-1:0]     action_value;
    logic                       node_error;
    logic                       child_error;
    logic [4:0]                 exp_branch;
    logic [MaxBounds-1:0]       exp_eq;
    logic [LenWidth-1:0]        exp_length;
    logic                       exp_win;
    logic [NodeAddrWidth-1:0]   exp_child_addr;
    logic [ActionAddrWidth-1:0] exp_action_addr;
    logic [LevelIdWidth-1:0]    exp_leaf_level;
    logic [NodeAddrWidth-1:0]   exp_leaf_addr;
  } key_case_t;

  typedef struct packed {
    logic valid;
    logic high;
    logic error;
    logic [4:0] branch;
    logic [MaxBounds-1:0] eq;
    logic [NodeAddrWidth-1:0] node_addr;
  } walk_info_t;

  node_case_t nodes[MaxNodes];
  key_case_t keys[MaxKeys];
  int unsigned node_count;
  int unsigned key_count;

  logic clk;
  logic rst_n;

  // Stimulus, one key per cycle
  slot_t slot_in;
  logic read_in;
  fixed_node_t node_in;
  leaf_ext_t leaf_ext_in;
  logic node_error_in;
  action_result_t action_in;
  length_word_t length_in;
  pointer_word_t pointer_in;
  logic child_error_in;

  // Two engines: an inner level and the leaf level
  slot_t inner_slot;
  logic inner_action_read;
  logic [ActionAddrWidth-1:0] inner_action_addr;
  logic [WalkInfoWidth-1:0] inner_walk;
  slot_t leaf_slot;
  logic leaf_action_read;
  logic [ActionAddrWidth-1:0] leaf_action_addr;
  logic [WalkInfoWidth-1:0] leaf_walk;

  arl_fixed_pe #(
      .Level(2)
  ) u_inner (
      .clk               (clk),
      .rst_n             (rst_n),
      .level_pe_slot     (slot_in),
      .level_pe_read     (read_in),
      .mem_pe_node       (node_in),
      .mem_pe_leaf_ext   (leaf_ext_in),
      .mem_pe_node_error (node_error_in),
      .level_pe_action   (action_in),
      .mem_pe_length     (length_in),
      .mem_pe_pointer    (pointer_in),
      .mem_pe_child_error(child_error_in),
      .pe_level_slot     (inner_slot),
      .pe_mem_action_read(inner_action_read),
      .pe_mem_action_addr(inner_action_addr),
      .pe_walk_info      (inner_walk)
  );

  arl_fixed_pe #(
      .Level(FixedLevels - 1)
  ) u_leaf (
      .clk               (clk),
      .rst_n             (rst_n),
      .level_pe_slot     (slot_in),
      .level_pe_read     (read_in),
      .mem_pe_node       (node_in),
      .mem_pe_leaf_ext   (leaf_ext_in),
      .mem_pe_node_error (node_error_in),
      .level_pe_action   (action_in),
      .mem_pe_length     (length_in),
      .mem_pe_pointer    (pointer_in),
      .mem_pe_child_error(child_error_in),
      .pe_level_slot     (leaf_slot),
      .pe_mem_action_read(leaf_action_read),
      .pe_mem_action_addr(leaf_action_addr),
      .pe_walk_info      (leaf_walk)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Case files
  task automatic load_cases();
    /*verilator no_inline_task*/
    int fd;
    string header;
    node_case_t node_record;
    key_case_t key_record;

    fd = $fopen(NodeFile, "r");
    if (fd == 0) $fatal(1, "TEST FAILED fixed_pe: cannot open %s", NodeFile);
    void'($fgets(header, fd));
    node_count = 0;
    while (node_count < MaxNodes && $fscanf(
        fd, "%h\n", node_record
    ) == 1) begin
      nodes[node_count] = node_record;
      node_count++;
    end
    $fclose(fd);

    fd = $fopen(KeyFile, "r");
    if (fd == 0) $fatal(1, "TEST FAILED fixed_pe: cannot open %s", KeyFile);
    void'($fgets(header, fd));
    key_count = 0;
    while (key_count < MaxKeys && $fscanf(
        fd, "%h\n", key_record
    ) == 1) begin
      keys[key_count] = key_record;
      key_count++;
    end
    $fclose(fd);
  endtask

  function automatic slot_t case_slot(int unsigned index);
    slot_t slot;
    slot = '0;
    slot.kind = slot_kind_e'(keys[index].kind);
    slot.seq = TableWriteSeqWidth'(index);
    slot.vrf = VrfWidth'(index * 5);
    slot.family = index[2];
    slot.key = keys[index].key;
    slot.hash = HashWidth'(index * 3);
    slot.tag = TagWidth'(index);
    slot.next_level = 4'(index % 16);
    slot.next_addr = NodeAddrWidth'(index * 7919);
    slot.match_len = keys[index].match_len;
    slot.match_action = keys[index].match_action;
    slot.matched = index[0];
    slot.default_hit = index[1];
    slot.error = 1'b0;
    return slot;
  endfunction

  int unsigned failures;
  int unsigned checked;
  int unsigned wins;
  int unsigned equal_hits;

  task automatic fail(string what, int unsigned index, string engine);
    /*verilator no_inline_task*/
    failures++;
    if (failures <= 10) begin
      $display("mismatch %s key %0d (%s): node %0d key %032x", what, index, engine,
               keys[index].node_index, keys[index].key);
    end
  endtask

  // Expected slot, action request and walk info of one engine
  task automatic check_engine(int unsigned index, string engine, bit leaf, slot_t out_slot,
                              logic action_read, logic [ActionAddrWidth-1:0] action_addr,
                              logic [WalkInfoWidth-1:0] walk_word);
    /*verilator no_inline_task*/
    key_case_t c;
    slot_t expect_slot;
    walk_info_t walk;
    logic read_error;
    logic token;

    c = keys[index];
    walk = walk_word;
    read_error = c.node_error || c.child_error;
    token = c.kind == SlotTokenLow || c.kind == SlotTokenHigh;

    expect_slot = case_slot(index);
    if (c.action_valid) expect_slot.match_action = c.action_value;
    if (c.action_error || read_error) expect_slot.error = 1'b1;
    if (read_error) begin
      expect_slot.next_level = LevelNone;
    end else begin
      if (c.exp_win) begin
        expect_slot.match_len = c.exp_length;
        expect_slot.matched = 1'b1;
        expect_slot.default_hit = 1'b0;
      end
      if (!leaf) begin
        expect_slot.next_level = 4'd3;
        expect_slot.next_addr  = c.exp_child_addr;
      end else begin
        expect_slot.next_level = c.exp_leaf_level;
        if (c.exp_leaf_level == LevelSpareFirst) expect_slot.next_addr = c.exp_leaf_addr;
      end
    end

    if (out_slot !== expect_slot) fail("next slot", index, engine);
    if (action_read !== (c.exp_win && !read_error)) fail("action read", index, engine);
    if (c.exp_win && !read_error && action_addr !== c.exp_action_addr) begin
      fail("action address", index, engine);
    end
    if (walk.valid !== token) fail("walk valid", index, engine);
    if (token) begin
      if (walk.high !== (c.kind == SlotTokenHigh)) fail("walk high", index, engine);
      if (walk.error !== read_error) fail("walk error", index, engine);
      if (walk.node_addr !== case_slot(index).next_addr) fail("walk node address", index, engine);
      if (!read_error && walk.branch !== c.exp_branch) fail("walk branch", index, engine);
      if (!read_error && walk.eq !== c.exp_eq) fail("walk equality flags", index, engine);
    end
    checked++;
  endtask

  initial begin
    rst_n = 1'b0;
    read_in = 1'b0;
    slot_in = '0;
    node_in = '0;
    leaf_ext_in = '0;
    node_error_in = 1'b0;
    action_in = '0;
    length_in = '0;
    pointer_in = '0;
    child_error_in = 1'b0;
    failures = 0;
    checked = 0;
    wins = 0;
    equal_hits = 0;
    load_cases();
    if (key_count == 0 || node_count == 0) $fatal(1, "TEST FAILED fixed_pe: no cases loaded");

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    // Stage n of key c is driven in cycle c + n, its result is checked in cycle c + 4
    for (int unsigned cycle = 0; cycle < key_count + EngineStages; cycle++) begin
      if (cycle < key_count) begin
        slot_in = case_slot(cycle);
        read_in = 1'b1;
        node_in = nodes[keys[cycle].node_index].node;
        leaf_ext_in = nodes[keys[cycle].node_index].leaf_ext;
        node_error_in = keys[cycle].node_error;
      end else begin
        slot_in = '0;
        read_in = 1'b0;
      end
      if (cycle >= 1 && cycle - 1 < key_count) begin
        action_in.valid  = keys[cycle-1].action_valid;
        action_in.error  = keys[cycle-1].action_error;
        action_in.action = keys[cycle-1].action_value;
      end else begin
        action_in = '0;
      end
      if (cycle >= 3 && cycle - 3 < key_count) begin
        length_in = nodes[keys[cycle-3].node_index].length;
        pointer_in = nodes[keys[cycle-3].node_index].pointer;
        child_error_in = keys[cycle-3].child_error;
      end else begin
        child_error_in = 1'b0;
      end
      if (cycle >= EngineStages) begin
        check_engine(cycle - EngineStages, "inner", 1'b0, inner_slot, inner_action_read,
                     inner_action_addr, inner_walk);
        check_engine(cycle - EngineStages, "leaf", 1'b1, leaf_slot, leaf_action_read,
                     leaf_action_addr, leaf_walk);
        if (keys[cycle-EngineStages].exp_win) wins++;
        if (keys[cycle-EngineStages].exp_eq != '0) equal_hits++;
      end
      @(negedge clk);
    end

    if (checked != 2 * key_count) begin
      $fatal(1, "TEST FAILED fixed_pe: checked %0d results of %0d", checked, 2 * key_count);
    end
    if (failures != 0) begin
      $fatal(1, "TEST FAILED fixed_pe: %0d mismatches in %0d results", failures, checked);
    end
    $display("%0d nodes, %0d keys, %0d wins, %0d exact bound hits", node_count, key_count, wins,
             equal_hits);
    $display("TEST PASSED fixed_pe");
    $finish;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "TEST FAILED fixed_pe: watchdog");
  end

endmodule
