// Update walk stage of one spare level
//
// The stage keeps the node words read by the token's two slots and judges the pair in the cycle
// the token high slot leaves the level. Entry A holds the low bound's node and entry B the high
// bound's node, and both share entry A when the bounds meet in one node. Two node edits do the
// work, block requests go to the allocator one per node, and the finished images are parked in the
// spare memory. Amendments from the level below can later clear an occupancy bit and free a block.
module arl_spare_walk
  import arl_pkg::*;
  import arl_spare_pkg::*;
  import arl_walk_pkg::*;
#(
    parameter int unsigned SpareLevel = 1
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  walk_token_t              walker_walk_token,
    input  walk_control_t            walker_walk_control,
    input  walk_bound_t        [1:0] prev_walk_bound,
    output walk_bound_t        [1:0] next_walk_bound,
    output walk_status_t             walk_status,
    output alloc_request_t           walk_alloc_request,
    input  alloc_response_t          alloc_walk_response,
    output alloc_free_t              walk_alloc_free,
    input  walk_amend_t              next_walk_amend,
    output walk_amend_t              prev_walk_amend,
    input  slot_kind_e               level_walk_kind_s3,
    input  logic                     level_walk_read_s3,
    input  spare_node_resp_t         mem_walk_node_s3,
    input  spare_walk_info_t         pe_walk_info,
    // Only kind and error of the leaving slot matter here
    /* verilator lint_off UNUSEDSIGNAL */
    input  slot_t                    level_walk_slot,
    /* verilator lint_on UNUSEDSIGNAL */
    output spare_pending_load_t      walk_mem_pending
);

  localparam bit HasChildLevel = SpareLevel < SpareLevels;
  localparam logic [SpareLevelWidth-1:0] ChildLevel = SpareLevelWidth'(SpareLevel + 1);
  localparam int unsigned LowBound = 0;
  localparam int unsigned HighBound = 1;
  localparam int unsigned JudgeStages = 4;

  logic start;
  logic clear;

  assign start = walker_walk_control.start;
  assign clear = walker_walk_control.start || walker_walk_control.drop;

  // ---------------------------------------------------------------------------------------------
  // Token reads: node words, read errors and walk info
  // ---------------------------------------------------------------------------------------------

  logic token_low_s3;
  logic token_high_s3;
  logic read_error_s3;
  spare_node_t low_word_q;
  spare_node_t high_word_q;
  spare_walk_info_t low_info_q;
  spare_walk_info_t high_info_q;

  assign token_low_s3 = level_walk_read_s3 && (level_walk_kind_s3 == SlotTokenLow);
  assign token_high_s3 = level_walk_read_s3 && (level_walk_kind_s3 == SlotTokenHigh);
  assign read_error_s3 = (token_low_s3 || token_high_s3)
      && (!mem_walk_node_s3.owner_ok || mem_walk_node_s3.uncorrectable);

  always_ff @(posedge clk) begin
    if (token_low_s3) low_word_q <= mem_walk_node_s3.data;
    if (token_high_s3) high_word_q <= mem_walk_node_s3.data;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_info_q <= '0;
      high_info_q <= '0;
    end else if (start) begin
      low_info_q <= '0;
      high_info_q <= '0;
    end else begin
      if (pe_walk_info.kind == SlotTokenLow) low_info_q <= pe_walk_info;
      if (pe_walk_info.kind == SlotTokenHigh) high_info_q <= pe_walk_info;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Judge: the cycle after the token high slot leaves the level. We wait the extra cycle so that
  // prev_walk_bound of fixed level 5, whose spare node numbers come last, has a cycle of margin.
  // ---------------------------------------------------------------------------------------------

  logic armed_q;
  logic high_left;
  logic judge_j0;
  logic [JudgeStages:1] stage_q;

  assign high_left = armed_q && (pe_walk_info.kind == SlotTokenHigh);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q <= 1'b0;
      judge_j0 <= 1'b0;
      stage_q <= '0;
    end else begin
      if (start) begin
        armed_q <= 1'b1;
      end else if (high_left) begin
        armed_q <= 1'b0;
      end
      judge_j0 <= high_left && !start;
      stage_q <= {stage_q[JudgeStages-1:1], judge_j0 && !start};
    end
  end

  logic [1:0] present_j0;
  logic [1:0] read_j0;
  logic [1:0] create_j0;
  logic [1:0] read_failed_j0;
  logic [1:0] active_j0;
  logic shared_j0;
  spare_walk_info_t [1:0] info_j0;
  logic changes_j0;

  assign info_j0[LowBound] = low_info_q;
  assign info_j0[HighBound] = high_info_q;
  assign changes_j0 = walker_walk_token.valid && (walker_walk_token.length != '0);

  always_comb begin
    for (int unsigned bound = 0; bound < 2; bound++) begin
      read_j0[bound] = prev_walk_bound[bound].path == PathRead;
      create_j0[bound] = prev_walk_bound[bound].path == PathCreate;
      present_j0[bound] = read_j0[bound] || create_j0[bound];
      read_failed_j0[bound] = read_j0[bound] && !info_j0[bound].valid;
      active_j0[bound] = changes_j0 && present_j0[bound] && !read_failed_j0[bound];
    end
  end

  assign shared_j0 = active_j0[LowBound] && active_j0[HighBound]
      && (prev_walk_bound[LowBound].path == prev_walk_bound[HighBound].path)
      && (prev_walk_bound[LowBound].node == prev_walk_bound[HighBound].node);

  // The bound's node number and the walk info's kind and node are read elsewhere
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic spare_edit_bound_t edit_bound(
      input logic active, input walk_bound_t bound, input logic [KeyWidth-1:0] key,
      input logic top, input logic read, input spare_walk_info_t info);
    spare_edit_bound_t edit;
    edit.active = active;
    edit.key = key;
    edit.found = bound.found || top;
    edit.top = top;
    edit.equal = read ? info.equal : '0;
    edit.branch = read ? info.branch : '0;
    edit.remembered_len = bound.remembered_len;
    return edit;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  spare_edit_bound_t low_edit_j0;
  spare_edit_bound_t high_edit_j0;
  spare_edit_bound_t [1:0] edit_a_bound_j0;
  spare_edit_bound_t [1:0] edit_b_bound_j0;
  spare_node_t edit_a_image_j0;
  spare_node_t edit_b_image_j0;

  assign low_edit_j0 = edit_bound(
      active_j0[LowBound],
      prev_walk_bound[LowBound],
      walker_walk_token.low_bound,
      1'b0,
      read_j0[LowBound],
      info_j0[LowBound]
  );
  assign high_edit_j0 = edit_bound(
      active_j0[HighBound],
      prev_walk_bound[HighBound],
      walker_walk_token.high_bound,
      walker_walk_token.high_is_top,
      read_j0[HighBound],
      info_j0[HighBound]
  );

  always_comb begin
    edit_a_bound_j0[LowBound] = low_edit_j0;
    edit_a_bound_j0[HighBound] = high_edit_j0;
    edit_a_bound_j0[HighBound].active = shared_j0;
    edit_b_bound_j0[LowBound] = '0;
    edit_b_bound_j0[HighBound] = high_edit_j0;
    edit_b_bound_j0[HighBound].active = active_j0[HighBound] && !shared_j0;
  end

  assign edit_a_image_j0 = read_j0[LowBound] ? low_word_q : '0;
  assign edit_b_image_j0 = read_j0[HighBound] ? high_word_q : '0;

  // Walk state kept for the rest of the pass
  logic [1:0] active_q;
  logic shared_q;
  walk_bound_t [1:0] prev_bound_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= '0;
      shared_q <= 1'b0;
      prev_bound_q <= '0;
    end else if (start) begin
      active_q <= '0;
      shared_q <= 1'b0;
      prev_bound_q <= '0;
    end else if (judge_j0) begin
      active_q <= active_j0;
      shared_q <= shared_j0;
      prev_bound_q <= prev_walk_bound;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Node edits
  // ---------------------------------------------------------------------------------------------

  logic edit_a_need_block_e1;
  logic edit_a_rebuild_e1;
  logic edit_a_bad_e1;
  logic edit_a_valid_e4;
  spare_node_t edit_a_image_e4;
  logic edit_a_changed_e4;
  logic edit_a_action_valid_e4;
  logic [SpareSlotWidth-1:0] edit_a_action_slot_e4;
  logic edit_a_emptied_e4;
  spare_edit_result_t [1:0] edit_a_result_e4;

  logic edit_b_need_block_e1;
  logic edit_b_rebuild_e1;
  logic edit_b_bad_e1;
  // Lane B judges the high bound alone, so its valid strobe matches lane A's
  /* verilator lint_off UNUSEDSIGNAL */
  logic edit_b_valid_e4;
  spare_edit_result_t [1:0] edit_b_result_e4;
  /* verilator lint_on UNUSEDSIGNAL */
  spare_node_t edit_b_image_e4;
  logic edit_b_changed_e4;
  logic edit_b_action_valid_e4;
  logic [SpareSlotWidth-1:0] edit_b_action_slot_e4;
  logic edit_b_emptied_e4;

  arl_spare_node_edit #(
      .SpareLevel(SpareLevel)
  ) u_edit_a (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .walker_edit_token        (walker_walk_token),
      .walk_edit_valid_e0       (judge_j0 && !start),
      .walk_edit_image_e0       (edit_a_image_j0),
      .walk_edit_bound_e0       (edit_a_bound_j0),
      .edit_walk_need_block_e1  (edit_a_need_block_e1),
      .edit_walk_rebuild_e1     (edit_a_rebuild_e1),
      .edit_walk_bad_e1         (edit_a_bad_e1),
      .edit_walk_valid_e4       (edit_a_valid_e4),
      .edit_walk_image_e4       (edit_a_image_e4),
      .edit_walk_changed_e4     (edit_a_changed_e4),
      .edit_walk_action_valid_e4(edit_a_action_valid_e4),
      .edit_walk_action_slot_e4 (edit_a_action_slot_e4),
      .edit_walk_emptied_e4     (edit_a_emptied_e4),
      .edit_walk_result_e4      (edit_a_result_e4)
  );

  arl_spare_node_edit #(
      .SpareLevel(SpareLevel)
  ) u_edit_b (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .walker_edit_token        (walker_walk_token),
      .walk_edit_valid_e0       (judge_j0 && !start),
      .walk_edit_image_e0       (edit_b_image_j0),
      .walk_edit_bound_e0       (edit_b_bound_j0),
      .edit_walk_need_block_e1  (edit_b_need_block_e1),
      .edit_walk_rebuild_e1     (edit_b_rebuild_e1),
      .edit_walk_bad_e1         (edit_b_bad_e1),
      .edit_walk_valid_e4       (edit_b_valid_e4),
      .edit_walk_image_e4       (edit_b_image_e4),
      .edit_walk_changed_e4     (edit_b_changed_e4),
      .edit_walk_action_valid_e4(edit_b_action_valid_e4),
      .edit_walk_action_slot_e4 (edit_b_action_slot_e4),
      .edit_walk_emptied_e4     (edit_b_emptied_e4),
      .edit_walk_result_e4      (edit_b_result_e4)
  );

  // ---------------------------------------------------------------------------------------------
  // Block requests: entry A in the cycle after the judge, entry B one cycle later
  // ---------------------------------------------------------------------------------------------

  logic need_block_b_q;
  logic request_a_e1;
  logic request_b_e2;
  logic [1:0] requested_q;
  logic [SpareNodeWidth-1:0] node_a;
  logic [SpareNodeWidth-1:0] node_b;

  assign node_a = prev_bound_q[LowBound].node;
  assign node_b = prev_bound_q[HighBound].node;
  assign request_a_e1 = HasChildLevel && stage_q[1] && edit_a_need_block_e1;
  assign request_b_e2 = HasChildLevel && stage_q[2] && need_block_b_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      need_block_b_q <= 1'b0;
      requested_q <= '0;
    end else begin
      need_block_b_q <= stage_q[1] && edit_b_need_block_e1;
      requested_q <= {requested_q[0], request_a_e1 || request_b_e2};
    end
  end

  always_comb begin
    walk_alloc_request = '0;
    walk_alloc_request.valid = request_a_e1 || request_b_e2;
    walk_alloc_request.tag.level = ChildLevel;
    walk_alloc_request.tag.parent = NodeAddrWidth'(request_b_e2 ? node_b : node_a);
    walk_alloc_request.tag.position = '0;
    walk_alloc_request.tag.seq = walker_walk_token.seq;
  end

  // Answers two cycles later: entry A's in stage 3, entry B's in stage 4
  logic answer_a_e3;
  logic answer_b_e4;
  logic [SpareBlockWidth-1:0] block_a_q;
  logic granted_a_q;
  logic granted_b_e4;
  logic answer_rebuild;
  logic answer_retry;

  assign answer_a_e3 = stage_q[3] && requested_q[1];
  assign answer_b_e4 = stage_q[4] && requested_q[1];
  assign granted_b_e4 = answer_b_e4 && alloc_walk_response.valid
      && (alloc_walk_response.answer == AllocGranted);

  // A request that gets no answer is taken as an empty pool
  assign answer_rebuild = (answer_a_e3 || answer_b_e4)
      && (!alloc_walk_response.valid || (alloc_walk_response.answer == AllocEmpty));
  assign answer_retry = (answer_a_e3 || answer_b_e4) && alloc_walk_response.valid
      && ((alloc_walk_response.answer == AllocWait) || (alloc_walk_response.answer == AllocStale));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      granted_a_q <= 1'b0;
    end else if (start) begin
      granted_a_q <= 1'b0;
    end else if (answer_a_e3) begin
      granted_a_q <= alloc_walk_response.valid && (alloc_walk_response.answer == AllocGranted);
    end
  end

  always_ff @(posedge clk) begin
    if (answer_a_e3) block_a_q <= alloc_walk_response.block;
  end

  // ---------------------------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------------------------

  logic failed;
  logic token_error_out;

  // An error merged into a token slot here (the level above's action read) or earlier
  assign token_error_out = walker_walk_token.valid && level_walk_slot.error
      && ((level_walk_slot.kind == SlotTokenLow) || (level_walk_slot.kind == SlotTokenHigh));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_status <= '0;
    end else if (start) begin
      walk_status <= '0;
    end else begin
      if (read_error_s3 || (judge_j0 && changes_j0 && (|(present_j0 & read_failed_j0)))) begin
        walk_status.ecc_abort <= 1'b1;
      end
      if (token_error_out) walk_status.ecc_abort <= 1'b1;
      if (stage_q[1] && (edit_a_bad_e1 || edit_b_bad_e1)) walk_status.bad <= 1'b1;
      if ((stage_q[1] && (edit_a_rebuild_e1 || edit_b_rebuild_e1)) || answer_rebuild) begin
        walk_status.rebuild <= 1'b1;
      end
      if (answer_retry) walk_status.retry <= 1'b1;
    end
  end

  assign failed = walk_status.ecc_abort || walk_status.bad || walk_status.rebuild
      || walk_status.retry;

  // ---------------------------------------------------------------------------------------------
  // Entry images, next bounds and the amendment to the level above (stage 4)
  // ---------------------------------------------------------------------------------------------

  typedef struct packed {
    logic node_valid;
    spare_node_t image;
    logic action_valid;
    logic [SpareSlotWidth-1:0] action_slot;
  } entry_state_t;

  entry_state_t entry_a_q;
  entry_state_t entry_b_q;
  spare_edit_result_t [1:0] result_q;
  logic finish_e4;
  logic ends_e4;
  spare_node_t image_a_e4;
  spare_node_t image_b_e4;
  spare_edit_result_t [1:0] result_e4;

  assign finish_e4 = stage_q[4] && edit_a_valid_e4;
  assign ends_e4 = failed || answer_rebuild || answer_retry;

  always_comb begin
    image_a_e4 = edit_a_image_e4;
    if (granted_a_q) image_a_e4.child_block = SpareBlockFieldWidth'(block_a_q);
    image_b_e4 = edit_b_image_e4;
    if (granted_b_e4) image_b_e4.child_block = SpareBlockFieldWidth'(alloc_walk_response.block);
    result_e4[LowBound] = edit_a_result_e4[LowBound];
    result_e4[HighBound] = shared_q ? edit_a_result_e4[HighBound] : edit_b_result_e4[HighBound];
  end


  // Bounds for the level below
  walk_bound_t [1:0] next_bound_e4;

  always_comb begin
    for (int unsigned bound = 0; bound < 2; bound++) begin
      logic [SpareBlockWidth-1:0] child_block;
      logic ends;
      child_block = (bound == LowBound || shared_q) ? image_a_e4.child_block[SpareBlockWidth-1:0]
          : image_b_e4.child_block[SpareBlockWidth-1:0];
      ends = !active_q[bound] || ends_e4;
      next_bound_e4[bound].present = active_q[bound];
      next_bound_e4[bound].path = ends ? PathEnd : result_e4[bound].read ? PathRead
          : result_e4[bound].create ? PathCreate : PathEnd;
      next_bound_e4[bound].node = {child_block, result_e4[bound].child};
      next_bound_e4[bound].remembered_len = active_q[bound] ? result_e4[bound].remembered_len
          : prev_bound_q[bound].remembered_len;
      next_bound_e4[bound].found = active_q[bound] ? result_e4[bound].found
          : prev_bound_q[bound].found;
      next_bound_e4[bound].placed = prev_bound_q[bound].placed
          || (active_q[bound] && result_e4[bound].inserted);
    end
  end

  // Amendment from the level below: clear the child bit this bound went to, once per bound
  walk_amend_t amend_seen_q;
  walk_amend_t amend_new;
  entry_state_t entry_a_amended;
  entry_state_t entry_b_amended;
  logic free_a_now;
  logic free_b_now;

  assign amend_new.low = next_walk_amend.low && !amend_seen_q.low && active_q[LowBound];
  assign amend_new.high = next_walk_amend.high && !amend_seen_q.high && active_q[HighBound];

  always_comb begin
    logic [SpareChildren-1:0] clear_a;
    logic [SpareChildren-1:0] clear_b;
    clear_a = '0;
    clear_b = '0;
    if (amend_new.low) clear_a[result_q[LowBound].child] = 1'b1;
    if (amend_new.high && shared_q) clear_a[result_q[HighBound].child] = 1'b1;
    if (amend_new.high && !shared_q) clear_b[result_q[HighBound].child] = 1'b1;

    entry_a_amended = entry_a_q;
    entry_b_amended = entry_b_q;
    entry_a_amended.image.child_occupancy = entry_a_q.image.child_occupancy & ~clear_a;
    entry_b_amended.image.child_occupancy = entry_b_q.image.child_occupancy & ~clear_b;
    free_a_now = (|clear_a) && (entry_a_q.image.child_occupancy != '0)
        && (entry_a_amended.image.child_occupancy == '0);
    free_b_now = (|clear_b) && (entry_b_q.image.child_occupancy != '0)
        && (entry_b_amended.image.child_occupancy == '0);
    if (free_a_now) entry_a_amended.image.child_block = '0;
    if (free_b_now) entry_b_amended.image.child_block = '0;
    if (|clear_a) entry_a_amended.node_valid = 1'b1;
    if (|clear_b) entry_b_amended.node_valid = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_a_q <= '0;
      entry_b_q <= '0;
      result_q <= '0;
      amend_seen_q <= '0;
      prev_walk_amend <= '0;
      next_walk_bound <= '0;
    end else if (start) begin
      entry_a_q <= '0;
      entry_b_q <= '0;
      result_q <= '0;
      amend_seen_q <= '0;
      prev_walk_amend <= '0;
      next_walk_bound <= '0;
    end else if (finish_e4) begin
      entry_a_q.node_valid <= active_q[LowBound]
          && (edit_a_changed_e4 || granted_a_q);
      entry_a_q.image <= image_a_e4;
      entry_a_q.action_valid <= active_q[LowBound] && edit_a_action_valid_e4;
      entry_a_q.action_slot <= edit_a_action_slot_e4;
      entry_b_q.node_valid <= active_q[HighBound] && !shared_q
          && (edit_b_changed_e4 || granted_b_e4);
      entry_b_q.image <= image_b_e4;
      entry_b_q.action_valid <= active_q[HighBound] && !shared_q && edit_b_action_valid_e4;
      entry_b_q.action_slot <= edit_b_action_slot_e4;
      result_q <= result_e4;
      prev_walk_amend.low <= !ends_e4 && active_q[LowBound] && edit_a_emptied_e4;
      prev_walk_amend.high <= !ends_e4 && active_q[HighBound]
          && (shared_q ? edit_a_emptied_e4 : edit_b_emptied_e4);
      next_walk_bound <= next_bound_e4;
    end else begin
      amend_seen_q <= amend_seen_q | amend_new;
      if (amend_new.low || amend_new.high) begin
        entry_a_q <= entry_a_amended;
        entry_b_q <= entry_b_amended;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Frees and entry loads
  // ---------------------------------------------------------------------------------------------

  logic free_a_q;
  logic free_b_q;
  logic [SpareBlockWidth-1:0] free_block_a_q;
  logic [SpareBlockWidth-1:0] free_block_b_q;
  logic load_a_q;
  logic load_b_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_a_q <= 1'b0;
      free_b_q <= 1'b0;
      load_a_q <= 1'b0;
      load_b_q <= 1'b0;
    end else if (clear) begin
      free_a_q <= 1'b0;
      free_b_q <= 1'b0;
      load_a_q <= 1'b0;
      load_b_q <= 1'b0;
    end else begin
      free_a_q <= free_a_now && !finish_e4;
      free_b_q <= (free_b_now && !finish_e4) || (free_b_q && free_a_q);
      load_a_q <= finish_e4 || amend_new.low || amend_new.high;
      load_b_q <= finish_e4 || amend_new.low || amend_new.high;
    end
  end

  always_ff @(posedge clk) begin
    if (free_a_now) free_block_a_q <= entry_a_q.image.child_block[SpareBlockWidth-1:0];
    if (free_b_now) free_block_b_q <= entry_b_q.image.child_block[SpareBlockWidth-1:0];
  end

  // Entry B's free waits one cycle behind entry A's
  always_comb begin
    walk_alloc_free = '0;
    walk_alloc_free.valid = HasChildLevel && !failed && (free_a_q || free_b_q);
    walk_alloc_free.block = free_a_q ? free_block_a_q : free_block_b_q;
    walk_alloc_free.tag.level = ChildLevel;
    walk_alloc_free.tag.parent = NodeAddrWidth'(free_a_q ? node_a : node_b);
    walk_alloc_free.tag.position = '0;
    walk_alloc_free.tag.seq = walker_walk_token.seq;
  end

  // Nothing is parked by a stage that saw its pass fail
  logic [ActionWidth-1:0] entry_action;

  assign entry_action = (walker_walk_token.op == WalkDelete) ? walker_walk_token.replacement_action
      : walker_walk_token.action;

  always_comb begin
    walk_mem_pending = '0;
    walk_mem_pending.clear = clear;
    walk_mem_pending.load_a = load_a_q && !failed;
    walk_mem_pending.load_b = load_b_q && !failed;
    walk_mem_pending.entry_a.node_valid = entry_a_q.node_valid;
    walk_mem_pending.entry_a.node = node_a;
    walk_mem_pending.entry_a.data = entry_a_q.image;
    walk_mem_pending.entry_a.action_valid = entry_a_q.action_valid;
    walk_mem_pending.entry_a.action_addr = {node_a, entry_a_q.action_slot};
    walk_mem_pending.entry_a.action = entry_action;
    walk_mem_pending.entry_b.node_valid = entry_b_q.node_valid;
    walk_mem_pending.entry_b.node = node_b;
    walk_mem_pending.entry_b.data = entry_b_q.image;
    walk_mem_pending.entry_b.action_valid = entry_b_q.action_valid;
    walk_mem_pending.entry_b.action_addr = {node_b, entry_b_q.action_slot};
    walk_mem_pending.entry_b.action = entry_action;
  end

endmodule
