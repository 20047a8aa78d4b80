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
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  spare_node_req_t     [SpareLevels-1:0] level_mem_node_req,
    output spare_node_resp_t    [SpareLevels-1:0] mem_level_node_resp,
    input  spare_action_req_t   [SpareLevels-1:0] level_mem_action_req,
    output spare_action_resp_t  [SpareLevels-1:0] mem_level_action_resp,
    input  table_write_t                          cp_table_write,
    input  spare_pending_load_t [SpareLevels-1:0] level_mem_pending,
    input  owner_write_t                          alloc_mem_owner_write,
    input  access_slot_t        [SpareLevels-1:0] level_mem_node_access,
    input  access_slot_t        [SpareLevels-1:0] level_mem_action_access,
    output logic                                  init_done,
    output ecc_event_t                            ecc_event,
    output ecc_event_t                            scrub_event
);

  localparam logic [7:0] NodeTableId = {UnitSpare, MemSpareNode};
  localparam logic [7:0] ActionTableId = {UnitSpare, MemSpareAction};
  localparam int unsigned LevelIndexWidth = 2;

  // Write queues
  spare_owner_t [SparePages-1:0] owner_q;
  logic owner_apply;
  logic [SparePageWidth-1:0] owner_write_page;
  spare_owner_t owner_write_value;
  // The write valid bits are looked at by the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SpareLevels-1:0] node_write_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  spare_node_write_t [SpareLevels-1:0] node_write;
  logic [SpareLevels-1:0][SparePages-1:0] node_write_pages;
  spare_action_write_t [SpareLevels-1:0] action_write;
  logic [SpareLevels-1:0][SparePages-1:0] action_write_pages;
  logic [SpareWriteSources-1:0] node_source_valid;
  logic [SpareWriteSources-1:0][SpareNodeWidth-1:0] node_source_addr;
  logic [SpareWriteSources-1:0] action_source_valid;
  logic [SpareWriteSources-1:0][SpareActionAddrWidth-1:0] action_source_addr;

  arl_spare_write_queue u_write_queue (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cp_table_write       (cp_table_write),
      .level_mem_node_req   (level_mem_node_req),
      .level_mem_action_req (level_mem_action_req),
      .level_mem_pending    (level_mem_pending),
      .owner_q              (owner_q),
      .alloc_mem_owner_write(alloc_mem_owner_write),
      .owner_apply          (owner_apply),
      .owner_write_page     (owner_write_page),
      .owner_write_value    (owner_write_value),
      .node_write_valid     (node_write_valid),
      .node_write           (node_write),
      .node_write_pages     (node_write_pages),
      .action_write         (action_write),
      .action_write_pages   (action_write_pages),
      .node_source_valid    (node_source_valid),
      .node_source_addr     (node_source_addr),
      .action_source_valid  (action_source_valid),
      .action_source_addr   (action_source_addr)
  );

  // Page owner table
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner_q <= '0;
    end else if (owner_apply) begin
      owner_q[owner_write_page] <= owner_write_value;
      if (alloc_mem_owner_write.valid) begin
        owner_q[alloc_mem_owner_write.page] <= alloc_mem_owner_write.owner;
      end
    end else if (alloc_mem_owner_write.valid) begin
      owner_q[alloc_mem_owner_write.page] <= alloc_mem_owner_write.owner;
    end
  end

  // Scrub accesses, one port per level for the pages that the level owns
  logic [SpareLevels-1:0] scrub_node_read;
  logic [SpareLevels-1:0] scrub_node_write;
  // Only the row of a scrub address goes to the pages, which get the page decoded
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SpareLevels-1:0][SpareNodeWidth-1:0] scrub_node_addr;
  logic [SpareLevels-1:0][SpareNodeCodeWidth-1:0] scrub_node_wdata;
  logic [SpareLevels-1:0] scrub_action_read;
  logic [SpareLevels-1:0] scrub_action_write;
  logic [SpareLevels-1:0][SpareActionAddrWidth-1:0] scrub_action_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SpareLevels-1:0][SpareActionCodeWidth-1:0] scrub_action_wdata;
  logic [SpareLevels-1:0][SparePages-1:0] scrub_node_pages;
  logic [SpareLevels-1:0][SpareRowWidth-1:0] scrub_node_row;
  logic [SpareLevels-1:0][SparePages-1:0] scrub_action_pages;
  logic [SpareLevels-1:0][SpareActionRowWidth-1:0] scrub_action_row;

  // Pages
  logic [SpareNodeCodeWidth-1:0] page_node_rdata[SparePages];
  logic [SpareActionCodeWidth-1:0] page_action_rdata[SparePages];
  // The page hits are looked at by the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SparePages-1:0] page_node_read;
  logic [SparePages-1:0] page_node_write;
  logic [SparePages-1:0] page_action_write;
  /* verilator lint_on UNUSEDSIGNAL */

  arl_spare_pages u_pages (
      .clk                 (clk),
      .rst_n               (rst_n),
      .owner_q             (owner_q),
      .level_mem_node_req  (level_mem_node_req),
      .level_mem_action_req(level_mem_action_req),
      .node_write          (node_write),
      .node_write_pages    (node_write_pages),
      .action_write        (action_write),
      .action_write_pages  (action_write_pages),
      .scrub_node_pages    (scrub_node_pages),
      .scrub_node_write    (scrub_node_write),
      .scrub_node_row      (scrub_node_row),
      .scrub_node_wdata    (scrub_node_wdata),
      .scrub_action_pages  (scrub_action_pages),
      .scrub_action_write  (scrub_action_write),
      .scrub_action_row    (scrub_action_row),
      .scrub_action_wdata  (scrub_action_wdata),
      .page_node_rdata     (page_node_rdata),
      .page_action_rdata   (page_action_rdata),
      .page_node_read      (page_node_read),
      .page_node_write     (page_node_write),
      .page_action_write   (page_action_write),
      .init_done           (init_done)
  );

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

  // A write source that fires in this cycle lands on the page. This is the page's write hit as
  // the pages decode it, but taken from the sources' own address flops, so the late fire bits of
  // the slot only meet the page compares in a last AND-OR.
  function automatic logic page_written(
      input logic [SparePageWidth-1:0] page, input logic [SpareWriteSources-1:0] source_valid,
      input logic [SpareWriteSources-1:0][SparePageWidth-1:0] source_page);
    logic hit;
    hit = 1'b0;
    for (int unsigned source = 0; source < SpareWriteSources; source++) begin
      hit = hit || (source_valid[source] && (source_page[source] == page));
    end
    return hit;
  endfunction

  logic [SpareWriteSources-1:0][SparePageWidth-1:0] node_source_page;
  logic [SpareWriteSources-1:0][SparePageWidth-1:0] action_source_page;

  for (genvar source = 0; source < SpareWriteSources; source++) begin : gen_source_page
    assign node_source_page[source] = node_source_addr[source][SpareNodeWidth-1-:SparePageWidth];
    assign action_source_page[source] =
        action_source_addr[source][SpareActionAddrWidth-1-:SparePageWidth];
  end

  localparam int unsigned ScrubTouches = SpareWriteSources + 2 * SpareLevels;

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
    logic node_read_blocked;
    logic node_write_blocked;
    logic action_read_blocked;
    logic action_write_blocked;

    assign node_read_page = level_mem_node_access[level].target.addr[SpareNodeWidth-1-:SparePageWidth];
    assign action_read_page =
        level_mem_action_access[level].target.addr[SpareActionAddrWidth-1-:SparePageWidth];

    // Touches: every write source, then the new pending entries A and B of every level
    assign node_touch_valid[SpareWriteSources-1:0] = node_source_valid;
    assign node_touch_addr[SpareWriteSources-1:0] = node_source_addr;
    assign action_touch_valid[SpareWriteSources-1:0] = action_source_valid;
    assign action_touch_addr[SpareWriteSources-1:0] = action_source_addr;

    for (genvar writer = 0; writer < SpareLevels; writer++) begin : gen_touch
      localparam int unsigned LoadA = SpareWriteSources + writer;
      localparam int unsigned LoadB = SpareWriteSources + SpareLevels + writer;

      assign node_touch_valid[LoadA] = level_mem_pending[writer].load_a
          && level_mem_pending[writer].entry_a.node_valid;
      assign node_touch_addr[LoadA] = level_mem_pending[writer].entry_a.node;
      assign node_touch_valid[LoadB] = level_mem_pending[writer].load_b
          && level_mem_pending[writer].entry_b.node_valid;
      assign node_touch_addr[LoadB] = level_mem_pending[writer].entry_b.node;
      assign action_touch_valid[LoadA] = level_mem_pending[writer].load_a
          && level_mem_pending[writer].entry_a.action_valid;
      assign action_touch_addr[LoadA] = level_mem_pending[writer].entry_a.action_addr;
      assign action_touch_valid[LoadB] = level_mem_pending[writer].load_b
          && level_mem_pending[writer].entry_b.action_valid;
      assign action_touch_addr[LoadB] = level_mem_pending[writer].entry_b.action_addr;
    end

    // The owner check decides a scrub access. A write of another level to the same page in the
    // same cycle, possible only while the page changes owner, wins at the page port and blocks
    // the access late, so the slot kind never reaches the macro through the port's decision.
    assign node_read_allowed = scrubs_page(level, node_read_page, owner_q);
    assign node_write_allowed = scrubs_page(
        level, node_held_addr[SpareNodeWidth-1-:SparePageWidth], owner_q
    );
    assign action_read_allowed = scrubs_page(level, action_read_page, owner_q);
    assign action_write_allowed = scrubs_page(
        level, action_held_addr[SpareActionAddrWidth-1-:SparePageWidth], owner_q
    );
    assign node_read_blocked = page_written(node_read_page, node_source_valid, node_source_page);
    assign node_write_blocked = page_written(
        node_held_addr[SpareNodeWidth-1-:SparePageWidth], node_source_valid, node_source_page
    );
    assign action_read_blocked = page_written(
        action_read_page, action_source_valid, action_source_page
    );
    assign action_write_blocked = page_written(
        action_held_addr[SpareActionAddrWidth-1-:SparePageWidth],
        action_source_valid,
        action_source_page
    );

    // Scrub page decode. The return select is loaded in every free slot, and a cycle without
    // a scrub read leaves its mux output unused, so the select needs no wait for the read checks.
    assign scrub_node_pages[level] = (scrub_node_read[level] ? page_select(
        node_read_page
    ) : '0) | (scrub_node_write[level] ? page_select(
        node_held_addr[SpareNodeWidth-1-:SparePageWidth]
    ) : '0);
    assign scrub_action_pages[level] = (scrub_action_read[level] ? page_select(
        action_read_page
    ) : '0) | (scrub_action_write[level] ? page_select(
        action_held_addr[SpareActionAddrWidth-1-:SparePageWidth]
    ) : '0);
    assign scrub_node_row[level] = scrub_node_addr[level][SpareRowWidth-1:0];
    assign scrub_action_row[level] = scrub_action_addr[level][SpareActionRowWidth-1:0];

    always_ff @(posedge clk) begin
      if (level_mem_node_access[level].free) begin
        node_rdata_select_q <= page_select(node_read_page);
      end
      if (level_mem_action_access[level].free) begin
        action_rdata_select_q <= page_select(action_read_page);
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
        .Width(SpareNodeWordWidth),
        .Depth(SpareNodes),
        .TableId(NodeTableId),
        .Touches(ScrubTouches),
        .LateBlock(1'b1)
    ) u_node_scrub (
        .clk           (clk),
        .rst_n         (rst_n),
        .access        (level_mem_node_access[level]),
        .read_allowed  (node_read_allowed),
        .write_allowed (node_write_allowed),
        .read_blocked  (node_read_blocked),
        .write_blocked (node_write_blocked),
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
        .Width(ActionWidth),
        .Depth(SpareNodes * SpareBlockNodes),
        .TableId(ActionTableId),
        .Touches(ScrubTouches),
        .LateBlock(1'b1)
    ) u_action_scrub (
        .clk           (clk),
        .rst_n         (rst_n),
        .access        (level_mem_action_access[level]),
        .read_allowed  (action_read_allowed),
        .write_allowed (action_write_allowed),
        .read_blocked  (action_read_blocked),
        .write_blocked (action_write_blocked),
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
        && (owner_q[node_page_s0] == OwnEntry)
        && !page_written(
        node_page_s0, node_source_valid, node_source_page
    );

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
        && !page_written(
        action_page_s5, action_source_valid, action_source_page
    );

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
              ecc_event_merge(
                  node_event_s2[0], node_event_s2[1]
              ),
              ecc_event_merge(
                  node_event_s2[2], action_event_s6[0])
          ),
          ecc_event_merge(
              action_event_s6[1], action_event_s6[2])
      );
    end
  end

  assign scrub_event = ecc_event_merge(
      ecc_event_merge(
          ecc_event_merge(
              node_scrub_event[0], node_scrub_event[1]
          ),
          ecc_event_merge(
              node_scrub_event[2], action_scrub_event[0])
      ),
      ecc_event_merge(
          action_scrub_event[1], action_scrub_event[2])
  );

endmodule
