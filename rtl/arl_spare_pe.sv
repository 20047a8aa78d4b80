// Spare level processing element
//
// The PE compares the key with every stored bound at full width, counts the bounds at or below
// the key to get the branch, and applies that child's length, action slot and descent. The first
// stage holds the compares and the second the branch select, so the outputs are meant to be
// registered by the level. A read that failed the owner check or ECC ends the walk with an error.
module arl_spare_pe
  import arl_pkg::*;
  import arl_spare_pkg::*;
#(
    parameter int unsigned SpareLevel = 1
) (
    input  logic              clk,
    input  logic              rst_n,
    input  slot_t             level_pe_slot_s3,
    input  logic              level_pe_read_s3,
    input  spare_node_resp_t  mem_pe_node_s3,
    output slot_t             pe_level_slot_s4,
    output spare_action_req_t pe_level_action_req_s4,
    output spare_walk_info_t  pe_level_walk_info_s4
);

  localparam logic [LevelIdWidth-1:0] ChildLevelId = LevelIdWidth'(6 + SpareLevel);
  localparam bit HasChildLevel = SpareLevel < SpareLevels;
  localparam int unsigned Ipv6Bounds = SpareMaxBounds6;

  // Bound compares
  logic [SpareMaxBounds4-1:0] ipv4_ge_s3;
  logic [SpareMaxBounds4-1:0] ipv4_eq_s3;
  logic [Ipv6Bounds-1:0] ipv6_ge_s3;
  logic [Ipv6Bounds-1:0] ipv6_eq_s3;
  logic [SpareMaxBounds4-1:0] present_s3;
  logic [SpareMaxBounds4-1:0] bound_ge_s3;
  logic [SpareMaxBounds4-1:0] bound_eq_s3;
  logic [Ipv4Width-1:0] key_ipv4_s3;
  logic read_ok_s3;

  assign key_ipv4_s3 = level_pe_slot_s3.key[KeyWidth-1-:Ipv4Width];

  for (genvar bound = 0; bound < SpareMaxBounds4; bound++) begin : gen_ipv4
    logic [Ipv4Width-1:0] value;
    assign value = mem_pe_node_s3.data.bounds[bound*Ipv4Width+:Ipv4Width];
    assign ipv4_ge_s3[bound] = key_ipv4_s3 >= value;
    assign ipv4_eq_s3[bound] = key_ipv4_s3 == value;
  end

  for (genvar bound = 0; bound < Ipv6Bounds; bound++) begin : gen_ipv6
    logic [KeyWidth-1:0] value;
    assign value = mem_pe_node_s3.data.bounds[bound*KeyWidth+:KeyWidth];
    assign ipv6_ge_s3[bound] = level_pe_slot_s3.key >= value;
    assign ipv6_eq_s3[bound] = level_pe_slot_s3.key == value;
  end

  // An IPv6 node never uses more than two bounds, whatever its count says
  always_comb begin
    for (int unsigned bound = 0; bound < SpareMaxBounds4; bound++) begin
      present_s3[bound] = bound < 32'(mem_pe_node_s3.data.count);
      if (level_pe_slot_s3.family == FamilyIpv6) begin
        present_s3[bound] = present_s3[bound] && (bound < Ipv6Bounds);
      end
    end
  end

  always_comb begin
    bound_ge_s3 = ipv4_ge_s3;
    bound_eq_s3 = ipv4_eq_s3;
    if (level_pe_slot_s3.family == FamilyIpv6) begin
      bound_ge_s3 = SpareMaxBounds4'(ipv6_ge_s3);
      bound_eq_s3 = SpareMaxBounds4'(ipv6_eq_s3);
    end
    bound_ge_s3 = bound_ge_s3 & present_s3;
    bound_eq_s3 = bound_eq_s3 & present_s3;
  end

  assign read_ok_s3 = level_pe_read_s3 && mem_pe_node_s3.owner_ok && !mem_pe_node_s3.uncorrectable;

  // Compare register
  slot_t slot_s4;
  logic read_s4;
  logic read_ok_s4;
  logic [SpareMaxBounds4-1:0] bound_ge_s4;
  logic [SpareMaxBounds4-1:0] bound_eq_s4;
  logic [SpareBlockWidth-1:0] child_block_s4;
  logic [SpareChildren-1:0] child_occupancy_s4;
  logic [SpareChildren-1:0][LenWidth-1:0] child_length_s4;
  logic [SpareChildren-1:0][SpareSlotWidth-1:0] child_slot_s4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_s4 <= '0;
      read_s4 <= 1'b0;
      read_ok_s4 <= 1'b0;
    end else begin
      slot_s4 <= level_pe_slot_s3;
      read_s4 <= level_pe_read_s3;
      read_ok_s4 <= read_ok_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (level_pe_read_s3) begin
      bound_ge_s4 <= bound_ge_s3;
      bound_eq_s4 <= bound_eq_s3;
      child_block_s4 <= mem_pe_node_s3.data.child_block[SpareBlockWidth-1:0];
      child_occupancy_s4 <= mem_pe_node_s3.data.child_occupancy;
      child_length_s4 <= mem_pe_node_s3.data.length;
      child_slot_s4 <= mem_pe_node_s3.data.slot;
    end
  end

  // Branch select
  logic [SpareBranchWidth-1:0] branch_s4;
  logic [LenWidth-1:0] branch_length_s4;
  logic win_s4;
  logic descend_s4;

  always_comb begin
    branch_s4 = '0;
    for (int unsigned bound = 0; bound < SpareMaxBounds4; bound++) begin
      branch_s4 = branch_s4 + SpareBranchWidth'(bound_ge_s4[bound]);
    end
  end

  assign branch_length_s4 = child_length_s4[branch_s4];
  assign win_s4 = read_ok_s4 && (branch_length_s4 > slot_s4.match_len);
  assign descend_s4 = HasChildLevel && read_ok_s4 && child_occupancy_s4[branch_s4];

  // Slot update
  always_comb begin
    pe_level_slot_s4 = slot_s4;
    if (read_s4) begin
      pe_level_slot_s4.next_level = LevelNone;
      if (!read_ok_s4) begin
        pe_level_slot_s4.error = 1'b1;
      end
      if (win_s4) begin
        pe_level_slot_s4.match_len = branch_length_s4;
        pe_level_slot_s4.matched = 1'b1;
        pe_level_slot_s4.default_hit = 1'b0;
      end
      if (descend_s4) begin
        pe_level_slot_s4.next_level = ChildLevelId;
        pe_level_slot_s4.next_addr  = NodeAddrWidth'({child_block_s4, branch_s4});
      end
    end
  end

  // Action read of a win, and the table-write marker for the action access point
  always_comb begin
    pe_level_action_req_s4.valid = win_s4;
    pe_level_action_req_s4.addr = {slot_s4.next_addr[SpareNodeWidth-1:0], child_slot_s4[branch_s4]};
    pe_level_action_req_s4.table_write = slot_s4.kind == SlotTableWrite;
    pe_level_action_req_s4.seq = slot_s4.seq;
    pe_level_action_req_s4.write_a = slot_s4.kind == SlotWriteA;
    pe_level_action_req_s4.write_b = slot_s4.kind == SlotWriteB;
  end

  // Walk stage view
  always_comb begin
    pe_level_walk_info_s4.valid  = read_ok_s4;
    pe_level_walk_info_s4.kind   = slot_s4.kind;
    pe_level_walk_info_s4.node   = slot_s4.next_addr[SpareNodeWidth-1:0];
    pe_level_walk_info_s4.branch = branch_s4;
    pe_level_walk_info_s4.equal  = bound_eq_s4;
  end

endmodule
