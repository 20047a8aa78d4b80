// Spare levels with their shared pool, against a model of the lookup rules
module arl_tb_spare_level;

  // The model helpers take a few fields out of wide words, and the reset also gates counters
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off SYNCASYNCNET */

  import arl_pkg::*;
  import arl_spare_pkg::*;
  import arl_walk_pkg::*;

  localparam int unsigned WatchdogCycles = 200000;
  localparam int unsigned ChainLatency = SpareLevels * SpareLevelLatency;
  localparam int unsigned TwInFlight = 4;

  // Pages: level 1 owns 1 and 6, level 2 owns 2, level 3 owns 3, page 4 belongs to level 2 and
  // is addressed by level 1 to get an owner error, page 5 has no owner.
  localparam int unsigned PageLevel1 = 1;
  localparam int unsigned PageLevel2 = 2;
  localparam int unsigned PageLevel3 = 3;
  localparam int unsigned PageForeign = 4;
  localparam int unsigned PageUnowned = 5;
  localparam int unsigned PageMoved = 6;
  localparam int unsigned PageSwap = 7;
  localparam int unsigned PageFillerFirst = 8;
  localparam int unsigned FillerPages = 8;
  localparam int unsigned PageMeetSoftware = 30;
  localparam int unsigned PageMeetAllocator = 31;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Design
  slot_t [SpareLevels:0] chain_slot;
  action_result_t [SpareLevels:0] chain_action;
  spare_node_req_t [SpareLevels-1:0] level_mem_node_req;
  spare_node_resp_t [SpareLevels-1:0] mem_level_node_resp;
  spare_action_req_t [SpareLevels-1:0] level_mem_action_req;
  spare_action_resp_t [SpareLevels-1:0] mem_level_action_resp;
  spare_walk_info_t [SpareLevels-1:0] walk_info;
  table_write_t cp_table_write;
  logic init_done;
  ecc_event_t ecc_event;
  ecc_event_t scrub_event;

  // Scrub access points, connected only for the scrub phase at the end
  logic scrub_connect;
  access_slot_t [SpareLevels-1:0] scrub_node_access;
  access_slot_t [SpareLevels-1:0] scrub_action_access;

  for (genvar level = 0; level < SpareLevels; level++) begin : gen_scrub_access
    assign scrub_node_access[level] = scrub_connect ? access_slot_of(
        chain_slot[level].kind, chain_slot[level].key[ScrubTargetWidth-1:0]
    ) : '0;
    assign scrub_action_access[level] = scrub_connect ? access_slot_of(
        chain_slot[level+1].kind, chain_slot[level+1].key[ScrubTargetWidth-1:0]
    ) : '0;
  end

  // Update walk: the testbench plays the walker head, fixed level 5 and the allocator
  walk_token_t walk_token;
  walk_control_t walk_control;
  walk_bound_t [SpareLevels:0][1:0] walk_bound;
  walk_amend_t [SpareLevels:0] walk_amend;
  walk_status_t [SpareLevels-1:0] walk_status;
  alloc_request_t [SpareLevels-1:0] alloc_request;
  alloc_response_t [SpareLevels-1:0] alloc_response;
  alloc_free_t [SpareLevels-1:0] alloc_free;
  spare_pending_load_t [SpareLevels-1:0] level_mem_pending;
  owner_write_t owner_write;

  for (genvar level = 0; level < SpareLevels; level++) begin : gen_level
    arl_spare_level #(
        .SpareLevel(level + 1)
    ) u_level (
        .clk                  (clk),
        .rst_n                (rst_n),
        .prev_slot            (chain_slot[level]),
        .prev_action          (chain_action[level]),
        .next_slot            (chain_slot[level+1]),
        .next_action          (chain_action[level+1]),
        .level_mem_node_req   (level_mem_node_req[level]),
        .mem_level_node_resp  (mem_level_node_resp[level]),
        .level_mem_action_req (level_mem_action_req[level]),
        .mem_level_action_resp(mem_level_action_resp[level]),
        .pe_walk_info         (walk_info[level]),
        .walker_walk_token    (walk_token),
        .walker_walk_control  (walk_control),
        .prev_walk_bound      (walk_bound[level]),
        .next_walk_bound      (walk_bound[level+1]),
        .walk_status          (walk_status[level]),
        .walk_alloc_request   (alloc_request[level]),
        .alloc_walk_response  (alloc_response[level]),
        .walk_alloc_free      (alloc_free[level]),
        .next_walk_amend      (walk_amend[level+1]),
        .prev_walk_amend      (walk_amend[level]),
        .level_mem_pending    (level_mem_pending[level])
    );
  end

  arl_spare_mem u_mem (
      .clk                  (clk),
      .rst_n                (rst_n),
      .level_mem_node_req   (level_mem_node_req),
      .mem_level_node_resp  (mem_level_node_resp),
      .level_mem_action_req (level_mem_action_req),
      .mem_level_action_resp(mem_level_action_resp),
      .cp_table_write       (cp_table_write),
      .level_mem_pending    (level_mem_pending),
      .alloc_mem_owner_write(owner_write),
      .level_mem_node_access  (scrub_node_access),
      .level_mem_action_access(scrub_action_access),
      .init_done            (init_done),
      .ecc_event            (ecc_event),
      .scrub_event          (scrub_event)
  );

  // Failure reporting
  int unsigned errors;
  string first_error;

  function automatic void fail(string why);
    if (errors == 0) first_error = why;
    if (errors < 10) $display("error: %s", why);
    errors++;
  endfunction

  // Model tables, written from the table writes the testbench posts
  spare_owner_t model_owner[SparePages];
  spare_node_t model_node[int unsigned];
  logic [ActionWidth-1:0] model_action[int unsigned];
  int unsigned node_fault[int unsigned];
  int unsigned action_fault[int unsigned];

  // Walk stage view expected from each level for the slot being modelled
  spare_walk_info_t walk_expect[SpareLevels];

  // Coverage of the cases the test must reach
  int unsigned reads_at_level[SpareLevels+1];
  int unsigned wins_at_level[SpareLevels+1];
  int unsigned descents_at_level[SpareLevels+1];
  int unsigned stale_sibling_stops;
  int unsigned owner_errors;
  int unsigned owner_meets = 0;
  int unsigned owner_window_lookups;
  int unsigned action_owner_errors;
  int unsigned ecc_errors_seen;
  int unsigned bound_count_seen[2][8];
  int unsigned expected_corrected;
  int unsigned expected_uncorrectable;
  int unsigned seen_corrected;
  int unsigned seen_uncorrectable;

  function automatic spare_node_t node_of(int unsigned node);
    return model_node.exists(node) ? model_node[node] : '0;
  endfunction

  function automatic logic [ActionWidth-1:0] action_of(int unsigned addr);
    return model_action.exists(addr) ? model_action[addr] : '0;
  endfunction

  function automatic int unsigned node_fault_of(input int unsigned node);
    return node_fault.exists(node) ? node_fault[node] : 0;
  endfunction

  function automatic int unsigned action_fault_of(input int unsigned addr);
    return action_fault.exists(addr) ? action_fault[addr] : 0;
  endfunction

  // Owner entry as a read in the given cycle sees it. The last owner change takes effect in the
  // cycle after its table-write slot is at spare level 1, for every level and for node and
  // action reads alike.
  logic owner_change_pending;
  int unsigned owner_change_page;
  int unsigned owner_change_cycle;
  spare_owner_t owner_change_old;

  function automatic logic owner_is(input int unsigned page, input int unsigned level,
                                    input int unsigned when);
    spare_owner_t owner;
    owner = model_owner[page];
    if (owner_change_pending && page == owner_change_page && when <= owner_change_cycle) begin
      owner = owner_change_old;
    end
    return owner.valid && owner.level == 2'(level);
  endfunction

  // Lookup rules of the three spare levels, one level after the other
  function automatic void model_walk(input slot_t slot_in, input action_result_t action_in,
                                     output slot_t slot_out, output action_result_t action_out);
    slot_t slot;
    action_result_t carried;
    slot = slot_in;
    carried = action_in;
    for (int level = 1; level <= SpareLevels; level++) begin
      action_result_t produced;
      logic reads;
      produced = '0;
      walk_expect[level-1] = '0;
      if (carried.valid) slot.match_action = carried.action;
      if (carried.error) slot.error = 1'b1;
      reads = (slot.kind == SlotLookup || slot.kind == SlotTokenLow || slot.kind == SlotTokenHigh)
          && (slot.next_level == LevelIdWidth'(5 + level));
      if (reads) begin
        int unsigned node;
        int unsigned page;
        node = int'(slot.next_addr[15:0]);
        page = node >> 10;
        reads_at_level[level]++;
        if (!owner_is(page, level, cycle + (level - 1) * SpareLevelLatency)) begin
          slot.error = 1'b1;
          slot.next_level = LevelNone;
          owner_errors++;
        end else begin
          if (node_fault_of(node) == 1) expected_corrected++;
          if (node_fault_of(node) == 2) begin
            expected_uncorrectable++;
            ecc_errors_seen++;
            slot.error = 1'b1;
            slot.next_level = LevelNone;
          end else begin
            spare_node_t word;
            int unsigned limit;
            int unsigned branch;
            logic [LenWidth-1:0] length;
            word  = node_of(node);
            limit = int'(word.count);
            if (slot.family == FamilyIpv6 && limit > 2) limit = 2;
            branch = 0;
            for (int unsigned bound = 0; bound < limit; bound++) begin
              if (slot.family == FamilyIpv6) begin
                if (slot.key >= word.bounds[128*bound+:128]) branch++;
              end else begin
                if (slot.key[127:96] >= word.bounds[32*bound+:32]) branch++;
              end
            end
            bound_count_seen[slot.family][word.count]++;
            walk_expect[level-1].valid  = 1'b1;
            walk_expect[level-1].kind   = slot.kind;
            walk_expect[level-1].node   = SpareNodeWidth'(node);
            walk_expect[level-1].branch = SpareBranchWidth'(branch);
            for (int unsigned bound = 0; bound < limit; bound++) begin
              walk_expect[level-1].equal[bound] = (slot.family == FamilyIpv6)
                  ? slot.key == word.bounds[128*bound+:128]
                  : slot.key[127:96] == word.bounds[32*bound+:32];
            end
            length = word.length[branch];
            slot.next_level = LevelNone;
            if (length > slot.match_len) begin
              int unsigned addr;
              addr = node * 8 + int'(word.slot[branch]);
              slot.match_len = length;
              slot.matched = 1'b1;
              slot.default_hit = 1'b0;
              produced.valid = 1'b1;
              produced.action = action_of(addr);
              if (!owner_is(page, level, cycle + level * SpareLevelLatency)) begin
                produced.error = 1'b1;
                action_owner_errors++;
              end else if (action_fault_of(addr) == 1) begin
                expected_corrected++;
              end else if (action_fault_of(addr) == 2) begin
                expected_uncorrectable++;
                produced.error = 1'b1;
              end
              wins_at_level[level]++;
            end
            if (level < SpareLevels && word.child_occupancy[branch]) begin
              slot.next_level = LevelIdWidth'(6 + level);
              slot.next_addr  = NodeAddrWidth'(word.child_block * 8 + branch);
              descents_at_level[level]++;
            end else if (level < SpareLevels && word.child_occupancy != '0) begin
              stale_sibling_stops++;
            end
          end
        end
      end
      carried = produced;
    end
    slot_out   = slot;
    action_out = carried;
  endfunction

  // Cycle engine: one slot per falling edge, results checked at their fixed latency
  int unsigned cycle;
  slot_t expected_slot[int unsigned];
  action_result_t expected_action[int unsigned];
  action_result_t drive_action[int unsigned];
  table_write_t pending_write[$];
  int unsigned tw_launch[$];
  logic [TableWriteSeqWidth-1:0] next_seq;
  int unsigned checked_slots;
  int unsigned checked_walks;
  spare_walk_info_t expected_walk[SpareLevels][int unsigned];
  int unsigned checked_actions;

  function automatic string slot_text(slot_t slot);
    /* verilator no_inline_task */
    return $sformatf(
        "kind %0d tag %h level %0d addr %h len %0d action %h matched %0b default %0b error %0b",
        slot.kind,
        slot.tag,
        slot.next_level,
        slot.next_addr,
        slot.match_len,
        slot.match_action,
        slot.matched,
        slot.default_hit,
        slot.error
    );
  endfunction

  // Slot engine. Verilator inlines a task at every call, so the callers only hand their slot to
  // this one process, which keeps a single copy of the checks and of the lookup model. A caller
  // resumes one time unit after the falling edge, when the engine is sure to be done with it.
  slot_t step_slot;
  action_result_t step_action;
  int unsigned step_asked = 0;
  int unsigned step_done = 0;

  task automatic step(input slot_t slot, input action_result_t action);
    /*verilator no_inline_task*/
    step_slot = slot;
    step_action = action;
    step_asked++;
    @(negedge clk);
    #1;
    if (step_done != step_asked) $fatal(1, "TEST FAILED spare_level: slot engine out of step");
  endtask

  always @(negedge clk) begin
    if (step_done != step_asked) begin
      step_engine(step_slot, step_action);
      step_done = step_asked;
    end
  end

  task automatic step_engine(input slot_t slot, input action_result_t action);
    /*verilator no_inline_task*/
    slot_t model_slot;
    action_result_t model_action_out;
    cycle++;

    // Compare what left level 3 in this cycle
    if (expected_slot.exists(cycle)) begin
      slot_t want;
      slot_t got;
      want = expected_slot[cycle];
      got  = chain_slot[SpareLevels];
      if (want.error) begin
        want.match_action = '0;
        got.match_action  = '0;
      end
      if (got !== want) begin
        fail($sformatf(
             "cycle %0d slot\n  got  %s\n  want %s", cycle, slot_text(got), slot_text(want)));
      end
      checked_slots++;
      expected_slot.delete(cycle);
    end
    if (expected_action.exists(cycle)) begin
      action_result_t want;
      action_result_t got;
      want = expected_action[cycle];
      got  = chain_action[SpareLevels];
      if (got.valid !== want.valid || (want.valid && got.error !== want.error)
          || (want.valid && !want.error && got.action !== want.action)) begin
        fail($sformatf(
             "cycle %0d action got %0b/%h/%0b want %0b/%h/%0b",
             cycle,
             got.valid,
             got.action,
             got.error,
             want.valid,
             want.action,
             want.error
             ));
      end
      checked_actions++;
      expected_action.delete(cycle);
    end

    for (int level = 0; level < SpareLevels; level++) begin
      if (expected_walk[level].exists(cycle)) begin
        spare_walk_info_t want;
        want = expected_walk[level][cycle];
        if (walk_info[level].valid !== want.valid || (want.valid && walk_info[level] !== want)) begin
          fail($sformatf(
               "cycle %0d level %0d walk info %h, expected %h",
               cycle,
               level + 1,
               walk_info[level],
               want
               ));
        end
        if (want.valid) checked_walks++;
        expected_walk[level].delete(cycle);
      end
    end

    // Drive the next slot and the action that trails an earlier one
    chain_slot[0]   = slot;
    chain_action[0] = drive_action.exists(cycle) ? drive_action[cycle] : '0;
    drive_action.delete(cycle);
    drive_action[cycle+ActionLag] = action;
    cp_table_write = '0;
    if (pending_write.size() != 0) begin
      cp_table_write = pending_write.pop_front();
    end

    model_walk(slot, action, model_slot, model_action_out);
    expected_slot[cycle+ChainLatency] = model_slot;
    for (int level = 0; level < SpareLevels; level++) begin
      expected_walk[level][cycle+(level+1)*SpareLevelLatency] = walk_expect[level];
    end
    expected_action[cycle+ChainLatency+ActionLag] = model_action_out;
  endtask

  task automatic idle(input int unsigned cycles);
    /*verilator no_inline_task*/
    repeat (cycles) step('0, '0);
  endtask

  // Table writes: post the write, then launch its slot, with at most four in flight
  task automatic apply_model_write(input table_write_t write);
    /*verilator no_inline_task*/
    unique case (write.table_id)
      {
        UnitSpare, MemSpareNode
      } : begin
        model_node[int'(write.addr[15:0])] = spare_node_t'(write.data[SpareNodeWordWidth-1:0]);
        node_fault.delete(int'(write.addr[15:0]));
      end
      {
        UnitSpare, MemSpareAction
      } : begin
        model_action[int'(write.addr[18:0])] = write.data[ActionWidth-1:0];
        action_fault.delete(int'(write.addr[18:0]));
      end
      default: model_owner[write.addr[5:0]] = spare_owner_t'(write.data[2:0]);
    endcase
  endtask

  task automatic table_write_slot(input table_write_t writes[$]);
    /*verilator no_inline_task*/
    slot_t slot;
    while (tw_launch.size() == TwInFlight && cycle < tw_launch[0] + ChainLatency + 1) begin
      idle(1);
    end
    if (tw_launch.size() == TwInFlight) void'(tw_launch.pop_front());
    foreach (writes[index]) begin
      table_write_t write;
      write = writes[index];
      write.valid = 1'b1;
      write.seq = next_seq;
      pending_write.push_back(write);
      apply_model_write(write);
    end
    idle(writes.size());
    slot = '0;
    slot.kind = SlotTableWrite;
    slot.seq = next_seq;
    slot.tag = 16'hfeed;
    step(slot, '0);
    tw_launch.push_back(cycle);
    next_seq++;
  endtask

  function automatic table_write_t make_write(input logic [3:0] mem, input int unsigned addr,
                                              input logic [TableWriteDataWidth-1:0] data);
    /* verilator no_inline_task */
    table_write_t write;
    write = '0;
    write.table_id = {UnitSpare, mem};
    write.addr = TableWriteAddrWidth'(addr);
    write.data = data;
    return write;
  endfunction

  task automatic write_owner(input int unsigned page, input int unsigned level);
    /*verilator no_inline_task*/
    table_write_t writes[$];
    writes.push_back(make_write(MemSpareOwner, page, TableWriteDataWidth'({1'b1, 2'(level)})));
    table_write_slot(writes);
  endtask

  task automatic write_node(input int unsigned node, input spare_node_t word);
    /*verilator no_inline_task*/
    table_write_t writes[$];
    writes.push_back(make_write(MemSpareNode, node, TableWriteDataWidth'(word)));
    table_write_slot(writes);
  endtask

  task automatic write_action(input int unsigned addr, input logic [ActionWidth-1:0] action);
    /*verilator no_inline_task*/
    table_write_t writes[$];
    writes.push_back(make_write(MemSpareAction, addr, TableWriteDataWidth'(action)));
    table_write_slot(writes);
  endtask

  // Random helpers
  function automatic logic [127:0] random128();
    /* verilator no_inline_task */
    return {$urandom(), $urandom(), $urandom(), $urandom()};
  endfunction

  // Bounds strictly inside (low, high), sorted and distinct
  function automatic void sorted_bounds(input logic [128:0] low, input logic [128:0] high,
                                        input int unsigned count, output logic [127:0] bounds[$]);
    /* verilator no_inline_task */
    logic [128:0] span;
    bounds.delete();
    span = high - low;
    for (int unsigned index = 0; index < count; index++) begin
      logic [128:0] value;
      logic duplicate;
      if (span <= 129'(count + 1)) begin
        value = low + 129'(index + 1);
      end else begin
        value = low + 1 + ({1'b0, random128()} % (span - 1));
      end
      duplicate = 1'b0;
      foreach (bounds[other]) if ({1'b0, bounds[other]} == value) duplicate = 1'b1;
      if (!duplicate && value < high) bounds.push_back(value[127:0]);
    end
    bounds.sort();
  endfunction

  function automatic spare_node_t random_node(
      input logic family, input logic [128:0] low, input logic [128:0] high,
      input int unsigned count, input int unsigned child_page, output logic [128:0] edges[$]);
    /* verilator no_inline_task */
    spare_node_t word;
    logic [127:0] bounds[$];
    word = '0;
    for (int unsigned index = 0; index < 8; index++) begin
      word.length[index] = ($urandom_range(0, 3) == 0) ? '0 :
          LenWidth'($urandom_range(1, family ? 128 : 32));
      word.slot[index] = 3'($urandom());
    end
    word.counter = 70'({$urandom(), $urandom(), $urandom()});
    word.child_block = SpareBlockFieldWidth'(child_page * 128 + $urandom_range(0, 127));
    word.child_occupancy = 8'($urandom());
    sorted_bounds(low, high, count, bounds);
    word.count = 3'(bounds.size());
    edges.delete();
    edges.push_back(low);
    foreach (bounds[index]) begin
      if (family) begin
        word.bounds[128*index+:128] = bounds[index];
      end else begin
        word.bounds[32*index+:32] = bounds[index][31:0];
      end
      edges.push_back({1'b0, bounds[index]});
    end
    edges.push_back(high);
    // Leftover bound fields hold junk that must be ignored past count
    if (!family) begin
      for (int unsigned index = bounds.size(); index < SpareMaxBounds4; index++) begin
        word.bounds[32*index+:32] = $urandom();
      end
    end else if (bounds.size() < 2) begin
      word.bounds[255:128] = random128();
    end
    return word;
  endfunction

  // Trees: a root at level 1 and full blocks below it at levels 2 and 3
  typedef struct {
    logic family;
    int unsigned root;
    logic [127:0] keys[$];
  } tree_t;

  tree_t trees[$];
  int unsigned used_blocks[int unsigned];

  function automatic int unsigned free_block(input int unsigned page);
    int unsigned block;
    do block = page * 128 + $urandom_range(0, 127); while (used_blocks.exists(block));
    used_blocks[block] = 1;
    return block;
  endfunction

  function automatic void add_keys(ref logic [127:0] keys[$], input logic family,
                                   input logic [128:0] edges[$]);
    foreach (edges[index]) begin
      logic [128:0] edge_value;
      edge_value = edges[index];
      for (int delta = -1; delta <= 1; delta++) begin
        logic [128:0] value;
        value = edge_value + 129'(delta);
        if (family) begin
          if (value < (129'(1) << 128)) keys.push_back(value[127:0]);
        end else if (value < (129'(1) << 32)) begin
          keys.push_back({value[31:0], 96'h0});
        end
      end
    end
  endfunction

  task automatic build_tree(input logic family, input int unsigned root_count);
    /*verilator no_inline_task*/
    tree_t tree;
    spare_node_t root_word;
    logic [128:0] top;
    logic [128:0] root_edges[$];
    int unsigned root_block;
    int unsigned level2_block;
    top = family ? (129'(1) << 128) : (129'(1) << 32);
    tree.family = family;
    root_block = free_block(PageLevel1);
    tree.root = root_block * 8 + $urandom_range(0, 7);
    root_word = random_node(family, 0, top, root_count, PageLevel2, root_edges);
    level2_block = free_block(PageLevel2);
    root_word.child_block = SpareBlockFieldWidth'(level2_block);
    write_node(tree.root, root_word);
    add_keys(tree.keys, family, root_edges);
    for (int unsigned index = 0; index < 8; index++) begin
      write_action(tree.root * 8 + index, ActionWidth'($urandom()));
    end

    // Every node of the block is written, so the ones behind a clear bit are stale
    for (int unsigned child = 0; child < 8; child++) begin
      spare_node_t child_word;
      logic [128:0] child_edges[$];
      logic [128:0] low;
      logic [128:0] high;
      int unsigned level3_block;
      int unsigned slot_index;
      slot_index = (child < root_edges.size() - 1) ? child : root_edges.size() - 2;
      low = root_edges[slot_index];
      high = root_edges[slot_index+1];
      child_word = random_node(family, low, high, $urandom_range(0, family ? 2 : 7), PageLevel3,
                               child_edges);
      level3_block = free_block(PageLevel3);
      child_word.child_block = SpareBlockFieldWidth'(level3_block);
      write_node(level2_block * 8 + child, child_word);
      add_keys(tree.keys, family, child_edges);
      for (int unsigned index = 0; index < 8; index++) begin
        write_action((level2_block * 8 + child) * 8 + index, ActionWidth'($urandom()));
      end
      for (int unsigned grandchild = 0; grandchild < 8; grandchild++) begin
        spare_node_t leaf_word;
        logic [128:0] leaf_edges[$];
        int unsigned leaf_slot;
        leaf_slot = (grandchild < child_edges.size() - 1) ? grandchild : child_edges.size() - 2;
        leaf_word = random_node(
            family,
            child_edges[leaf_slot],
            child_edges[leaf_slot+1],
            $urandom_range(
                0, family ? 2 : 7
            ),
            PageLevel3,
            leaf_edges
        );
        write_node(level3_block * 8 + grandchild, leaf_word);
        add_keys(tree.keys, family, leaf_edges);
        if (grandchild < 4) begin
          write_action((level3_block * 8 + grandchild) * 8 + int'(leaf_word.slot[0]),
                       ActionWidth'($urandom()));
        end
      end
    end
    trees.push_back(tree);
  endtask

  // Lookups
  function automatic slot_t lookup_slot(input logic family, input logic [127:0] key,
                                        input int unsigned node, input int unsigned level);
    /* verilator no_inline_task */
    slot_t slot;
    slot = '0;
    slot.kind = SlotLookup;
    slot.family = family;
    slot.vrf = VrfWidth'($urandom());
    slot.key = key;
    slot.hash = HashWidth'($urandom());
    slot.tag = TagWidth'($urandom());
    slot.next_level = LevelIdWidth'(5 + level);
    slot.next_addr = NodeAddrWidth'(node);
    slot.match_len = LenWidth'($urandom_range(0, 3) == 0 ? $urandom_range(0, 40) : 0);
    slot.matched = slot.match_len != 0;
    slot.default_hit = !slot.matched && ($urandom_range(0, 1) == 1);
    slot.match_action = ActionWidth'($urandom());
    return slot;
  endfunction

  function automatic action_result_t random_prev_action();
    action_result_t action;
    action = '0;
    if ($urandom_range(0, 2) == 0) begin
      action.valid  = 1'b1;
      action.action = ActionWidth'($urandom());
      action.error  = $urandom_range(0, 15) == 0;
    end
    return action;
  endfunction

  task automatic random_lookup();
    /*verilator no_inline_task*/
    tree_t tree;
    logic [127:0] key;
    tree = trees[$urandom_range(0, trees.size()-1)];
    if ($urandom_range(0, 7) == 0) begin
      key = tree.family ? random128() : {$urandom(), 96'h0};
    end else begin
      key = tree.keys[$urandom_range(0, tree.keys.size()-1)];
    end
    step(lookup_slot(tree.family, key, tree.root, 1), random_prev_action());
  endtask

  // Other slot kinds and starting points
  task automatic odd_slot();
    /*verilator no_inline_task*/
    slot_t slot;
    tree_t tree;
    tree = trees[$urandom_range(0, trees.size()-1)];
    slot = lookup_slot(tree.family, tree.keys[$urandom_range(0, tree.keys.size()-1)], tree.root, 1);
    unique case ($urandom_range(
        0, 5
    ))
      0: slot.next_level = LevelNone;
      1: slot.next_level = LevelIdWidth'($urandom_range(0, 5));
      2: slot.kind = SlotTokenLow;
      3: slot.kind = SlotTokenHigh;
      4: slot.kind = slot_kind_e'($urandom_range(4, 7));
      default: slot.kind = SlotIdle;
    endcase
    if (slot.kind == SlotTableWrite) slot.seq = next_seq + 8;
    step(slot, random_prev_action());
  endtask

  // Backdoor faults in the page RAMs
  task automatic flip_node_bits(input int unsigned node, input int unsigned first,
                                input int unsigned second);
    /*verilator no_inline_task*/
    int unsigned row;
    row = node % SparePageNodes;
    unique case (node / SparePageNodes)
      PageLevel1: begin
        u_mem.u_pages.gen_page[PageLevel1].u_node_ram.gen_behavioral.mem[row][first] ^= 1'b1;
        if (second != first)
          u_mem.u_pages.gen_page[PageLevel1].u_node_ram.gen_behavioral.mem[row][second] ^= 1'b1;
      end
      PageLevel2: begin
        u_mem.u_pages.gen_page[PageLevel2].u_node_ram.gen_behavioral.mem[row][first] ^= 1'b1;
        if (second != first)
          u_mem.u_pages.gen_page[PageLevel2].u_node_ram.gen_behavioral.mem[row][second] ^= 1'b1;
      end
      default: begin
        u_mem.u_pages.gen_page[PageLevel3].u_node_ram.gen_behavioral.mem[row][first] ^= 1'b1;
        if (second != first)
          u_mem.u_pages.gen_page[PageLevel3].u_node_ram.gen_behavioral.mem[row][second] ^= 1'b1;
      end
    endcase
    node_fault[node] = (second == first) ? 1 : 2;
  endtask

  task automatic flip_action_bits(input int unsigned addr, input int unsigned first,
                                  input int unsigned second);
    /*verilator no_inline_task*/
    int unsigned row;
    row = addr % SparePageActions;
    unique case (addr / SparePageActions)
      PageLevel1: begin
        u_mem.u_pages.gen_page[PageLevel1].u_action_ram.gen_behavioral.mem[row][first] ^= 1'b1;
        if (second != first)
          u_mem.u_pages.gen_page[PageLevel1].u_action_ram.gen_behavioral.mem[row][second] ^= 1'b1;
      end
      PageLevel2: begin
        u_mem.u_pages.gen_page[PageLevel2].u_action_ram.gen_behavioral.mem[row][first] ^= 1'b1;
        if (second != first)
          u_mem.u_pages.gen_page[PageLevel2].u_action_ram.gen_behavioral.mem[row][second] ^= 1'b1;
      end
      default: begin
        u_mem.u_pages.gen_page[PageLevel3].u_action_ram.gen_behavioral.mem[row][first] ^= 1'b1;
        if (second != first)
          u_mem.u_pages.gen_page[PageLevel3].u_action_ram.gen_behavioral.mem[row][second] ^= 1'b1;
      end
    endcase
    action_fault[addr] = (second == first) ? 1 : 2;
  endtask

  // Follows the model path of a key and returns the node read at the given level, or -1
  function automatic int path_node(input tree_t tree, input logic [127:0] key,
                                   input int unsigned level, output int unsigned action_addr);
    int unsigned node;
    node = tree.root;
    action_addr = 0;
    for (int unsigned depth = 1; depth <= level; depth++) begin
      spare_node_t word;
      int unsigned limit;
      int unsigned branch;
      word  = node_of(node);
      limit = int'(word.count);
      if (tree.family && limit > 2) limit = 2;
      branch = 0;
      for (int unsigned bound = 0; bound < limit; bound++) begin
        if (tree.family ? key >= word.bounds[128*bound+:128]
            : key[127:96] >= word.bounds[32*bound+:32])
          branch++;
      end
      if (depth == level) begin
        action_addr = node * 8 + int'(word.slot[branch]);
        return int'(node);
      end
      if (!word.child_occupancy[branch]) return -1;
      node = word.child_block * 8 + branch;
    end
    return -1;
  endfunction

  // Page whose owner changes while it is in use: one IPv4 and one IPv6 node without children
  logic [127:0] swap_keys[2][$];
  int unsigned swap_nodes[2];

  task automatic swap_lookup(input int unsigned level);
    /*verilator no_inline_task*/
    int unsigned family;
    logic [127:0] key;
    family = $urandom_range(0, 1);
    key = swap_keys[family][$urandom_range(0, swap_keys[family].size()-1)];
    step(lookup_slot(family[0], key, swap_nodes[family], level), random_prev_action());
  endtask

  // An owner write posted on cp_table_write, then window lookups between its capture and its
  // table-write slot. The model knows the cycle in which the slot will be at spare level 1, so
  // lookups ahead of it may read any level.
  task automatic owner_change(input int unsigned page, input int unsigned level,
                              input int unsigned window);
    /*verilator no_inline_task*/
    table_write_t write;
    slot_t slot;
    while (tw_launch.size() == TwInFlight && cycle < tw_launch[0] + ChainLatency + 1) begin
      idle(1);
    end
    if (tw_launch.size() == TwInFlight) void'(tw_launch.pop_front());
    write = make_write(MemSpareOwner, page, TableWriteDataWidth'({1'b1, 2'(level)}));
    write.valid = 1'b1;
    write.seq = next_seq;
    pending_write.push_back(write);
    owner_change_pending = 1'b1;
    owner_change_page = page;
    owner_change_old = model_owner[page];
    owner_change_cycle = cycle + window + 2;
    apply_model_write(write);

    // The first lookup rides with the write on the bus, the rest follow its capture
    swap_lookup(1);
    for (int unsigned index = 0; index < window; index++) begin
      swap_lookup((index + 1 < window) ? 1 : $urandom_range(1, 3));
    end
    owner_window_lookups += window;

    slot = '0;
    slot.kind = SlotTableWrite;
    slot.seq = next_seq;
    slot.tag = 16'hfeed;
    step(slot, '0);
    if (cycle != owner_change_cycle) fail("owner change slot not in its planned cycle");
    tw_launch.push_back(cycle);
    next_seq++;

    repeat (4) swap_lookup(1);
    repeat (8) swap_lookup($urandom_range(1, 3));
  endtask

  always @(posedge clk) begin
    if (rst_n && ecc_event.corrected) seen_corrected <= seen_corrected + 1;
    if (rst_n && ecc_event.uncorrectable) seen_uncorrectable <= seen_uncorrectable + 1;
  end

  `include "arl_tb_spare_walk.svh"

  // Test sequence
  // Scrub phase: backdoor access to one node and one action row of pages 1, 2, 3 and 5
  function automatic logic [SpareNodeCodeWidth-1:0] peek_node(input int unsigned page,
                                                                input int unsigned row);
    unique case (page)
      PageLevel1: return u_mem.u_pages.gen_page[PageLevel1].u_node_ram.gen_behavioral.mem[row];
      PageLevel2: return u_mem.u_pages.gen_page[PageLevel2].u_node_ram.gen_behavioral.mem[row];
      PageLevel3: return u_mem.u_pages.gen_page[PageLevel3].u_node_ram.gen_behavioral.mem[row];
      default: return u_mem.u_pages.gen_page[PageUnowned].u_node_ram.gen_behavioral.mem[row];
    endcase
  endfunction

  task automatic poke_node(input int unsigned page, input int unsigned row,
                           input logic [SpareNodeCodeWidth-1:0] code);
    /*verilator no_inline_task*/
    unique case (page)
      PageLevel1: u_mem.u_pages.gen_page[PageLevel1].u_node_ram.gen_behavioral.mem[row] = code;
      PageLevel2: u_mem.u_pages.gen_page[PageLevel2].u_node_ram.gen_behavioral.mem[row] = code;
      PageLevel3: u_mem.u_pages.gen_page[PageLevel3].u_node_ram.gen_behavioral.mem[row] = code;
      default: u_mem.u_pages.gen_page[PageUnowned].u_node_ram.gen_behavioral.mem[row] = code;
    endcase
  endtask

  function automatic logic [SpareActionCodeWidth-1:0] peek_action(input int unsigned page,
                                                                  input int unsigned row);
    unique case (page)
      PageLevel1: return u_mem.u_pages.gen_page[PageLevel1].u_action_ram.gen_behavioral.mem[row];
      PageLevel2: return u_mem.u_pages.gen_page[PageLevel2].u_action_ram.gen_behavioral.mem[row];
      PageLevel3: return u_mem.u_pages.gen_page[PageLevel3].u_action_ram.gen_behavioral.mem[row];
      default: return u_mem.u_pages.gen_page[PageUnowned].u_action_ram.gen_behavioral.mem[row];
    endcase
  endfunction

  task automatic poke_action(input int unsigned page, input int unsigned row,
                             input logic [SpareActionCodeWidth-1:0] code);
    /*verilator no_inline_task*/
    unique case (page)
      PageLevel1: u_mem.u_pages.gen_page[PageLevel1].u_action_ram.gen_behavioral.mem[row] = code;
      PageLevel2: u_mem.u_pages.gen_page[PageLevel2].u_action_ram.gen_behavioral.mem[row] = code;
      PageLevel3: u_mem.u_pages.gen_page[PageLevel3].u_action_ram.gen_behavioral.mem[row] = code;
      default: u_mem.u_pages.gen_page[PageUnowned].u_action_ram.gen_behavioral.mem[row] = code;
    endcase
  endtask

  function automatic slot_t scrub_slot(input logic [7:0] table_id, input int unsigned addr);
    /* verilator no_inline_task */
    slot_t slot;
    slot = '0;
    slot.kind = SlotScrub;
    slot.next_level = LevelNone;
    slot.key = KeyWidth'({table_id, TableWriteAddrWidth'(addr)});
    return slot;
  endfunction

  task automatic scrub_and_settle(input logic [7:0] table_id, input int unsigned addr);
    /*verilator no_inline_task*/
    step(scrub_slot(table_id, addr), '0);
    repeat (ChainLatency + 8) step(scrub_slot(ScrubTableNone, 0), '0);
  endtask

  int unsigned scrub_writebacks;
  int unsigned scrub_drops;
  int unsigned scrub_events_seen[2];

  always @(posedge clk) begin
    if (rst_n && scrub_event.corrected) scrub_events_seen[0]++;
    if (rst_n && scrub_event.uncorrectable) scrub_events_seen[1]++;
  end

  // Late blocks of level 1's node scrub port. Page 1 goes to level 3 for one table write and
  // comes back to level 1 before the write reaches level 3, so the write lands on a page of
  // level 1 in the cycle of level 1's scrub access.
  int unsigned scrub_read_blocks;
  int unsigned scrub_write_blocks;

  always @(posedge clk) begin
    if (rst_n && u_mem.gen_scrub[0].u_node_scrub.read_issue_s0
        && u_mem.gen_scrub[0].node_read_blocked) begin
      scrub_read_blocks++;
    end
    if (rst_n && u_mem.gen_scrub[0].u_node_scrub.write_issue_s0
        && u_mem.gen_scrub[0].node_write_blocked) begin
      scrub_write_blocks++;
    end
  end

  function automatic slot_t passing_slot();
    /* verilator no_inline_task */
    slot_t slot;
    slot = lookup_slot(FamilyIpv4, 128'h0, 0, 1);
    slot.next_level = LevelNone;
    return slot;
  endfunction

  task automatic set_owner_now(input int unsigned page, input int unsigned level);
    /*verilator no_inline_task*/
    owner_write.valid = 1'b1;
    owner_write.page = SparePageWidth'(page);
    owner_write.owner = '{valid: 1'b1, level: 2'(level)};
    step(passing_slot(), '0);
    owner_write = '0;
  endtask

  // Level 3 writes the given row of page 1 while level 1 scrubs with the given slot in the
  // same cycle. Returns the word written.
  task automatic foreign_write_at_scrub(input int unsigned row, input slot_t scrub,
                                        output spare_node_t word);
    /*verilator no_inline_task*/
    table_write_t write;
    slot_t slot;
    word = spare_node_t'(SpareNodeWordWidth'({$urandom(), $urandom(), $urandom(), $urandom(),
                                              $urandom(), $urandom(), $urandom(), $urandom(),
                                              $urandom(), $urandom(), $urandom(), $urandom(),
                                              $urandom(), $urandom()}));
    set_owner_now(PageLevel1, 3);
    write = make_write(MemSpareNode, PageLevel1 * SparePageNodes + row, TableWriteDataWidth'(word));
    write.valid = 1'b1;
    write.seq = next_seq;
    pending_write.push_back(write);
    apply_model_write(write);
    step(passing_slot(), '0);
    slot = '0;
    slot.kind = SlotTableWrite;
    slot.seq = next_seq;
    slot.tag = 16'hfeed;
    step(slot, '0);
    next_seq++;

    // Back to level 1 right after the take, then the write travels to level 3
    set_owner_now(PageLevel1, 1);
    repeat (2 * SpareLevelLatency - 2) step(passing_slot(), '0);
    step(scrub, '0);
    repeat (ChainLatency + 8) step(scrub_slot(ScrubTableNone, 0), '0);
  endtask

  // The owner entry of one page written by a table-write slot, and the allocator's owner change
  // of another page in the cycle that the slot's write takes effect. Both must land.
  task automatic owner_writes_meet();
    /*verilator no_inline_task*/
    table_write_t writes[$];
    spare_owner_t software_owner;
    spare_owner_t allocator_owner;
    int unsigned waited;
    software_owner = '{valid: 1'b1, level: 2'($urandom_range(1, 3))};
    allocator_owner = '{valid: 1'b1, level: 2'($urandom_range(1, 3))};
    writes.push_back(make_write(MemSpareOwner, PageMeetSoftware,
                                TableWriteDataWidth'(software_owner)));
    table_write_slot(writes);
    waited = 0;
    while (!u_mem.owner_apply && waited < ChainLatency + 8) begin
      step(passing_slot(), '0);
      waited++;
    end
    if (!u_mem.owner_apply) begin
      fail("the owner write of a table-write slot never took effect");
      return;
    end
    owner_write.valid = 1'b1;
    owner_write.page = SparePageWidth'(PageMeetAllocator);
    owner_write.owner = allocator_owner;
    step(passing_slot(), '0);
    owner_write = '0;
    model_owner[PageMeetAllocator] = allocator_owner;
    if (u_mem.owner_q[PageMeetSoftware] !== software_owner) begin
      fail($sformatf("software owner write lost beside an allocator change: page %0d owner %h",
                     PageMeetSoftware, u_mem.owner_q[PageMeetSoftware]));
    end
    if (u_mem.owner_q[PageMeetAllocator] !== allocator_owner) begin
      fail($sformatf("allocator owner change lost beside a software write: page %0d owner %h",
                     PageMeetAllocator, u_mem.owner_q[PageMeetAllocator]));
    end
    owner_meets++;
    repeat (ChainLatency + 8) step(passing_slot(), '0);
  endtask

  task automatic scrub_block_cases();
    /*verilator no_inline_task*/
    int unsigned held_row;
    int unsigned other_row;
    int unsigned read_row;
    int unsigned read_blocks_before;
    int unsigned write_blocks_before;
    logic [SpareNodeCodeWidth-1:0] held_code;
    logic [SpareNodeCodeWidth-1:0] held_bad;
    logic [SpareNodeCodeWidth-1:0] read_code;
    logic [SpareNodeCodeWidth-1:0] read_bad;
    logic [SpareNodeCodeWidth-1:0] seen;
    spare_node_t word;
    held_row = 1020;
    other_row = 1021;
    read_row = 1022;

    // Blocked write-back of the word that the foreign write hits, the new word must stay
    for (int unsigned same_word = 0; same_word < 2; same_word++) begin
      int unsigned write_row;
      write_row = (same_word == 1) ? held_row : other_row;
      held_code = peek_node(PageLevel1, held_row);
      held_bad = held_code;
      held_bad[$urandom_range(0, SpareNodeWordWidth - 1)] ^= 1'b1;
      poke_node(PageLevel1, held_row, held_bad);
      write_blocks_before = scrub_write_blocks;

      // Read while level 1 owns the page, then hand the page to level 3 before the word is held
      step(scrub_slot({UnitSpare, MemSpareNode}, PageLevel1 * SparePageNodes + held_row), '0);
      foreign_write_at_scrub(write_row, scrub_slot(ScrubTableNone, 0), word);

      if (scrub_write_blocks != write_blocks_before + 1) begin
        fail($sformatf("blocked write-back case %0d: %0d blocked write-backs, expected 1",
                       same_word, scrub_write_blocks - write_blocks_before));
      end
      seen = peek_node(PageLevel1, write_row);
      if (seen[SpareNodeWordWidth-1:0] !== SpareNodeWordWidth'(word)) begin
        fail($sformatf("spare node row %0d: blocked write-back lost the foreign write", write_row));
      end
      if (same_word == 0 && peek_node(PageLevel1, held_row) !== held_code) begin
        fail("blocked write-back of another word was not written back later");
      end
      if (u_mem.gen_scrub[0].u_node_scrub.held_valid) fail("scrub word still held after its case");
    end

    // Blocked read: the word is left as it is and no event is reported
    read_code = peek_node(PageLevel1, read_row);
    read_bad = read_code;
    read_bad[$urandom_range(0, SpareNodeWordWidth - 1)] ^= 1'b1;
    poke_node(PageLevel1, read_row, read_bad);
    read_blocks_before = scrub_read_blocks;
    begin
      int unsigned events_before;
      slot_t scrub;
      events_before = scrub_events_seen[0] + scrub_events_seen[1];
      scrub = scrub_slot({UnitSpare, MemSpareNode}, PageLevel1 * SparePageNodes + read_row);
      foreign_write_at_scrub(other_row, scrub, word);
      if (scrub_events_seen[0] + scrub_events_seen[1] != events_before) begin
        fail("blocked scrub read reported an event");
      end
    end
    if (scrub_read_blocks != read_blocks_before + 1) begin
      fail($sformatf("%0d blocked scrub reads, expected 1",
                     scrub_read_blocks - read_blocks_before));
    end
    seen = peek_node(PageLevel1, other_row);
    if (seen[SpareNodeWordWidth-1:0] !== SpareNodeWordWidth'(word)) begin
      fail("spare node: the write that blocked a scrub read did not land");
    end
    if (peek_node(PageLevel1, read_row) !== read_bad) begin
      fail("blocked scrub read wrote its word back");
    end

    // The next pass takes the word
    scrub_and_settle({UnitSpare, MemSpareNode}, PageLevel1 * SparePageNodes + read_row);
    if (peek_node(PageLevel1, read_row) !== read_code) begin
      fail("word of a blocked scrub read not corrected by the next read");
    end
    $display("spare_level: %0d blocked scrub reads and %0d blocked write-backs", scrub_read_blocks,
             scrub_write_blocks);
  endtask

  task automatic scrub_phase();
    /*verilator no_inline_task*/
    int unsigned pages[4];
    pages = '{PageLevel1, PageLevel2, PageLevel3, PageUnowned};
    scrub_connect = 1'b1;
    idle(ChainLatency + ActionLag + 2);
    foreach (pages[index]) begin
      int unsigned page = pages[index];
      int unsigned row = 1000 + index;
      int unsigned node = page * SparePageNodes + row;
      int unsigned action_row = row * 8 + 3;
      logic [SpareNodeCodeWidth-1:0] node_code;
      logic [SpareNodeCodeWidth-1:0] node_bad;
      logic [SpareActionCodeWidth-1:0] action_code;
      logic [SpareActionCodeWidth-1:0] action_bad;

      // Corrected node and action words are written back
      node_code = peek_node(page, row);
      node_bad = node_code;
      node_bad[$urandom_range(0, SpareNodeWordWidth - 1)] ^= 1'b1;
      poke_node(page, row, node_bad);
      scrub_and_settle({UnitSpare, MemSpareNode}, node);
      if (peek_node(page, row) !== node_code) fail($sformatf("spare node %0d not written back", node));
      action_code = peek_action(page, action_row);
      action_bad = action_code;
      action_bad[$urandom_range(0, ActionWidth - 1)] ^= 1'b1;
      poke_action(page, action_row, action_bad);
      scrub_and_settle({UnitSpare, MemSpareAction}, page * SparePageActions + action_row);
      if (peek_action(page, action_row) !== action_code) begin
        fail($sformatf("spare action %0d not written back", page * SparePageActions + action_row));
      end
      scrub_writebacks += 2;

      // An uncorrectable node is left as it is
      node_bad = node_code;
      node_bad[0] ^= 1'b1;
      node_bad[1] ^= 1'b1;
      poke_node(page, row, node_bad);
      scrub_and_settle({UnitSpare, MemSpareNode}, node);
      if (peek_node(page, row) !== node_bad) fail($sformatf("uncorrectable spare node %0d rewritten", node));
      poke_node(page, row, node_code);

      // A table write in the slot right behind the scrub slot drops the write-back
      begin
        table_write_t write;
        spare_node_t word;
        word = spare_node_t'(SpareNodeWordWidth'({$urandom(), $urandom(), $urandom(), $urandom(),
                                                  $urandom(), $urandom(), $urandom(), $urandom(),
                                                  $urandom(), $urandom(), $urandom(), $urandom(),
                                                  $urandom(), $urandom()}));
        node_bad = node_code;
        node_bad[$urandom_range(0, SpareNodeWordWidth - 1)] ^= 1'b1;
        poke_node(page, row, node_bad);
        write = make_write(MemSpareNode, node, TableWriteDataWidth'(word));
        write.valid = 1'b1;
        write.seq = next_seq;
        pending_write.push_back(write);
        apply_model_write(write);
        step(scrub_slot({UnitSpare, MemSpareNode}, node), '0);
        begin
          slot_t slot;
          slot = '0;
          slot.kind = SlotTableWrite;
          slot.seq = next_seq;
          slot.tag = 16'hfeed;
          step(slot, '0);
          next_seq++;
        end
        repeat (ChainLatency + 8) step(scrub_slot(ScrubTableNone, 0), '0);
        node_bad = peek_node(page, row);
        if (node_bad[SpareNodeWordWidth-1:0] !== SpareNodeWordWidth'(word)) begin
          fail($sformatf("spare node %0d: write-back put the old word over a table write", node));
        end
        scrub_drops++;
      end
    end
    scrub_block_cases();
    if (scrub_events_seen[0] < 8 || scrub_events_seen[1] < 4) begin
      fail($sformatf("scrub events %0d corrected and %0d uncorrectable, expected at least 8 and 4",
                     scrub_events_seen[0], scrub_events_seen[1]));
    end
    $display("spare_level: %0d scrub write-backs and %0d dropped write-backs checked",
             scrub_writebacks, scrub_drops);
    scrub_connect = 1'b0;
  endtask

  initial begin
    slot_t slot;
    errors = 0;
    cycle = 0;
    next_seq = '0;
    checked_slots = 0;
    checked_walks = 0;
    checked_actions = 0;
    stale_sibling_stops = 0;
    owner_errors = 0;
    owner_window_lookups = 0;
    action_owner_errors = 0;
    owner_change_pending = 1'b0;
    owner_change_page = 0;
    owner_change_cycle = 0;
    owner_change_old = '0;
    ecc_errors_seen = 0;
    expected_corrected = 0;
    expected_uncorrectable = 0;
    seen_corrected = 0;
    seen_uncorrectable = 0;
    foreach (reads_at_level[index]) begin
      reads_at_level[index] = 0;
      wins_at_level[index] = 0;
      descents_at_level[index] = 0;
    end
    foreach (bound_count_seen[family, count]) bound_count_seen[family][count] = 0;
    foreach (model_owner[page]) model_owner[page] = '0;
    scrub_connect = 1'b0;
    scrub_writebacks = 0;
    scrub_drops = 0;
    scrub_events_seen = '{0, 0};
    scrub_read_blocks = 0;
    scrub_write_blocks = 0;
    chain_slot[0] = '0;
    chain_action[0] = '0;
    cp_table_write = '0;
    walk_token = '0;
    walk_control = '0;
    walk_bound[0] = '0;
    walk_amend[SpareLevels] = '0;
    owner_write = '0;
    foreach (alloc_mode[level]) alloc_mode[level] = AllocGranted;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;

    // Init clear, with idle slots running through
    while (!init_done) idle(1);
    idle(ChainLatency + ActionLag);

    // Page owners, then a drain so that no lookup meets an owner change
    write_owner(PageLevel1, 1);
    write_owner(PageLevel2, 2);
    write_owner(PageLevel3, 3);
    write_owner(PageForeign, 2);
    idle(ChainLatency + ActionLag + 2);

    // Directed: an all-zero node at level 1 holds no bounds and no length
    slot = lookup_slot(FamilyIpv4, {32'h0a000001, 96'h0}, PageLevel1 * SparePageNodes + 1000, 1);
    step(slot, '0);

    // IPv4 trees with root bound counts 0..7, IPv6 trees with 0..2
    for (int unsigned count = 0; count <= SpareMaxBounds4; count++) build_tree(FamilyIpv4, count);
    for (int unsigned count = 0; count <= SpareMaxBounds6; count++) build_tree(FamilyIpv6, count);
    build_tree(FamilyIpv4, 7);
    build_tree(FamilyIpv6, 2);
    idle(ChainLatency + ActionLag + 2);

    // Back-to-back lookups, with other slot kinds mixed in
    for (int unsigned index = 0; index < 6000; index++) begin
      if ($urandom_range(0, 9) == 0) odd_slot();
      else random_lookup();
    end

    // Lookups starting at levels 2 and 3, and at foreign and unowned pages
    for (int unsigned index = 0; index < 200; index++) begin
      tree_t tree;
      int unsigned addr;
      int node;
      int unsigned level;
      tree  = trees[$urandom_range(0, trees.size()-1)];
      slot  = lookup_slot(tree.family, tree.keys[$urandom_range(0, tree.keys.size()-1)], 0, 1);
      level = $urandom_range(1, 3);
      node  = path_node(tree, slot.key, level, addr);
      if (node >= 0 && level > 1) begin
        slot.next_level = LevelIdWidth'(5 + level);
        slot.next_addr  = NodeAddrWidth'(node);
      end else if (index % 3 == 0) begin
        slot.next_addr = NodeAddrWidth'(PageForeign * SparePageNodes + $urandom_range(0, 1023));
      end else if (index % 3 == 1) begin
        slot.next_addr = NodeAddrWidth'(PageUnowned * SparePageNodes + $urandom_range(0, 1023));
      end else begin
        slot.next_level = LevelIdWidth'(7);
        slot.next_addr  = NodeAddrWidth'(PageLevel1 * SparePageNodes + $urandom_range(0, 1023));
      end
      step(slot, random_prev_action());
    end

    // Node and action rewrites in the middle of streaming lookups
    for (int unsigned index = 0; index < 300; index++) begin
      if ($urandom_range(0, 5) == 0) begin
        tree_t tree;
        int unsigned addr;
        int node;
        int unsigned level;
        tree  = trees[$urandom_range(0, trees.size()-1)];
        level = $urandom_range(1, 3);
        node  = path_node(tree, tree.keys[$urandom_range(0, tree.keys.size()-1)], level, addr);
        if (node >= 0) begin
          spare_node_t word;
          word = node_of(node);
          if ($urandom_range(0, 1) == 0) begin
            for (int unsigned child = 0; child < 8; child++) begin
              word.length[child] = LenWidth'($urandom_range(0, 40));
            end
            write_node(node, word);
          end else begin
            write_action(addr, ActionWidth'($urandom()));
          end
        end
      end else begin
        random_lookup();
      end
    end
    idle(ChainLatency + ActionLag + 2);

    // A page handed from level 2 to level 1 with its owner and node written by one slot
    begin
      table_write_t writes[$];
      spare_node_t word;
      logic [128:0] edges[$];
      int unsigned node;
      node = PageMoved * SparePageNodes + 17;
      word = random_node(FamilyIpv4, 0, 129'(1) << 32, 7, PageLevel2, edges);
      word.child_occupancy = '0;
      write_owner(PageMoved, 2);
      idle(ChainLatency + ActionLag + 2);
      writes.push_back(make_write(MemSpareOwner, PageMoved, TableWriteDataWidth'(3'b101)));
      writes.push_back(make_write(MemSpareNode, node, TableWriteDataWidth'(word)));
      writes.push_back(
          make_write(MemSpareAction, node * 8 + int'(word.slot[3]), TableWriteDataWidth'(20'h5a5a5)
          ));
      table_write_slot(writes);
      idle(ChainLatency + ActionLag + 2);
      for (int unsigned index = 1; index < edges.size(); index++) begin
        step(lookup_slot(FamilyIpv4, {edges[index][31:0], 96'h0}, node, 1), '0);
        step(lookup_slot(FamilyIpv4, {edges[index][31:0] - 32'd1, 96'h0}, node, 1), '0);
      end
      idle(ChainLatency + ActionLag + 2);
    end

    // Owner changes of a page in use, every one to or from level 1. Other owner writes come in
    // between, from none to more than a buffer depth, so a stale buffer entry written again
    // would move the page back.
    begin
      int unsigned owners [$];
      int unsigned fillers[$];
      int unsigned filler;
      owners  = '{2, 1, 3, 1, 2, 1, 2, 1};
      fillers = '{5, 0, 1, 2, 3, 6, 0, 4};
      filler  = 0;
      write_owner(PageSwap, 1);
      for (int unsigned family = 0; family < 2; family++) begin
        spare_node_t word;
        logic [128:0] edges[$];
        swap_nodes[family] = PageSwap * SparePageNodes + 40 + family * 300;
        word = random_node(
            family[0],
            0,
            family[0] ? (129'(1) << 128) : (129'(1) << 32),
            family[0] ? SpareMaxBounds6 : SpareMaxBounds4,
            PageLevel2,
            edges
        );
        word.child_occupancy = '0;
        for (int unsigned child = 0; child < 8; child++) begin
          word.length[child] = LenWidth'($urandom_range(1, family[0] ? 128 : 32));
        end
        write_node(swap_nodes[family], word);
        for (int unsigned index = 0; index < 8; index++) begin
          write_action(swap_nodes[family] * 8 + index, ActionWidth'($urandom()));
        end
        swap_keys[family].delete();
        add_keys(swap_keys[family], family[0], edges);
      end
      idle(ChainLatency + ActionLag + 2);
      repeat (16) swap_lookup($urandom_range(1, 3));

      foreach (owners[change]) begin
        // The model learns of the change when it is posted, so no lookup may come just before
        idle(ChainLatency);
        owner_change(PageSwap, owners[change], 3 + change % 3);
        repeat (fillers[change]) begin
          write_owner(PageFillerFirst + filler % FillerPages, $urandom_range(1, 3));
          filler++;
          repeat (4) swap_lookup($urandom_range(1, 3));
        end
        idle(ChainLatency + ActionLag + 2);
        repeat (16) swap_lookup($urandom_range(1, 3));
      end
      idle(ChainLatency + ActionLag + 2);
    end

    // ECC: single and double flips, one lookup at a time so every read has its own event
    for (int unsigned index = 0; index < 60; index++) begin
      tree_t tree;
      logic [127:0] key;
      int unsigned addr;
      int node;
      int unsigned level;
      int unsigned granule;
      int unsigned first;
      int unsigned second;
      tree  = trees[$urandom_range(0, trees.size()-1)];
      key   = tree.keys[$urandom_range(0, tree.keys.size()-1)];
      level = $urandom_range(1, 3);
      node  = path_node(tree, key, level, addr);
      if (node >= 0) begin
        if (index % 2 == 0) begin
          granule = $urandom_range(0, (SpareNodeWordWidth - 1) / 64);
          first   = granule * 64 + $urandom_range(0, 25);
          second  = (index % 4 == 0) ? first : first + 1 + $urandom_range(0, 27);
          if (!node_fault.exists(node)) flip_node_bits(node, first, second);
        end else begin
          first  = $urandom_range(0, ActionWidth - 1);
          second = (index % 4 == 1) ? first : (first + 1 + $urandom_range(0, 10)) % ActionWidth;
          if (!action_fault.exists(addr)) flip_action_bits(addr, first, second);
        end
      end
      step(lookup_slot(tree.family, key, tree.root, 1), '0);
      idle(ChainLatency + ActionLag + 4);
    end

    idle(ChainLatency + ActionLag + 4);
    scrub_phase();

    // Update walk passes on the spare levels
    walk_tests();

    // Results
    begin
      int unsigned first_left;
      if ((expected_slot.first(first_left) == 1) && first_left <= cycle)
        fail("a slot was not checked");
    end
    if (checked_slots < 10000) fail("too few slots checked");
    if (checked_walks < 1000) fail("too few walk stage outputs checked");
    if (seen_corrected != expected_corrected) begin
      fail($sformatf("corrected events %0d, expected %0d", seen_corrected, expected_corrected));
    end
    if (seen_uncorrectable != expected_uncorrectable) begin
      fail($sformatf(
           "uncorrectable events %0d, expected %0d", seen_uncorrectable, expected_uncorrectable));
    end
    for (int unsigned level = 1; level <= SpareLevels; level++) begin
      if (reads_at_level[level] < 50 || wins_at_level[level] < 10) begin
        fail($sformatf(
             "level %0d reached too rarely: %0d reads, %0d wins",
             level,
             reads_at_level[level],
             wins_at_level[level]
             ));
      end
    end
    if (descents_at_level[1] < 50 || descents_at_level[2] < 50) fail("too few descents");
    if (stale_sibling_stops < 20) fail("too few stops at a clear occupancy bit");
    if (owner_errors < 20) fail("too few owner errors");
    if (owner_window_lookups < 30) fail("too few lookups between an owner write and its slot");
    if (action_owner_errors < 3) fail("too few action reads that lost their page");
    if (expected_corrected < 5 || expected_uncorrectable < 5) fail("too few ECC cases");
    for (int unsigned count = 0; count <= SpareMaxBounds4; count++) begin
      if (bound_count_seen[0][count] == 0) fail($sformatf("no IPv4 node with %0d bounds", count));
    end
    for (int unsigned count = 0; count <= SpareMaxBounds6; count++) begin
      if (bound_count_seen[1][count] == 0) fail($sformatf("no IPv6 node with %0d bounds", count));
    end
    $display("spare_level: %0d slots and %0d actions checked, reads %0d/%0d/%0d, wins %0d/%0d/%0d",
             checked_slots, checked_actions, reads_at_level[1], reads_at_level[2],
             reads_at_level[3], wins_at_level[1], wins_at_level[2], wins_at_level[3]);
    $display("spare_level: stale stops %0d, owner errors %0d, ECC corrected %0d uncorrectable %0d",
             stale_sibling_stops, owner_errors, expected_corrected, expected_uncorrectable);
    $display(
        "spare_level: %0d lookups between an owner write and its slot, %0d action owner errors",
        owner_window_lookups, action_owner_errors);
    if (walk_commits < 10 || walk_inserts < 8 || walk_creates < 5 || walk_removals < 3
        || walk_frees < 1 || walk_nodes_checked < 20 || walk_actions_checked < 10) begin
      fail($sformatf("walk cases too few: %0d commits, %0d inserts, %0d creates, %0d removals",
                     walk_commits, walk_inserts, walk_creates, walk_removals));
    end
    $display("spare_level: %0d walk passes, %0d committed, %0d inserts, %0d creates, %0d removals, %0d frees",
             walk_passes, walk_commits, walk_inserts, walk_creates, walk_removals, walk_frees);
    $display("spare_level: %0d parked nodes and %0d parked actions compared with the model",
             walk_nodes_checked, walk_actions_checked);
    $display("spare_level: %0d routes stored after the random passes, %0d keys checked",
             routes.size(), random_checked);
    if (routes.size() < 10 || random_checked < 500) fail("random passes stored too few routes");
    $display("spare_level: %0d passes aborted by an error the token slots carried",
             walk_token_aborts);
    if (walk_token_aborts != 4) fail("token error passes missing");
    if (walk_replaces != 1) fail("replace pass missing");
    owner_writes_meet();
    if (owner_meets != 1) fail("no software owner write met an allocator owner change");
    if (errors == 0) begin
      $display("TEST PASSED spare_level");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED spare_level: %s", first_error);
    end
  end

  // Watchdog
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "TEST FAILED spare_level: watchdog expired");
  end

endmodule
