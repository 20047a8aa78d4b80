// Update walk stage of one fixed trie level
//
// Each token slot that reads a node here leaves its branch, found flag and the node's words in
// per-bound registers. One cycle after the high bound's walk info we judge the pair over two
// cycles: the update set of each node and the storing rule per child, then the node's one new
// action slot and the pending words that the level memory parks for write slots A and B. At the
// leaf level the stage also steers each bound into the spare subtree of its child, asks the
// allocator for a block when the child's pointer is empty, and applies amendments from below.
module arl_walk_stage #(
    parameter  int unsigned Level         = 0,
    localparam int unsigned WalkInfoWidth = 2 + 1 + 5 + arl_pkg::MaxBounds + arl_pkg::NodeAddrWidth
) (
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    // Token fields that only the head and the spare levels use
    /* verilator lint_off UNUSEDSIGNAL */
    input  arl_walk_pkg::walk_token_t                            walker_walk_token,
    /* verilator lint_on UNUSEDSIGNAL */
    input  arl_walk_pkg::walk_control_t                          walker_walk_control,
    input  arl_walk_pkg::walk_bound_t        [              1:0] prev_walk_bound,
    output arl_walk_pkg::walk_bound_t        [              1:0] next_walk_bound,
    output arl_walk_pkg::walk_status_t                           walk_status,
    output arl_walk_pkg::alloc_request_t                         walk_alloc_request,
    // Blocks, amendments and the leaf word are used by the leaf level only
    /* verilator lint_off UNUSEDSIGNAL */
    input  arl_walk_pkg::alloc_response_t                        alloc_walk_response,
    output arl_walk_pkg::alloc_free_t                            walk_alloc_free,
    input  arl_walk_pkg::walk_amend_t                            next_walk_amend,
    output arl_walk_pkg::walk_amend_t                            prev_walk_amend,
    // Node word of a token read at the engine's first stage, per bound
    input  logic                             [              1:0] level_walk_node_read,
    input  arl_pkg::fixed_node_t                                 mem_walk_node,
    input  arl_pkg::leaf_ext_t                                   mem_walk_leaf_ext,
    /* verilator lint_on UNUSEDSIGNAL */
    // Child words, three cycles later
    input  arl_pkg::length_word_t                                mem_walk_length,
    input  arl_pkg::pointer_word_t                               mem_walk_pointer,
    // Walk info and the slot leaving the level, both from the engine's output registers
    input  logic                             [WalkInfoWidth-1:0] pe_walk_info,
    // Only kind and error of the leaving slot matter here
    /* verilator lint_off UNUSEDSIGNAL */
    input  arl_pkg::slot_t                                       level_walk_slot,
    /* verilator lint_on UNUSEDSIGNAL */
    // Pending entries A and B in the level memory
    output logic                                                 walk_mem_clear,
    output logic                             [              1:0] walk_mem_child_park,
    output arl_walk_pkg::fixed_child_entry_t [              1:0] walk_mem_child_entry,
    output logic                             [              1:0] walk_mem_leaf_park,
    output arl_walk_pkg::fixed_leaf_entry_t  [              1:0] walk_mem_leaf_entry
);

  import arl_pkg::*;
  import arl_walk_pkg::*;

  localparam int unsigned BranchWidth = 5;
  localparam int unsigned ChildWidth = BranchWidth + 1;
  localparam int unsigned EngineDelay = 3;
  localparam int unsigned SlotCount = 1 << SlotIndexWidth;
  localparam bit LeafLevel = Level == FixedLevels - 1;
  localparam int unsigned Low = 0;
  localparam int unsigned High = 1;

  typedef struct packed {
    logic valid;
    logic high;
    logic error;
    logic [BranchWidth-1:0] branch;
    logic [MaxBounds-1:0] eq;
    logic [NodeAddrWidth-1:0] node_addr;
  } walk_info_t;

  // ---------------------------------------------------------------------------------------------
  // Pass control
  // ---------------------------------------------------------------------------------------------

  logic pass_start;
  logic pass_drop;
  logic dropped_q;
  logic change_enable;

  assign pass_start = walker_walk_control.start;
  assign pass_drop = walker_walk_control.drop;
  assign walk_mem_clear = pass_start || pass_drop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dropped_q <= 1'b0;
    end else if (pass_start) begin
      dropped_q <= 1'b0;
    end else if (pass_drop) begin
      dropped_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Node and child words of each bound
  // ---------------------------------------------------------------------------------------------

  logic [1:0][BranchWidth-1:0] count_q;
  logic [1:0][ActionAddrWidth-1:0] action_base_q;
  length_word_t [1:0] length_q;
  pointer_word_t [1:0] pointer_q;
  logic [EngineDelay-1:0][1:0] child_read_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      child_read_q <= '0;
    end else begin
      child_read_q[0] <= level_walk_node_read;
      for (int unsigned stage = 1; stage < EngineDelay; stage++) begin
        child_read_q[stage] <= child_read_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned bound = 0; bound < 2; bound++) begin
      if (level_walk_node_read[bound]) begin
        count_q[bound] <= mem_walk_node.count;
        action_base_q[bound] <= mem_walk_node.action_base;
      end
      if (child_read_q[EngineDelay-1][bound]) begin
        length_q[bound]  <= mem_walk_length;
        pointer_q[bound] <= mem_walk_pointer;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Walk info of each bound
  // ---------------------------------------------------------------------------------------------

  walk_info_t walk_info;
  logic [1:0] info_take;
  logic [MaxChildren-1:0] eq_left;
  logic found_take;
  logic low_is_zero;

  assign walk_info = walk_info_t'(pe_walk_info);
  assign info_take[Low] = walk_info.valid && !walk_info.high;
  assign info_take[High] = walk_info.valid && walk_info.high;
  assign low_is_zero = walker_walk_token.low_bound == '0;

  // Child c starts at bound c - 1
  assign eq_left = {walk_info.eq, 1'b0};

  assign found_take = walk_info.high
      ? (prev_walk_bound[High].found || walker_walk_token.high_is_top || eq_left[walk_info.branch])
      : (prev_walk_bound[Low].found || low_is_zero || eq_left[walk_info.branch]);

  logic [1:0] present_q;
  logic [1:0] found_q;
  logic [1:0] placed_q;
  logic error_q;
  logic [1:0][BranchWidth-1:0] branch_q;
  logic [1:0][NodeAddrWidth-1:0] node_addr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      present_q <= '0;
      found_q   <= '0;
      placed_q  <= '0;
      error_q   <= 1'b0;
    end else if (pass_start) begin
      present_q <= '0;
      found_q   <= '0;
      placed_q  <= '0;
      error_q   <= 1'b0;
    end else begin
      for (int unsigned bound = 0; bound < 2; bound++) begin
        if (info_take[bound]) begin
          present_q[bound] <= 1'b1;
          found_q[bound]   <= found_take;
          placed_q[bound]  <= prev_walk_bound[bound].placed;
        end
      end
      if (walk_info.valid && walk_info.error) begin
        error_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned bound = 0; bound < 2; bound++) begin
      if (info_take[bound]) begin
        branch_q[bound] <= walk_info.branch;
        node_addr_q[bound] <= walk_info.node_addr;
      end
    end
  end

  // A bad read leaves the node's words unknown, so neither bound changes anything here
  assign change_enable = walker_walk_token.valid && walker_walk_token.length != '0 && !error_q
      && !dropped_q;

  // ---------------------------------------------------------------------------------------------
  // Judge, first cycle: update set and storing rule
  // ---------------------------------------------------------------------------------------------

  logic judge_s1;
  logic judge_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      judge_s1 <= 1'b0;
      judge_s2 <= 1'b0;
    end else begin
      judge_s1 <= level_walk_slot.kind == SlotTokenHigh;
      judge_s2 <= judge_s1;
    end
  end

  // Entry A holds the low bound's node, merged with the high bound's when they share it
  logic same_node;
  logic [1:0] entry_used;
  logic [1:0] entry_of_bound;
  logic [ChildWidth-1:0] low_first;
  logic [ChildWidth-1:0] high_end;
  logic [1:0][LenWidth-1:0] remembered_in;
  logic [1:0] keep_replacement;
  logic [1:0][LenWidth-1:0] new_length_s1;
  logic [1:0][MaxChildren-1:0] member_s1;

  assign same_node = present_q[Low] && present_q[High] && node_addr_q[Low] == node_addr_q[High];
  assign entry_used[0] = present_q[Low];
  assign entry_used[1] = present_q[High] && !same_node;
  assign entry_of_bound[Low] = 1'b0;
  assign entry_of_bound[High] = !same_node;

  assign low_first = ChildWidth'(branch_q[Low]) + (found_q[Low] ? 6'd0 : 6'd1);
  assign high_end = walker_walk_token.high_is_top ? ChildWidth'(count_q[High]) + 6'd1
      : ChildWidth'(branch_q[High]);

  always_comb begin
    for (int unsigned entry = 0; entry < 2; entry++) begin
      remembered_in[entry] = prev_walk_bound[entry].remembered_len;
      keep_replacement[entry] = walker_walk_token.replacement_valid
          && remembered_in[entry] < walker_walk_token.replacement_length;
      if (walker_walk_token.op == WalkAdd) begin
        new_length_s1[entry] = walker_walk_token.length;
      end else if (keep_replacement[entry]) begin
        new_length_s1[entry] = walker_walk_token.replacement_length;
      end else begin
        new_length_s1[entry] = '0;
      end
    end
  end

  always_comb begin
    for (int unsigned child = 0; child < MaxChildren; child++) begin
      if (same_node) begin
        member_s1[0][child] = ChildWidth'(child) >= low_first && ChildWidth'(child) < high_end;
      end else begin
        member_s1[0][child] = ChildWidth'(child) >= low_first
            && ChildWidth'(child) <= ChildWidth'(count_q[Low]);
      end
      member_s1[1][child] = ChildWidth'(child) < high_end;
    end
  end

  // Storing rule per child, and the action slots still in use after the write
  logic [1:0][MaxChildren-1:0] repoint_s1;
  logic [1:0][MaxChildren-1:0] write_length_s1;
  logic [1:0][  SlotCount-1:0] used_slot_s1;

  always_comb begin
    for (int unsigned entry = 0; entry < 2; entry++) begin
      used_slot_s1[entry] = '0;
      for (int unsigned child = 0; child < MaxChildren; child++) begin
        logic member;
        logic [LenWidth-1:0] stored;
        logic matched;

        member  = member_s1[entry][child] && entry_used[entry] && change_enable;
        stored  = length_q[entry][child];
        matched = member && stored == walker_walk_token.length;
        case (walker_walk_token.op)
          WalkAdd: begin
            repoint_s1[entry][child] = member && stored <= walker_walk_token.length
                && remembered_in[entry] < walker_walk_token.length;
            write_length_s1[entry][child] = repoint_s1[entry][child];
          end
          WalkReplace: begin
            repoint_s1[entry][child] = matched;
            write_length_s1[entry][child] = 1'b0;
          end
          default: begin
            repoint_s1[entry][child] = matched && keep_replacement[entry];
            write_length_s1[entry][child] = matched;
          end
        endcase

        if (ChildWidth'(child) <= ChildWidth'(count_q[entry]) && stored != '0
            && !repoint_s1[entry][child] && !write_length_s1[entry][child]) begin
          used_slot_s1[entry][pointer_q[entry][child]] = 1'b1;
        end
      end
    end
  end

  logic [1:0][MaxChildren-1:0] repoint_s2;
  logic [1:0][MaxChildren-1:0] write_length_s2;
  logic [1:0][SlotCount-1:0] used_slot_s2;
  logic [1:0][LenWidth-1:0] new_length_s2;

  always_ff @(posedge clk) begin
    if (judge_s1) begin
      repoint_s2 <= repoint_s1;
      write_length_s2 <= write_length_s1;
      used_slot_s2 <= used_slot_s1;
      new_length_s2 <= new_length_s1;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Judge, second cycle: new action slot, pending words, remembered lengths
  // ---------------------------------------------------------------------------------------------

  logic [1:0][SlotIndexWidth-1:0] free_slot_s2;
  length_word_t [1:0] new_length_word_s2;
  pointer_word_t [1:0] new_pointer_word_s2;
  logic [1:0] changed_s2;
  logic [ActionWidth-1:0] new_action;

  // First slot below count + 1 that no surviving child decodes to
  always_comb begin
    for (int unsigned entry = 0; entry < 2; entry++) begin
      free_slot_s2[entry] = '0;
      for (int child = MaxChildren - 1; child >= 0; child--) begin
        if (!used_slot_s2[entry][child] && ChildWidth'(child) <= ChildWidth'(count_q[entry])) begin
          free_slot_s2[entry] = SlotIndexWidth'(child);
        end
      end
    end
  end

  always_comb begin
    for (int unsigned entry = 0; entry < 2; entry++) begin
      for (int unsigned child = 0; child < MaxChildren; child++) begin
        new_length_word_s2[entry][child] = write_length_s2[entry][child]
            ? new_length_s2[entry] : length_q[entry][child];
        new_pointer_word_s2[entry][child] = repoint_s2[entry][child]
            ? free_slot_s2[entry] : pointer_q[entry][child];
      end
      changed_s2[entry] = |(repoint_s2[entry] | write_length_s2[entry]);
    end
  end

  assign new_action = walker_walk_token.op == WalkDelete ? walker_walk_token.replacement_action
      : walker_walk_token.action;

  always_comb begin
    for (int unsigned entry = 0; entry < 2; entry++) begin
      walk_mem_child_park[entry] = judge_s2 && changed_s2[entry] && !dropped_q && !pass_start;
      walk_mem_child_entry[entry].node_addr = node_addr_q[entry];
      walk_mem_child_entry[entry].length = new_length_word_s2[entry];
      walk_mem_child_entry[entry].pointer = new_pointer_word_s2[entry];
      walk_mem_child_entry[entry].action_valid = |repoint_s2[entry];
      walk_mem_child_entry[entry].action_addr = action_base_q[entry]
          + ActionAddrWidth'(free_slot_s2[entry]);
      walk_mem_child_entry[entry].action = new_action;
    end
  end

  // Remembered length after this level, with the branch child's new length
  logic [1:0][LenWidth-1:0] branch_length_s2;
  logic [1:0][LenWidth-1:0] remembered_q;

  always_comb begin
    for (int unsigned bound = 0; bound < 2; bound++) begin
      branch_length_s2[bound] = new_length_word_s2[entry_of_bound[bound]][branch_q[bound]];
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned bound = 0; bound < 2; bound++) begin
      if (judge_s2) begin
        remembered_q[bound] <= branch_length_s2[bound] > prev_walk_bound[bound].remembered_len
            ? branch_length_s2[bound] : prev_walk_bound[bound].remembered_len;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------------------------

  logic token_slot_out;
  logic ecc_abort_event;
  logic bad_event;
  logic no_root_event;
  logic rebuild_event;
  logic retry_event;
  walk_status_t status_q;

  assign token_slot_out = level_walk_slot.kind == SlotTokenLow
      || level_walk_slot.kind == SlotTokenHigh;
  assign ecc_abort_event = (walk_info.valid && walk_info.error)
      || (token_slot_out && level_walk_slot.error);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_q <= '0;
    end else if (pass_start) begin
      status_q <= '0;
    end else if (walker_walk_token.valid) begin
      status_q.ecc_abort <= status_q.ecc_abort || ecc_abort_event;
      status_q.bad <= status_q.bad || bad_event;
      status_q.no_root <= status_q.no_root || no_root_event;
      status_q.rebuild <= status_q.rebuild || rebuild_event;
      status_q.retry <= status_q.retry || retry_event;
    end
  end

  assign walk_status = status_q;

  // ---------------------------------------------------------------------------------------------
  // Bounds for the level below
  // ---------------------------------------------------------------------------------------------

  walk_bound_t [1:0] pass_bound_q;
  logic [1:0][1:0] path_q;
  logic [1:0][SpareNodeWidth-1:0] spare_node_q;

  // A bound that did not read here keeps the state of the level above
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_bound_q <= '0;
    end else begin
      pass_bound_q <= prev_walk_bound;
    end
  end

  always_comb begin
    for (int unsigned bound = 0; bound < 2; bound++) begin
      if (present_q[bound]) begin
        next_walk_bound[bound].present = 1'b1;
        next_walk_bound[bound].path = walk_path_e'(path_q[bound]);
        next_walk_bound[bound].node = spare_node_q[bound];
        next_walk_bound[bound].remembered_len = remembered_q[bound];
        next_walk_bound[bound].found = found_q[bound];
        next_walk_bound[bound].placed = placed_q[bound];
      end else begin
        next_walk_bound[bound] = pass_bound_q[bound];
        // A bound that skipped the leaf ends here. Spare level 1 would take a PathRead passed
        // down from a VRF without a root for a failed read and abort the token.
        if (LeafLevel) begin
          next_walk_bound[bound].path = PathEnd;
        end
      end
    end
  end

  assign prev_walk_amend = '0;

  // ---------------------------------------------------------------------------------------------
  // Leaf level: spare paths, blocks and amendments
  // ---------------------------------------------------------------------------------------------

  if (LeafLevel) begin : gen_leaf
    arl_walk_stage_leaf #(
        .WalkInfoWidth(WalkInfoWidth)
    ) u_leaf (
        .clk                 (clk),
        .rst_n               (rst_n),
        .walker_walk_token   (walker_walk_token),
        .pass_start          (pass_start),
        .dropped             (dropped_q),
        .level_walk_node_read(level_walk_node_read),
        .mem_walk_node       (mem_walk_node),
        .mem_walk_leaf_ext   (mem_walk_leaf_ext),
        .pe_walk_info        (pe_walk_info),
        .found_take          (found_take),
        .present             (present_q),
        .entry_of_bound      (entry_of_bound),
        .branch              (branch_q),
        .node_addr           (node_addr_q),
        .judge               (judge_s1),
        .level_walk_slot     (level_walk_slot),
        .walk_alloc_request  (walk_alloc_request),
        .alloc_walk_response (alloc_walk_response),
        .walk_alloc_free     (walk_alloc_free),
        .next_walk_amend     (next_walk_amend),
        .leaf_path           (path_q),
        .leaf_spare_node     (spare_node_q),
        .bad_event           (bad_event),
        .no_root_event       (no_root_event),
        .rebuild_event       (rebuild_event),
        .retry_event         (retry_event),
        .walk_mem_leaf_park  (walk_mem_leaf_park),
        .walk_mem_leaf_entry (walk_mem_leaf_entry)
    );
  end else begin : gen_inner
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        path_q <= '0;
      end else begin
        for (int unsigned bound = 0; bound < 2; bound++) begin
          if (info_take[bound]) begin
            path_q[bound] <= walk_info.error ? 2'(PathEnd) : 2'(PathRead);
          end
        end
      end
    end

    assign spare_node_q = '0;
    assign bad_event = 1'b0;
    assign no_root_event = 1'b0;
    assign rebuild_event = 1'b0;
    assign retry_event = 1'b0;
    assign walk_alloc_request = '0;
    assign walk_alloc_free = '0;
    assign walk_mem_leaf_park = '0;
    assign walk_mem_leaf_entry = '0;
  end

endmodule
