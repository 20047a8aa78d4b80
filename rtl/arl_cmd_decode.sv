// Command decode of the executor: the fields of the ring entry at the head of the queue and of
// the list entry or commit targets at the head of the list queue, with every check the executor
// makes before it writes anything. It also builds the walker command of an add or delete. Nothing
// here is registered, so the executor decides in the cycle the entry reaches the head.

module arl_cmd_decode
  import arl_pkg::*;
  import arl_walk_pkg::*;
  import arl_ctrl_pkg::*;
#(
    parameter int unsigned ListDepth = 6
) (
    // Ring entry
    input  logic          [  CommandWidth-1:0] ring_entry_data,
    input  logic          [RingIndexWidth-1:0] cons_q,
    output logic          [               7:0] cmd_opcode,
    output logic          [ HostAddrWidth-1:0] cmd_list_addr,
    output logic          [              31:0] cmd_count,
    output logic          [ HostAddrWidth-1:0] cmd_release_addr,
    output logic          [              15:0] cmd_release_count,
    output logic                               cmd_update,
    output logic                               cmd_skips_on_failure,
    output logic                               cmd_bad,
    output logic                               cmd_release_only,
    output walk_command_t                      cp_walker_command,

    // Bulk-load list entry
    input  logic      [     ListEntryWidth-1:0] list_entry_data,
    input  logic      [       SparePageWidth:0] regs_pool_size,
    output table_id_t                           list_table_id,
    output logic      [TableWriteAddrWidth-1:0] list_addr,
    output logic                                list_entry_ok,

    // Commit targets
    input  logic [                    1:0]                    target_count_q,
    input  logic [$clog2(ListDepth+1)-1:0]                    list_entry_count,
    input  logic [   MaxCommitTargets-1:0][HostDataWidth-1:0] list_peek_header,
    input  logic [   MaxCommitTargets-1:0]                    list_peek_error,
    input  logic [   MaxCommitTargets-1:0][              1:0] list_peek_resp,
    input  logic [   MaxCommitTargets-1:0][HostAddrWidth-1:0] list_peek_error_addr,
    output logic                                              targets_arrived,
    output logic                                              targets_error,
    output logic                                              targets_ok,
    output logic [                    1:0]                    targets_resp,
    output logic [      HostAddrWidth-1:0]                    targets_error_addr
);

  // Table depth check shared by bulk-load entries and commit targets
  function automatic logic table_address_ok(input table_id_t id,
                                            input logic [TableWriteAddrWidth-1:0] addr);
    logic ok;
    int unsigned depth;
    depth = 0;
    if (id.unit == UnitFrontEnd) begin
      if (id.mem == MemRoot) depth = RootEntries;
    end else if ((id.unit >= UnitFixedFirst) && (id.unit < UnitFixedFirst + 4'(FixedLevels))) begin
      for (int level = 0; level < FixedLevels; level++) begin
        if (id.unit == UnitFixedFirst + 4'(level)) begin
          if ((id.mem == MemNode) || (id.mem == MemLength) || (id.mem == MemPointer)) begin
            depth = FixedNodeDepth[level];
          end else if (id.mem == MemAction) begin
            depth = FixedActionDepth[level];
          end
        end
      end
    end else if (id.unit == UnitSpare) begin
      case (id.mem)
        MemSpareNode:   depth = SpareNodes;
        MemSpareAction: depth = SpareNodes * SpareBlockNodes;
        MemSpareOwner:  depth = SparePages;
        default:        depth = 0;
      endcase
    end else if (id.unit == UnitResolver) begin
      case (id.mem)
        MemEcmpGroup, MemEcmpThresholdLow, MemEcmpThresholdHigh: depth = EcmpGroups;
        MemEcmpMember: depth = EcmpGroups * EcmpMaxMembers;
        MemNextHop: depth = NextHops;
        default: depth = 0;
      endcase
    end
    ok = ({8'd0, addr} < depth);
    return ok;
  endfunction

  // Ring entry fields
  logic [7:0] cmd_flags;
  logic       cmd_family;
  logic [7:0] cmd_prefix_len;

  assign cmd_opcode        = ring_entry_data[7:0];
  assign cmd_flags         = ring_entry_data[15:8];
  assign cmd_family        = ring_entry_data[31];
  assign cmd_prefix_len    = ring_entry_data[39:32];
  assign cmd_list_addr     = ring_entry_data[319:256];
  assign cmd_count         = ring_entry_data[351:320];
  assign cmd_release_addr  = ring_entry_data[447:384];
  assign cmd_release_count = ring_entry_data[463:448];

  // Command checks
  logic cmd_update_bad;
  logic cmd_bulk_bad;
  logic cmd_commit_bad;

  assign cmd_update = (cmd_opcode == OpAdd) || (cmd_opcode == OpDelete);

  // A failed fence or unknown opcode changed nothing that later commands could rely on
  assign cmd_skips_on_failure = cmd_update || (cmd_opcode == OpBulkLoad) || (cmd_opcode == OpCommit);
  assign cmd_update_bad = cmd_prefix_len > (cmd_family ? 8'd128 : 8'd32);
  assign cmd_bulk_bad = (cmd_count == '0) || (cmd_count > MaxBulkEntries)
      || (cmd_list_addr[HostBeatShift-1:0] != '0);
  assign cmd_release_only = cmd_flags[FlagReleaseOnly] && (cmd_count == '0);
  assign cmd_commit_bad = (cmd_count > MaxCommitTargets)
      || ((cmd_count == '0) && !cmd_flags[FlagReleaseOnly])
      || ((cmd_count != '0) && (cmd_list_addr[HostBeatShift-1:0] != '0))
      || (32'(cmd_release_count) > MaxReleaseEntries)
      || ((cmd_release_count != '0) && (cmd_release_addr[HostBeatShift-1:0] != '0));

  always_comb begin
    case (cmd_opcode)
      OpAdd, OpDelete: cmd_bad = cmd_update_bad;
      OpBulkLoad:      cmd_bad = cmd_bulk_bad;
      OpCommit:        cmd_bad = cmd_commit_bad;
      OpFence:         cmd_bad = 1'b0;
      default:         cmd_bad = 1'b1;
    endcase
  end

  // List entry fields
  logic [SparePageWidth-1:0] list_page;
  logic                      list_entry_pool;

  assign list_table_id = list_entry_data[7:0];
  assign list_addr     = list_entry_data[55:32];
  assign list_entry_ok = table_address_ok(list_table_id, list_addr) && !list_entry_pool;

  // Spare pages below the pool size are the allocator's, so a bulk load may not write them
  always_comb begin
    case (list_table_id.mem)
      MemSpareNode:   list_page = list_addr[SpareNodeWidth-1-:SparePageWidth];
      MemSpareAction: list_page = list_addr[SpareActionAddrWidth-1-:SparePageWidth];
      default:        list_page = list_addr[SparePageWidth-1:0];
    endcase
  end

  assign list_entry_pool = (list_table_id.unit == UnitSpare)
      && ({1'b0, list_page} < regs_pool_size);

  // Add and delete for the walker
  always_comb begin
    cp_walker_command.op = (cmd_opcode == OpDelete) ? WalkDelete
        : (cmd_flags[0] ? WalkReplace : WalkAdd);
    cp_walker_command.seq = cons_q[CommandSeqWidth-1:0];
    cp_walker_command.vrf = ring_entry_data[27:16];
    cp_walker_command.family = cmd_family;
    cp_walker_command.address = ring_entry_data[191:64];
    cp_walker_command.length = cmd_prefix_len;
    cp_walker_command.action = ring_entry_data[211:192];
    cp_walker_command.replacement_valid = cmd_flags[1];
    cp_walker_command.replacement_length = ring_entry_data[47:40];
    cp_walker_command.replacement_action = ring_entry_data[243:224];
  end

  // Commit target check over the first target_count entries of the list queue
  logic [MaxCommitTargets-1:0] target_present;

  always_comb begin
    table_id_t id[MaxCommitTargets];
    logic [TableWriteAddrWidth-1:0] addr[MaxCommitTargets];
    logic fixed_ok;
    logic group_ok;
    for (int i = 0; i < MaxCommitTargets; i++) begin
      id[i] = list_peek_header[i][7:0];
      addr[i] = list_peek_header[i][55:32];
      target_present[i] = (i < int'(target_count_q)) && (i < int'(list_entry_count));
    end
    targets_arrived = (int'(list_entry_count) >= int'(target_count_q));
    targets_error = |(target_present & list_peek_error);
    targets_resp = '0;
    targets_error_addr = '0;
    for (int i = MaxCommitTargets - 1; i >= 0; i--) begin
      if (target_present[i] && list_peek_error[i]) begin
        targets_resp = list_peek_resp[i];
        targets_error_addr = list_peek_error_addr[i];
      end
    end

    // One fixed level's node, length and pointer words at one address, each at most once
    fixed_ok = (id[0].unit >= UnitFixedFirst) && (id[0].unit < UnitFixedFirst + 4'(FixedLevels))
        && table_address_ok(id[0], addr[0]);
    for (int i = 0; i < MaxCommitTargets; i++) begin
      if (i < int'(target_count_q)) begin
        if ((id[i].unit != id[0].unit) || (addr[i] != addr[0])) fixed_ok = 1'b0;
        if ((id[i].mem != MemNode) && (id[i].mem != MemLength) && (id[i].mem != MemPointer)) begin
          fixed_ok = 1'b0;
        end
        for (int j = 0; j < i; j++) begin
          if (id[j].mem == id[i].mem) fixed_ok = 1'b0;
        end
      end
    end

    // One ECMP group's member count and threshold words at one address, each at most once
    group_ok = (id[0].unit == UnitResolver) && table_address_ok(id[0], addr[0]);
    for (int i = 0; i < MaxCommitTargets; i++) begin
      if (int'(target_count_q) > i) begin
        if ((id[i].unit != UnitResolver) || (addr[i] != addr[0])) group_ok = 1'b0;
        if (!(id[i].mem inside {MemEcmpGroup, MemEcmpThresholdLow, MemEcmpThresholdHigh})) begin
          group_ok = 1'b0;
        end
        for (int j = 0; j < i; j++) begin
          if (id[j].mem == id[i].mem) group_ok = 1'b0;
        end
      end
    end

    targets_ok = fixed_ok || group_ok
        || ((target_count_q == 2'd1) && (id[0].unit == UnitFrontEnd) && (id[0].mem == MemRoot)
            && table_address_ok(id[0], addr[0]));
  end

  // Entry fields that only later commands or other units use, and the ring index bits above the
  // formal build's sequence number
  logic unused_ok;
  assign unused_ok = ^{
    cons_q,
    cmd_flags,
    ring_entry_data[CommandWidth-1:464],
    ring_entry_data[383:352],
    ring_entry_data[255:40],
    ring_entry_data[30:16],
    list_entry_data[ListEntryWidth-1:56],
    list_entry_data[31:8],
    list_peek_header[0][HostDataWidth-1:56],
    list_peek_header[1][HostDataWidth-1:56],
    list_peek_header[2][HostDataWidth-1:56],
    list_peek_header[0][31:8],
    list_peek_header[1][31:8],
    list_peek_header[2][31:8]
  };

endmodule
