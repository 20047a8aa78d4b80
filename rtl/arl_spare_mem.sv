// Spare node pool
//
// The pool is 64 pages of 1K nodes, each page with its own node RAM and action RAM, and a page
// owner table that says which spare level may read a page. Each page takes its read address from
// its owner level, so the three levels read in the same cycle without meeting on a RAM. A node read
// is registered through the page return mux and then ECC-corrected, which gives the level its node
// three cycles after the request. An action read returns corrected in the next cycle.
module arl_spare_mem
  import arl_pkg::*;
  import arl_spare_pkg::*;
  import arl_walk_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  spare_node_req_t    [SpareLevels-1:0] level_mem_node_req,
    output spare_node_resp_t   [SpareLevels-1:0] mem_level_node_resp,
    input  spare_action_req_t  [SpareLevels-1:0] level_mem_action_req,
    output spare_action_resp_t [SpareLevels-1:0] mem_level_action_resp,
    input  table_write_t                         cp_table_write,
    input  spare_pending_load_t [SpareLevels-1:0] level_mem_pending,
    input  owner_write_t                         alloc_mem_owner_write,
    input  access_slot_t       [SpareLevels-1:0] level_mem_node_access,
    input  access_slot_t       [SpareLevels-1:0] level_mem_action_access,
    output logic                                 init_done,
    output ecc_event_t                           ecc_event,
    output ecc_event_t                           scrub_event
);

  localparam logic [7:0] NodeTableId = {UnitSpare, MemSpareNode};
  localparam logic [7:0] ActionTableId = {UnitSpare, MemSpareAction};
  localparam logic [7:0] OwnerTableId = {UnitSpare, MemSpareOwner};
  localparam int unsigned LevelIndexWidth = 2;
  localparam int unsigned NodeRamTileDepth = 256;

  typedef struct packed {
    logic [TableWriteSeqWidth-1:0] seq;
    logic [SpareNodeWidth-1:0] node;
    logic [SpareNodeCodeWidth-1:0] code;
  } node_write_t;

  typedef struct packed {
    logic [TableWriteSeqWidth-1:0]   seq;
    logic [SpareActionAddrWidth-1:0] addr;
    logic [SpareActionCodeWidth-1:0] code;
  } action_write_t;

  localparam int unsigned NodeWriteWidth = $bits(node_write_t);
  localparam int unsigned ActionWriteWidth = $bits(action_write_t);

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
  logic owner_apply;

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

  // Page owner table
  spare_owner_t [SparePages-1:0] owner_q;
  logic [SparePageWidth-1:0] owner_write_page;

  assign owner_write_page = owner_head_addr[SparePageWidth-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner_q <= '0;
    end else if (owner_apply) begin
      owner_q[owner_write_page] <= spare_owner_t'(owner_head_data);
      if (alloc_mem_owner_write.valid) begin
        owner_q[alloc_mem_owner_write.page] <= alloc_mem_owner_write.owner;
      end
    end else if (alloc_mem_owner_write.valid) begin
      owner_q[alloc_mem_owner_write.page] <= alloc_mem_owner_write.owner;
    end
  end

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
  node_write_t node_head_write;
  action_write_t action_head_write;

  assign node_target = write_level(
      node_head_addr[SpareNodeWidth-1-:SparePageWidth],
      owner_q,
      owner_apply,
      owner_write_page,
      spare_owner_t'(owner_head_data)
  );
  assign action_target = write_level(
      action_head_addr[SpareActionAddrWidth-1-:SparePageWidth],
      owner_q,
      owner_apply,
      owner_write_page,
      spare_owner_t'(owner_head_data)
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
  logic [SpareLevels-1:0] node_write_valid;
  node_write_t [SpareLevels-1:0] node_write;
  logic [SpareLevels-1:0] action_write_valid;
  action_write_t [SpareLevels-1:0] action_write;
  logic [SpareLevels-1:0] node_table_valid;
  node_write_t [SpareLevels-1:0] node_table_write;
  logic [SpareLevels-1:0] action_table_valid;
  action_write_t [SpareLevels-1:0] action_table_write;
  logic [SpareLevels-1:0] node_walk_valid;
  node_write_t [SpareLevels-1:0] node_walk_write;
  logic [SpareLevels-1:0] action_walk_valid;
  action_write_t [SpareLevels-1:0] action_walk_write;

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
    node_write_t head;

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
    action_write_t head;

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

    assign node_apply_a = level_mem_node_req[level].write_a && node_a_valid_q;
    assign node_apply_b = level_mem_node_req[level].write_b && node_b_valid_q;
    assign action_apply_a = level_mem_action_req[level].write_a && action_a_valid_q;
    assign action_apply_b = level_mem_action_req[level].write_b && action_b_valid_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        node_a_valid_q <= 1'b0;
        node_b_valid_q <= 1'b0;
        action_a_valid_q <= 1'b0;
        action_b_valid_q <= 1'b0;
      end else if (level_mem_pending[level].clear) begin
        node_a_valid_q <= 1'b0;
        node_b_valid_q <= 1'b0;
        action_a_valid_q <= 1'b0;
        action_b_valid_q <= 1'b0;
      end else begin
        if (level_mem_pending[level].load_a) begin
          node_a_valid_q <= level_mem_pending[level].entry_a.node_valid;
          action_a_valid_q <= level_mem_pending[level].entry_a.action_valid;
        end else begin
          if (node_apply_a) node_a_valid_q <= 1'b0;
          if (action_apply_a) action_a_valid_q <= 1'b0;
        end
        if (level_mem_pending[level].load_b) begin
          node_b_valid_q <= level_mem_pending[level].entry_b.node_valid;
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

  // Init clear of every page at once
  logic init_started_q;
  logic clear_start;
  logic [SparePages-1:0] page_node_clear_done;
  logic [SparePages-1:0] page_action_clear_done;

  assign clear_start = !init_started_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_started_q <= 1'b0;
      init_done <= 1'b0;
    end else begin
      init_started_q <= 1'b1;
      init_done <= init_started_q && (&page_node_clear_done) && (&page_action_clear_done);
    end
  end

  // Scrub accesses, one port per level for the pages that the level owns
  logic [SpareLevels-1:0] scrub_node_read;
  logic [SpareLevels-1:0] scrub_node_write;
  logic [SpareLevels-1:0][SpareNodeWidth-1:0] scrub_node_addr;
  logic [SpareLevels-1:0][SpareNodeCodeWidth-1:0] scrub_node_wdata;
  logic [SpareLevels-1:0] scrub_action_read;
  logic [SpareLevels-1:0] scrub_action_write;
  logic [SpareLevels-1:0][SpareActionAddrWidth-1:0] scrub_action_addr;
  logic [SpareLevels-1:0][SpareActionCodeWidth-1:0] scrub_action_wdata;

  // Pages
  logic [SpareNodeCodeWidth-1:0] page_node_rdata[SparePages];
  logic [SpareActionCodeWidth-1:0] page_action_rdata[SparePages];
  logic [SparePages-1:0] page_node_read;
  logic [SparePages-1:0] page_node_write;
  logic [SparePages-1:0] page_action_read;
  logic [SparePages-1:0] page_action_write;

  // Rows and words that each level offers to the pages
  logic [SpareLevels-1:0][SpareRowWidth-1:0] level_node_read_row;
  logic [SpareLevels-1:0][SpareRowWidth-1:0] level_node_write_row;
  logic [SpareLevels-1:0][SpareNodeCodeWidth-1:0] level_node_write_code;
  logic [SpareLevels-1:0][SpareRowWidth-1:0] level_node_scrub_row;
  logic [SpareLevels-1:0][SpareActionRowWidth-1:0] level_action_read_row;
  logic [SpareLevels-1:0][SpareActionRowWidth-1:0] level_action_write_row;
  logic [SpareLevels-1:0][SpareActionCodeWidth-1:0] level_action_write_code;
  logic [SpareLevels-1:0][SpareActionRowWidth-1:0] level_action_scrub_row;

  for (genvar level = 0; level < SpareLevels; level++) begin : gen_level_rows
    assign level_node_read_row[level] = level_mem_node_req[level].node[SpareRowWidth-1:0];
    assign level_node_write_row[level] = node_write[level].node[SpareRowWidth-1:0];
    assign level_node_write_code[level] = node_write[level].code;
    assign level_node_scrub_row[level] = scrub_node_addr[level][SpareRowWidth-1:0];
    assign level_action_read_row[level] =
        level_mem_action_req[level].addr[SpareActionRowWidth-1:0];
    assign level_action_write_row[level] = action_write[level].addr[SpareActionRowWidth-1:0];
    assign level_action_write_code[level] = action_write[level].code;
    assign level_action_scrub_row[level] = scrub_action_addr[level][SpareActionRowWidth-1:0];
  end

  for (genvar page = 0; page < SparePages; page++) begin : gen_page
    logic owned;
    logic [LevelIndexWidth-1:0] reader;
    logic [LevelIndexWidth-1:0] node_writer;
    logic [LevelIndexWidth-1:0] action_writer;
    logic node_scrub;
    logic action_scrub;
    logic node_ram_req;
    logic node_ram_write;
    logic [SpareRowWidth-1:0] node_ram_row;
    logic [SpareNodeCodeWidth-1:0] node_ram_wdata;
    logic action_ram_req;
    logic action_ram_write;
    logic [SpareActionRowWidth-1:0] action_ram_row;
    logic [SpareActionCodeWidth-1:0] action_ram_wdata;

    assign owned = owner_q[page].valid && (owner_q[page].level != '0);
    assign reader = owned ? owner_q[page].level - LevelIndexWidth'(1) : '0;

    assign page_node_read[page] = owned && level_mem_node_req[reader].valid
        && (level_mem_node_req[reader].node[SpareNodeWidth-1-:SparePageWidth] == page);
    assign page_action_read[page] = owned && level_mem_action_req[reader].valid
        && (level_mem_action_req[reader].addr[SpareActionAddrWidth-1-:SparePageWidth] == page);

    // Write select, level 1 first
    always_comb begin
      page_node_write[page] = 1'b0;
      node_writer = '0;
      page_action_write[page] = 1'b0;
      action_writer = '0;
      for (int level = SpareLevels - 1; level >= 0; level--) begin
        if (node_write_valid[level]
            && (node_write[level].node[SpareNodeWidth-1-:SparePageWidth] == page)) begin
          page_node_write[page] = 1'b1;
          node_writer = LevelIndexWidth'(level);
        end
        if (action_write_valid[level]
            && (action_write[level].addr[SpareActionAddrWidth-1-:SparePageWidth] == page)) begin
          page_action_write[page] = 1'b1;
          action_writer = LevelIndexWidth'(level);
        end
      end
    end

    // Scrub access of the reader's port, which never meets a read or write of the page
    assign node_scrub = (scrub_node_read[reader] || scrub_node_write[reader])
        && (scrub_node_addr[reader][SpareNodeWidth-1-:SparePageWidth] == page);
    assign action_scrub = (scrub_action_read[reader] || scrub_action_write[reader])
        && (scrub_action_addr[reader][SpareActionAddrWidth-1-:SparePageWidth] == page);

    // The wide selects sit in a module of their own, which synthesis maps once for all pages
    arl_spare_page_port u_port (
        .reader                  (reader),
        .node_read               (page_node_read[page]),
        .node_write              (page_node_write[page]),
        .node_writer             (node_writer),
        .node_scrub              (node_scrub),
        .level_node_read_row     (level_node_read_row),
        .level_node_write_row    (level_node_write_row),
        .level_node_write_code   (level_node_write_code),
        .level_node_scrub_write  (scrub_node_write),
        .level_node_scrub_row    (level_node_scrub_row),
        .level_node_scrub_wdata  (scrub_node_wdata),
        .node_ram_req            (node_ram_req),
        .node_ram_write          (node_ram_write),
        .node_ram_row            (node_ram_row),
        .node_ram_wdata          (node_ram_wdata),
        .action_read             (page_action_read[page]),
        .action_write            (page_action_write[page]),
        .action_writer           (action_writer),
        .action_scrub            (action_scrub),
        .level_action_read_row   (level_action_read_row),
        .level_action_write_row  (level_action_write_row),
        .level_action_write_code (level_action_write_code),
        .level_action_scrub_write(scrub_action_write),
        .level_action_scrub_row  (level_action_scrub_row),
        .level_action_scrub_wdata(scrub_action_wdata),
        .action_ram_req          (action_ram_req),
        .action_ram_write        (action_ram_write),
        .action_ram_row          (action_ram_row),
        .action_ram_wdata        (action_ram_wdata)
    );

    arl_sram_sp #(
        .Width    (SpareNodeCodeWidth),
        .Depth    (SparePageNodes),
        .TileDepth(NodeRamTileDepth)
    ) u_node_ram (
        .clk        (clk),
        .rst_n      (rst_n),
        .req        (node_ram_req),
        .write      (node_ram_write),
        .addr       (node_ram_row),
        .wdata      (node_ram_wdata),
        .rdata      (page_node_rdata[page]),
        .clear_start(clear_start),
        .clear_done (page_node_clear_done[page])
    );

    arl_sram_sp #(
        .Width(SpareActionCodeWidth),
        .Depth(SparePageActions)
    ) u_action_ram (
        .clk        (clk),
        .rst_n      (rst_n),
        .req        (action_ram_req),
        .write      (action_ram_write),
        .addr       (action_ram_row),
        .wdata      (action_ram_wdata),
        .rdata      (page_action_rdata[page]),
        .clear_start(clear_start),
        .clear_done (page_action_clear_done[page])
    );
  end

  // A level scrubs a page that it owns, and level 1 also the pages without an owner. A page that
  // is being written by a table-write slot is left to that write.
  function automatic logic scrubs_page(input int unsigned level,
                                       input logic [SparePageWidth-1:0] page,
                                       input spare_owner_t [SparePages-1:0] owner_table);
    spare_owner_t owner;
    owner = owner_table[page];
    if (owner.valid && (owner.level != '0)) begin
      return int'(owner.level) == level + 1;
    end
    return level == 0;
  endfunction

  localparam int unsigned ScrubTouches = 3 * SpareLevels;

  // One-hot page select of the page return muxes
  function automatic logic [SparePages-1:0] page_select(input logic [SparePageWidth-1:0] page);
    return SparePages'(1) << page;
  endfunction

  ecc_event_t [SpareLevels-1:0] node_scrub_event;
  ecc_event_t [SpareLevels-1:0] action_scrub_event;

  for (genvar level = 0; level < SpareLevels; level++) begin : gen_scrub
    logic [SparePageWidth-1:0] node_read_page;
    logic [SparePageWidth-1:0] action_read_page;
    // Only the page of a held word matters for the owner check
    /* verilator lint_off UNUSEDSIGNAL */
    logic [SpareNodeWidth-1:0] node_held_addr;
    logic [SpareActionAddrWidth-1:0] action_held_addr;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [SparePages-1:0] node_rdata_select_q;
    logic [SparePages-1:0] action_rdata_select_q;
    logic [SpareNodeCodeWidth-1:0] node_rdata;
    logic [SpareActionCodeWidth-1:0] action_rdata;
    logic [ScrubTouches-1:0] node_touch_valid;
    logic [ScrubTouches-1:0][SpareNodeWidth-1:0] node_touch_addr;
    logic [ScrubTouches-1:0] action_touch_valid;
    logic [ScrubTouches-1:0][SpareActionAddrWidth-1:0] action_touch_addr;
    logic node_read_allowed;
    logic node_write_allowed;
    logic action_read_allowed;
    logic action_write_allowed;

    assign node_read_page = level_mem_node_access[level].target.addr[SpareNodeWidth-1-:SparePageWidth];
    assign action_read_page =
        level_mem_action_access[level].target.addr[SpareActionAddrWidth-1-:SparePageWidth];

    // Touches: the write of every level, then the new pending entries A and B of every level
    for (genvar writer = 0; writer < SpareLevels; writer++) begin : gen_touch
      assign node_touch_valid[writer] = node_write_valid[writer];
      assign node_touch_addr[writer] = node_write[writer].node;
      assign node_touch_valid[SpareLevels+writer] = level_mem_pending[writer].load_a
          && level_mem_pending[writer].entry_a.node_valid;
      assign node_touch_addr[SpareLevels+writer] = level_mem_pending[writer].entry_a.node;
      assign node_touch_valid[2*SpareLevels+writer] = level_mem_pending[writer].load_b
          && level_mem_pending[writer].entry_b.node_valid;
      assign node_touch_addr[2*SpareLevels+writer] = level_mem_pending[writer].entry_b.node;
      assign action_touch_valid[writer] = action_write_valid[writer];
      assign action_touch_addr[writer] = action_write[writer].addr;
      assign action_touch_valid[SpareLevels+writer] = level_mem_pending[writer].load_a
          && level_mem_pending[writer].entry_a.action_valid;
      assign action_touch_addr[SpareLevels+writer] = level_mem_pending[writer].entry_a.action_addr;
      assign action_touch_valid[2*SpareLevels+writer] = level_mem_pending[writer].load_b
          && level_mem_pending[writer].entry_b.action_valid;
      assign action_touch_addr[2*SpareLevels+writer] = level_mem_pending[writer].entry_b.action_addr;
    end

    assign node_read_allowed = scrubs_page(level, node_read_page, owner_q)
        && !page_node_write[node_read_page];
    assign node_write_allowed = scrubs_page(level, node_held_addr[SpareNodeWidth-1-:SparePageWidth], owner_q)
        && !page_node_write[node_held_addr[SpareNodeWidth-1-:SparePageWidth]];
    assign action_read_allowed = scrubs_page(level, action_read_page, owner_q)
        && !page_action_write[action_read_page];
    assign action_write_allowed = scrubs_page(
        level, action_held_addr[SpareActionAddrWidth-1-:SparePageWidth], owner_q
    ) && !page_action_write[action_held_addr[SpareActionAddrWidth-1-:SparePageWidth]];

    always_ff @(posedge clk) begin
      if (scrub_node_read[level]) begin
        node_rdata_select_q <=
            page_select(scrub_node_addr[level][SpareNodeWidth-1-:SparePageWidth]);
      end
      if (scrub_action_read[level]) begin
        action_rdata_select_q <=
            page_select(scrub_action_addr[level][SpareActionAddrWidth-1-:SparePageWidth]);
      end
    end

    arl_spare_page_mux #(
        .Width(SpareNodeCodeWidth)
    ) u_node_mux (
        .select    (node_rdata_select_q),
        .page_rdata(page_node_rdata),
        .rdata     (node_rdata)
    );

    arl_spare_page_mux #(
        .Width(SpareActionCodeWidth)
    ) u_action_mux (
        .select    (action_rdata_select_q),
        .page_rdata(page_action_rdata),
        .rdata     (action_rdata)
    );

    /* verilator lint_off PINCONNECTEMPTY */
    arl_scrub_port #(
        .Width  (SpareNodeWordWidth),
        .Depth  (SpareNodes),
        .TableId(NodeTableId),
        .Touches(ScrubTouches)
    ) u_node_scrub (
        .clk           (clk),
        .rst_n         (rst_n),
        .access        (level_mem_node_access[level]),
        .read_allowed  (node_read_allowed),
        .write_allowed (node_write_allowed),
        .touch_valid   (node_touch_valid),
        .touch_addr    (node_touch_addr),
        .port_mem_read (scrub_node_read[level]),
        .port_mem_write(scrub_node_write[level]),
        .port_mem_addr (scrub_node_addr[level]),
        .port_mem_wdata(scrub_node_wdata[level]),
        .mem_port_rdata(node_rdata),
        .held_valid    (),
        .held_addr     (node_held_addr),
        .scrub_event   (node_scrub_event[level])
    );

    arl_scrub_port #(
        .Width  (ActionWidth),
        .Depth  (SpareNodes * SpareBlockNodes),
        .TableId(ActionTableId),
        .Touches(ScrubTouches)
    ) u_action_scrub (
        .clk           (clk),
        .rst_n         (rst_n),
        .access        (level_mem_action_access[level]),
        .read_allowed  (action_read_allowed),
        .write_allowed (action_write_allowed),
        .touch_valid   (action_touch_valid),
        .touch_addr    (action_touch_addr),
        .port_mem_read (scrub_action_read[level]),
        .port_mem_write(scrub_action_write[level]),
        .port_mem_addr (scrub_action_addr[level]),
        .port_mem_wdata(scrub_action_wdata[level]),
        .mem_port_rdata(action_rdata),
        .held_valid    (),
        .held_addr     (action_held_addr),
        .scrub_event   (action_scrub_event[level])
    );
    /* verilator lint_on PINCONNECTEMPTY */
  end

  // Level read paths
  logic [SpareLevels-1:0] node_corrected_s2;
  logic [SpareLevels-1:0] node_uncorrectable_s2;
  logic [SpareLevels-1:0] action_corrected_s6;
  logic [SpareLevels-1:0] action_uncorrectable_s6;
  ecc_event_t [SpareLevels-1:0] node_event_s2;
  ecc_event_t [SpareLevels-1:0] action_event_s6;

  for (genvar level = 0; level < SpareLevels; level++) begin : gen_level
    localparam spare_owner_t OwnEntry = '{valid: 1'b1, level: LevelIndexWidth'(level + 1)};

    // Node: owner check and page select
    logic [SparePageWidth-1:0] node_page_s0;
    logic node_owner_ok_s0;
    logic node_read_s1;
    logic node_owner_ok_s1;
    logic [SparePages-1:0] node_page_select_s1;
    logic [SpareNodeCodeWidth-1:0] node_code_s1;
    logic node_read_s2;
    logic node_owner_ok_s2;
    logic [SpareNodeCodeWidth-1:0] node_code_s2;
    logic [SpareNodeWordWidth-1:0] node_data_s2;
    logic node_dec_corrected_s2;
    logic node_dec_uncorrectable_s2;

    assign node_page_s0 = level_mem_node_req[level].node[SpareNodeWidth-1-:SparePageWidth];
    assign node_owner_ok_s0 = level_mem_node_req[level].valid
        && (owner_q[node_page_s0] == OwnEntry) && !page_node_write[node_page_s0];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        node_read_s1 <= 1'b0;
        node_owner_ok_s1 <= 1'b0;
        node_read_s2 <= 1'b0;
        node_owner_ok_s2 <= 1'b0;
      end else begin
        node_read_s1 <= level_mem_node_req[level].valid;
        node_owner_ok_s1 <= node_owner_ok_s0;
        node_read_s2 <= node_read_s1;
        node_owner_ok_s2 <= node_owner_ok_s1;
      end
    end

    always_ff @(posedge clk) begin
      if (level_mem_node_req[level].valid) begin
        node_page_select_s1 <= page_select(node_page_s0);
      end
      if (node_read_s1) begin
        node_code_s2 <= node_code_s1;
      end
    end

    arl_spare_page_mux #(
        .Width(SpareNodeCodeWidth)
    ) u_node_mux (
        .select    (node_page_select_s1),
        .page_rdata(page_node_rdata),
        .rdata     (node_code_s1)
    );

    // Node: correction
    arl_secded_dec #(
        .DataWidth(SpareNodeWordWidth)
    ) u_node_dec (
        .code         (node_code_s2),
        .data         (node_data_s2),
        .corrected    (node_dec_corrected_s2),
        .uncorrectable(node_dec_uncorrectable_s2)
    );

    assign node_corrected_s2[level] = node_read_s2 && node_owner_ok_s2 && node_dec_corrected_s2;
    assign node_uncorrectable_s2[level] = node_read_s2 && node_owner_ok_s2
        && node_dec_uncorrectable_s2;

    // Event location
    logic [SpareNodeWidth-1:0] node_addr_s1;
    logic [SpareNodeWidth-1:0] node_addr_s2;
    logic node_update_s1;
    logic node_update_s2;

    always_ff @(posedge clk) begin
      if (level_mem_node_req[level].valid) begin
        node_addr_s1   <= level_mem_node_req[level].node;
        node_update_s1 <= level_mem_node_access[level].update;
      end
      if (node_read_s1) begin
        node_addr_s2   <= node_addr_s1;
        node_update_s2 <= node_update_s1;
      end
    end

    assign node_event_s2[level] = ecc_event_of(
        node_corrected_s2[level],
        node_uncorrectable_s2[level],
        node_update_s2 ? EccSourceUpdate : EccSourceLookup,
        NodeTableId,
        TableWriteAddrWidth'(node_addr_s2)
    );

    logic node_owner_ok_s3;
    logic node_uncorrectable_s3;
    spare_node_t node_data_s3;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        node_owner_ok_s3 <= 1'b0;
        node_uncorrectable_s3 <= 1'b0;
      end else begin
        node_owner_ok_s3 <= node_owner_ok_s2;
        node_uncorrectable_s3 <= node_uncorrectable_s2[level];
      end
    end

    always_ff @(posedge clk) begin
      if (node_read_s2) begin
        node_data_s3 <= spare_node_t'(node_data_s2);
      end
    end

    assign mem_level_node_resp[level] = '{
            data: node_data_s3,
            owner_ok: node_owner_ok_s3,
            uncorrectable: node_uncorrectable_s3
        };

    // Action: owner check and page select
    logic [SparePageWidth-1:0] action_page_s5;
    logic action_owner_ok_s5;
    logic action_read_s6;
    logic action_owner_ok_s6;
    logic [SparePages-1:0] action_page_select_s6;
    logic [SpareActionCodeWidth-1:0] action_code_s6;
    logic [ActionWidth-1:0] action_data_s6;
    logic action_dec_corrected_s6;
    logic action_dec_uncorrectable_s6;

    assign action_page_s5 = level_mem_action_req[level].addr[SpareActionRowWidth+:SparePageWidth];
    assign action_owner_ok_s5 = level_mem_action_req[level].valid
        && (owner_q[action_page_s5] == OwnEntry)
        && !page_action_write[action_page_s5];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        action_read_s6 <= 1'b0;
        action_owner_ok_s6 <= 1'b0;
      end else begin
        action_read_s6 <= level_mem_action_req[level].valid;
        action_owner_ok_s6 <= action_owner_ok_s5;
      end
    end

    always_ff @(posedge clk) begin
      if (level_mem_action_req[level].valid) begin
        action_page_select_s6 <= page_select(action_page_s5);
      end
    end

    arl_spare_page_mux #(
        .Width(SpareActionCodeWidth)
    ) u_action_mux (
        .select    (action_page_select_s6),
        .page_rdata(page_action_rdata),
        .rdata     (action_code_s6)
    );

    // Action: correction, straight to the level
    arl_secded_dec #(
        .DataWidth(ActionWidth)
    ) u_action_dec (
        .code         (action_code_s6),
        .data         (action_data_s6),
        .corrected    (action_dec_corrected_s6),
        .uncorrectable(action_dec_uncorrectable_s6)
    );

    assign action_corrected_s6[level] = action_read_s6 && action_owner_ok_s6
        && action_dec_corrected_s6;
    assign action_uncorrectable_s6[level] = action_read_s6 && action_owner_ok_s6
        && action_dec_uncorrectable_s6;

    logic [SpareActionAddrWidth-1:0] action_addr_s6;
    logic action_update_s6;

    always_ff @(posedge clk) begin
      if (level_mem_action_req[level].valid) begin
        action_addr_s6   <= level_mem_action_req[level].addr;
        action_update_s6 <= level_mem_action_access[level].update;
      end
    end

    assign action_event_s6[level] = ecc_event_of(
        action_corrected_s6[level],
        action_uncorrectable_s6[level],
        action_update_s6 ? EccSourceUpdate : EccSourceLookup,
        ActionTableId,
        TableWriteAddrWidth'(action_addr_s6)
    );

    // A read that lost its page to the owner check returns no data and is flagged like an
    // uncorrectable one, without an ECC event.
    assign mem_level_action_resp[level] = '{
            action: action_data_s6,
            uncorrectable: action_read_s6 && (!action_owner_ok_s6 || action_dec_uncorrectable_s6)
        };
  end

  // ECC events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecc_event <= '0;
    end else begin
      ecc_event <= ecc_event_merge(
          ecc_event_merge(
              ecc_event_merge(node_event_s2[0], node_event_s2[1]),
              ecc_event_merge(node_event_s2[2], action_event_s6[0])
          ),
          ecc_event_merge(action_event_s6[1], action_event_s6[2])
      );
    end
  end

  assign scrub_event = ecc_event_merge(
      ecc_event_merge(
          ecc_event_merge(node_scrub_event[0], node_scrub_event[1]),
          ecc_event_merge(node_scrub_event[2], action_scrub_event[0])
      ),
      ecc_event_merge(action_scrub_event[1], action_scrub_event[2])
  );

endmodule
