// Spare write queues
//
// Table writes for the spare pool wait in their queues until the table-write slot passes spare
// level 1, where the owner table is written and each node or action write is routed to the level
// that owns its page. Writes for levels 2 and 3 wait in a queue per level for the same slot, and
// the update token's entries A and B wait per level for write slots A and B. Every waiting write
// has its page decoded, and a head write its owner looked up, before its slot arrives, so the slot
// only picks among decoded writes.
module arl_spare_write_queue
  import arl_pkg::*;
  import arl_spare_pkg::*;
  import arl_walk_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input table_write_t cp_table_write,
    input spare_node_req_t [SpareLevels-1:0] level_mem_node_req,
    input spare_action_req_t [SpareLevels-1:0] level_mem_action_req,
    input spare_pending_load_t [SpareLevels-1:0] level_mem_pending,
    input spare_owner_t [SparePages-1:0] owner_q,
    input owner_write_t alloc_mem_owner_write,
    output logic owner_apply,
    output logic [SparePageWidth-1:0] owner_write_page,
    output spare_owner_t owner_write_value,
    output logic [SpareLevels-1:0] node_write_valid,
    output spare_node_write_t [SpareLevels-1:0] node_write,
    output logic [SpareLevels-1:0][SparePages-1:0] node_write_pages,
    output spare_action_write_t [SpareLevels-1:0] action_write,
    output logic [SpareLevels-1:0][SparePages-1:0] action_write_pages,
    output logic [SpareWriteSources-1:0] node_source_valid,
    output logic [SpareWriteSources-1:0][SpareNodeWidth-1:0] node_source_addr,
    output logic [SpareWriteSources-1:0] action_source_valid,
    output logic [SpareWriteSources-1:0][SpareActionAddrWidth-1:0] action_source_addr
);

  localparam logic [7:0] NodeTableId = {UnitSpare, MemSpareNode};
  localparam logic [7:0] ActionTableId = {UnitSpare, MemSpareAction};
  localparam logic [7:0] OwnerTableId = {UnitSpare, MemSpareOwner};
  localparam int unsigned LevelIndexWidth = 2;
  localparam int unsigned NodeWriteWidth = $bits(spare_node_write_t);
  localparam int unsigned ActionWriteWidth = $bits(spare_action_write_t);

  // One-hot page decode
  function automatic logic [SparePages-1:0] page_select(input logic [SparePageWidth-1:0] page);
    return SparePages'(1) << page;
  endfunction

  // Table-write queues. The command processor rejects addresses beyond a table's depth, so the
  // upper address bits of a queued write are not looked at here.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [TableWriteAddrWidth-1:0] node_head_addr;
  logic [TableWriteAddrWidth-1:0] action_head_addr;
  logic [TableWriteAddrWidth-1:0] owner_head_addr;
  logic [TableWriteAddrWidth-1:0] node_next_addr;
  logic [TableWriteAddrWidth-1:0] action_next_addr;
  logic [TableWriteAddrWidth-1:0] owner_next_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic node_head_valid;
  logic [TableWriteSeqWidth-1:0] node_head_seq;
  logic [SpareNodeWordWidth-1:0] node_head_data;
  logic node_next_valid;
  logic [TableWriteSeqWidth-1:0] node_next_seq;
  logic node_take;

  logic action_head_valid;
  logic [TableWriteSeqWidth-1:0] action_head_seq;
  logic [ActionWidth-1:0] action_head_data;
  logic action_next_valid;
  logic [TableWriteSeqWidth-1:0] action_next_seq;
  logic action_take;

  logic owner_head_valid;
  logic [TableWriteSeqWidth-1:0] owner_head_seq;
  logic [SpareOwnerWidth-1:0] owner_head_data;
  logic owner_next_valid;
  logic [TableWriteSeqWidth-1:0] owner_next_seq;
  logic [SpareOwnerWidth-1:0] owner_next_data;

  // The node and action queues' next data is not needed ahead of the slot
  /* verilator lint_off PINCONNECTEMPTY */
  arl_spare_tw_queue #(
      .Width  (SpareNodeWordWidth),
      .TableId(NodeTableId)
  ) u_node_queue (
      .clk           (clk),
      .rst_n         (rst_n),
      .cp_table_write(cp_table_write),
      .head_valid    (node_head_valid),
      .head_seq      (node_head_seq),
      .head_addr     (node_head_addr),
      .head_data     (node_head_data),
      .next_valid    (node_next_valid),
      .next_seq      (node_next_seq),
      .next_addr     (node_next_addr),
      .next_data     (),
      .pop           (node_take)
  );

  arl_spare_tw_queue #(
      .Width  (ActionWidth),
      .TableId(ActionTableId)
  ) u_action_queue (
      .clk           (clk),
      .rst_n         (rst_n),
      .cp_table_write(cp_table_write),
      .head_valid    (action_head_valid),
      .head_seq      (action_head_seq),
      .head_addr     (action_head_addr),
      .head_data     (action_head_data),
      .next_valid    (action_next_valid),
      .next_seq      (action_next_seq),
      .next_addr     (action_next_addr),
      .next_data     (),
      .pop           (action_take)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  arl_spare_tw_queue #(
      .Width  (SpareOwnerWidth),
      .TableId(OwnerTableId)
  ) u_owner_queue (
      .clk           (clk),
      .rst_n         (rst_n),
      .cp_table_write(cp_table_write),
      .head_valid    (owner_head_valid),
      .head_seq      (owner_head_seq),
      .head_addr     (owner_head_addr),
      .head_data     (owner_head_data),
      .next_valid    (owner_next_valid),
      .next_seq      (owner_next_seq),
      .next_addr     (owner_next_addr),
      .next_data     (owner_next_data),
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

  // The target of the next head is looked up a cycle ahead, in the owner table as it will be
  // after this cycle's writes (the allocator's wins, as in the table). The owner write that the
  // same slot will apply is the next owner head when its seq matches, because no other owner
  // write can carry that seq.
  spare_owner_t [SparePages-1:0] owner_next;
  logic [SparePageWidth-1:0] owner_next_page;
  logic [SparePageWidth-1:0] node_next_page;
  logic [SparePageWidth-1:0] action_next_page;
  logic node_next_bypass;
  logic action_next_bypass;
  logic [LevelIndexWidth-1:0] node_target_q;
  logic [LevelIndexWidth-1:0] action_target_q;
  logic [SparePages-1:0] node_head_pages_q;

  always_comb begin
    owner_next = owner_q;
    if (owner_apply) begin
      owner_next[owner_write_page] = owner_write_value;
    end
    if (alloc_mem_owner_write.valid) begin
      owner_next[alloc_mem_owner_write.page] = alloc_mem_owner_write.owner;
    end
  end

  assign owner_next_page = owner_next_addr[SparePageWidth-1:0];
  assign node_next_page = node_next_addr[SpareNodeWidth-1-:SparePageWidth];
  assign action_next_page = action_next_addr[SpareActionAddrWidth-1-:SparePageWidth];
  assign node_next_bypass = owner_next_valid && (owner_next_seq == node_next_seq);
  assign action_next_bypass = owner_next_valid && (owner_next_seq == action_next_seq);

  always_ff @(posedge clk) begin
    if (node_next_valid) begin
      node_target_q <= write_level(
          node_next_page,
          owner_next,
          node_next_bypass,
          owner_next_page,
          spare_owner_t'(owner_next_data)
      );
      node_head_pages_q <= page_select(node_next_page);
    end
    if (action_next_valid) begin
      action_target_q <= write_level(
          action_next_page,
          owner_next,
          action_next_bypass,
          owner_next_page,
          spare_owner_t'(owner_next_data)
      );
    end
  end

  logic [SpareNodeCodeWidth-1:0] node_head_code;
  logic [SpareActionCodeWidth-1:0] action_head_code;
  spare_node_write_t node_head_write;
  spare_action_write_t action_head_write;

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

  // Write sources of each level: entry A, entry B and the table write
  localparam int unsigned SourceA = 0;
  localparam int unsigned SourceB = 1;
  localparam int unsigned SourceTable = 2;
  localparam int unsigned LevelSources = 3;

  logic [SpareLevels-1:0][LevelSources-1:0] node_fire;
  spare_node_write_t [SpareLevels-1:0][LevelSources-1:0] node_candidate;
  logic [SpareLevels-1:0][LevelSources-1:0][SparePages-1:0] node_candidate_pages;
  logic [SpareLevels-1:0][LevelSources-1:0] action_fire;
  spare_action_write_t [SpareLevels-1:0][LevelSources-1:0] action_candidate;
  logic [SpareLevels-1:0][LevelSources-1:0][SparePages-1:0] action_candidate_pages;

  // A write slot and a table-write slot never sit at one level in the same cycle, and write slots
  // A and B never together, so at most one source of a level fires. The word is picked by the
  // slot kind alone, ahead of the checks that make a source fire, because a page takes it only
  // where a firing source's page bit is set.
  for (genvar level = 0; level < SpareLevels; level++) begin : gen_write_select
    always_comb begin
      node_write[level] = node_candidate[level][SourceTable];
      if (level_mem_node_req[level].write_a) node_write[level] = node_candidate[level][SourceA];
      if (level_mem_node_req[level].write_b) node_write[level] = node_candidate[level][SourceB];
      action_write[level] = action_candidate[level][SourceTable];
      if (level_mem_action_req[level].write_a) begin
        action_write[level] = action_candidate[level][SourceA];
      end
      if (level_mem_action_req[level].write_b) begin
        action_write[level] = action_candidate[level][SourceB];
      end
    end

    always_comb begin
      node_write_pages[level]   = '0;
      action_write_pages[level] = '0;
      for (int source = 0; source < LevelSources; source++) begin
        node_write_pages[level] |= node_candidate_pages[level][source]
            & {SparePages{node_fire[level][source]}};
        action_write_pages[level] |= action_candidate_pages[level][source]
            & {SparePages{action_fire[level][source]}};
      end
    end

    assign node_write_valid[level] = |node_fire[level];

    for (genvar source = 0; source < LevelSources; source++) begin : gen_source
      assign node_source_valid[level*LevelSources+source] = node_fire[level][source];
      assign node_source_addr[level*LevelSources+source] = node_candidate[level][source].node;
      assign action_source_valid[level*LevelSources+source] = action_fire[level][source];
      assign action_source_addr[level*LevelSources+source] = action_candidate[level][source].addr;
    end
  end

  // Node table writes of level 1 go straight to the pages, and every other table write waits in
  // its level's queue for the slot
  assign node_fire[0][SourceTable] = node_take && (node_target_q == '0);
  assign node_candidate[0][SourceTable] = node_head_write;
  assign node_candidate_pages[0][SourceTable] = node_head_pages_q;

  // A level's queue keeps its oldest write in a head register with the page decoded, and the rest
  // in a FIFO behind it, so the slot's seq compare and page enables start from flops. A write
  // pushed into an empty queue is at the head in the next cycle, as in a show-ahead FIFO.
  localparam int unsigned BehindDepth = TableWriteBufferDepth - 1;

  // Head and FIFO state of every queue, for the checker. Level 1 has no node queue.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SpareLevels-1:0] node_queue_head_valid;
  logic [SpareLevels-1:0] node_queue_fifo_empty;
  logic [SpareLevels-1:0] action_queue_head_valid;
  logic [SpareLevels-1:0] action_queue_fifo_empty;
  /* verilator lint_on UNUSEDSIGNAL */

  assign node_queue_head_valid[0] = 1'b0;
  assign node_queue_fifo_empty[0] = 1'b1;

  for (genvar level = 1; level < SpareLevels; level++) begin : gen_node_pending
    logic push;
    logic head_valid_q;
    spare_node_write_t head_q;
    logic [SparePages-1:0] head_pages_q;
    logic head_leaving;
    logic head_from_fifo;
    logic head_from_push;
    logic fifo_push;
    logic fifo_empty;
    spare_node_write_t fifo_head;
    spare_node_write_t next_head;
    // The table-write budget keeps this FIFO from filling, and its checker flags an overflow
    /* verilator lint_off UNUSEDSIGNAL */
    logic fifo_full;
    logic [$clog2(BehindDepth+1)-1:0] fifo_count;
    /* verilator lint_on UNUSEDSIGNAL */

    assign push = node_take && (node_target_q == LevelIndexWidth'(level));
    assign node_fire[level][SourceTable] = level_mem_node_req[level].table_write && head_valid_q
        && (head_q.seq == level_mem_node_req[level].seq);
    assign node_candidate[level][SourceTable] = head_q;
    assign node_candidate_pages[level][SourceTable] = head_pages_q;

    assign node_queue_head_valid[level] = head_valid_q;
    assign node_queue_fifo_empty[level] = fifo_empty;
    assign head_leaving = !head_valid_q || node_fire[level][SourceTable];
    assign head_from_fifo = head_leaving && !fifo_empty;
    assign head_from_push = head_leaving && fifo_empty && push;
    assign fifo_push = push && !head_from_push;
    assign next_head = head_from_fifo ? fifo_head : node_head_write;

    arl_fifo #(
        .Width(NodeWriteWidth),
        .Depth(BehindDepth)
    ) u_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .push     (fifo_push),
        .push_data(node_head_write),
        .full     (fifo_full),
        .pop      (head_from_fifo),
        .pop_data (fifo_head),
        .empty    (fifo_empty),
        .count    (fifo_count)
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_valid_q <= 1'b0;
      end else begin
        head_valid_q <= !head_leaving || head_from_fifo || head_from_push;
      end
    end

    always_ff @(posedge clk) begin
      if (head_from_fifo || head_from_push) begin
        head_q <= next_head;
        head_pages_q <= page_select(next_head.node[SpareNodeWidth-1-:SparePageWidth]);
      end
    end
  end

  for (genvar level = 0; level < SpareLevels; level++) begin : gen_action_pending
    logic push;
    logic head_valid_q;
    spare_action_write_t head_q;
    logic [SparePages-1:0] head_pages_q;
    logic head_leaving;
    logic head_from_fifo;
    logic head_from_push;
    logic fifo_push;
    logic fifo_empty;
    spare_action_write_t fifo_head;
    spare_action_write_t next_head;
    // The table-write budget keeps this FIFO from filling, and its checker flags an overflow
    /* verilator lint_off UNUSEDSIGNAL */
    logic fifo_full;
    logic [$clog2(BehindDepth+1)-1:0] fifo_count;
    /* verilator lint_on UNUSEDSIGNAL */

    assign push = action_take && (action_target_q == LevelIndexWidth'(level));
    assign action_fire[level][SourceTable] = level_mem_action_req[level].table_write
        && head_valid_q && (head_q.seq == level_mem_action_req[level].seq);
    assign action_candidate[level][SourceTable] = head_q;
    assign action_candidate_pages[level][SourceTable] = head_pages_q;

    assign action_queue_head_valid[level] = head_valid_q;
    assign action_queue_fifo_empty[level] = fifo_empty;
    assign head_leaving = !head_valid_q || action_fire[level][SourceTable];
    assign head_from_fifo = head_leaving && !fifo_empty;
    assign head_from_push = head_leaving && fifo_empty && push;
    assign fifo_push = push && !head_from_push;
    assign next_head = head_from_fifo ? fifo_head : action_head_write;

    arl_fifo #(
        .Width(ActionWriteWidth),
        .Depth(BehindDepth)
    ) u_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .push     (fifo_push),
        .push_data(action_head_write),
        .full     (fifo_full),
        .pop      (head_from_fifo),
        .pop_data (fifo_head),
        .empty    (fifo_empty),
        .count    (fifo_count)
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_valid_q <= 1'b0;
      end else begin
        head_valid_q <= !head_leaving || head_from_fifo || head_from_push;
      end
    end

    always_ff @(posedge clk) begin
      if (head_from_fifo || head_from_push) begin
        head_q <= next_head;
        head_pages_q <= page_select(next_head.addr[SpareActionAddrWidth-1-:SparePageWidth]);
      end
    end
  end

  // Pending writes of the update token, entry A and entry B per level. Write slot A applies entry
  // A as it passes the level's node and action access points, and write slot B entry B. Each entry
  // keeps its pages decoded from the load on.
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
    logic [SparePages-1:0] node_a_pages_q;
    logic [SparePages-1:0] node_b_pages_q;
    logic [SparePages-1:0] action_a_pages_q;
    logic [SparePages-1:0] action_b_pages_q;
    logic [SpareNodeCodeWidth-1:0] node_a_code;
    logic [SpareNodeCodeWidth-1:0] node_b_code;
    logic [SpareActionCodeWidth-1:0] action_a_code;
    logic [SpareActionCodeWidth-1:0] action_b_code;

    assign node_fire[level][SourceA]   = level_mem_node_req[level].write_a && node_a_valid_q;
    assign node_fire[level][SourceB]   = level_mem_node_req[level].write_b && node_b_valid_q;
    assign action_fire[level][SourceA] = level_mem_action_req[level].write_a && action_a_valid_q;
    assign action_fire[level][SourceB] = level_mem_action_req[level].write_b && action_b_valid_q;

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
          if (node_fire[level][SourceA]) node_a_valid_q <= 1'b0;
          if (action_fire[level][SourceA]) action_a_valid_q <= 1'b0;
        end
        if (level_mem_pending[level].load_b) begin
          node_b_valid_q   <= level_mem_pending[level].entry_b.node_valid;
          action_b_valid_q <= level_mem_pending[level].entry_b.action_valid;
        end else begin
          if (node_fire[level][SourceB]) node_b_valid_q <= 1'b0;
          if (action_fire[level][SourceB]) action_b_valid_q <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (level_mem_pending[level].load_a) begin
        entry_a_q <= level_mem_pending[level].entry_a;
        node_a_pages_q <= page_select(
            level_mem_pending[level].entry_a.node[SpareNodeWidth-1-:SparePageWidth]
        );
        action_a_pages_q <= page_select(
            level_mem_pending[level].entry_a.action_addr[SpareActionAddrWidth-1-:SparePageWidth]
        );
      end
      if (level_mem_pending[level].load_b) begin
        entry_b_q <= level_mem_pending[level].entry_b;
        node_b_pages_q <= page_select(
            level_mem_pending[level].entry_b.node[SpareNodeWidth-1-:SparePageWidth]
        );
        action_b_pages_q <= page_select(
            level_mem_pending[level].entry_b.action_addr[SpareActionAddrWidth-1-:SparePageWidth]
        );
      end
    end

    // Both entries are encoded, so the slot only picks a code
    arl_secded_enc #(
        .DataWidth(SpareNodeWordWidth)
    ) u_node_a_enc (
        .data(entry_a_q.data),
        .code(node_a_code)
    );

    arl_secded_enc #(
        .DataWidth(SpareNodeWordWidth)
    ) u_node_b_enc (
        .data(entry_b_q.data),
        .code(node_b_code)
    );

    arl_secded_enc #(
        .DataWidth(ActionWidth)
    ) u_action_a_enc (
        .data(entry_a_q.action),
        .code(action_a_code)
    );

    arl_secded_enc #(
        .DataWidth(ActionWidth)
    ) u_action_b_enc (
        .data(entry_b_q.action),
        .code(action_b_code)
    );

    assign node_candidate[level][SourceA] = '{seq: '0, node: entry_a_q.node, code: node_a_code};
    assign node_candidate[level][SourceB] = '{seq: '0, node: entry_b_q.node, code: node_b_code};
    assign node_candidate_pages[level][SourceA] = node_a_pages_q;
    assign node_candidate_pages[level][SourceB] = node_b_pages_q;
    assign action_candidate[level][SourceA] = '{
            seq: '0,
            addr: entry_a_q.action_addr,
            code: action_a_code
        };
    assign action_candidate[level][SourceB] = '{
            seq: '0,
            addr: entry_b_q.action_addr,
            code: action_b_code
        };
    assign action_candidate_pages[level][SourceA] = action_a_pages_q;
    assign action_candidate_pages[level][SourceB] = action_b_pages_q;
  end

endmodule
