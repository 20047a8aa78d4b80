// Level memory controller of one fixed level
//
// Holds the node, length, pointer and action tables of the level, each behind SECDED and its own
// table-write buffer. Every table has its own access point in the slot stream: the node table in
// the slot's first cycle, the length and pointer tables two cycles later so that their words reach
// the branch select without riding the compare stages, and the action table in the slot's first
// cycle after the level. A table-write slot applies the buffered write of each table as it passes
// that table's access point, which keeps lookups wholly before or after it.
module arl_level_mem #(
    parameter  int unsigned Level          = 0,
    parameter  int unsigned NodeDepth      = 1024,
    parameter  int unsigned ActionDepth    = 8192,
    parameter  bit          DeepRead       = 1'b0,
    localparam int unsigned NodeRamWidth   = (NodeDepth > 1) ? $clog2(NodeDepth) : 1,
    localparam int unsigned ActionRamWidth = (ActionDepth > 1) ? $clog2(ActionDepth) : 1
) (
    input logic clk,
    input logic rst_n,
    input arl_pkg::table_write_t cp_table_write,
    // Node access point
    input logic level_mem_node_read,
    input logic [arl_pkg::NodeAddrWidth-1:0] level_mem_node_addr,
    input logic level_mem_node_write_slot,
    input logic [arl_pkg::TableWriteSeqWidth-1:0] level_mem_node_write_seq,
    input arl_pkg::access_slot_t level_mem_node_access,
    // Node word, one cycle after the access (two when DeepRead)
    output arl_pkg::fixed_node_t mem_pe_node,
    output arl_pkg::leaf_ext_t mem_pe_leaf_ext,
    output logic mem_pe_node_error,
    // Child words, registered four cycles after the node access (five when DeepRead)
    output arl_pkg::length_word_t mem_pe_length,
    output arl_pkg::pointer_word_t mem_pe_pointer,
    output logic mem_pe_child_error,
    // Action access point
    input logic pe_mem_action_read,
    // Action bases and slots of a well-formed table stay inside the depth
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [arl_pkg::ActionAddrWidth-1:0] pe_mem_action_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic level_mem_action_write_slot,
    input logic [arl_pkg::TableWriteSeqWidth-1:0] level_mem_action_write_seq,
    input arl_pkg::access_slot_t level_mem_action_access,
    output arl_pkg::action_result_t next_action,
    output arl_pkg::ecc_event_t ecc_event,
    output arl_pkg::ecc_event_t scrub_event,
    output logic init_done,
    // Pending token writes: parked by the walk stage, applied by write slots A and B
    input logic walk_mem_clear,
    input logic [1:0] walk_mem_child_park,
    input arl_walk_pkg::fixed_child_entry_t [1:0] walk_mem_child_entry,
    input logic [1:0] walk_mem_leaf_park,
    input arl_walk_pkg::fixed_leaf_entry_t [1:0] walk_mem_leaf_entry,
    input logic [1:0] level_mem_node_pending_slot,
    input logic [1:0] level_mem_action_pending_slot
);

  import arl_pkg::*;

  localparam bit LeafLevel = Level == FixedLevels - 1;
  localparam int unsigned LeafWordWidth = FixedNodeWidth + LeafExtWidth;
  localparam int unsigned NodeWordWidth = LeafLevel ? LeafWordWidth : FixedNodeWidth;
  localparam int unsigned NodeCodeWidth = ecc_code_width(NodeWordWidth);
  localparam int unsigned LengthCodeWidth = ecc_code_width(LengthWordWidth);
  localparam int unsigned PointerCodeWidth = ecc_code_width(PointerWordWidth);
  localparam int unsigned ActionCodeWidth = ecc_code_width(ActionWidth);
  localparam logic [3:0] LevelUnit = 4'(UnitFixedFirst + Level);
  localparam int unsigned ChildAccessDelay = 2;
  localparam int unsigned Tables = 4;
  localparam int unsigned Touches = 4;
  localparam int unsigned NodeTable = 32'(MemNode);
  localparam int unsigned LengthTable = 32'(MemLength);
  localparam int unsigned PointerTable = 32'(MemPointer);
  localparam int unsigned ActionTable = 32'(MemAction);

  function automatic int unsigned wider(int unsigned first, int unsigned second);
    return (first > second) ? first : second;
  endfunction

  localparam int unsigned ScrubAddrWidth = wider(NodeRamWidth, ActionRamWidth);
  localparam int unsigned ScrubCodeWidth = wider(
      wider(NodeCodeWidth, LengthCodeWidth), wider(PointerCodeWidth, ActionCodeWidth)
  );

  // ---------------------------------------------------------------------------------------------
  // Scrub ports
  // ---------------------------------------------------------------------------------------------

  // One port per table, indexed by memory id. Addresses and code words are padded to the widest
  // table, and each table uses the low bits of its entry.
  access_slot_t [Tables-1:0] scrub_access;
  logic [Tables-1:0][Touches-1:0] scrub_touch_valid;
  logic [Tables-1:0][Touches-1:0][ScrubAddrWidth-1:0] scrub_touch_addr;
  logic [Tables-1:0] scrub_read;
  logic [Tables-1:0] scrub_write;
  logic [Tables-1:0][ScrubAddrWidth-1:0] scrub_addr;
  logic [Tables-1:0][ScrubCodeWidth-1:0] scrub_wdata;
  logic [Tables-1:0][ScrubCodeWidth-1:0] scrub_rdata;
  ecc_event_t [Tables-1:0] table_scrub_event;

  for (genvar index = 0; index < Tables; index++) begin : gen_scrub
    localparam int unsigned Width = (index == NodeTable) ? NodeWordWidth
        : (index == LengthTable) ? LengthWordWidth
        : (index == PointerTable) ? PointerWordWidth : ActionWidth;
    localparam int unsigned Depth = (index == ActionTable) ? ActionDepth : NodeDepth;
    localparam int unsigned AddrWidth = (index == ActionTable) ? ActionRamWidth : NodeRamWidth;
    localparam int unsigned CodeWidth = ecc_code_width(Width);

    logic [Touches-1:0][AddrWidth-1:0] touch_addr;
    logic [AddrWidth-1:0] port_addr;
    logic [CodeWidth-1:0] port_wdata;

    for (genvar touch = 0; touch < Touches; touch++) begin : gen_touch
      assign touch_addr[touch] = AddrWidth'(scrub_touch_addr[index][touch]);
    end

    // The held word needs no owner check here, so its outputs stay open
    /* verilator lint_off PINCONNECTEMPTY */
    arl_scrub_port #(
        .Width  (Width),
        .Depth  (Depth),
        .TableId({LevelUnit, 4'(index)}),
        .Touches(Touches)
    ) u_scrub (
        .clk           (clk),
        .rst_n         (rst_n),
        .access        (scrub_access[index]),
        .read_allowed  (1'b1),
        .write_allowed (1'b1),
        .touch_valid   (scrub_touch_valid[index]),
        .touch_addr    (touch_addr),
        .port_mem_read (scrub_read[index]),
        .port_mem_write(scrub_write[index]),
        .port_mem_addr (port_addr),
        .port_mem_wdata(port_wdata),
        .mem_port_rdata(scrub_rdata[index][CodeWidth-1:0]),
        .held_valid    (),
        .held_addr     (),
        .scrub_event   (table_scrub_event[index])
    );
    /* verilator lint_on PINCONNECTEMPTY */

    assign scrub_addr[index]  = ScrubAddrWidth'(port_addr);
    assign scrub_wdata[index] = ScrubCodeWidth'(port_wdata);
  end

  // ---------------------------------------------------------------------------------------------
  // Init clear
  // ---------------------------------------------------------------------------------------------

  logic clear_start_q;
  logic node_clear_done;
  logic length_clear_done;
  logic pointer_clear_done;
  logic action_clear_done;

  // Every RAM starts its clear in the first cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_start_q <= 1'b1;
    end else begin
      clear_start_q <= 1'b0;
    end
  end

  assign init_done = node_clear_done && length_clear_done
      && pointer_clear_done && action_clear_done;

  // ---------------------------------------------------------------------------------------------
  // Table writes and pending token writes
  // ---------------------------------------------------------------------------------------------

  logic write_mem_node_valid;
  logic [NodeRamWidth-1:0] write_mem_node_addr;
  logic [NodeCodeWidth-1:0] write_mem_node_code;
  logic write_mem_length_valid;
  logic [NodeRamWidth-1:0] write_mem_length_addr;
  logic [LengthCodeWidth-1:0] write_mem_length_code;
  logic write_mem_pointer_valid;
  logic [NodeRamWidth-1:0] write_mem_pointer_addr;
  logic [PointerCodeWidth-1:0] write_mem_pointer_code;
  logic write_mem_action_valid;
  logic [ActionRamWidth-1:0] write_mem_action_addr;
  logic [ActionCodeWidth-1:0] write_mem_action_code;

  arl_level_write #(
      .Level         (Level),
      .NodeDepth     (NodeDepth),
      .ActionDepth   (ActionDepth),
      .TouchAddrWidth(ScrubAddrWidth)
  ) u_write (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .cp_table_write               (cp_table_write),
      .level_mem_node_write_slot    (level_mem_node_write_slot),
      .level_mem_node_write_seq     (level_mem_node_write_seq),
      .level_mem_action_write_slot  (level_mem_action_write_slot),
      .level_mem_action_write_seq   (level_mem_action_write_seq),
      .walk_mem_clear               (walk_mem_clear),
      .walk_mem_child_park          (walk_mem_child_park),
      .walk_mem_child_entry         (walk_mem_child_entry),
      .walk_mem_leaf_park           (walk_mem_leaf_park),
      .walk_mem_leaf_entry          (walk_mem_leaf_entry),
      .level_mem_node_pending_slot  (level_mem_node_pending_slot),
      .level_mem_action_pending_slot(level_mem_action_pending_slot),
      .write_mem_node_valid         (write_mem_node_valid),
      .write_mem_node_addr          (write_mem_node_addr),
      .write_mem_node_code          (write_mem_node_code),
      .write_mem_length_valid       (write_mem_length_valid),
      .write_mem_length_addr        (write_mem_length_addr),
      .write_mem_length_code        (write_mem_length_code),
      .write_mem_pointer_valid      (write_mem_pointer_valid),
      .write_mem_pointer_addr       (write_mem_pointer_addr),
      .write_mem_pointer_code       (write_mem_pointer_code),
      .write_mem_action_valid       (write_mem_action_valid),
      .write_mem_action_addr        (write_mem_action_addr),
      .write_mem_action_code        (write_mem_action_code),
      .write_scrub_touch_valid      (scrub_touch_valid),
      .write_scrub_touch_addr       (scrub_touch_addr)
  );

  // ---------------------------------------------------------------------------------------------
  // Node table
  // ---------------------------------------------------------------------------------------------

  logic [NodeCodeWidth-1:0] node_rdata;

  assign scrub_access[NodeTable] = level_mem_node_access;
  assign scrub_rdata[NodeTable] = ScrubCodeWidth'(node_rdata);

  arl_sram_sp #(
      .Width(NodeCodeWidth),
      .Depth(NodeDepth)
  ) u_node_ram (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (level_mem_node_read || write_mem_node_valid || scrub_read[NodeTable]
          || scrub_write[NodeTable]),
      .write      (write_mem_node_valid || scrub_write[NodeTable]),
      .addr       (write_mem_node_valid ? write_mem_node_addr
          : (scrub_read[NodeTable] || scrub_write[NodeTable]) ? NodeRamWidth'(scrub_addr[NodeTable])
          : NodeRamWidth'(level_mem_node_addr)),
      .wdata      (scrub_write[NodeTable] ? NodeCodeWidth'(scrub_wdata[NodeTable])
          : write_mem_node_code),
      .rdata      (node_rdata),
      .clear_start(clear_start_q),
      .clear_done (node_clear_done)
  );

  // Read data, registered once more on the deep levels
  logic node_read_q1;
  logic node_decode_valid;
  logic [NodeCodeWidth-1:0] node_decode_code;
  logic [NodeWordWidth-1:0] node_decode_data;
  logic node_decode_corrected;
  logic node_decode_uncorrectable;

  logic [NodeAddrWidth-1:0] node_addr_q1;
  logic node_update_q1;
  logic [NodeAddrWidth-1:0] node_decode_addr;
  logic node_decode_update;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      node_read_q1 <= 1'b0;
    end else begin
      node_read_q1 <= level_mem_node_read;
    end
  end

  always_ff @(posedge clk) begin
    if (level_mem_node_read) begin
      node_addr_q1   <= level_mem_node_addr;
      node_update_q1 <= level_mem_node_access.update;
    end
  end

  if (DeepRead) begin : gen_node_deep
    logic node_read_q2;
    logic [NodeCodeWidth-1:0] node_rdata_q2;
    logic [NodeAddrWidth-1:0] node_addr_q2;
    logic node_update_q2;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        node_read_q2 <= 1'b0;
      end else begin
        node_read_q2 <= node_read_q1;
      end
    end

    always_ff @(posedge clk) begin
      if (node_read_q1) begin
        node_rdata_q2  <= node_rdata;
        node_addr_q2   <= node_addr_q1;
        node_update_q2 <= node_update_q1;
      end
    end

    assign node_decode_valid  = node_read_q2;
    assign node_decode_code   = node_rdata_q2;
    assign node_decode_addr   = node_addr_q2;
    assign node_decode_update = node_update_q2;
  end else begin : gen_node_direct
    assign node_decode_valid  = node_read_q1;
    assign node_decode_code   = node_rdata;
    assign node_decode_addr   = node_addr_q1;
    assign node_decode_update = node_update_q1;
  end

  arl_secded_dec #(
      .DataWidth(NodeWordWidth)
  ) u_node_dec (
      .code         (node_decode_code),
      .data         (node_decode_data),
      .corrected    (node_decode_corrected),
      .uncorrectable(node_decode_uncorrectable)
  );

  assign mem_pe_node = node_decode_data[FixedNodeWidth-1:0];
  assign mem_pe_node_error = node_decode_uncorrectable;

  if (LeafLevel) begin : gen_leaf_ext
    assign mem_pe_leaf_ext = node_decode_data[NodeWordWidth-1:FixedNodeWidth];
  end else begin : gen_no_leaf_ext
    assign mem_pe_leaf_ext = '0;
  end

  // ---------------------------------------------------------------------------------------------
  // Length and pointer tables
  // ---------------------------------------------------------------------------------------------

  // Access point delay
  logic [ChildAccessDelay-1:0] child_read_q;
  logic [ChildAccessDelay-1:0][NodeAddrWidth-1:0] child_addr_q;
  access_slot_t [ChildAccessDelay-1:0] child_access_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      child_read_q <= '0;
      child_access_q <= '0;
    end else begin
      child_access_q[0] <= level_mem_node_access;
      child_read_q[0] <= level_mem_node_read;
      for (int unsigned stage = 1; stage < ChildAccessDelay; stage++) begin
        child_read_q[stage] <= child_read_q[stage-1];
        child_access_q[stage] <= child_access_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (level_mem_node_read) begin
      child_addr_q[0] <= level_mem_node_addr;
    end
    for (int unsigned stage = 1; stage < ChildAccessDelay; stage++) begin
      if (child_read_q[stage-1]) begin
        child_addr_q[stage] <= child_addr_q[stage-1];
      end
    end
  end

  logic child_read;
  logic [NodeRamWidth-1:0] child_read_addr;
  access_slot_t child_access;

  assign child_read = child_read_q[ChildAccessDelay-1];
  assign child_read_addr = NodeRamWidth'(child_addr_q[ChildAccessDelay-1]);
  assign child_access = child_access_q[ChildAccessDelay-1];

  // Length and pointer scrub ports
  logic [LengthCodeWidth-1:0] length_rdata;
  logic [PointerCodeWidth-1:0] pointer_rdata;

  assign scrub_access[LengthTable]  = child_access;
  assign scrub_access[PointerTable] = child_access;
  assign scrub_rdata[LengthTable]   = ScrubCodeWidth'(length_rdata);
  assign scrub_rdata[PointerTable]  = ScrubCodeWidth'(pointer_rdata);

  arl_sram_sp #(
      .Width(LengthCodeWidth),
      .Depth(NodeDepth)
  ) u_length_ram (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (child_read || write_mem_length_valid || scrub_read[LengthTable]
          || scrub_write[LengthTable]),
      .write      (write_mem_length_valid || scrub_write[LengthTable]),
      .addr       (write_mem_length_valid ? write_mem_length_addr
          : (scrub_read[LengthTable] || scrub_write[LengthTable])
          ? NodeRamWidth'(scrub_addr[LengthTable]) : child_read_addr),
      .wdata      (scrub_write[LengthTable] ? LengthCodeWidth'(scrub_wdata[LengthTable])
          : write_mem_length_code),
      .rdata      (length_rdata),
      .clear_start(clear_start_q),
      .clear_done (length_clear_done)
  );

  arl_sram_sp #(
      .Width(PointerCodeWidth),
      .Depth(NodeDepth)
  ) u_pointer_ram (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (child_read || write_mem_pointer_valid || scrub_read[PointerTable]
          || scrub_write[PointerTable]),
      .write      (write_mem_pointer_valid || scrub_write[PointerTable]),
      .addr       (write_mem_pointer_valid ? write_mem_pointer_addr
          : (scrub_read[PointerTable] || scrub_write[PointerTable])
          ? NodeRamWidth'(scrub_addr[PointerTable]) : child_read_addr),
      .wdata      (scrub_write[PointerTable] ? PointerCodeWidth'(scrub_wdata[PointerTable])
          : write_mem_pointer_code),
      .rdata      (pointer_rdata),
      .clear_start(clear_start_q),
      .clear_done (pointer_clear_done)
  );

  // Child read data, registered once more on the deep levels
  logic child_read_q1;
  logic child_decode_valid;
  logic [LengthCodeWidth-1:0] length_decode_code;
  logic [PointerCodeWidth-1:0] pointer_decode_code;

  logic [NodeRamWidth-1:0] child_addr_q1;
  logic child_update_q1;
  logic [NodeRamWidth-1:0] child_decode_addr;
  logic child_decode_update;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      child_read_q1 <= 1'b0;
    end else begin
      child_read_q1 <= child_read;
    end
  end

  always_ff @(posedge clk) begin
    if (child_read) begin
      child_addr_q1   <= child_read_addr;
      child_update_q1 <= child_access.update;
    end
  end

  if (DeepRead) begin : gen_child_deep
    logic child_read_q2;
    logic [LengthCodeWidth-1:0] length_rdata_q2;
    logic [PointerCodeWidth-1:0] pointer_rdata_q2;
    logic [NodeRamWidth-1:0] child_addr_q2;
    logic child_update_q2;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        child_read_q2 <= 1'b0;
      end else begin
        child_read_q2 <= child_read_q1;
      end
    end

    always_ff @(posedge clk) begin
      if (child_read_q1) begin
        length_rdata_q2  <= length_rdata;
        pointer_rdata_q2 <= pointer_rdata;
        child_addr_q2    <= child_addr_q1;
        child_update_q2  <= child_update_q1;
      end
    end

    assign child_decode_valid  = child_read_q2;
    assign length_decode_code  = length_rdata_q2;
    assign pointer_decode_code = pointer_rdata_q2;
    assign child_decode_addr   = child_addr_q2;
    assign child_decode_update = child_update_q2;
  end else begin : gen_child_direct
    assign child_decode_valid  = child_read_q1;
    assign length_decode_code  = length_rdata;
    assign pointer_decode_code = pointer_rdata;
    assign child_decode_addr   = child_addr_q1;
    assign child_decode_update = child_update_q1;
  end

  logic [LengthWordWidth-1:0] length_decode_data;
  logic length_decode_corrected;
  logic length_decode_uncorrectable;
  logic [PointerWordWidth-1:0] pointer_decode_data;
  logic pointer_decode_corrected;
  logic pointer_decode_uncorrectable;

  arl_secded_dec #(
      .DataWidth(LengthWordWidth)
  ) u_length_dec (
      .code         (length_decode_code),
      .data         (length_decode_data),
      .corrected    (length_decode_corrected),
      .uncorrectable(length_decode_uncorrectable)
  );

  arl_secded_dec #(
      .DataWidth(PointerWordWidth)
  ) u_pointer_dec (
      .code         (pointer_decode_code),
      .data         (pointer_decode_data),
      .corrected    (pointer_decode_corrected),
      .uncorrectable(pointer_decode_uncorrectable)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_pe_child_error <= 1'b0;
    end else begin
      mem_pe_child_error <= child_decode_valid
          && (length_decode_uncorrectable || pointer_decode_uncorrectable);
    end
  end

  always_ff @(posedge clk) begin
    if (child_decode_valid) begin
      mem_pe_length  <= length_word_t'(length_decode_data);
      mem_pe_pointer <= pointer_word_t'(pointer_decode_data);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Action table
  // ---------------------------------------------------------------------------------------------

  logic [ActionCodeWidth-1:0] action_rdata;

  assign scrub_access[ActionTable] = level_mem_action_access;
  assign scrub_rdata[ActionTable] = ScrubCodeWidth'(action_rdata);

  arl_sram_sp #(
      .Width(ActionCodeWidth),
      .Depth(ActionDepth)
  ) u_action_ram (
      .clk(clk),
      .rst_n(rst_n),
      .req(pe_mem_action_read || write_mem_action_valid || scrub_read[ActionTable]
          || scrub_write[ActionTable]),
      .write(write_mem_action_valid || scrub_write[ActionTable]),
      .addr(write_mem_action_valid ? write_mem_action_addr
          : (scrub_read[ActionTable] || scrub_write[ActionTable])
          ? ActionRamWidth'(scrub_addr[ActionTable])
          : ActionRamWidth'(pe_mem_action_addr)),
      .wdata(scrub_write[ActionTable] ? ActionCodeWidth'(scrub_wdata[ActionTable])
          : write_mem_action_code),
      .rdata(action_rdata),
      .clear_start(clear_start_q),
      .clear_done(action_clear_done)
  );

  logic action_read_q1;
  logic [ActionWidth-1:0] action_decode_data;
  logic action_decode_corrected;
  logic action_decode_uncorrectable;

  logic [ActionRamWidth-1:0] action_addr_q1;
  logic action_update_q1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      action_read_q1 <= 1'b0;
    end else begin
      action_read_q1 <= pe_mem_action_read;
    end
  end

  always_ff @(posedge clk) begin
    if (pe_mem_action_read) begin
      action_addr_q1   <= ActionRamWidth'(pe_mem_action_addr);
      action_update_q1 <= level_mem_action_access.update;
    end
  end

  arl_secded_dec #(
      .DataWidth(ActionWidth)
  ) u_action_dec (
      .code         (action_rdata),
      .data         (action_decode_data),
      .corrected    (action_decode_corrected),
      .uncorrectable(action_decode_uncorrectable)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_action <= '0;
    end else begin
      next_action.valid <= action_read_q1;
      next_action.error <= action_read_q1 && action_decode_uncorrectable;
      if (action_read_q1) begin
        next_action.action <= action_decode_data;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // ECC events
  // ---------------------------------------------------------------------------------------------

  function automatic ecc_source_e read_source(logic update);
    return update ? EccSourceUpdate : EccSourceLookup;
  endfunction

  ecc_event_t node_event;
  ecc_event_t length_event;
  ecc_event_t pointer_event;
  ecc_event_t action_event;

  assign node_event = ecc_event_of(
      node_decode_valid && node_decode_corrected,
      node_decode_valid && node_decode_uncorrectable,
      read_source(node_decode_update),
      {LevelUnit, MemNode},
      TableWriteAddrWidth'(node_decode_addr)
  );
  assign length_event = ecc_event_of(
      child_decode_valid && length_decode_corrected,
      child_decode_valid && length_decode_uncorrectable,
      read_source(child_decode_update),
      {LevelUnit, MemLength},
      TableWriteAddrWidth'(child_decode_addr)
  );
  assign pointer_event = ecc_event_of(
      child_decode_valid && pointer_decode_corrected,
      child_decode_valid && pointer_decode_uncorrectable,
      read_source(child_decode_update),
      {LevelUnit, MemPointer},
      TableWriteAddrWidth'(child_decode_addr)
  );
  assign action_event = ecc_event_of(
      action_read_q1 && action_decode_corrected,
      action_read_q1 && action_decode_uncorrectable,
      read_source(action_update_q1),
      {LevelUnit, MemAction},
      TableWriteAddrWidth'(action_addr_q1)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecc_event <= '0;
    end else begin
      ecc_event <= ecc_event_merge(
          ecc_event_merge(node_event, length_event),
          ecc_event_merge(pointer_event, action_event)
      );
    end
  end

  assign scrub_event = ecc_event_merge(
      ecc_event_merge(table_scrub_event[NodeTable], table_scrub_event[LengthTable]),
      ecc_event_merge(table_scrub_event[PointerTable], table_scrub_event[ActionTable])
  );

endmodule
