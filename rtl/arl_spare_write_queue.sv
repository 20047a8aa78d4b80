// Spare write queues
//
// Table writes for the spare pool wait in their buffers until the table-write slot passes spare
// level 1, where the owner table is written and each node or action write is routed to the level
// that owns its page. Writes for levels 2 and 3 wait in a queue per level for the same slot, and
// the update token's entries A and B wait per level for write slots A and B.
module arl_spare_write_queue
  import arl_pkg::*;
  import arl_spare_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  table_write_t                             cp_table_write,
    input  spare_node_req_t     [   SpareLevels-1:0] level_mem_node_req,
    input  spare_action_req_t   [   SpareLevels-1:0] level_mem_action_req,
    input  spare_pending_load_t [   SpareLevels-1:0] level_mem_pending,
    input  spare_owner_t        [    SparePages-1:0] owner_q,
    output logic                                     owner_apply,
    output logic                [SparePageWidth-1:0] owner_write_page,
    output spare_owner_t                             owner_write_value,
    output logic                [   SpareLevels-1:0] node_write_valid,
    output spare_node_write_t   [   SpareLevels-1:0] node_write,
    output logic                [   SpareLevels-1:0] action_write_valid,
    output spare_action_write_t [   SpareLevels-1:0] action_write
);

  localparam logic [7:0] NodeTableId = {UnitSpare, MemSpareNode};
  localparam logic [7:0] ActionTableId = {UnitSpare, MemSpareAction};
  localparam logic [7:0] OwnerTableId = {UnitSpare, MemSpareOwner};
  localparam int unsigned LevelIndexWidth = 2;
  localparam int unsigned NodeWriteWidth = $bits(spare_node_write_t);
  localparam int unsigned ActionWriteWidth = $bits(spare_action_write_t);

  // Table-write buffers. The command processor rejects addresses beyond a table's depth, so the
  // upper address bits of a buffered write are not looked at here.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [TableWriteAddrWidth-1:0] node_head_addr;
  logic [TableWriteAddrWidth-1:0] action_head_addr;
  logic [TableWriteAddrWidth-1:0] owner_head_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic node_head_valid;
  logic [TableWriteSeqWidth-1:0] node_head_seq;
  logic [SpareNodeWordWidth-1:0] node_head_data;
  logic node_take;

  logic action_head_valid;
  logic [TableWriteSeqWidth-1:0] action_head_seq;
  logic [ActionWidth-1:0] action_head_data;
  logic action_take;

  logic owner_head_valid;
  logic [TableWriteSeqWidth-1:0] owner_head_seq;
  logic [SpareOwnerWidth-1:0] owner_head_data;

  arl_tw_buffer #(
      .Width  (SpareNodeWordWidth),
      .TableId(NodeTableId)
  ) u_node_buffer (
      .clk           (clk),
      .rst_n         (rst_n),
      .cp_table_write(cp_table_write),
      .head_valid    (node_head_valid),
      .head_seq      (node_head_seq),
      .head_addr     (node_head_addr),
      .head_data     (node_head_data),
      .pop           (node_take)
  );

  arl_tw_buffer #(
      .Width  (ActionWidth),
      .TableId(ActionTableId)
  ) u_action_buffer (
      .clk           (clk),
      .rst_n         (rst_n),
      .cp_table_write(cp_table_write),
      .head_valid    (action_head_valid),
      .head_seq      (action_head_seq),
      .head_addr     (action_head_addr),
      .head_data     (action_head_data),
      .pop           (action_take)
  );

  arl_tw_buffer #(
      .Width  (SpareOwnerWidth),
      .TableId(OwnerTableId)
  ) u_owner_buffer (
      .clk           (clk),
      .rst_n         (rst_n),
      .cp_table_write(cp_table_write),
      .head_valid    (owner_head_valid),
      .head_seq      (owner_head_seq),
      .head_addr     (owner_head_addr),
      .head_data     (owner_head_data),
      .pop           (owner_apply)
  );

  // Buffered writes leave at spare level 1's node access point
  logic first_table_write_s0;
  logic [TableWriteSeqWidth-1:0] first_seq_s0;

  assign first_table_write_s0 = level_mem_node_req[0].table_write;
  assign first_seq_s0 = level_mem_node_req[0].seq;
  assign owner_apply = first_table_write_s0 && owner_head_valid && (owner_head_seq == first_seq_s0);
  assign node_take = first_table_write_s0 && node_head_valid && (node_head_seq == first_seq_s0);
  assign action_take = first_table_write_s0 && action_head_valid
      && (action_head_seq == first_seq_s0);

  assign owner_write_page = owner_head_addr[SparePageWidth-1:0];
  assign owner_write_value = spare_owner_t'(owner_head_data);

  // A node or action write lands at the access point of the level that owns its page, whose own
  // read port is free in that cycle because the table-write slot holds it. The owner is taken
  // after this slot's owner write, and a page without an owner is written at once by level 1.
  function automatic logic [LevelIndexWidth-1:0] write_level(
      input logic [SparePageWidth-1:0] page, input spare_owner_t [SparePages-1:0] owner_table,
      input logic owner_write, input logic [SparePageWidth-1:0] owner_page,
      input spare_owner_t owner_value);
    spare_owner_t owner;
    owner = (owner_write && (owner_page == page)) ? owner_value : owner_table[page];
    if (owner.valid && (owner.level != '0)) begin
      return owner.level - LevelIndexWidth'(1);
    end
    return '0;
  endfunction

  logic [LevelIndexWidth-1:0] node_target;
  logic [LevelIndexWidth-1:0] action_target;
  logic [SpareNodeCodeWidth-1:0] node_head_code;
  logic [SpareActionCodeWidth-1:0] action_head_code;
  spare_node_write_t node_head_write;
  spare_action_write_t action_head_write;

  assign node_target = write_level(
      node_head_addr[SpareNodeWidth-1-:SparePageWidth],
      owner_q,
      owner_apply,
      owner_write_page,
      owner_write_value
  );
  assign action_target = write_level(
      action_head_addr[SpareActionAddrWidth-1-:SparePageWidth],
      owner_q,
      owner_apply,
      owner_write_page,
      owner_write_value
  );

  arl_secded_enc #(
      .DataWidth(SpareNodeWordWidth)
  ) u_node_enc (
      .data(node_head_data),
      .code(node_head_code)
  );

  arl_secded_enc #(
      .DataWidth(ActionWidth)
  ) u_action_enc (
      .data(action_head_data),
      .code(action_head_code)
  );

  assign node_head_write.seq = node_head_seq;
  assign node_head_write.node = node_head_addr[SpareNodeWidth-1:0];
  assign node_head_write.code = node_head_code;
  assign action_head_write.seq = action_head_seq;
  assign action_head_write.addr = action_head_addr[SpareActionAddrWidth-1:0];
  assign action_head_write.code = action_head_code;

  // Writes waiting for their level's access point
  logic [SpareLevels-1:0] node_table_valid;
  spare_node_write_t [SpareLevels-1:0] node_table_write;
  logic [SpareLevels-1:0] action_table_valid;
  spare_action_write_t [SpareLevels-1:0] action_table_write;
  logic [SpareLevels-1:0] node_walk_valid;
  spare_node_write_t [SpareLevels-1:0] node_walk_write;
  logic [SpareLevels-1:0] action_walk_valid;
  spare_action_write_t [SpareLevels-1:0] action_walk_write;

  // A write slot and a table-write slot never sit at one level in the same cycle
  for (genvar level = 0; level < SpareLevels; level++) begin : gen_write_select
    assign node_write_valid[level] = node_table_valid[level] || node_walk_valid[level];
    assign node_write[level] = node_walk_valid[level] ? node_walk_write[level]
        : node_table_write[level];
    assign action_write_valid[level] = action_table_valid[level] || action_walk_valid[level];
    assign action_write[level] = action_walk_valid[level] ? action_walk_write[level]
        : action_table_write[level];
  end

  assign node_table_valid[0] = node_take && (node_target == '0);
  assign node_table_write[0] = node_head_write;

  for (genvar level = 1; level < SpareLevels; level++) begin : gen_node_pending
    logic push;
    logic empty;
    // The table-write budget keeps this FIFO from filling, and its checker flags an overflow
    /* verilator lint_off UNUSEDSIGNAL */
    logic full;
    logic [$clog2(TableWriteBufferDepth+1)-1:0] count;
    /* verilator lint_on UNUSEDSIGNAL */
    spare_node_write_t head;

    assign push = node_take && (node_target == LevelIndexWidth'(level));
    assign node_table_valid[level] = level_mem_node_req[level].table_write && !empty
        && (head.seq == level_mem_node_req[level].seq);
    assign node_table_write[level] = head;

    arl_fifo #(
        .Width(NodeWriteWidth),
        .Depth(TableWriteBufferDepth)
    ) u_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .push     (push),
        .push_data(node_head_write),
        .full     (full),
        .pop      (node_table_valid[level]),
        .pop_data (head),
        .empty    (empty),
        .count    (count)
    );
  end

  for (genvar level = 0; level < SpareLevels; level++) begin : gen_action_pending
    logic push;
    logic empty;
    // The table-write budget keeps this FIFO from filling, and its checker flags an overflow
    /* verilator lint_off UNUSEDSIGNAL */
    logic full;
    logic [$clog2(TableWriteBufferDepth+1)-1:0] count;
    /* verilator lint_on UNUSEDSIGNAL */
    spare_action_write_t head;

    assign push = action_take && (action_target == LevelIndexWidth'(level));
    assign action_table_valid[level] = level_mem_action_req[level].table_write && !empty
        && (head.seq == level_mem_action_req[level].seq);
    assign action_table_write[level] = head;

    arl_fifo #(
        .Width(ActionWriteWidth),
        .Depth(TableWriteBufferDepth)
    ) u_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .push     (push),
        .push_data(action_head_write),
        .full     (full),
        .pop      (action_table_valid[level]),
        .pop_data (head),
        .empty    (empty),
        .count    (count)
    );
  end

  // Pending writes of the update token, entry A and entry B per level. Write slot A applies entry
  // A as it passes the level's node and action access points, and write slot B entry B.
  for (genvar level = 0; level < SpareLevels; level++) begin : gen_walk_pending
    logic node_a_valid_q;
    logic node_b_valid_q;
    logic action_a_valid_q;
    logic action_b_valid_q;
    // The entry valid bits are kept in their own reset flops above
    /* verilator lint_off UNUSEDSIGNAL */
    spare_pending_t entry_a_q;
    spare_pending_t entry_b_q;
    /* verilator lint_on UNUSEDSIGNAL */
    logic node_apply_a;
    logic node_apply_b;
    logic action_apply_a;
    logic action_apply_b;
    logic [SpareNodeWordWidth-1:0] node_data;
    logic [SpareNodeCodeWidth-1:0] node_code;
    logic [SpareActionCodeWidth-1:0] action_code;

    assign node_apply_a   = level_mem_node_req[level].write_a && node_a_valid_q;
    assign node_apply_b   = level_mem_node_req[level].write_b && node_b_valid_q;
    assign action_apply_a = level_mem_action_req[level].write_a && action_a_valid_q;
    assign action_apply_b = level_mem_action_req[level].write_b && action_b_valid_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        node_a_valid_q   <= 1'b0;
        node_b_valid_q   <= 1'b0;
        action_a_valid_q <= 1'b0;
        action_b_valid_q <= 1'b0;
      end else if (level_mem_pending[level].clear) begin
        node_a_valid_q   <= 1'b0;
        node_b_valid_q   <= 1'b0;
        action_a_valid_q <= 1'b0;
        action_b_valid_q <= 1'b0;
      end else begin
        if (level_mem_pending[level].load_a) begin
          node_a_valid_q   <= level_mem_pending[level].entry_a.node_valid;
          action_a_valid_q <= level_mem_pending[level].entry_a.action_valid;
        end else begin
          if (node_apply_a) node_a_valid_q <= 1'b0;
          if (action_apply_a) action_a_valid_q <= 1'b0;
        end
        if (level_mem_pending[level].load_b) begin
          node_b_valid_q   <= level_mem_pending[level].entry_b.node_valid;
          action_b_valid_q <= level_mem_pending[level].entry_b.action_valid;
        end else begin
          if (node_apply_b) node_b_valid_q <= 1'b0;
          if (action_apply_b) action_b_valid_q <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (level_mem_pending[level].load_a) entry_a_q <= level_mem_pending[level].entry_a;
      if (level_mem_pending[level].load_b) entry_b_q <= level_mem_pending[level].entry_b;
    end

    assign node_data = node_apply_b ? entry_b_q.data : entry_a_q.data;

    arl_secded_enc #(
        .DataWidth(SpareNodeWordWidth)
    ) u_node_enc (
        .data(node_data),
        .code(node_code)
    );

    arl_secded_enc #(
        .DataWidth(ActionWidth)
    ) u_action_enc (
        .data(action_apply_b ? entry_b_q.action : entry_a_q.action),
        .code(action_code)
    );

    assign node_walk_valid[level] = node_apply_a || node_apply_b;
    assign node_walk_write[level] = '{
            seq: '0,
            node: node_apply_b ? entry_b_q.node : entry_a_q.node,
            code: node_code
        };
    assign action_walk_valid[level] = action_apply_a || action_apply_b;
    assign action_walk_write[level] = '{
            seq: '0,
            addr: action_apply_b ? entry_b_q.action_addr : entry_a_q.action_addr,
            code: action_code
        };
  end

endmodule
