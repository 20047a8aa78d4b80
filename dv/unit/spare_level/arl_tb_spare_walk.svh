// Update walk tests of the spare level testbench, included in its module

  // Allocator model: answers every request two cycles later from a per-level list of blocks
  alloc_answer_e alloc_mode[SpareLevels];
  int unsigned alloc_blocks[SpareLevels][$];
  alloc_request_t alloc_seen[$];
  int unsigned alloc_seen_level[$];
  alloc_free_t free_seen[$];
  int unsigned free_seen_level[$];
  alloc_response_t [SpareLevels-1:0] alloc_answer_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_answer_q <= '0;
      alloc_response <= '0;
    end else begin
      alloc_response <= alloc_answer_q;
      for (int level = 0; level < SpareLevels; level++) begin
        alloc_response_t answer;
        answer = '0;
        if (alloc_request[level].valid) begin
          alloc_seen.push_back(alloc_request[level]);
          alloc_seen_level.push_back(level + 1);
          answer.valid  = 1'b1;
          answer.answer = alloc_mode[level];
          if (alloc_mode[level] == AllocGranted) begin
            if (alloc_blocks[level].size() == 0) begin
              answer.answer = AllocEmpty;
            end else begin
              answer.block = SpareBlockWidth'(alloc_blocks[level].pop_front());
            end
          end
        end
        alloc_answer_q[level] <= answer;
        if (alloc_free[level].valid) begin
          free_seen.push_back(alloc_free[level]);
          free_seen_level.push_back(level + 1);
        end
      end
    end
  end

  // Pages of the walk tests: level 1 owns 20 through a table write, levels 2 and 3 own 21 and 22
  // through the allocator's owner port
  localparam int unsigned WalkPage1 = 20;
  localparam int unsigned WalkPage2 = 21;
  localparam int unsigned WalkPage3 = 22;
  localparam int unsigned WalkSettle = ChainLatency + VerdictDelay + 4;
  localparam int unsigned PathEndCode = 0;
  localparam int unsigned PathReadCode = 1;
  localparam int unsigned PathCreateCode = 2;

  // Node image of the model: bounds as keys (IPv4 in the top 32 bits), children 0..count
  typedef struct {
    int unsigned count;
    logic [127:0] bound[8];
    int unsigned counter[8];
    int unsigned length[9];
    int unsigned slot[9];
    int unsigned block;
    logic [7:0] occ;
  } image_t;

  typedef struct {
    logic present;
    int unsigned path;
    int unsigned node;
    int unsigned remembered;
    logic found;
    logic placed;
  } mbound_t;

  typedef struct {
    logic used;
    int unsigned node;
    image_t image;
    logic node_write;
    logic action_write;
    int unsigned action_slot;
    logic created;
  } mentry_t;

  // Model results of one pass, index 0 for spare level 1
  walk_status_t m_status[SpareLevels];
  logic m_token_error[SpareLevels];
  mentry_t m_entry[SpareLevels][2];
  mbound_t m_next[SpareLevels][2];
  int unsigned m_child[SpareLevels][2];
  logic m_shared[SpareLevels];
  logic m_emptied[SpareLevels][2];
  int unsigned m_requests[$];
  int unsigned m_request_parent[$];
  int unsigned m_frees[$];
  int unsigned m_free_parent[$];
  int unsigned m_free_level[$];
  logic [ActionWidth-1:0] m_action_value;
  int unsigned m_blocks[SpareLevels][$];

  // Coverage of the walk cases
  int unsigned walk_passes;
  int unsigned walk_commits;
  int unsigned walk_inserts;
  int unsigned walk_creates;
  int unsigned walk_removals;
  int unsigned walk_frees;
  int unsigned walk_nodes_checked;
  int unsigned walk_actions_checked;
  int unsigned walk_token_aborts;
  int unsigned walk_replaces;

  function automatic logic [127:0] key_of(input logic family, input logic [127:0] key);
    /* verilator no_inline_task */
    return family ? key : {key[127:96], 96'h0};
  endfunction

  function automatic image_t image_of(input spare_node_t word, input logic family);
    /* verilator no_inline_task */
    image_t image;
    image.count = int'(word.count);
    for (int unsigned index = 0; index < 8; index++) begin
      image.bound[index] = '0;
      image.counter[index] = 0;
      if (family && index < 2) image.bound[index] = word.bounds[128*index+:128];
      if (!family && index < 7) image.bound[index] = {word.bounds[32*index+:32], 96'h0};
      if (index < 7) image.counter[index] = int'(word.counter[index]);
      image.length[index] = int'(word.length[index]);
      image.slot[index] = int'(word.slot[index]);
    end
    image.length[8] = 0;
    image.slot[8] = 0;
    image.block = int'(word.child_block);
    image.occ = word.child_occupancy;
    return image;
  endfunction

  function automatic spare_node_t word_of(input image_t image, input logic family);
    /* verilator no_inline_task */
    spare_node_t word;
    word = '0;
    word.count = 3'(image.count);
    for (int unsigned index = 0; index < image.count; index++) begin
      if (family) word.bounds[128*index+:128] = image.bound[index];
      else word.bounds[32*index+:32] = image.bound[index][127:96];
      word.counter[index] = SpareCounterWidth'(image.counter[index]);
    end
    for (int unsigned child = 0; child <= image.count && child < 8; child++) begin
      word.length[child] = LenWidth'(image.length[child]);
      word.slot[child] = SpareSlotWidth'(image.slot[child]);
    end
    word.child_block = SpareBlockFieldWidth'(image.block);
    word.child_occupancy = image.occ;
    return word;
  endfunction

  function automatic image_t empty_image();
    /* verilator no_inline_task */
    image_t image;
    image.count = 0;
    for (int unsigned index = 0; index < 9; index++) begin
      if (index < 8) begin
        image.bound[index] = '0;
        image.counter[index] = 0;
      end
      image.length[index] = 0;
      image.slot[index] = 0;
    end
    image.block = 0;
    image.occ = '0;
    return image;
  endfunction

  // Fields that a lookup or a later update can see; slots of length-0 children never are
  function automatic string image_diff(input spare_node_t got_word, input image_t want,
                                       input logic family);
    /* verilator no_inline_task */
    image_t got;
    got = image_of(got_word, family);
    if (got.count != want.count) return $sformatf("count %0d, want %0d", got.count, want.count);
    for (int unsigned index = 0; index < want.count; index++) begin
      if (got.bound[index] != want.bound[index]) return $sformatf("bound %0d", index);
      if (got.counter[index] != want.counter[index]) begin
        return $sformatf("counter %0d is %0d, want %0d", index, got.counter[index],
                         want.counter[index]);
      end
    end
    for (int unsigned child = 0; child <= want.count; child++) begin
      if (got.length[child] != want.length[child]) begin
        return $sformatf("length %0d is %0d, want %0d", child, got.length[child],
                         want.length[child]);
      end
      if (want.length[child] != 0 && got.slot[child] != want.slot[child]) begin
        return $sformatf("slot %0d is %0d, want %0d", child, got.slot[child], want.slot[child]);
      end
    end
    if (got.occ != want.occ) return $sformatf("occupancy %h, want %h", got.occ, want.occ);
    if ((want.occ != 0 || want.block == 0) && got.block != want.block) begin
      return $sformatf("child block %0d, want %0d", got.block, want.block);
    end
    return "";
  endfunction

  function automatic void image_insert(ref image_t image, input int unsigned position,
                                       input logic [127:0] key);
    /* verilator no_inline_task */
    for (int index = 7; index > int'(position); index--) begin
      image.bound[index] = image.bound[index-1];
      image.counter[index] = image.counter[index-1];
    end
    image.bound[position] = key;
    image.counter[position] = 1;
    for (int child = 8; child > int'(position); child--) begin
      image.length[child] = image.length[child-1];
      image.slot[child] = image.slot[child-1];
    end
    image.count++;
  endfunction

  function automatic void image_remove(ref image_t image, input int unsigned position);
    /* verilator no_inline_task */
    for (int unsigned index = position; index < 7; index++) begin
      image.bound[index] = image.bound[index+1];
      image.counter[index] = image.counter[index+1];
    end
    image.bound[7] = '0;
    image.counter[7] = 0;
    for (int unsigned child = position + 1; child < 8; child++) begin
      image.length[child] = image.length[child+1];
      image.slot[child] = image.slot[child+1];
    end
    image.length[8] = 0;
    image.count--;
  endfunction

  function automatic logic read_bad(input int unsigned node, input int unsigned level);
    return node_fault_of(node) == 2 || !owner_is(node >> 10, level, cycle);
  endfunction

  // Error flag of a token slot as it leaves each spare level, by the lookup rules: an error it
  // brings, the level above's action error merged into it, or its own node read
  function automatic void model_token_errors(input slot_t slot_in, input action_result_t action_in,
                                             input int unsigned at_cycle);
    slot_t slot;
    action_result_t carried;
    slot = slot_in;
    carried = action_in;
    for (int unsigned level = 1; level <= SpareLevels; level++) begin
      action_result_t produced;
      produced = '0;
      if (carried.error) slot.error = 1'b1;
      if (slot.next_level == LevelIdWidth'(5 + level)) begin
        int unsigned node;
        int unsigned page;
        node = int'(slot.next_addr[15:0]);
        page = node >> 10;
        slot.next_level = LevelNone;
        if (!owner_is(page, level, at_cycle + (level - 1) * SpareLevelLatency)
            || node_fault_of(node) == 2) begin
          slot.error = 1'b1;
        end else begin
          spare_node_t word;
          int unsigned limit;
          int unsigned branch;
          word = node_of(node);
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
          if (word.length[branch] > slot.match_len) begin
            int unsigned addr;
            addr = node * 8 + int'(word.slot[branch]);
            slot.match_len = word.length[branch];
            produced.valid = 1'b1;
            produced.error = !owner_is(page, level, at_cycle + level * SpareLevelLatency)
                || action_fault_of(addr) == 2;
          end
          if (level < SpareLevels && word.child_occupancy[branch]) begin
            slot.next_level = LevelIdWidth'(6 + level);
            slot.next_addr  = NodeAddrWidth'(word.child_block * 8 + branch);
          end
        end
      end
      if (slot.error) m_token_error[level-1] = 1'b1;
      carried = produced;
    end
  endfunction

  // One spare level of the pass, on the model tables
  function automatic void model_level(input walk_token_t token, input int unsigned level,
                                      input mbound_t in_bound[2]);
    logic family;
    logic active[2];
    logic failed;
    int unsigned index;
    family = token.family;
    index = level - 1;
    m_status[index] = '0;
    if (m_token_error[index]) m_status[index].ecc_abort = 1'b1;
    for (int unsigned bound = 0; bound < 2; bound++) begin
      m_entry[index][bound] = '{used: 1'b0, node: 0, image: empty_image(), node_write: 1'b0,
                                action_write: 1'b0, action_slot: 0, created: 1'b0};
      m_emptied[index][bound] = 1'b0;
      m_child[index][bound] = 0;
      m_next[index][bound] = in_bound[bound];
      m_next[index][bound].present = 1'b0;
      m_next[index][bound].path = PathEndCode;
      active[bound] = (in_bound[bound].path == PathReadCode
          || in_bound[bound].path == PathCreateCode) && token.length != 0;
      if (in_bound[bound].path == PathReadCode && read_bad(in_bound[bound].node, level)) begin
        m_status[index].ecc_abort = 1'b1;
        active[bound] = 1'b0;
      end
    end
    m_shared[index] = active[0] && active[1] && in_bound[0].path == in_bound[1].path
        && in_bound[0].node == in_bound[1].node;

    for (int unsigned entry = 0; entry < 2; entry++) begin
      logic here[2];
      logic [127:0] key[2];
      int unsigned branch[2];
      logic equal[2];
      logic found[2];
      logic fresh[2];
      logic counted[2];
      logic insert[2];
      logic go_read[2];
      logic go_create[2];
      logic removal[2];
      int unsigned new_branch[2];
      image_t image;
      image_t original;
      int unsigned capacity;
      int unsigned room;
      int unsigned fresh_count;
      logic has_block;
      int unsigned set_first;
      int unsigned set_end;
      int unsigned remembered;
      logic repoint[9];
      logic [7:0] used;
      int unsigned new_slot;
      int unsigned node;
      here[0] = (entry == 0) && active[0];
      here[1] = (entry == 0) ? m_shared[index] : (active[1] && !m_shared[index]);
      if (!here[0] && !here[1]) continue;
      node = here[0] ? in_bound[0].node : in_bound[1].node;
      m_entry[index][entry].used = 1'b1;
      m_entry[index][entry].node = node;
      m_entry[index][entry].created = (here[0] ? in_bound[0].path : in_bound[1].path)
          == PathCreateCode;
      image = m_entry[index][entry].created ? empty_image() : image_of(node_of(node), family);
      original = image;
      capacity = family ? 2 : 7;
      room = image.count >= capacity ? 0 : capacity - image.count;
      has_block = image.occ != 0;
      fresh_count = 0;

      // Judge each bound against the node as read
      for (int unsigned bound = 0; bound < 2; bound++) begin
        key[bound] = (bound == 1 && token.high_is_top) ? key_of(family, '1)
            : key_of(family, bound == 0 ? token.low_bound : token.high_bound);
        branch[bound] = 0;
        equal[bound] = 1'b0;
        insert[bound] = 1'b0;
        go_read[bound] = 1'b0;
        go_create[bound] = 1'b0;
        removal[bound] = 1'b0;
        if (!here[bound]) continue;
        for (int unsigned position = 0; position < image.count; position++) begin
          if (image.bound[position] <= key[bound]) branch[bound]++;
          if (image.bound[position] == key[bound]) equal[bound] = 1'b1;
        end
        found[bound] = in_bound[bound].found || (bound == 1 && token.high_is_top);
        fresh[bound] = !found[bound] && !equal[bound];
        counted[bound] = !found[bound] && equal[bound] && token.op != WalkReplace;
        if (fresh[bound]) fresh_count++;
      end
      for (int unsigned bound = 0; bound < 2; bound++) begin
        if (!here[bound]) continue;
        insert[bound] = token.op == WalkAdd && fresh[bound] && !has_block && room >= fresh_count;
        if (counted[bound]) begin
          int unsigned position;
          position = branch[bound] - 1;
          if (token.op == WalkAdd) begin
            if (image.counter[position] == 1023) m_status[index].rebuild = 1'b1;
            image.counter[position] = (image.counter[position] + 1) % 1024;
          end else begin
            if (image.counter[position] == 0) m_status[index].bad = 1'b1;
            image.counter[position] = (image.counter[position] + 1023) % 1024;
            removal[bound] = image.counter[position] == 0 && !has_block;
          end
        end
        if (!insert[bound]) begin
          if (level < SpareLevels && original.occ[branch[bound]]) begin
            go_read[bound] = 1'b1;
          end else if (token.op == WalkAdd && fresh[bound]) begin
            if (level == SpareLevels) m_status[index].rebuild = 1'b1;
            else go_create[bound] = 1'b1;
          end else if (fresh[bound]) begin
            m_status[index].bad = 1'b1;
          end
        end
        m_child[index][bound] = branch[bound];
      end

      // Child block and occupancy of created nodes
      if (go_create[0] || go_create[1]) begin
        if (!has_block) begin
          m_requests.push_back(level + 1);
          m_request_parent.push_back(node);
          if (alloc_mode[level-1] == AllocGranted && m_blocks[level-1].size() != 0) begin
            image.block = m_blocks[level-1].pop_front();
          end else if (alloc_mode[level-1] == AllocWait || alloc_mode[level-1] == AllocStale) begin
            m_status[index].retry = 1'b1;
          end else begin
            m_status[index].rebuild = 1'b1;
          end
        end
        for (int unsigned bound = 0; bound < 2; bound++) begin
          if (go_create[bound]) image.occ[branch[bound]] = 1'b1;
        end
      end

      // Insertion, high bound first
      if (insert[1]) image_insert(image, branch[1], key[1]);
      if (insert[0]) image_insert(image, branch[0], key[0]);
      new_branch[0] = branch[0] + (insert[0] ? 1 : 0);
      new_branch[1] = branch[1] + (insert[0] ? 1 : 0) + (insert[1] ? 1 : 0);

      // Update set and storing rule
      set_first = here[0] ? new_branch[0] + ((found[0] || equal[0] || insert[0]) ? 0 : 1) : 0;
      set_end = (here[1] && !token.high_is_top) ? new_branch[1] : image.count + 1;
      remembered = here[0] ? in_bound[0].remembered : in_bound[1].remembered;
      used = '0;
      for (int unsigned child = 0; child <= image.count; child++) begin
        int unsigned stored;
        stored = image.length[child];
        repoint[child] = 1'b0;
        if (child >= set_first && child < set_end) begin
          if (token.op == WalkAdd && stored <= token.length && remembered < token.length) begin
            repoint[child] = 1'b1;
            image.length[child] = token.length;
          end
          if (token.op == WalkReplace && stored == token.length) repoint[child] = 1'b1;
          if (token.op == WalkDelete && stored == token.length) begin
            if (token.replacement_valid && remembered < token.replacement_length) begin
              repoint[child] = 1'b1;
              image.length[child] = token.replacement_length;
            end else begin
              image.length[child] = 0;
            end
          end
        end
      end
      for (int unsigned child = 0; child <= image.count; child++) begin
        if (!repoint[child] && image.length[child] != 0) used[image.slot[child]] = 1'b1;
      end
      new_slot = 8;
      for (int slot = 7; slot >= 0; slot--) if (!used[slot]) new_slot = slot;
      for (int unsigned child = 0; child <= image.count; child++) begin
        if (repoint[child]) begin
          image.slot[child] = new_slot;
          m_entry[index][entry].action_write = 1'b1;
          m_entry[index][entry].action_slot = new_slot;
        end
      end

      // Next bounds
      for (int unsigned bound = 0; bound < 2; bound++) begin
        int unsigned branch_len;
        if (!here[bound]) continue;
        branch_len = image.length[new_branch[bound]];
        m_next[index][bound].present = 1'b1;
        m_next[index][bound].path = go_read[bound] ? PathReadCode
            : go_create[bound] ? PathCreateCode : PathEndCode;
        m_next[index][bound].node = image.block * 8 + branch[bound];
        m_next[index][bound].remembered = branch_len > in_bound[bound].remembered ? branch_len
            : in_bound[bound].remembered;
        m_next[index][bound].found = found[bound] || equal[bound] || insert[bound];
        m_next[index][bound].placed = in_bound[bound].placed || insert[bound];
        if (insert[bound]) walk_inserts++;
        if (go_create[bound]) walk_creates++;
      end

      // Removal, high bound first
      if (removal[1]) image_remove(image, new_branch[1] - 1);
      if (removal[0]) image_remove(image, new_branch[0] - 1);
      if (removal[0] || removal[1]) walk_removals++;
      if ((removal[0] || removal[1]) && image.count == 0) begin
        if (here[0]) m_emptied[index][0] = 1'b1;
        if (here[1]) m_emptied[index][1] = 1'b1;
      end

      m_entry[index][entry].image = image;
      m_entry[index][entry].node_write = m_entry[index][entry].created
          || word_of(image, family) != word_of(original, family);
    end

    failed = m_status[index] != '0;
    if (failed) begin
      for (int unsigned bound = 0; bound < 2; bound++) begin
        m_next[index][bound].path = PathEndCode;
        m_emptied[index][bound] = 1'b0;
      end
    end
  endfunction

  function automatic void model_pass(input walk_token_t token, input mbound_t entry_bound[2]);
    mbound_t bound_in[2];
    m_requests.delete();
    m_request_parent.delete();
    m_frees.delete();
    m_free_parent.delete();
    m_free_level.delete();
    foreach (alloc_blocks[level]) m_blocks[level] = alloc_blocks[level];
    bound_in = entry_bound;
    for (int unsigned level = 1; level <= SpareLevels; level++) begin
      model_level(token, level, bound_in);
      bound_in = m_next[level-1];
    end

    // Amendments from the level below, then frees of masks that became zero
    for (int unsigned level = SpareLevels; level >= 2; level--) begin
      int unsigned upper;
      upper = level - 2;
      for (int unsigned bound = 0; bound < 2; bound++) begin
        int unsigned entry;
        logic [7:0] mask_before;
        if (!m_emptied[level-1][bound]) continue;
        entry = (bound == 0 || m_shared[upper]) ? 0 : 1;
        mask_before = m_entry[upper][entry].image.occ;
        m_entry[upper][entry].image.occ[m_child[upper][bound]] = 1'b0;
        m_entry[upper][entry].node_write = 1'b1;
        if (mask_before != 0 && m_entry[upper][entry].image.occ == 0 && m_status[upper] == '0) begin
          m_frees.push_back(m_entry[upper][entry].image.block);
          m_free_parent.push_back(m_entry[upper][entry].node);
          m_free_level.push_back(level);
          m_entry[upper][entry].image.block = 0;
        end
      end
    end
    m_action_value = (token.op == WalkDelete) ? token.replacement_action : token.action;
  endfunction

  // Design state read through the hierarchy
  function automatic spare_pending_t parked_entry(input int unsigned level, input int unsigned entry,
                                                  output logic node_valid,
                                                  output logic action_valid);
    spare_pending_t parked;
    unique case (level)
      1: begin
        parked = entry == 0 ? u_mem.u_write_queue.gen_walk_pending[0].entry_a_q
            : u_mem.u_write_queue.gen_walk_pending[0].entry_b_q;
        node_valid = entry == 0 ? u_mem.u_write_queue.gen_walk_pending[0].node_a_valid_q
            : u_mem.u_write_queue.gen_walk_pending[0].node_b_valid_q;
        action_valid = entry == 0 ? u_mem.u_write_queue.gen_walk_pending[0].action_a_valid_q
            : u_mem.u_write_queue.gen_walk_pending[0].action_b_valid_q;
      end
      2: begin
        parked = entry == 0 ? u_mem.u_write_queue.gen_walk_pending[1].entry_a_q
            : u_mem.u_write_queue.gen_walk_pending[1].entry_b_q;
        node_valid = entry == 0 ? u_mem.u_write_queue.gen_walk_pending[1].node_a_valid_q
            : u_mem.u_write_queue.gen_walk_pending[1].node_b_valid_q;
        action_valid = entry == 0 ? u_mem.u_write_queue.gen_walk_pending[1].action_a_valid_q
            : u_mem.u_write_queue.gen_walk_pending[1].action_b_valid_q;
      end
      default: begin
        parked = entry == 0 ? u_mem.u_write_queue.gen_walk_pending[2].entry_a_q
            : u_mem.u_write_queue.gen_walk_pending[2].entry_b_q;
        node_valid = entry == 0 ? u_mem.u_write_queue.gen_walk_pending[2].node_a_valid_q
            : u_mem.u_write_queue.gen_walk_pending[2].node_b_valid_q;
        action_valid = entry == 0 ? u_mem.u_write_queue.gen_walk_pending[2].action_a_valid_q
            : u_mem.u_write_queue.gen_walk_pending[2].action_b_valid_q;
      end
    endcase
    return parked;
  endfunction

  function automatic spare_node_t stored_node(input int unsigned node);
    int unsigned row;
    row = node % SparePageNodes;
    unique case (node / SparePageNodes)
      WalkPage1: return spare_node_t'(u_mem.u_pages.gen_page[WalkPage1].u_node_ram.gen_behavioral.mem[row][SpareNodeWordWidth-1:0]);
      WalkPage2: return spare_node_t'(u_mem.u_pages.gen_page[WalkPage2].u_node_ram.gen_behavioral.mem[row][SpareNodeWordWidth-1:0]);
      default: return spare_node_t'(u_mem.u_pages.gen_page[WalkPage3].u_node_ram.gen_behavioral.mem[row][SpareNodeWordWidth-1:0]);
    endcase
  endfunction

  function automatic walk_bound_t bound_of(input mbound_t bound);
    /* verilator no_inline_task */
    walk_bound_t result;
    result.present = bound.present;
    result.path = walk_path_e'(bound.path);
    result.node = SpareNodeWidth'(bound.node);
    result.remembered_len = LenWidth'(bound.remembered);
    result.found = bound.found;
    result.placed = bound.placed;
    return result;
  endfunction

  // Node reads of token slots during a pass
  int unsigned token_reads[$];
  int unsigned token_read_level[$];

  always @(posedge clk) begin
    for (int level = 0; level < SpareLevels; level++) begin
      if (rst_n && level_mem_node_req[level].valid && (chain_slot[level].kind == SlotTokenLow
          || chain_slot[level].kind == SlotTokenHigh)) begin
        token_reads.push_back(int'(level_mem_node_req[level].node));
        token_read_level.push_back(level + 1);
      end
    end
  end

  // Slots of one phase of a pass, sent back to back
  slot_t phase_slot[$];
  action_result_t phase_action[int unsigned];

  task automatic send_phase(input walk_token_t token, input logic commit);
    /*verilator no_inline_task*/
    foreach (phase_slot[index]) begin
      if (phase_slot[index].kind == SlotWriteA && commit) apply_commit(token);
      step(phase_slot[index], phase_action.exists(index) ? phase_action[index] : '0);
      walk_control = '0;
    end
    phase_slot.delete();
    phase_action.delete();
  endtask

  function automatic void apply_commit(input walk_token_t token);
    for (int unsigned level = 1; level <= SpareLevels; level++) begin
      for (int unsigned entry_index = 0; entry_index < 2; entry_index++) begin
        mentry_t want;
        want = m_entry[level-1][entry_index];
        if (!want.used) continue;
        if (want.node_write) begin
          model_node[want.node] = word_of(want.image, token.family);
          node_fault.delete(want.node);
        end
        if (want.action_write) model_action[want.node * 8 + want.action_slot] = m_action_value;
      end
    end
  endfunction

  function automatic void push_idle(input int unsigned cycles);
    repeat (cycles) phase_slot.push_back('0);
  endfunction

  // Lookups around the route's bounds, from the node the pass started at
  function automatic void push_lookups(input walk_token_t token, input int unsigned root);
    logic [127:0] keys[$];
    logic [127:0] span;
    logic [127:0] low;
    logic [127:0] high;
    low = key_of(token.family, token.low_bound);
    high = token.high_is_top ? key_of(token.family, '1) : key_of(token.family, token.high_bound);
    span = token.family ? 128'd1 : {32'd1, 96'd0};
    keys = '{low, low - span, low + span, high, high - span, high + span};
    for (int unsigned index = 0; index < 4; index++) begin
      keys.push_back(token.family ? low + ((high - low) >> (index + 1))
          : {low[127:96] + ((high[127:96] - low[127:96]) >> (index + 1)), 96'd0});
    end
    foreach (keys[index]) phase_slot.push_back(lookup_slot(token.family, keys[index], root, 1));
  endfunction

  // Token slots read exactly the nodes the model sends them to, so no stale node of a block is
  // ever read
  function automatic void check_token_reads(input string name, input mbound_t entry[2]);
    int unsigned want[$];
    int unsigned want_level[$];
    for (int unsigned bound = 0; bound < 2; bound++) begin
      if (entry[bound].path == PathReadCode) begin
        want.push_back(entry[bound].node);
        want_level.push_back(1);
      end
      for (int unsigned level = 1; level < SpareLevels; level++) begin
        if (m_next[level-1][bound].path == PathReadCode) begin
          want.push_back(m_next[level-1][bound].node);
          want_level.push_back(level + 1);
        end
      end
    end
    if (token_reads.size() != want.size()) begin
      fail($sformatf("%s: %0d token reads, want %0d", name, token_reads.size(), want.size()));
      return;
    end
    foreach (token_reads[index]) begin
      logic listed;
      listed = 1'b0;
      foreach (want[other]) begin
        if (token_reads[index] == want[other] && token_read_level[index] == want_level[other]) begin
          listed = 1'b1;
        end
      end
      if (!listed) begin
        fail($sformatf("%s: token slot read node %0d at level %0d", name, token_reads[index],
                       token_read_level[index]));
      end
    end
  endfunction

  // The token slots may bring an error flag from above (slot_error) or a level 5 action read
  // that failed (action_error), bit 0 for the low slot and bit 1 for the high slot
  task automatic walk_pass(input string name, input walk_token_t token, input mbound_t entry[2],
                           input int unsigned root, input logic commit,
                           input int unsigned behind_root,
                           input logic [1:0] slot_error = '0, input logic [1:0] action_error = '0);
    /*verilator no_inline_task*/
    slot_t slot;
    slot_t token_slot[2];
    action_result_t token_action[2];
    logic done;
    walk_passes++;
    slot = '0;
    slot.kind = SlotTokenLow;
    slot.family = token.family;
    slot.vrf = token.vrf;
    slot.key = key_of(token.family, token.low_bound);
    slot.next_level = entry[0].path == PathReadCode ? LevelIdWidth'(6) : LevelNone;
    slot.next_addr = NodeAddrWidth'(entry[0].node);
    token_slot[0] = slot;
    slot.kind = SlotTokenHigh;
    slot.key = token.high_is_top ? key_of(token.family, '1) : key_of(token.family, token.high_bound);
    slot.top = token.high_is_top;
    slot.next_level = entry[1].path == PathReadCode ? LevelIdWidth'(6) : LevelNone;
    slot.next_addr = NodeAddrWidth'(entry[1].node);
    token_slot[1] = slot;
    foreach (m_token_error[level]) m_token_error[level] = 1'b0;
    for (int unsigned bound = 0; bound < 2; bound++) begin
      token_slot[bound].error = slot_error[bound];
      token_action[bound] = '0;
      if (action_error[bound]) begin
        token_action[bound].valid = 1'b1;
        token_action[bound].action = ActionWidth'($urandom());
        token_action[bound].error = 1'b1;
      end
      // The low slot is driven two cycles from now and the high slot three
      model_token_errors(token_slot[bound], token_action[bound], cycle + 2 + bound);
    end
    model_pass(token, entry);
    alloc_seen.delete();
    alloc_seen_level.delete();
    free_seen.delete();
    free_seen_level.delete();

    walk_token = token;
    walk_bound[0][0] = bound_of(entry[0]);
    walk_bound[0][1] = bound_of(entry[1]);
    token_reads.delete();
    token_read_level.delete();
    phase_slot.push_back('0);
    phase_slot.push_back(token_slot[0]);
    phase_action[1] = token_action[0];
    phase_slot.push_back(token_slot[1]);
    phase_action[2] = token_action[1];
    if (behind_root != 0) push_lookups(token, behind_root);
    push_idle(WalkSettle);
    walk_control.start = 1'b1;
    send_phase(token, 1'b0);
    check_token_reads(name, entry);

    // Statuses, requests, frees and the bounds handed down
    done = 1'b1;
    for (int unsigned level = 0; level < SpareLevels; level++) begin
      if (walk_status[level] !== m_status[level]) begin
        fail($sformatf("%s: level %0d status %b, want %b", name, level + 1, walk_status[level],
                       m_status[level]));
      end
      if (m_status[level] != '0) done = 1'b0;
      for (int unsigned bound = 0; bound < 2; bound++) begin
        walk_bound_t got;
        mbound_t want;
        got = walk_bound[level+1][bound];
        want = m_next[level][bound];
        if (got.present !== want.present || got.path !== walk_path_e'(want.path)
            || (want.path != PathEndCode && got.node !== SpareNodeWidth'(want.node))
            || got.remembered_len !== LenWidth'(want.remembered) || got.found !== want.found
            || got.placed !== want.placed) begin
          fail($sformatf("%s: level %0d bound %0d handed down %p, want %p", name, level + 1,
                         bound, got, want));
        end
      end
    end
    if (walk_amend[0].low !== m_emptied[0][0] || walk_amend[0].high !== m_emptied[0][1]) begin
      fail($sformatf("%s: amendment to level 5 %b, want %b%b", name, walk_amend[0],
                     m_emptied[0][0], m_emptied[0][1]));
    end
    if (alloc_seen.size() != m_requests.size()) begin
      fail($sformatf("%s: %0d block requests, want %0d", name, alloc_seen.size(),
                     m_requests.size()));
    end else begin
      foreach (alloc_seen[index]) begin
        if (alloc_seen_level[index] != m_requests[index] - 1
            || alloc_seen[index].tag.level != 2'(m_requests[index])
            || alloc_seen[index].tag.parent != NodeAddrWidth'(m_request_parent[index])
            || alloc_seen[index].tag.position != '0 || alloc_seen[index].tag.seq != token.seq) begin
          fail($sformatf("%s: block request %0d is %p from level %0d", name, index,
                         alloc_seen[index], alloc_seen_level[index]));
        end
      end
    end
    if (free_seen.size() != m_frees.size()) begin
      fail($sformatf("%s: %0d frees, want %0d", name, free_seen.size(), m_frees.size()));
    end else begin
      foreach (m_frees[index]) begin
        logic matched;
        matched = 1'b0;
        foreach (free_seen[seen]) begin
          if (free_seen[seen].block == SpareBlockWidth'(m_frees[index])
              && free_seen[seen].tag.level == 2'(m_free_level[index])
              && free_seen[seen].tag.parent == NodeAddrWidth'(m_free_parent[index])
              && free_seen_level[seen] == m_free_level[index] - 1) begin
            matched = 1'b1;
          end
        end
        if (!matched) fail($sformatf("%s: no free of block %0d", name, m_frees[index]));
        walk_frees++;
      end
    end

    // Parked entries
    for (int unsigned level = 1; level <= SpareLevels; level++) begin
      for (int unsigned entry_index = 0; entry_index < 2; entry_index++) begin
        spare_pending_t parked;
        logic node_valid;
        logic action_valid;
        mentry_t want;
        logic want_node;
        logic want_action;
        want = m_entry[level-1][entry_index];
        want_node = want.used && want.node_write && m_status[level-1] == '0;
        want_action = want.used && want.action_write && m_status[level-1] == '0;
        parked = parked_entry(level, entry_index, node_valid, action_valid);
        if (node_valid !== want_node || action_valid !== want_action) begin
          fail($sformatf("%s: level %0d entry %0d parked node %b action %b, want %b %b", name,
                         level, entry_index, node_valid, action_valid, want_node, want_action));
        end else begin
          if (want_node) begin
            string diff;
            walk_nodes_checked++;
            diff = image_diff(parked.data, want.image, token.family);
            if (parked.node != SpareNodeWidth'(want.node)) diff = "node number";
            if (want.created && parked.data != word_of(want.image, token.family)) begin
              diff = "created node not written whole";
            end
            if (diff != "") begin
              fail($sformatf("%s: level %0d entry %0d node %0d: %s", name, level, entry_index,
                             want.node, diff));
            end
          end
          if (want_action) walk_actions_checked++;
          if (want_action && (parked.action_addr != SpareActionAddrWidth'(want.node * 8
              + want.action_slot) || parked.action != m_action_value)) begin
            fail($sformatf("%s: level %0d entry %0d action at %0d, want %0d", name, level,
                           entry_index, parked.action_addr, want.node * 8 + want.action_slot));
          end
        end
      end
    end

    // Lookups ahead of the write slots see the old tables, lookups behind them the new ones.
    // A pass that is not done is dropped, and its write slots then find nothing to write.
    push_idle(2);
    if (!(commit && done)) walk_control.drop = 1'b1;
    send_phase(token, 1'b0);
    if (!(commit && done)) begin
      for (int unsigned level = 1; level <= SpareLevels; level++) begin
        for (int unsigned entry_index = 0; entry_index < 2; entry_index++) begin
          logic node_valid;
          logic action_valid;
          void'(parked_entry(level, entry_index, node_valid, action_valid));
          if (node_valid || action_valid) begin
            fail($sformatf("%s: level %0d entry %0d still parked after drop", name, level,
                           entry_index));
          end
        end
      end
    end else begin
      walk_commits++;
    end
    push_lookups(token, root);
    slot = '0;
    slot.kind = SlotWriteA;
    phase_slot.push_back(slot);
    slot.kind = SlotWriteB;
    phase_slot.push_back(slot);
    push_lookups(token, root);
    push_idle(ChainLatency + ActionLag + 2);
    send_phase(token, commit && done);

    // Stored words after the write slots
    for (int unsigned level = 1; level <= SpareLevels; level++) begin
      for (int unsigned entry_index = 0; entry_index < 2; entry_index++) begin
        mentry_t want;
        string diff;
        want = m_entry[level-1][entry_index];
        if (!want.used || node_fault_of(want.node) != 0) continue;
        diff = image_diff(stored_node(want.node), image_of(node_of(want.node), token.family),
                          token.family);
        if (diff != "") begin
          fail($sformatf("%s: level %0d node %0d in memory: %s", name, level, want.node, diff));
        end
      end
    end
    walk_token = '0;
  endtask


  // Scenario helpers
  typedef struct {
    int unsigned before_pass;
    logic [3:0] mem;
    int unsigned addr;
    logic [TableWriteDataWidth-1:0] data;
  } setup_write_t;

  typedef struct {
    string name;
    walk_token_t token;
    mbound_t entry[2];
    int unsigned root;
    logic commit;
    alloc_answer_e mode;
    int unsigned push_level;
    int unsigned push_block;
    logic flip;
    int expect_requests;
    int expect_frees;
    logic expect_rebuild_last;
    logic [1:0] slot_error;
    logic [1:0] action_error;
    int flip_action;
    logic expect_token_abort;
    int expect_replace_slot;
    int unsigned behind_root;
  } pass_t;

  setup_write_t setup_queue[$];
  pass_t pass_queue[$];

  function automatic spare_node_t make_node(input logic family, input logic [127:0] keys[$],
                                            input int unsigned counters[$],
                                            input int unsigned lengths[$],
                                            input int unsigned slots[$], input int unsigned block,
                                            input logic [7:0] occupancy);
    /* verilator no_inline_task */
    image_t image;
    image = empty_image();
    image.count = keys.size();
    foreach (keys[index]) begin
      image.bound[index] = key_of(family, keys[index]);
      image.counter[index] = counters[index];
    end
    foreach (lengths[index]) image.length[index] = lengths[index];
    foreach (slots[index]) image.slot[index] = slots[index];
    image.block = block;
    image.occ = occupancy;
    return word_of(image, family);
  endfunction

  function automatic void setup_node(input int unsigned node, input spare_node_t word);
    setup_queue.push_back('{before_pass: pass_queue.size(), mem: MemSpareNode, addr: node,
                            data: TableWriteDataWidth'(word)});
  endfunction

  function automatic void setup_actions(input int unsigned node);
    for (int unsigned slot = 0; slot < 8; slot++) begin
      setup_queue.push_back('{before_pass: pass_queue.size(), mem: MemSpareAction,
                              addr: node * 8 + slot, data: TableWriteDataWidth'($urandom())});
    end
  endfunction

  // Junk in every node of a block, so that a read of a stale node would show
  function automatic void setup_stale(input logic family, input int unsigned block);
    for (int unsigned node = block * 8; node < block * 8 + 8; node++) begin
      spare_node_t word;
      word = '0;
      word.bounds = {random128(), random128()};
      word.count = 3'($urandom_range(1, family ? 2 : 7));
      word.child_block = SpareBlockFieldWidth'((WalkPage3 * 128) + 100);
      word.child_occupancy = 8'hff;
      for (int unsigned child = 0; child < 8; child++) word.length[child] = 8'd99;
      setup_node(node, word);
    end
  endfunction

  function automatic walk_token_t make_token(input walk_op_e op, input logic family,
                                             input logic [127:0] low, input logic [127:0] high,
                                             input logic top, input int unsigned length);
    /* verilator no_inline_task */
    walk_token_t token;
    token = '0;
    token.valid = 1'b1;
    token.op = op;
    token.seq = $urandom();
    token.vrf = VrfWidth'($urandom());
    token.family = family;
    token.low_bound = key_of(family, low);
    token.high_bound = top ? '0 : key_of(family, high);
    token.high_is_top = top;
    token.length = LenWidth'(length);
    token.action = ActionWidth'($urandom());
    return token;
  endfunction

  function automatic mbound_t read_at(input int unsigned node);
    /* verilator no_inline_task */
    return '{present: 1'b1, path: PathReadCode, node: node, remembered: 0, found: 1'b0,
             placed: 1'b0};
  endfunction

  function automatic pass_t plain_pass(input string name, input walk_token_t token,
                                       input int unsigned node);
    /* verilator no_inline_task */
    pass_t pass;
    pass.name = name;
    pass.token = token;
    pass.entry = '{read_at(node), read_at(node)};
    pass.root = node;
    pass.commit = 1'b1;
    pass.mode = AllocGranted;
    pass.push_level = 0;
    pass.push_block = 0;
    pass.flip = 1'b0;
    pass.expect_requests = -1;
    pass.expect_frees = -1;
    pass.expect_rebuild_last = 1'b0;
    pass.slot_error = '0;
    pass.action_error = '0;
    pass.flip_action = -1;
    pass.expect_token_abort = 1'b0;
    pass.expect_replace_slot = -1;
    pass.behind_root = 0;
    return pass;
  endfunction

  function automatic logic [127:0] v4(input logic [31:0] value);
    /* verilator no_inline_task */
    return {value, 96'h0};
  endfunction

  task automatic flip_action_bits_walk(input int unsigned addr, input int unsigned first,
                                       input int unsigned second);
    /*verilator no_inline_task*/
    int unsigned row;
    row = addr % SparePageActions;
    if (addr / SparePageActions != WalkPage1) fail("action flip outside the walk's level 1 page");
    u_mem.u_pages.gen_page[WalkPage1].u_action_ram.gen_behavioral.mem[row][first] ^= 1'b1;
    u_mem.u_pages.gen_page[WalkPage1].u_action_ram.gen_behavioral.mem[row][second] ^= 1'b1;
    action_fault[addr] = 2;
  endtask

  task automatic flip_node_bits_walk(input int unsigned node, input int unsigned first,
                                     input int unsigned second);
    /*verilator no_inline_task*/
    int unsigned row;
    row = node % SparePageNodes;
    if (node / SparePageNodes != WalkPage1) fail("flip outside the walk's level 1 page");
    u_mem.u_pages.gen_page[WalkPage1].u_node_ram.gen_behavioral.mem[row][first] ^= 1'b1;
    u_mem.u_pages.gen_page[WalkPage1].u_node_ram.gen_behavioral.mem[row][second] ^= 1'b1;
    node_fault[node] = 2;
  endtask

  // The cases, as setup writes and passes
  function automatic void plan_walk_tests();
    pass_t pass;
    int unsigned node;
    int unsigned level2_block;
    logic [127:0] keys[$];
    logic [127:0] inner[$];

    // Insertion of both bounds into an IPv4 node, then a bound equal to a stored one
    node = WalkPage1 * 1024 + 0;
    setup_node(node, make_node(FamilyIpv4, '{v4(32'h10000000), v4(32'h20000000),
                                             v4(32'h30000000)}, '{1, 2, 1}, '{0, 8, 0, 16},
                               '{0, 1, 0, 2}, 0, 8'h00));
    setup_actions(node);
    pass_queue.push_back(plain_pass("ipv4 insert", make_token(WalkAdd, FamilyIpv4,
        v4(32'h14000000), v4(32'h15000000), 1'b0, 14), node));
    pass_queue.push_back(plain_pass("counter increment", make_token(WalkAdd, FamilyIpv4,
        v4(32'h20000000), v4(32'h28000000), 1'b0, 10), node));

    // IPv6: both bounds into an empty node, then a low bound with a top high bound
    node = WalkPage1 * 1024 + 1;
    setup_node(node, make_node(FamilyIpv6, '{}, '{}, '{20}, '{0}, 0, 8'h00));
    setup_actions(node);
    pass_queue.push_back(plain_pass("ipv6 insert", make_token(WalkAdd, FamilyIpv6,
        128'h20010db8_00000000_00000000_00000000, 128'h20010db9_00000000_00000000_00000000, 1'b0,
        32), node));
    node = WalkPage1 * 1024 + 2;
    setup_node(node, make_node(FamilyIpv6, '{128'h80000000_00000000_00000000_00000000}, '{1},
                               '{0, 0}, '{0, 0}, 0, 8'h00));
    pass = plain_pass("ipv6 insert below top", make_token(WalkAdd, FamilyIpv6,
        128'hc0000000_00000000_00000000_00000000, '0, 1'b1, 2), node);
    pass.entry[1].found = 1'b1;
    pass_queue.push_back(pass);

    // Both bounds new in an IPv4 node with six bounds: neither fits, one block for both, two
    // nodes created in a block whose other nodes hold stale words
    node = WalkPage1 * 1024 + 3;
    setup_node(node, make_node(FamilyIpv4, '{v4(32'h10000000), v4(32'h20000000),
                                             v4(32'h30000000), v4(32'h40000000),
                                             v4(32'h50000000), v4(32'h60000000)},
                               '{1, 1, 1, 1, 1, 1}, '{0, 4, 6, 0, 7, 0, 0},
                               '{0, 1, 2, 0, 3, 0, 0}, 0, 8'h00));
    setup_actions(node);
    setup_stale(FamilyIpv4, WalkPage2 * 128 + 7);
    pass = plain_pass("ipv4 full for two", make_token(WalkAdd, FamilyIpv4, v4(32'h21000000),
        v4(32'h45000000), 1'b0, 12), node);
    pass.push_level = 1;
    pass.push_block = WalkPage2 * 128 + 7;
    pass.expect_requests = 1;
    pass_queue.push_back(pass);
    pass_queue.push_back(plain_pass("add below a created node", make_token(WalkAdd, FamilyIpv4,
        v4(32'h22000000), v4(32'h23000000), 1'b0, 16), node));

    // IPv6 node with one bound: both new in one child, one node created with both bounds. That
    // node is then full without a block, so level 2 asks for a level 3 block, and an add inside
    // the new level 3 node finds it full at the last level.
    node = WalkPage1 * 1024 + 4;
    setup_node(node, make_node(FamilyIpv6, '{128'h80000000_00000000_00000000_00000000}, '{1},
                               '{3, 5}, '{0, 1}, 0, 8'h00));
    setup_actions(node);
    setup_stale(FamilyIpv6, WalkPage2 * 128 + 8);
    pass = plain_pass("ipv6 full for two", make_token(WalkAdd, FamilyIpv6,
        128'h90000000_00000000_00000000_00000000, 128'h91000000_00000000_00000000_00000000, 1'b0,
        8), node);
    pass.push_level = 1;
    pass.push_block = WalkPage2 * 128 + 8;
    pass.expect_requests = 1;
    pass_queue.push_back(pass);
    pass = plain_pass("level 3 block", make_token(WalkAdd, FamilyIpv6,
        128'h90800000_00000000_00000000_00000000, 128'h90900000_00000000_00000000_00000000, 1'b0,
        12), node);
    pass.push_level = 2;
    pass.push_block = WalkPage3 * 128 + 9;
    pass.expect_requests = 1;
    pass_queue.push_back(pass);
    pass = plain_pass("full at level 3", make_token(WalkAdd, FamilyIpv6,
        128'h90880000_00000000_00000000_00000000, 128'h90890000_00000000_00000000_00000000, 1'b0,
        16), node);
    pass.expect_rebuild_last = 1'b1;
    pass_queue.push_back(pass);

    // Counter at its limit
    node = WalkPage1 * 1024 + 5;
    setup_node(node, make_node(FamilyIpv4, '{v4(32'h50000000)}, '{1023}, '{0, 0}, '{0, 0}, 0,
                               8'h00));
    pass_queue.push_back(plain_pass("counter limit", make_token(WalkAdd, FamilyIpv4,
        v4(32'h50000000), v4(32'h50001000), 1'b0, 20), node));

    // Delete to zero in a node without a child block: both bounds go, their children merge
    node = WalkPage1 * 1024 + 6;
    setup_node(node, make_node(FamilyIpv4, '{v4(32'h10000000), v4(32'h20000000),
                                             v4(32'h30000000)}, '{1, 2, 1}, '{0, 18, 18, 0},
                               '{0, 3, 3, 0}, 0, 8'h00));
    setup_actions(node);
    pass_queue.push_back(plain_pass("delete to zero", make_token(WalkDelete, FamilyIpv4,
        v4(32'h10000000), v4(32'h30000000), 1'b0, 18), node));

    // Delete to zero in a node with a child block: the bounds stay with count 0, and the
    // replacement is stored above, so the level below takes length 0
    level2_block = WalkPage2 * 128 + 10;
    node = WalkPage1 * 1024 + 8;
    setup_node(node, make_node(FamilyIpv4, '{v4(32'h40000000), v4(32'h50000000)}, '{1, 1},
                               '{0, 9, 0}, '{0, 1, 0}, level2_block, 8'h02));
    setup_actions(node);
    setup_node(level2_block * 8 + 1, make_node(FamilyIpv4, '{v4(32'h48000000)}, '{3}, '{9, 9},
                                               '{0, 0}, 0, 8'h00));
    pass = plain_pass("delete with a child block", make_token(WalkDelete, FamilyIpv4,
        v4(32'h40000000), v4(32'h50000000), 1'b0, 9), node);
    pass.token.replacement_valid = 1'b1;
    pass.token.replacement_length = 4;
    pass.token.replacement_action = ActionWidth'($urandom());
    pass_queue.push_back(pass);

    // A delete that empties both nodes of a block: the mask goes to zero and the block is freed
    level2_block = WalkPage2 * 128 + 11;
    node = WalkPage1 * 1024 + 9;
    setup_node(node, make_node(FamilyIpv4, '{v4(32'h80000000)}, '{2}, '{0, 0}, '{0, 0},
                               level2_block, 8'h03));
    setup_node(level2_block * 8 + 0, make_node(FamilyIpv4, '{v4(32'h70000000)}, '{1}, '{0, 11},
                                               '{0, 0}, 0, 8'h00));
    setup_node(level2_block * 8 + 1, make_node(FamilyIpv4, '{v4(32'h90000000)}, '{1}, '{11, 0},
                                               '{0, 0}, 0, 8'h00));
    pass = plain_pass("delete empties a block", make_token(WalkDelete, FamilyIpv4,
        v4(32'h70000000), v4(32'h90000000), 1'b0, 11), node);
    pass.expect_frees = 1;
    pass_queue.push_back(pass);
    pass_queue.push_back(plain_pass("delete not stored", make_token(WalkDelete, FamilyIpv4,
        v4(32'h81000000), v4(32'h82000000), 1'b0, 8), node));

    // Full IPv4 nodes on two levels: level 2 asks for a level 3 block
    level2_block = WalkPage2 * 128 + 12;
    node = WalkPage1 * 1024 + 10;
    keys = '{v4(32'h10000000), v4(32'h20000000), v4(32'h30000000), v4(32'h40000000),
             v4(32'h50000000), v4(32'h60000000), v4(32'h70000000)};
    inner = '{v4(32'h31000000), v4(32'h32000000), v4(32'h33000000), v4(32'h34000000),
              v4(32'h35000000), v4(32'h36000000), v4(32'h37000000)};
    setup_node(node, make_node(FamilyIpv4, keys, '{1, 1, 1, 1, 1, 1, 1},
                               '{0, 0, 0, 5, 0, 0, 0, 0}, '{0, 0, 0, 1, 0, 0, 0, 0}, level2_block,
                               8'h08));
    setup_actions(node);
    setup_node(level2_block * 8 + 3, make_node(FamilyIpv4, inner, '{1, 1, 1, 1, 1, 1, 1},
                                               '{0, 0, 0, 7, 0, 0, 0, 0},
                                               '{0, 0, 0, 2, 0, 0, 0, 0}, 0, 8'h00));
    setup_actions(level2_block * 8 + 3);
    pass = plain_pass("level 2 asks for a block", make_token(WalkAdd, FamilyIpv4,
        v4(32'h33100000), v4(32'h33200000), 1'b0, 20), node);
    pass.expect_requests = 1;
    pass_queue.push_back(pass);

    // A node created by fixed level 5 for the low bound, with a top high bound that ends there
    node = WalkPage1 * 1024 + 16;
    pass = plain_pass("created at level 1", make_token(WalkAdd, FamilyIpv4, v4(32'hf0000000),
        '0, 1'b1, 4), node);
    pass.entry[0].path = PathCreateCode;
    pass.entry[1].path = PathEndCode;
    pass.entry[1].found = 1'b1;
    pass_queue.push_back(pass);

    // Uncorrectable read of the low bound's node, then a drop after a pass that was done
    node = WalkPage1 * 1024 + 0;
    pass = plain_pass("uncorrectable token read", make_token(WalkAdd, FamilyIpv4,
        v4(32'h16000000), v4(32'h17000000), 1'b0, 20), node);
    pass.flip = 1'b1;
    pass_queue.push_back(pass);
    pass = plain_pass("drop", make_token(WalkAdd, FamilyIpv4, v4(32'h16000000),
        v4(32'h17000000), 1'b0, 20), node);
    pass.commit = 1'b0;
    pass_queue.push_back(pass);

    // Allocator answers other than a grant
    node = WalkPage1 * 1024 + 11;
    setup_node(node, make_node(FamilyIpv4, inner, '{1, 1, 1, 1, 1, 1, 1},
                               '{0, 0, 0, 0, 0, 0, 0, 0}, '{0, 0, 0, 0, 0, 0, 0, 0}, 0, 8'h00));
    pass = plain_pass("allocator wait", make_token(WalkAdd, FamilyIpv4, v4(32'h31800000),
        v4(32'h31900000), 1'b0, 12), node);
    pass.mode = AllocWait;
    pass_queue.push_back(pass);
    pass.name = "allocator stale";
    pass.mode = AllocStale;
    pass_queue.push_back(pass);
    pass.name = "allocator empty";
    pass.mode = AllocEmpty;
    pass_queue.push_back(pass);
    pass.name = "allocator granted";
    pass.mode = AllocGranted;
    pass_queue.push_back(pass);

    // Replace of a route whose four children reach its action through two slots: all four are
    // repointed to the one first free slot, 2, and the new action is written there
    node = WalkPage1 * 1024 + 13;
    setup_node(node, make_node(FamilyIpv4, '{v4(32'h10000000), v4(32'h20000000),
                                             v4(32'h30000000), v4(32'h40000000),
                                             v4(32'h50000000)}, '{1, 1, 1, 1, 1},
                               '{3, 6, 6, 6, 6, 3}, '{0, 3, 3, 4, 4, 1}, 0, 8'h00));
    setup_actions(node);
    pass = plain_pass("replace over two slots", make_token(WalkReplace, FamilyIpv4,
        v4(32'h10000000), v4(32'h50000000), 1'b0, 6), node);
    pass.expect_replace_slot = 2;
    pass_queue.push_back(pass);

    // Token slots that bring an error into spare level 1: a failed level 5 action read merged
    // here, or a flag set above. The flag stays with the slot, so every spare level aborts.
    node = WalkPage1 * 1024 + 12;
    setup_node(node, make_node(FamilyIpv4, '{v4(32'h40000000), v4(32'h60000000)}, '{1, 1},
                               '{0, 10, 0}, '{0, 2, 0}, 0, 8'h00));
    setup_actions(node);
    pass = plain_pass("level 5 action error on the low slot", make_token(WalkAdd, FamilyIpv4,
        v4(32'h48000000), v4(32'h49000000), 1'b0, 16), node);
    pass.action_error = 2'b01;
    pass.expect_token_abort = 1'b1;
    pass_queue.push_back(pass);
    pass.name = "level 5 action error on the high slot";
    pass.action_error = 2'b10;
    pass_queue.push_back(pass);
    pass.name = "error flag on the high slot";
    pass.action_error = 2'b00;
    pass.slot_error = 2'b10;
    pass_queue.push_back(pass);

    // Both token slots win at level 1 and read an uncorrectable action word there. Level 1 is
    // clean, and levels 2 and 3 see the error merged into the slots.
    pass = plain_pass("spare action error of a win", make_token(WalkAdd, FamilyIpv4,
        v4(32'h48000000), v4(32'h49000000), 1'b0, 16), node);
    pass.flip_action = node * 8 + 2;
    pass.expect_token_abort = 1'b1;
    pass_queue.push_back(pass);
    pass = plain_pass("after the action errors", make_token(WalkAdd, FamilyIpv4,
        v4(32'h48000000), v4(32'h49000000), 1'b0, 16), node);
    pass_queue.push_back(pass);

    // Bounds in two level 1 nodes, each over a level 2 node that the delete empties. Both
    // amendments reach level 1 in one cycle, and entry B's free goes out a cycle after entry A's.
    node = WalkPage1 * 1024 + 20;
    level2_block = WalkPage2 * 128 + 13;
    setup_node(node, make_node(FamilyIpv4, '{}, '{}, '{0}, '{0}, level2_block, 8'h01));
    setup_node(level2_block * 8, make_node(FamilyIpv4, '{v4(32'ha0000000)}, '{1}, '{0, 4},
                                           '{0, 0}, 0, 8'h00));
    level2_block = WalkPage2 * 128 + 14;
    setup_node(node + 1, make_node(FamilyIpv4, '{}, '{}, '{0}, '{0}, level2_block, 8'h01));
    setup_node(level2_block * 8, make_node(FamilyIpv4, '{v4(32'hb0000000)}, '{1}, '{4, 0},
                                           '{0, 0}, 0, 8'h00));
    pass = plain_pass("frees of both entries at once", make_token(WalkDelete, FamilyIpv4,
        v4(32'ha0000000), v4(32'hb0000000), 1'b0, 4), node);
    pass.entry[1] = read_at(node + 1);
    pass.expect_frees = 2;
    pass_queue.push_back(pass);

    // Bounds in two level 1 nodes, with lookups of the low bound's node right behind the token
    // slots. Their reads follow the high bound's read, so its word must be kept from that read.
    node = WalkPage1 * 1024 + 22;
    setup_node(node, make_node(FamilyIpv4, '{v4(32'h50000000)}, '{1}, '{0, 0}, '{0, 0}, 0,
                               8'h00));
    setup_actions(node);
    setup_node(node + 1, make_node(FamilyIpv4, '{v4(32'h6c000000)}, '{1}, '{2, 6}, '{0, 1}, 0,
                                   8'h00));
    setup_actions(node + 1);
    pass = plain_pass("lookups behind the token slots", make_token(WalkAdd, FamilyIpv4,
        v4(32'h60000000), v4(32'h70000000), 1'b0, 4), node);
    pass.entry[1] = read_at(node + 1);
    pass.behind_root = node;
    pass_queue.push_back(pass);
  endfunction

  // Random adds and deletes on one IPv4 node, with the model tables checked against a
  // brute-force longest match over the stored routes
  localparam int unsigned RandomPasses = 60;
  localparam int unsigned RandomRoot = WalkPage1 * 1024 + 32;

  typedef struct {
    logic [31:0] low;
    logic [32:0] high;
    int unsigned length;
    logic [ActionWidth-1:0] action;
  } route_t;

  route_t routes[$];
  route_t pending_route;
  int unsigned random_checked;

  function automatic pass_t random_pass();
    pass_t pass;
    walk_token_t token;
    route_t route;
    logic found_stored;
    if (routes.size() != 0 && $urandom_range(0, 2) == 0) begin
      int unsigned pick;
      int covering;
      pick = $urandom_range(0, routes.size() - 1);
      route = routes[pick];
      token = make_token(WalkDelete, FamilyIpv4, v4(route.low), v4(route.high[31:0]), 1'b0,
                         route.length);
      covering = -1;
      foreach (routes[index]) begin
        if (index != pick && routes[index].low <= route.low && routes[index].high >= route.high
            && routes[index].length < route.length
            && (covering < 0 || routes[index].length > routes[covering].length)) begin
          covering = index;
        end
      end
      if (covering >= 0) begin
        token.replacement_valid = 1'b1;
        token.replacement_length = LenWidth'(routes[covering].length);
        token.replacement_action = routes[covering].action;
      end
    end else begin
      do begin
        route.length = $urandom_range(3, 20);
        route.low = $urandom() & ~((32'd1 << (32 - route.length)) - 1);
        route.high = {1'b0, route.low} + (33'd1 << (32 - route.length));
        found_stored = 1'b0;
        foreach (routes[index]) begin
          if (routes[index].low == route.low && routes[index].length == route.length) begin
            found_stored = 1'b1;
          end
        end
      end while (found_stored || route.low == 0 || route.high[32]);
      token = make_token(WalkAdd, FamilyIpv4, v4(route.low), v4(route.high[31:0]), 1'b0,
                         route.length);
      route.action = token.action;
    end
    pending_route = route;
    pass = plain_pass("random", token, RandomRoot);
    if ($urandom_range(0, 1) == 0) pass.behind_root = RandomRoot;
    return pass;
  endfunction

  // Longest stored route of a key, and what the model tables give for it
  function automatic void check_routes(input logic [31:0] key);
    int best;
    int unsigned node;
    int unsigned table_len;
    logic [ActionWidth-1:0] table_action;
    best = -1;
    foreach (routes[index]) begin
      if (routes[index].low <= key && {1'b0, key} < routes[index].high
          && (best < 0 || routes[index].length > routes[best].length)) begin
        best = index;
      end
    end
    node = RandomRoot;
    table_len = 0;
    table_action = '0;
    for (int unsigned level = 1; level <= SpareLevels; level++) begin
      image_t image;
      int unsigned branch;
      image = image_of(node_of(node), FamilyIpv4);
      branch = 0;
      for (int unsigned position = 0; position < image.count; position++) begin
        if (image.bound[position][127:96] <= key) branch++;
      end
      if (image.length[branch] > table_len) begin
        table_len = image.length[branch];
        table_action = action_of(node * 8 + image.slot[branch]);
      end
      if (level == SpareLevels || !image.occ[branch]) break;
      node = image.block * 8 + branch;
    end
    random_checked++;
    if (best < 0 && table_len != 0) begin
      fail($sformatf("key %h: tables give /%0d, no route covers it", key, table_len));
    end
    if (best >= 0 && (table_len != routes[best].length || table_action != routes[best].action))
    begin
      fail($sformatf("key %h: tables give /%0d %h, route is /%0d %h", key, table_len,
                     table_action, routes[best].length, routes[best].action));
    end
  endfunction

  function automatic void check_all_routes();
    foreach (routes[index]) begin
      check_routes(routes[index].low);
      check_routes(routes[index].low - 1);
      check_routes(routes[index].high[31:0] - 1);
      check_routes(routes[index].high[31:0]);
    end
    repeat (20) check_routes($urandom());
  endfunction

  task automatic walk_tests();
    /*verilator no_inline_task*/
    walk_passes = 0;
    walk_commits = 0;
    walk_inserts = 0;
    walk_creates = 0;
    walk_removals = 0;
    walk_frees = 0;
    walk_nodes_checked = 0;
    walk_actions_checked = 0;
    walk_token_aborts = 0;
    walk_replaces = 0;
    plan_walk_tests();

    // Level 1's page through a table write, levels 2 and 3 through the allocator's owner port
    setup_queue.push_front('{before_pass: 0, mem: MemSpareOwner, addr: WalkPage1,
                             data: TableWriteDataWidth'(3'b101)});
    for (int unsigned level = 2; level <= SpareLevels; level++) begin
      owner_write.valid = 1'b1;
      owner_write.page = SparePageWidth'(level == 2 ? WalkPage2 : WalkPage3);
      owner_write.owner = '{valid: 1'b1, level: 2'(level)};
      idle(1);
      owner_write = '0;
      model_owner[level == 2 ? WalkPage2 : WalkPage3] = '{valid: 1'b1, level: 2'(level)};
    end
    for (int unsigned index = 0; index < 80; index++) begin
      alloc_blocks[0].push_back(WalkPage2 * 128 + 40 + index);
      alloc_blocks[1].push_back(WalkPage3 * 128 + 40 + index);
    end
    random_checked = 0;

    setup_node(RandomRoot, make_node(FamilyIpv4, '{}, '{}, '{}, '{}, 0, 8'h00));
    for (int unsigned pass_index = 0; pass_index < pass_queue.size() + RandomPasses; pass_index++)
    begin
      pass_t pass;
      logic random;
      random = pass_index >= pass_queue.size();
      pass = random ? random_pass() : pass_queue[pass_index];
      while (setup_queue.size() != 0 && setup_queue[0].before_pass <= pass_index) begin
        table_write_t writes[$];
        setup_write_t write;
        write = setup_queue.pop_front();
        writes.push_back(make_write(write.mem, write.addr, write.data));
        table_write_slot(writes);
      end
      idle(ChainLatency + ActionLag + 2);
      if (pass.push_block != 0) alloc_blocks[pass.push_level-1].push_front(pass.push_block);
      alloc_mode[0] = pass.mode;
      if (pass.flip) flip_node_bits_walk(pass.root, 5, 9);
      if (pass.flip_action >= 0) flip_action_bits_walk(pass.flip_action, 3, 11);
      walk_pass(pass.name, pass.token, pass.entry, pass.root, pass.commit, pass.behind_root,
                pass.slot_error, pass.action_error);
      if (pass.expect_replace_slot >= 0) begin
        image_t replaced;
        replaced = image_of(node_of(pass.root), FamilyIpv4);
        walk_replaces++;
        if (m_status[0] != '0 || !m_entry[0][0].action_write
            || m_entry[0][0].action_slot != pass.expect_replace_slot) begin
          fail($sformatf("%s: the model does not repoint to slot %0d", pass.name,
                         pass.expect_replace_slot));
        end
        for (int unsigned child = 1; child <= 4; child++) begin
          if (replaced.slot[child] != pass.expect_replace_slot || replaced.length[child] != 6
              || action_of(pass.root * 8 + replaced.slot[child]) != pass.token.action) begin
            fail($sformatf("%s: child %0d not on the new action after the write", pass.name, child));
          end
        end
      end
      if (pass.expect_token_abort) begin
        walk_token_aborts++;
        if (!m_status[SpareLevels-1].ecc_abort || m_token_error[0] == (pass.flip_action >= 0)) begin
          fail($sformatf("%s: the model places the token error elsewhere", pass.name));
        end
      end
      if (pass.expect_requests >= 0 && m_requests.size() != pass.expect_requests) begin
        fail($sformatf("%s: the model expects %0d requests", pass.name, m_requests.size()));
      end
      if (pass.expect_frees >= 0 && m_frees.size() != pass.expect_frees) begin
        fail($sformatf("%s: the model expects %0d frees", pass.name, m_frees.size()));
      end
      if (pass.expect_rebuild_last && !m_status[SpareLevels-1].rebuild) begin
        fail($sformatf("%s: the model expects no rebuild at level 3", pass.name));
      end
      if (random && m_status[0] == '0 && m_status[1] == '0 && m_status[2] == '0) begin
        if (pass.token.op == WalkAdd) begin
          routes.push_back(pending_route);
        end else begin
          foreach (routes[index]) begin
            if (routes[index].low == pending_route.low
                && routes[index].length == pending_route.length) begin
              routes.delete(index);
              break;
            end
          end
        end
        check_all_routes();
      end
      if (pass.flip) begin
        setup_queue.push_front('{before_pass: pass_index + 1, mem: MemSpareNode, addr: pass.root,
                                 data: TableWriteDataWidth'(node_of(pass.root))});
      end
      if (pass.flip_action >= 0) begin
        setup_queue.push_front('{before_pass: pass_index + 1, mem: MemSpareAction,
                                 addr: pass.flip_action,
                                 data: TableWriteDataWidth'(action_of(pass.flip_action))});
      end
    end
    alloc_mode[0] = AllocGranted;
    idle(ChainLatency + ActionLag + 2);
  endtask
