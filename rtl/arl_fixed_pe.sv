// Fixed-level compare engine
//
// Decodes one compressed node per cycle and picks the child branch for the slot that read it. The
// key is cut to the node's window and aligned in the first two stages, the 28 byte lanes are
// compared and combined into bound parts in the third, and the last stage selects the child's
// length, action slot and next address. Slots that did not read the node only pick up the action
// of the level above and pass through.
module arl_fixed_pe #(
    parameter  int unsigned Level         = 0,
    localparam int unsigned WalkInfoWidth = 2 + 1 + 5 + arl_pkg::MaxBounds + arl_pkg::NodeAddrWidth
) (
    input  logic                                                   clk,
    input  logic                                                   rst_n,
    // Stage 0: slot and corrected node word
    input  arl_pkg::slot_t                                         level_pe_slot,
    input  logic                                                   level_pe_read,
    input  arl_pkg::fixed_node_t                                   mem_pe_node,
    input  arl_pkg::leaf_ext_t                                     mem_pe_leaf_ext,
    input  logic                                                   mem_pe_node_error,
    // Stage 1: action of the level above
    input  arl_pkg::action_result_t                                level_pe_action,
    // Stage 3: corrected child words
    input  arl_pkg::length_word_t                                  mem_pe_length,
    input  arl_pkg::pointer_word_t                                 mem_pe_pointer,
    input  logic                                                   mem_pe_child_error,
    // Stage 4 registers
    output arl_pkg::slot_t                                         pe_level_slot,
    output logic                                                   pe_mem_action_read,
    output logic                    [arl_pkg::ActionAddrWidth-1:0] pe_mem_action_addr,
    output logic                    [           WalkInfoWidth-1:0] pe_walk_info
);

  import arl_pkg::*;

  localparam int unsigned PartBytes = 16;
  localparam int unsigned ScanSteps = 4;
  localparam int unsigned BranchWidth = 5;
  localparam int unsigned PaddedTop = KeyWidth + SharedWidth - 1;
  localparam bit LeafLevel = Level == FixedLevels - 1;

  // Branch, equality flags and node address handed to the update walk stage
  typedef struct packed {
    logic valid;
    logic high;
    logic error;
    logic [BranchWidth-1:0] branch;
    logic [MaxBounds-1:0] eq;
    logic [NodeAddrWidth-1:0] node_addr;
  } walk_info_t;

  // Node fields still needed after the window step
  typedef struct packed {
    logic [Lanes-1:0][LaneWidth-1:0] lane;
    logic [SharedWidth-1:0] shared;
    logic [4:0] count;
    logic [3:0] part_bytes_m1;
    logic [5:0] prefix_len;
    logic [5:0] suffix_len;
    logic [MaxBounds-1:0] suffix_shared;
  } compare_fields_t;

  typedef struct packed {
    logic [NodeAddrWidth-1:0] child_base;
    logic [ActionAddrWidth-1:0] action_base;
    leaf_ext_t leaf_ext;
  } select_fields_t;

  // Byte of the part field that lane n meets when parts are g bytes wide
  function automatic int unsigned lane_key_byte(int unsigned lane, int unsigned part_bytes);
    return lane % part_bytes;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Stage 0: window
  // ---------------------------------------------------------------------------------------------

  logic [7:0] window_shift_s0;
  logic [KeyWidth-1:0] window_s0;
  compare_fields_t compare_fields_s0;
  select_fields_t select_fields_s0;

  // A window of zero width leaves nothing of the key
  assign window_shift_s0 = 8'(KeyWidth) - mem_pe_node.window_top;
  assign window_s0 = window_shift_s0[7] ? '0 : level_pe_slot.key << window_shift_s0[6:0];

  assign compare_fields_s0.lane = mem_pe_node.lane;
  assign compare_fields_s0.shared = mem_pe_node.shared;
  assign compare_fields_s0.count = mem_pe_node.count;
  assign compare_fields_s0.part_bytes_m1 = mem_pe_node.part_bytes_m1;
  assign compare_fields_s0.prefix_len = mem_pe_node.prefix_len;
  assign compare_fields_s0.suffix_len = mem_pe_node.suffix_len;
  assign compare_fields_s0.suffix_shared = mem_pe_node.suffix_shared;
  assign select_fields_s0.child_base = mem_pe_node.child_base;
  assign select_fields_s0.action_base = mem_pe_node.action_base;
  assign select_fields_s0.leaf_ext = LeafLevel ? mem_pe_leaf_ext : '0;

  slot_t slot_s1;
  logic read_s1;
  logic node_error_s1;
  logic [KeyWidth-1:0] window_s1;
  logic [AlignWidth-1:0] align_s1;
  compare_fields_t compare_fields_s1;
  select_fields_t select_fields_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_s1 <= '0;
      read_s1 <= 1'b0;
      node_error_s1 <= 1'b0;
    end else begin
      slot_s1 <= level_pe_slot;
      read_s1 <= level_pe_read;
      node_error_s1 <= level_pe_read && mem_pe_node_error;
    end
  end

  always_ff @(posedge clk) begin
    if (level_pe_read) begin
      window_s1 <= window_s0;
      align_s1 <= mem_pe_node.align;
      compare_fields_s1 <= compare_fields_s0;
      select_fields_s1 <= select_fields_s0;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Stage 1: action merge, alignment subtract, prefix skip
  // ---------------------------------------------------------------------------------------------

  slot_t merged_slot_s1;
  logic [AlignWidth-1:0] aligned_top_s1;
  logic [KeyWidth-1:0] aligned_window_s1;
  logic [KeyWidth-1:0] fields_s1;

  always_comb begin
    merged_slot_s1 = slot_s1;
    if (level_pe_action.valid) begin
      merged_slot_s1.match_action = level_pe_action.action;
    end
    if (level_pe_action.error) begin
      merged_slot_s1.error = 1'b1;
    end
  end

  // The builder keeps every key of the node at or above the alignment, so the top word never wraps
  assign aligned_top_s1 = window_s1[KeyWidth-1-:AlignWidth] - align_s1;
  assign aligned_window_s1 = {aligned_top_s1, window_s1[KeyWidth-AlignWidth-1:0]};
  assign fields_s1 = aligned_window_s1 << compare_fields_s1.prefix_len;

  slot_t slot_s2;
  logic read_s2;
  logic node_error_s2;
  logic [AlignWidth-1:0] aligned_top_s2;
  logic [KeyWidth-1:0] fields_s2;
  compare_fields_t compare_fields_s2;
  select_fields_t select_fields_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_s2 <= '0;
      read_s2 <= 1'b0;
      node_error_s2 <= 1'b0;
    end else begin
      slot_s2 <= merged_slot_s1;
      read_s2 <= read_s1;
      node_error_s2 <= node_error_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (read_s1) begin
      aligned_top_s2 <= aligned_top_s1;
      fields_s2 <= fields_s1;
      compare_fields_s2 <= compare_fields_s1;
      select_fields_s2 <= select_fields_s1;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Stage 2: prefix, lane and suffix compares
  // ---------------------------------------------------------------------------------------------

  // Shared prefix on the top prefix_len bits
  logic [SharedWidth-1:0] prefix_mask_s2;
  logic [SharedWidth-1:0] prefix_key_s2;
  logic [SharedWidth-1:0] prefix_stored_s2;
  logic prefix_gt_s2;
  logic prefix_eq_s2;

  assign prefix_mask_s2 = ~({SharedWidth{1'b1}} >> compare_fields_s2.prefix_len);
  assign prefix_key_s2 = aligned_top_s2 & prefix_mask_s2;
  assign prefix_stored_s2 = compare_fields_s2.shared & prefix_mask_s2;
  assign prefix_gt_s2 = prefix_key_s2 > prefix_stored_s2;
  assign prefix_eq_s2 = prefix_key_s2 == prefix_stored_s2;

  // Suffix field below the part field, and the rest below it
  logic [SharedWidth-1:0] suffix_window_s2;
  logic [SharedWidth-1:0] suffix_mask_s2;
  logic [SharedWidth-1:0] suffix_key_s2;
  logic [5:0] suffix_shift_s2;
  logic [SharedWidth-1:0] suffix_stored_s2;
  logic [7:0] part_bits_s2;
  logic [7:0] field_bits_s2;
  logic suffix_ge_s2;
  logic suffix_eq_s2;
  logic suffix_zero_s2;
  logic rest_zero_s2;

  // Wide parts run past bit 0, so the key is padded with zeros below
  logic [KeyWidth+SharedWidth-1:0] fields_padded_s2;

  assign fields_padded_s2 = {fields_s2, {SharedWidth{1'b0}}};

  always_comb begin
    suffix_window_s2 = '0;
    for (int unsigned part_bytes = 1; part_bytes <= PartBytes; part_bytes++) begin
      if (compare_fields_s2.part_bytes_m1 == 4'(part_bytes - 1)) begin
        suffix_window_s2 = fields_padded_s2[PaddedTop-LaneWidth*part_bytes-:SharedWidth];
      end
    end
  end

  assign suffix_mask_s2 = ~({SharedWidth{1'b1}} >> compare_fields_s2.suffix_len);
  assign suffix_key_s2 = suffix_window_s2 & suffix_mask_s2;
  assign suffix_shift_s2 = 6'(SharedWidth) - compare_fields_s2.suffix_len;
  assign suffix_stored_s2 = (compare_fields_s2.shared << suffix_shift_s2) & suffix_mask_s2;
  assign suffix_ge_s2 = suffix_key_s2 >= suffix_stored_s2;
  assign suffix_eq_s2 = suffix_key_s2 == suffix_stored_s2;
  assign suffix_zero_s2 = suffix_key_s2 == '0;

  assign part_bits_s2 = {5'(compare_fields_s2.part_bytes_m1) + 5'd1, 3'b000};
  assign field_bits_s2 = part_bits_s2 + 8'(compare_fields_s2.suffix_len);
  assign rest_zero_s2 = (fields_s2 & ({KeyWidth{1'b1}} >> field_bits_s2)) == '0;

  // Byte lanes against the key byte at the same position of its part
  logic [PartBytes-1:0][LaneWidth-1:0] key_byte_s2;
  logic [Lanes-1:0][LaneWidth-1:0] lane_key_s2;
  logic [Lanes-1:0] lane_gt_s2;
  logic [Lanes-1:0] lane_eq_s2;
  logic [Lanes-1:0] lane_first_s2;

  for (genvar byte_index = 0; byte_index < PartBytes; byte_index++) begin : gen_key_byte
    assign key_byte_s2[byte_index] = fields_s2[KeyWidth-1-LaneWidth*byte_index-:LaneWidth];
  end

  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      lane_key_s2[lane]   = '0;
      lane_first_s2[lane] = 1'b0;
      for (int unsigned part_bytes = 1; part_bytes <= PartBytes; part_bytes++) begin
        if (compare_fields_s2.part_bytes_m1 == 4'(part_bytes - 1)) begin
          lane_key_s2[lane]   = key_byte_s2[lane_key_byte(lane, part_bytes)];
          lane_first_s2[lane] = lane_key_byte(lane, part_bytes) == 0;
        end
      end
      lane_gt_s2[lane] = lane_key_s2[lane] > compare_fields_s2.lane[lane];
      lane_eq_s2[lane] = lane_key_s2[lane] == compare_fields_s2.lane[lane];
    end
  end

  // Lanes combine into parts with a segmented prefix scan. After step s every lane holds the
  // compare of up to 2^s lanes ending at it, cut at the first lane of its part.
  logic [ScanSteps:0][Lanes-1:0] scan_gt_s2;
  logic [ScanSteps:0][Lanes-1:0] scan_eq_s2;
  // The last step's part boundaries are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ScanSteps:0][Lanes-1:0] scan_closed_s2;
  /* verilator lint_on UNUSEDSIGNAL */

  assign scan_gt_s2[0] = lane_gt_s2;
  assign scan_eq_s2[0] = lane_eq_s2;
  assign scan_closed_s2[0] = lane_first_s2;

  for (genvar step = 0; step < ScanSteps; step++) begin : gen_scan_step
    for (genvar lane = 0; lane < Lanes; lane++) begin : gen_scan_lane
      if (lane < (1 << step)) begin : gen_edge
        assign scan_gt_s2[step+1][lane] = scan_gt_s2[step][lane];
        assign scan_eq_s2[step+1][lane] = scan_eq_s2[step][lane];
        assign scan_closed_s2[step+1][lane] = scan_closed_s2[step][lane];
      end else begin : gen_combine
        localparam int unsigned Lower = lane - (1 << step);

        // Lower lanes are the more significant bytes of a part
        assign scan_gt_s2[step+1][lane] = scan_closed_s2[step][lane] ? scan_gt_s2[step][lane]
            : scan_gt_s2[step][Lower] || (scan_eq_s2[step][Lower] && scan_gt_s2[step][lane]);
        assign scan_eq_s2[step+1][lane] = scan_eq_s2[step][lane]
            && (scan_closed_s2[step][lane] || scan_eq_s2[step][Lower]);
        assign scan_closed_s2[step+1][lane] = scan_closed_s2[step][lane]
            || scan_closed_s2[step][Lower];
      end
    end
  end

  // Part of bound i ends at lane i*g + g - 1
  logic [MaxBounds-1:0] part_gt_s2;
  logic [MaxBounds-1:0] part_eq_s2;

  always_comb begin
    for (int unsigned bound = 0; bound < MaxBounds; bound++) begin
      part_gt_s2[bound] = 1'b0;
      part_eq_s2[bound] = 1'b0;
      for (int unsigned part_bytes = 1; part_bytes <= PartBytes; part_bytes++) begin
        if ((bound + 1) * part_bytes <= Lanes
            && compare_fields_s2.part_bytes_m1 == 4'(part_bytes - 1)) begin
          part_gt_s2[bound] = scan_gt_s2[ScanSteps][(bound+1)*part_bytes-1];
          part_eq_s2[bound] = scan_eq_s2[ScanSteps][(bound+1)*part_bytes-1];
        end
      end
    end
  end

  // Per-bound greater-or-equal and exact equality
  logic [MaxBounds-1:0] bound_ge_s2;
  logic [MaxBounds-1:0] bound_eq_s2;

  always_comb begin
    for (int unsigned bound = 0; bound < MaxBounds; bound++) begin
      if (5'(bound) < compare_fields_s2.count) begin
        bound_ge_s2[bound] = prefix_gt_s2 || (prefix_eq_s2 && (part_gt_s2[bound]
            || (part_eq_s2[bound] && (!compare_fields_s2.suffix_shared[bound] || suffix_ge_s2))));
        bound_eq_s2[bound] = prefix_eq_s2 && part_eq_s2[bound] && rest_zero_s2
            && (compare_fields_s2.suffix_shared[bound] ? suffix_eq_s2 : suffix_zero_s2);
      end else begin
        bound_ge_s2[bound] = 1'b0;
        bound_eq_s2[bound] = 1'b0;
      end
    end
  end

  slot_t slot_s3;
  logic read_s3;
  logic node_error_s3;
  logic [MaxBounds-1:0] bound_ge_s3;
  logic [MaxBounds-1:0] bound_eq_s3;
  select_fields_t select_fields_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_s3 <= '0;
      read_s3 <= 1'b0;
      node_error_s3 <= 1'b0;
    end else begin
      slot_s3 <= slot_s2;
      read_s3 <= read_s2;
      node_error_s3 <= node_error_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (read_s2) begin
      bound_ge_s3 <= bound_ge_s2;
      bound_eq_s3 <= bound_eq_s2;
      select_fields_s3 <= select_fields_s2;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Stage 3: branch select
  // ---------------------------------------------------------------------------------------------

  // Bounds are ascending, so ge is a thermometer code and its edge marks the branch
  logic [MaxChildren-1:0] branch_onehot_s3;
  logic [BranchWidth-1:0] branch_s3;
  logic [LenWidth-1:0] child_length_s3;
  logic [SlotIndexWidth-1:0] child_slot_s3;
  logic child_occupied_s3;
  logic [LeafSparePointers*SpareBlockNodes-1:0] spare_occupancy_s3;
  logic [SpareBlockWidth-1:0] child_block_s3;

  always_comb begin
    for (int unsigned child = 0; child < MaxChildren; child++) begin
      branch_onehot_s3[child] = (child == 0 || bound_ge_s3[child-1])
          && (child == MaxBounds || !bound_ge_s3[child]);
    end
  end

  // Child j of a leaf owns occupancy bit j
  assign spare_occupancy_s3 = (LeafSparePointers * SpareBlockNodes)'(
      select_fields_s3.leaf_ext.spare_occupancy
  );

  always_comb begin
    branch_s3 = '0;
    child_length_s3 = '0;
    child_slot_s3 = '0;
    child_occupied_s3 = 1'b0;
    for (int unsigned child = 0; child < MaxChildren; child++) begin
      if (branch_onehot_s3[child]) begin
        branch_s3 = branch_s3 | BranchWidth'(child);
        child_length_s3 = child_length_s3 | mem_pe_length[child];
        child_slot_s3 = child_slot_s3 | mem_pe_pointer[child];
        child_occupied_s3 = child_occupied_s3 | spare_occupancy_s3[child];
      end
    end
  end

  assign child_block_s3 =
      select_fields_s3.leaf_ext.spare_block[branch_s3[BranchWidth-1:3]][SpareBlockWidth-1:0];

  logic read_error_s3;
  logic win_s3;
  logic [NodeAddrWidth-1:0] child_addr_s3;
  logic [ActionAddrWidth-1:0] action_addr_s3;
  slot_t next_slot_s3;
  walk_info_t walk_info_s3;

  assign read_error_s3 = node_error_s3 || mem_pe_child_error;
  assign win_s3 = read_s3 && !read_error_s3 && (child_length_s3 > slot_s3.match_len);
  assign child_addr_s3 = select_fields_s3.child_base + NodeAddrWidth'(branch_s3);
  assign action_addr_s3 = select_fields_s3.action_base + ActionAddrWidth'(child_slot_s3);

  always_comb begin
    next_slot_s3 = slot_s3;
    if (read_s3) begin
      if (read_error_s3) begin
        next_slot_s3.error = 1'b1;
        next_slot_s3.next_level = LevelNone;
      end else begin
        if (win_s3) begin
          next_slot_s3.match_len = child_length_s3;
          next_slot_s3.matched = 1'b1;
          next_slot_s3.default_hit = 1'b0;
        end
        if (!LeafLevel) begin
          next_slot_s3.next_level = LevelIdWidth'(Level + 1);
          next_slot_s3.next_addr  = child_addr_s3;
        end else if (child_occupied_s3) begin
          next_slot_s3.next_level = LevelSpareFirst;
          next_slot_s3.next_addr  = NodeAddrWidth'({child_block_s3, branch_s3[2:0]});
        end else begin
          next_slot_s3.next_level = LevelNone;
        end
      end
    end
  end

  assign walk_info_s3.valid = read_s3
      && (slot_s3.kind == SlotTokenLow || slot_s3.kind == SlotTokenHigh);
  assign walk_info_s3.high = slot_s3.kind == SlotTokenHigh;
  assign walk_info_s3.error = read_error_s3;
  assign walk_info_s3.branch = branch_s3;
  assign walk_info_s3.eq = bound_eq_s3;
  assign walk_info_s3.node_addr = slot_s3.next_addr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pe_level_slot <= '0;
      pe_mem_action_read <= 1'b0;
      pe_walk_info <= '0;
    end else begin
      pe_level_slot <= next_slot_s3;
      pe_mem_action_read <= win_s3;
      pe_walk_info <= walk_info_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (win_s3) begin
      pe_mem_action_addr <= action_addr_s3;
    end
  end

endmodule
