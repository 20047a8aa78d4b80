// Table writes of one fixed level
//
// Holds the table-write buffer of each table of the level and the two pending entries that the
// walk stage parks for an update. Every table gets one write port: a pending entry when its write
// slot (A or B) passes the table's access point, else the buffered word whose seq matches the
// table-write slot there. The written addresses, and the parked ones a cycle after the park, also
// go to the scrub ports, so that a scrub write-back never lands over a newer word.
module arl_level_write
  import arl_pkg::*;
#(
    parameter int unsigned Level = 0,
    parameter int unsigned NodeDepth = 1024,
    parameter int unsigned ActionDepth = 8192,
    parameter int unsigned TouchAddrWidth = 13,
    localparam int unsigned NodeRamWidth = (NodeDepth > 1) ? $clog2(NodeDepth) : 1,
    localparam int unsigned ActionRamWidth = (ActionDepth > 1) ? $clog2(ActionDepth) : 1,
    localparam bit LeafLevel = Level == FixedLevels - 1,
    localparam int unsigned NodeWordWidth  = LeafLevel ? FixedNodeWidth + LeafExtWidth
        : FixedNodeWidth,
    localparam int unsigned Tables = 4,
    localparam int unsigned Touches = 4
) (
    input logic clk,
    input logic rst_n,
    input table_write_t cp_table_write,

    // Table-write slots at the node and action access points
    input logic level_mem_node_write_slot,
    input logic [TableWriteSeqWidth-1:0] level_mem_node_write_seq,
    input logic level_mem_action_write_slot,
    input logic [TableWriteSeqWidth-1:0] level_mem_action_write_seq,

    // Pending token writes
    input logic walk_mem_clear,
    input logic [1:0] walk_mem_child_park,
    input arl_walk_pkg::fixed_child_entry_t [1:0] walk_mem_child_entry,
    // Leaf words exist at the last level only
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [1:0] walk_mem_leaf_park,
    input arl_walk_pkg::fixed_leaf_entry_t [1:0] walk_mem_leaf_entry,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [1:0] level_mem_node_pending_slot,
    input logic [1:0] level_mem_action_pending_slot,

    // Write ports of the RAMs
    output logic write_mem_node_valid,
    output logic [NodeRamWidth-1:0] write_mem_node_addr,
    output logic [ecc_code_width(NodeWordWidth)-1:0] write_mem_node_code,
    output logic write_mem_length_valid,
    output logic [NodeRamWidth-1:0] write_mem_length_addr,
    output logic [ecc_code_width(LengthWordWidth)-1:0] write_mem_length_code,
    output logic write_mem_pointer_valid,
    output logic [NodeRamWidth-1:0] write_mem_pointer_addr,
    output logic [ecc_code_width(PointerWordWidth)-1:0] write_mem_pointer_code,
    output logic write_mem_action_valid,
    output logic [ActionRamWidth-1:0] write_mem_action_addr,
    output logic [ecc_code_width(ActionWidth)-1:0] write_mem_action_code,

    // Addresses written or parked, per table
    output logic [Tables-1:0][Touches-1:0] write_scrub_touch_valid,
    output logic [Tables-1:0][Touches-1:0][TouchAddrWidth-1:0] write_scrub_touch_addr
);

  localparam logic [3:0] LevelUnit = 4'(UnitFixedFirst + Level);
  localparam int unsigned ChildAccessDelay = 2;
  localparam int unsigned NodeTable = 32'(MemNode);
  localparam int unsigned LengthTable = 32'(MemLength);
  localparam int unsigned PointerTable = 32'(MemPointer);
  localparam int unsigned ActionTable = 32'(MemAction);

  // ---------------------------------------------------------------------------------------------
  // Pending token writes
  // ---------------------------------------------------------------------------------------------

  arl_walk_pkg::fixed_child_entry_t [1:0] child_entry_q;
  logic [1:0] child_pending_q;
  logic [1:0] action_pending_q;
  logic [1:0] leaf_pending_q;
  logic [1:0] child_apply;
  logic [1:0] action_apply;
  logic [1:0] leaf_apply;
  logic child_pending_write;
  logic child_pending_entry;
  logic action_pending_write;
  logic action_pending_entry;
  logic node_pending_write;
  logic [NodeWordWidth-1:0] node_pending_data;
  logic [NodeRamWidth-1:0] node_pending_addr;

  // A parked entry touches the scrub ports from the entry registers, one cycle after the park.
  // The action address of a park is ready late in its cycle, and at level 5 the port's compare and
  // the decode of 1,854 action tiles do not fit behind it. The write slot that applies the entry
  // touches the word again, so the later touch still keeps every write-back off the new word.
  logic [1:0] child_parked_q;
  logic [1:0] leaf_parked_q;
  logic [1:0][NodeRamWidth-1:0] leaf_parked_addr;

  // Entries are parked during the read pass and applied long after it, so the order below only
  // settles a clear against a park in the same cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      child_pending_q  <= '0;
      action_pending_q <= '0;
      child_parked_q   <= '0;
    end else begin
      child_parked_q <= walk_mem_child_park;
      for (int unsigned entry = 0; entry < 2; entry++) begin
        if (walk_mem_clear) begin
          child_pending_q[entry]  <= 1'b0;
          action_pending_q[entry] <= 1'b0;
        end else if (walk_mem_child_park[entry]) begin
          child_pending_q[entry]  <= 1'b1;
          action_pending_q[entry] <= walk_mem_child_entry[entry].action_valid;
        end else begin
          if (child_apply[entry]) begin
            child_pending_q[entry] <= 1'b0;
          end
          if (action_apply[entry]) begin
            action_pending_q[entry] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned entry = 0; entry < 2; entry++) begin
      if (walk_mem_child_park[entry]) begin
        child_entry_q[entry] <= walk_mem_child_entry[entry];
      end
    end
  end

  // Length and pointer access point, two cycles after the node access point
  logic [ChildAccessDelay-1:0] child_write_slot_q;
  logic [ChildAccessDelay-1:0][TableWriteSeqWidth-1:0] child_write_seq_q;
  logic [ChildAccessDelay-1:0][1:0] child_pending_slot_q;
  logic child_write_slot;
  logic [TableWriteSeqWidth-1:0] child_write_seq;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      child_write_slot_q <= '0;
      child_write_seq_q <= '0;
      child_pending_slot_q <= '0;
    end else begin
      child_pending_slot_q[0] <= level_mem_node_pending_slot;
      child_write_slot_q[0] <= level_mem_node_write_slot;
      child_write_seq_q[0] <= level_mem_node_write_seq;
      for (int unsigned stage = 1; stage < ChildAccessDelay; stage++) begin
        child_write_slot_q[stage] <= child_write_slot_q[stage-1];
        child_write_seq_q[stage] <= child_write_seq_q[stage-1];
        child_pending_slot_q[stage] <= child_pending_slot_q[stage-1];
      end
    end
  end

  assign child_write_slot = child_write_slot_q[ChildAccessDelay-1];
  assign child_write_seq = child_write_seq_q[ChildAccessDelay-1];

  assign child_apply = child_pending_slot_q[ChildAccessDelay-1] & child_pending_q;
  assign child_pending_write = |child_apply;
  assign child_pending_entry = child_apply[1];
  assign action_apply = level_mem_action_pending_slot & action_pending_q;
  assign action_pending_write = |action_apply;
  assign action_pending_entry = action_apply[1];
  assign leaf_apply = level_mem_node_pending_slot & leaf_pending_q;
  assign node_pending_write = |leaf_apply;

  if (LeafLevel) begin : gen_leaf_pending
    arl_walk_pkg::fixed_leaf_entry_t [1:0] leaf_entry_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        leaf_pending_q <= '0;
        leaf_parked_q  <= '0;
      end else begin
        leaf_parked_q <= walk_mem_leaf_park;
        for (int unsigned entry = 0; entry < 2; entry++) begin
          if (walk_mem_clear) begin
            leaf_pending_q[entry] <= 1'b0;
          end else if (walk_mem_leaf_park[entry]) begin
            leaf_pending_q[entry] <= 1'b1;
          end else if (leaf_apply[entry]) begin
            leaf_pending_q[entry] <= 1'b0;
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      for (int unsigned entry = 0; entry < 2; entry++) begin
        if (walk_mem_leaf_park[entry]) begin
          leaf_entry_q[entry] <= walk_mem_leaf_entry[entry];
        end
      end
    end

    assign node_pending_data = {leaf_entry_q[leaf_apply[1]].ext, leaf_entry_q[leaf_apply[1]].node};
    assign node_pending_addr = NodeRamWidth'(leaf_entry_q[leaf_apply[1]].node_addr);

    for (genvar entry = 0; entry < 2; entry++) begin : gen_leaf_parked_addr
      assign leaf_parked_addr[entry] = NodeRamWidth'(leaf_entry_q[entry].node_addr);
    end
  end else begin : gen_no_leaf_pending
    assign leaf_pending_q = '0;
    assign leaf_parked_q = '0;
    assign leaf_parked_addr = '0;
    assign node_pending_data = '0;
    assign node_pending_addr = '0;
  end

  // ---------------------------------------------------------------------------------------------
  // Node table
  // ---------------------------------------------------------------------------------------------

  logic node_head_valid;
  logic [TableWriteSeqWidth-1:0] node_head_seq;
  // Table addresses beyond the depth are refused by the command processor
  /* verilator lint_off UNUSEDSIGNAL */
  logic [TableWriteAddrWidth-1:0] node_head_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NodeWordWidth-1:0] node_head_data;
  logic node_write;

  arl_tw_buffer #(
      .Width  (NodeWordWidth),
      .TableId({LevelUnit, MemNode})
  ) u_node_buffer (
      .clk           (clk),
      .rst_n         (rst_n),
      .cp_table_write(cp_table_write),
      .head_valid    (node_head_valid),
      .head_seq      (node_head_seq),
      .head_addr     (node_head_addr),
      .head_data     (node_head_data),
      .pop           (node_write)
  );

  assign node_write = level_mem_node_write_slot && node_head_valid
      && (node_head_seq == level_mem_node_write_seq);

  arl_secded_enc #(
      .DataWidth(NodeWordWidth)
  ) u_node_enc (
      .data(node_pending_write ? node_pending_data : node_head_data),
      .code(write_mem_node_code)
  );

  assign write_mem_node_valid = node_write || node_pending_write;
  assign write_mem_node_addr = node_pending_write ? node_pending_addr
      : NodeRamWidth'(node_head_addr);

  assign write_scrub_touch_valid[NodeTable] = {leaf_parked_q, node_pending_write, node_write};
  assign write_scrub_touch_addr[NodeTable] = {
    TouchAddrWidth'(leaf_parked_addr[1]),
    TouchAddrWidth'(leaf_parked_addr[0]),
    TouchAddrWidth'(node_pending_addr),
    TouchAddrWidth'(node_head_addr)
  };

  // ---------------------------------------------------------------------------------------------
  // Length and pointer tables
  // ---------------------------------------------------------------------------------------------

  logic [NodeRamWidth-1:0] child_pending_addr;

  assign child_pending_addr = NodeRamWidth'(child_entry_q[child_pending_entry].node_addr);

  // Length buffer
  logic length_head_valid;
  logic [TableWriteSeqWidth-1:0] length_head_seq;
  // Table addresses beyond the depth are refused by the command processor
  /* verilator lint_off UNUSEDSIGNAL */
  logic [TableWriteAddrWidth-1:0] length_head_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LengthWordWidth-1:0] length_head_data;
  logic length_write;

  arl_tw_buffer #(
      .Width  (LengthWordWidth),
      .TableId({LevelUnit, MemLength})
  ) u_length_buffer (
      .clk           (clk),
      .rst_n         (rst_n),
      .cp_table_write(cp_table_write),
      .head_valid    (length_head_valid),
      .head_seq      (length_head_seq),
      .head_addr     (length_head_addr),
      .head_data     (length_head_data),
      .pop           (length_write)
  );

  assign length_write = child_write_slot && length_head_valid
      && (length_head_seq == child_write_seq);

  arl_secded_enc #(
      .DataWidth(LengthWordWidth)
  ) u_length_enc (
      .data(child_pending_write ? child_entry_q[child_pending_entry].length : length_head_data),
      .code(write_mem_length_code)
  );

  assign write_mem_length_valid = length_write || child_pending_write;
  assign write_mem_length_addr = child_pending_write ? child_pending_addr
      : NodeRamWidth'(length_head_addr);

  // Pointer buffer
  logic pointer_head_valid;
  logic [TableWriteSeqWidth-1:0] pointer_head_seq;
  // Table addresses beyond the depth are refused by the command processor
  /* verilator lint_off UNUSEDSIGNAL */
  logic [TableWriteAddrWidth-1:0] pointer_head_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [PointerWordWidth-1:0] pointer_head_data;
  logic pointer_write;

  arl_tw_buffer #(
      .Width  (PointerWordWidth),
      .TableId({LevelUnit, MemPointer})
  ) u_pointer_buffer (
      .clk           (clk),
      .rst_n         (rst_n),
      .cp_table_write(cp_table_write),
      .head_valid    (pointer_head_valid),
      .head_seq      (pointer_head_seq),
      .head_addr     (pointer_head_addr),
      .head_data     (pointer_head_data),
      .pop           (pointer_write)
  );

  assign pointer_write = child_write_slot && pointer_head_valid
      && (pointer_head_seq == child_write_seq);

  arl_secded_enc #(
      .DataWidth(PointerWordWidth)
  ) u_pointer_enc (
      .data(child_pending_write ? child_entry_q[child_pending_entry].pointer : pointer_head_data),
      .code(write_mem_pointer_code)
  );

  assign write_mem_pointer_valid = pointer_write || child_pending_write;
  assign write_mem_pointer_addr = child_pending_write ? child_pending_addr
      : NodeRamWidth'(pointer_head_addr);

  // Length and pointer touches
  logic [Touches-2:0] child_touch_valid;
  logic [Touches-2:0][TouchAddrWidth-1:0] child_touch_addr;

  assign child_touch_valid = {child_parked_q, child_pending_write};
  assign child_touch_addr = {
    TouchAddrWidth'(child_entry_q[1].node_addr),
    TouchAddrWidth'(child_entry_q[0].node_addr),
    TouchAddrWidth'(child_entry_q[child_pending_entry].node_addr)
  };

  assign write_scrub_touch_valid[LengthTable] = {child_touch_valid, length_write};
  assign write_scrub_touch_valid[PointerTable] = {child_touch_valid, pointer_write};
  assign write_scrub_touch_addr[LengthTable] = {
    child_touch_addr, TouchAddrWidth'(length_head_addr)
  };
  assign write_scrub_touch_addr[PointerTable] = {
    child_touch_addr, TouchAddrWidth'(pointer_head_addr)
  };

  // ---------------------------------------------------------------------------------------------
  // Action table
  // ---------------------------------------------------------------------------------------------

  logic action_head_valid;
  logic [TableWriteSeqWidth-1:0] action_head_seq;
  // Table addresses beyond the depth are refused by the command processor
  /* verilator lint_off UNUSEDSIGNAL */
  logic [TableWriteAddrWidth-1:0] action_head_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ActionWidth-1:0] action_head_data;
  logic action_write;

  arl_tw_buffer #(
      .Width  (ActionWidth),
      .TableId({LevelUnit, MemAction})
  ) u_action_buffer (
      .clk           (clk),
      .rst_n         (rst_n),
      .cp_table_write(cp_table_write),
      .head_valid    (action_head_valid),
      .head_seq      (action_head_seq),
      .head_addr     (action_head_addr),
      .head_data     (action_head_data),
      .pop           (action_write)
  );

  assign action_write = level_mem_action_write_slot && action_head_valid
      && (action_head_seq == level_mem_action_write_seq);

  arl_secded_enc #(
      .DataWidth(ActionWidth)
  ) u_action_enc (
      .data(action_pending_write ? child_entry_q[action_pending_entry].action : action_head_data),
      .code(write_mem_action_code)
  );

  assign write_mem_action_valid = action_write || action_pending_write;
  assign write_mem_action_addr = action_pending_write
      ? ActionRamWidth'(child_entry_q[action_pending_entry].action_addr)
      : ActionRamWidth'(action_head_addr);

  assign write_scrub_touch_valid[ActionTable] = {
    child_parked_q & {child_entry_q[1].action_valid, child_entry_q[0].action_valid},
    action_pending_write,
    action_write
  };
  assign write_scrub_touch_addr[ActionTable] = {
    TouchAddrWidth'(child_entry_q[1].action_addr),
    TouchAddrWidth'(child_entry_q[0].action_addr),
    TouchAddrWidth'(child_entry_q[action_pending_entry].action_addr),
    TouchAddrWidth'(action_head_addr)
  };

endmodule
