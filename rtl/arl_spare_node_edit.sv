// Spare node edit for one node of an update token
//
// The edit takes a node image and the one or two bounds of the token that reached it, and in four
// register stages judges them, bumps the route counters and inserts new bounds, applies the
// storing rule with one new action slot, and removes bounds whose counter fell to zero. A node
// created by the token arrives as an all-zero image, so its bounds are inserted like any other.
module arl_spare_node_edit
  import arl_pkg::*;
  import arl_spare_pkg::*;
  import arl_walk_pkg::*;
#(
    parameter int unsigned SpareLevel = 1
) (
    input  logic                    clk,
    input  logic                    rst_n,
    // The edit reads the operation, family, lengths and replacement of the token
    /* verilator lint_off UNUSEDSIGNAL */
    input  walk_token_t             walker_edit_token,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                    walk_edit_valid_e0,
    input  spare_node_t             walk_edit_image_e0,
    input  spare_edit_bound_t [1:0] walk_edit_bound_e0,
    output logic                    edit_walk_need_block_e1,
    output logic                    edit_walk_rebuild_e1,
    output logic                    edit_walk_bad_e1,
    output logic                    edit_walk_valid_e4,
    output spare_node_t             edit_walk_image_e4,
    output logic                    edit_walk_changed_e4,
    output logic                    edit_walk_action_valid_e4,
    output logic [SpareSlotWidth-1:0] edit_walk_action_slot_e4,
    output logic                    edit_walk_emptied_e4,
    output spare_edit_result_t [1:0] edit_walk_result_e4
);

  localparam bit HasChildLevel = SpareLevel < SpareLevels;
  localparam int unsigned ChildIndexWidth = SpareBranchWidth + 1;
  localparam logic [SpareCounterWidth-1:0] CounterLimit = '1;

  typedef logic [ChildIndexWidth-1:0] child_index_t;

  // Bound lanes
  function automatic spare_node_t insert_bound(input spare_node_t node, input logic family,
                                               input logic [SpareBranchWidth-1:0] position,
                                               input logic [KeyWidth-1:0] key);
    spare_node_t result;
    result = node;
    if (family == FamilyIpv6) begin
      for (int unsigned lane = 1; lane < SpareMaxBounds6; lane++) begin
        if (lane > 32'(position)) begin
          result.bounds[lane*KeyWidth+:KeyWidth] = node.bounds[(lane-1)*KeyWidth+:KeyWidth];
        end
      end
      for (int unsigned lane = 0; lane < SpareMaxBounds6; lane++) begin
        if (lane == 32'(position)) result.bounds[lane*KeyWidth+:KeyWidth] = key;
      end
    end else begin
      for (int unsigned lane = 1; lane < SpareMaxBounds4; lane++) begin
        if (lane > 32'(position)) begin
          result.bounds[lane*Ipv4Width+:Ipv4Width] = node.bounds[(lane-1)*Ipv4Width+:Ipv4Width];
        end
      end
      for (int unsigned lane = 0; lane < SpareMaxBounds4; lane++) begin
        if (lane == 32'(position)) begin
          result.bounds[lane*Ipv4Width+:Ipv4Width] = key[KeyWidth-1-:Ipv4Width];
        end
      end
    end
    for (int unsigned lane = 1; lane < SpareMaxBounds4; lane++) begin
      if (lane > 32'(position)) result.counter[lane] = node.counter[lane-1];
    end
    result.counter[position] = SpareCounterWidth'(1);
    for (int unsigned child = 1; child < SpareChildren; child++) begin
      if (child > 32'(position)) begin
        result.length[child] = node.length[child-1];
        result.slot[child] = node.slot[child-1];
      end
    end
    result.count = node.count + 3'd1;
    return result;
  endfunction

  // Removing bound i keeps child i and drops child i + 1
  function automatic spare_node_t remove_bound(input spare_node_t node, input logic family,
                                               input logic [SpareBranchWidth-1:0] position);
    spare_node_t result;
    result = node;
    if (family == FamilyIpv6) begin
      for (int unsigned lane = 0; lane < SpareMaxBounds6; lane++) begin
        if (lane >= 32'(position)) begin
          result.bounds[lane*KeyWidth+:KeyWidth] = (lane + 1 < SpareMaxBounds6)
              ? node.bounds[(lane+1)*KeyWidth+:KeyWidth] : '0;
        end
      end
    end else begin
      for (int unsigned lane = 0; lane < SpareMaxBounds4; lane++) begin
        if (lane >= 32'(position)) begin
          result.bounds[lane*Ipv4Width+:Ipv4Width] = (lane + 1 < SpareMaxBounds4)
              ? node.bounds[(lane+1)*Ipv4Width+:Ipv4Width] : '0;
        end
      end
    end
    for (int unsigned lane = 0; lane < SpareMaxBounds4; lane++) begin
      if (lane >= 32'(position)) begin
        result.counter[lane] = (lane + 1 < SpareMaxBounds4) ? node.counter[lane+1] : '0;
      end
    end
    for (int unsigned child = 0; child < SpareChildren; child++) begin
      if (child > 32'(position)) begin
        result.length[child] = (child + 1 < SpareChildren) ? node.length[child+1] : '0;
        result.slot[child] = (child + 1 < SpareChildren) ? node.slot[child+1] : '0;
      end
    end
    result.count = node.count - 3'd1;
    return result;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // e0: judge the bounds
  // ---------------------------------------------------------------------------------------------

  logic op_add;
  logic op_delete;
  logic op_replace;
  logic family;

  assign op_add = walker_edit_token.op == WalkAdd;
  assign op_delete = walker_edit_token.op == WalkDelete;
  assign op_replace = walker_edit_token.op == WalkReplace;
  assign family = walker_edit_token.family;

  logic [SpareBranchWidth-1:0] capacity_e0;
  logic [SpareBranchWidth-1:0] room_e0;
  logic has_block_e0;
  logic [1:0] equal_here_e0;
  logic [1:0] new_bound_e0;
  logic [1:0] counted_e0;
  logic [1:0] insert_e0;
  logic [1:0] down_read_e0;
  logic [1:0] down_create_e0;
  logic [1:0] removal_e0;
  logic [1:0][SpareCounterWidth-1:0] counter_e0;
  logic fits_e0;
  logic need_block_e0;
  logic rebuild_e0;
  logic bad_e0;

  assign capacity_e0 = (family == FamilyIpv6) ? SpareBranchWidth'(SpareMaxBounds6)
      : SpareBranchWidth'(SpareMaxBounds4);
  assign room_e0 = (walk_edit_image_e0.count >= capacity_e0) ? '0
      : capacity_e0 - walk_edit_image_e0.count;
  assign has_block_e0 = |walk_edit_image_e0.child_occupancy;

  // Each judgement reads a few fields of the bound
  /* verilator lint_off UNUSEDSIGNAL */
  always_comb begin
    for (int unsigned bound = 0; bound < 2; bound++) begin
      spare_edit_bound_t edit;
      logic [SpareBranchWidth-1:0] equal_index;
      edit = walk_edit_bound_e0[bound];
      equal_index = edit.branch - SpareBranchWidth'(1);
      equal_here_e0[bound] = |edit.equal;
      new_bound_e0[bound] = edit.active && !edit.found && !equal_here_e0[bound];
      counted_e0[bound] = edit.active && !edit.found && equal_here_e0[bound] && !op_replace;
      counter_e0[bound] = walk_edit_image_e0.counter[equal_index];
      removal_e0[bound] = op_delete && counted_e0[bound]
          && (counter_e0[bound] == SpareCounterWidth'(1)) && !has_block_e0;
    end
  end

  assign fits_e0 = (new_bound_e0 == 2'b11) ? (room_e0 >= SpareBranchWidth'(2))
      : (room_e0 >= SpareBranchWidth'(1));

  always_comb begin
    rebuild_e0 = 1'b0;
    bad_e0 = 1'b0;
    for (int unsigned bound = 0; bound < 2; bound++) begin
      spare_edit_bound_t edit;
      logic occupied;
      edit = walk_edit_bound_e0[bound];
      occupied = walk_edit_image_e0.child_occupancy[edit.branch];
      insert_e0[bound] = op_add && new_bound_e0[bound] && !has_block_e0 && fits_e0;
      down_read_e0[bound] = HasChildLevel && edit.active && !insert_e0[bound] && occupied;
      down_create_e0[bound] = HasChildLevel && op_add && new_bound_e0[bound] && !insert_e0[bound]
          && !occupied;

      // Counter at its limit, or a new bound with nowhere to go
      if (op_add && counted_e0[bound] && (counter_e0[bound] == CounterLimit)) rebuild_e0 = 1'b1;
      if (op_add && new_bound_e0[bound] && !insert_e0[bound] && !HasChildLevel) rebuild_e0 = 1'b1;

      // A delete or replace must name stored bounds
      if (!op_add && new_bound_e0[bound] && !down_read_e0[bound]) bad_e0 = 1'b1;
      if (op_delete && counted_e0[bound] && (counter_e0[bound] == '0)) bad_e0 = 1'b1;
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

  assign need_block_e0 = (|down_create_e0) && !has_block_e0;

  // ---------------------------------------------------------------------------------------------
  // e1: counters, insertion and new occupancy
  // ---------------------------------------------------------------------------------------------

  logic valid_e1;
  spare_node_t image_e1;
  spare_edit_bound_t [1:0] bound_e1;
  logic [1:0] equal_here_e1;
  logic [1:0] counted_e1;
  logic [1:0] insert_e1;
  logic [1:0] down_read_e1;
  logic [1:0] down_create_e1;
  logic [1:0] removal_e1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_e1 <= 1'b0;
      edit_walk_need_block_e1 <= 1'b0;
      edit_walk_rebuild_e1 <= 1'b0;
      edit_walk_bad_e1 <= 1'b0;
    end else begin
      valid_e1 <= walk_edit_valid_e0;
      edit_walk_need_block_e1 <= walk_edit_valid_e0 && need_block_e0;
      edit_walk_rebuild_e1 <= walk_edit_valid_e0 && rebuild_e0;
      edit_walk_bad_e1 <= walk_edit_valid_e0 && bad_e0;
    end
  end

  always_ff @(posedge clk) begin
    if (walk_edit_valid_e0) begin
      image_e1 <= walk_edit_image_e0;
      bound_e1 <= walk_edit_bound_e0;
      equal_here_e1 <= equal_here_e0;
      counted_e1 <= counted_e0;
      insert_e1 <= insert_e0;
      down_read_e1 <= down_read_e0;
      down_create_e1 <= down_create_e0;
      removal_e1 <= removal_e0;
    end
  end

  spare_node_t inserted_e1;
  child_index_t low_branch_e1;
  child_index_t high_branch_e1;
  child_index_t set_first_e1;
  child_index_t set_end_e1;
  logic low_exact_e1;

  always_comb begin
    spare_node_t counted;
    counted = image_e1;
    for (int unsigned bound = 0; bound < 2; bound++) begin
      logic [SpareBranchWidth-1:0] equal_index;
      equal_index = bound_e1[bound].branch - SpareBranchWidth'(1);
      if (counted_e1[bound] && op_add) begin
        counted.counter[equal_index] = image_e1.counter[equal_index] + SpareCounterWidth'(1);
      end
      if (counted_e1[bound] && op_delete) begin
        counted.counter[equal_index] = image_e1.counter[equal_index] - SpareCounterWidth'(1);
      end
      if (down_create_e1[bound]) counted.child_occupancy[bound_e1[bound].branch] = 1'b1;
    end

    // High bound first, so the low bound's position needs no correction
    inserted_e1 = counted;
    if (insert_e1[1]) begin
      inserted_e1 = insert_bound(inserted_e1, family, bound_e1[1].branch, bound_e1[1].key);
    end
    if (insert_e1[0]) begin
      inserted_e1 = insert_bound(inserted_e1, family, bound_e1[0].branch, bound_e1[0].key);
    end
  end

  // Update set [set_first, set_end) on the image after insertion
  assign low_branch_e1 = child_index_t'(bound_e1[0].branch) + child_index_t'(insert_e1[0]);
  assign high_branch_e1 = child_index_t'(bound_e1[1].branch) + child_index_t'(insert_e1[0])
      + child_index_t'(insert_e1[1]);
  assign low_exact_e1 = bound_e1[0].found || equal_here_e1[0] || insert_e1[0];
  assign set_first_e1 = !bound_e1[0].active ? '0
      : low_branch_e1 + child_index_t'(!low_exact_e1);
  always_comb begin
    if (!bound_e1[0].active && !bound_e1[1].active) begin
      set_end_e1 = '0;
    end else if (!bound_e1[1].active || bound_e1[1].top) begin
      set_end_e1 = child_index_t'(inserted_e1.count) + child_index_t'(1);
    end else begin
      set_end_e1 = high_branch_e1;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // e2: storing rule and the new action slot
  // ---------------------------------------------------------------------------------------------

  logic valid_e2;
  spare_node_t image_e2;
  spare_edit_bound_t [1:0] bound_e2;
  logic [1:0] found_here_e2;
  logic [1:0] insert_e2;
  logic [1:0] down_read_e2;
  logic [1:0] down_create_e2;
  logic [1:0] removal_e2;
  logic [SpareBranchWidth-1:0] low_branch_e2;
  logic [SpareBranchWidth-1:0] high_branch_e2;
  child_index_t set_first_e2;
  child_index_t set_end_e2;
  spare_node_t original_e2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_e2 <= 1'b0;
    end else begin
      valid_e2 <= valid_e1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_e1) begin
      image_e2 <= inserted_e1;
      original_e2 <= image_e1;
      bound_e2 <= bound_e1;
      found_here_e2 <= equal_here_e1 | insert_e1;
      insert_e2 <= insert_e1;
      down_read_e2 <= down_read_e1;
      down_create_e2 <= down_create_e1;
      removal_e2 <= removal_e1;
      low_branch_e2 <= low_branch_e1[SpareBranchWidth-1:0];
      high_branch_e2 <= high_branch_e1[SpareBranchWidth-1:0];
      set_first_e2 <= set_first_e1;
      set_end_e2 <= set_end_e1;
    end
  end

  logic [LenWidth-1:0] remembered_e2;
  logic [SpareChildren-1:0] repoint_e2;
  logic [SpareChildren-1:0][LenWidth-1:0] length_e2;
  logic [SpareChildren-1:0] slot_used_e2;
  logic [SpareSlotWidth-1:0] new_slot_e2;
  spare_node_t stored_e2;

  assign remembered_e2 = bound_e2[0].active ? bound_e2[0].remembered_len
      : bound_e2[1].remembered_len;

  always_comb begin
    logic [LenWidth-1:0] route_len;
    logic [LenWidth-1:0] replacement_len;
    route_len = walker_edit_token.length;
    replacement_len = walker_edit_token.replacement_length;
    for (int unsigned child = 0; child < SpareChildren; child++) begin
      logic in_set;
      logic [LenWidth-1:0] stored;
      stored = image_e2.length[child];
      in_set = (child_index_t'(child) >= set_first_e2) && (child_index_t'(child) < set_end_e2)
          && (child <= 32'(image_e2.count));
      repoint_e2[child] = 1'b0;
      length_e2[child] = stored;
      if (op_add && in_set && (stored <= route_len) && (remembered_e2 < route_len)) begin
        repoint_e2[child] = 1'b1;
        length_e2[child]  = route_len;
      end
      if (op_replace && in_set && (stored == route_len)) repoint_e2[child] = 1'b1;
      if (op_delete && in_set && (stored == route_len)) begin
        if (walker_edit_token.replacement_valid && (remembered_e2 < replacement_len)) begin
          repoint_e2[child] = 1'b1;
          length_e2[child]  = replacement_len;
        end else begin
          length_e2[child] = '0;
        end
      end
    end
  end

  // Slots still in use after the write, then the first free one
  always_comb begin
    slot_used_e2 = '0;
    for (int unsigned child = 0; child < SpareChildren; child++) begin
      if ((child <= 32'(image_e2.count)) && !repoint_e2[child] && (length_e2[child] != '0)) begin
        slot_used_e2[image_e2.slot[child]] = 1'b1;
      end
    end
    new_slot_e2 = '0;
    for (int slot = SpareChildren - 1; slot >= 0; slot--) begin
      if (!slot_used_e2[slot]) new_slot_e2 = SpareSlotWidth'(slot);
    end
  end

  always_comb begin
    stored_e2 = image_e2;
    for (int unsigned child = 0; child < SpareChildren; child++) begin
      stored_e2.length[child] = length_e2[child];
      if (repoint_e2[child]) stored_e2.slot[child] = new_slot_e2;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // e3: removal of bounds whose counter fell to zero
  // ---------------------------------------------------------------------------------------------

  logic valid_e3;
  spare_node_t image_e3;
  spare_node_t original_e3;
  spare_edit_bound_t [1:0] bound_e3;
  logic [1:0] found_here_e3;
  logic [1:0] insert_e3;
  logic [1:0] down_read_e3;
  logic [1:0] down_create_e3;
  logic [1:0] removal_e3;
  logic [1:0][LenWidth-1:0] remembered_e3;
  logic action_valid_e3;
  logic [SpareSlotWidth-1:0] action_slot_e3;
  logic [SpareBranchWidth-1:0] low_branch_e3;
  logic [SpareBranchWidth-1:0] high_branch_e3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_e3 <= 1'b0;
    end else begin
      valid_e3 <= valid_e2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_e2) begin
      image_e3 <= stored_e2;
      original_e3 <= original_e2;
      bound_e3 <= bound_e2;
      found_here_e3 <= found_here_e2;
      insert_e3 <= insert_e2;
      down_read_e3 <= down_read_e2;
      down_create_e3 <= down_create_e2;
      removal_e3 <= removal_e2;
      action_valid_e3 <= |repoint_e2;
      action_slot_e3 <= new_slot_e2;
      low_branch_e3 <= low_branch_e2;
      high_branch_e3 <= high_branch_e2;
      for (int unsigned bound = 0; bound < 2; bound++) begin
        logic [LenWidth-1:0] branch_len;
        branch_len = length_e2[(bound == 0) ? low_branch_e2 : high_branch_e2];
        remembered_e3[bound] <= (branch_len > bound_e2[bound].remembered_len) ? branch_len
            : bound_e2[bound].remembered_len;
      end
    end
  end

  // No insertion happens in a delete, so the counted bound sits left of the bound's branch
  spare_node_t removed_e3;

  always_comb begin
    removed_e3 = image_e3;
    if (removal_e3[1]) begin
      removed_e3 = remove_bound(removed_e3, family,
                               high_branch_e3 - SpareBranchWidth'(1));
    end
    if (removal_e3[0]) begin
      removed_e3 = remove_bound(removed_e3, family,
                               low_branch_e3 - SpareBranchWidth'(1));
    end
  end

  // ---------------------------------------------------------------------------------------------
  // e4: results
  // ---------------------------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edit_walk_valid_e4 <= 1'b0;
    end else begin
      edit_walk_valid_e4 <= valid_e3;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_e3) begin
      edit_walk_image_e4 <= removed_e3;
      edit_walk_changed_e4 <= removed_e3 != original_e3;
      edit_walk_action_valid_e4 <= action_valid_e3;
      edit_walk_action_slot_e4 <= action_slot_e3;
      edit_walk_emptied_e4 <= (|removal_e3) && (removed_e3.count == '0);
      for (int unsigned bound = 0; bound < 2; bound++) begin
        edit_walk_result_e4[bound].read <= down_read_e3[bound];
        edit_walk_result_e4[bound].create <= down_create_e3[bound];
        edit_walk_result_e4[bound].child <= bound_e3[bound].branch;
        edit_walk_result_e4[bound].remembered_len <= remembered_e3[bound];
        edit_walk_result_e4[bound].found <= bound_e3[bound].found || found_here_e3[bound];
        edit_walk_result_e4[bound].inserted <= insert_e3[bound];
      end
    end
  end

endmodule
