// Layout-size tests of register fields and table formats at their documented bits

`ifdef ARL_LAYOUT_SIZE

// The expected values below are worked out for these sizes
localparam int LayoutPages = 4;
localparam int LayoutPageNodes = 1024;
localparam int LayoutPageBlocks = 128;
localparam int LayoutLeaves = 2048;
localparam logic [15:0] SpareLevel1Reg = 16'h240;
localparam logic [15:0] SpareTotalReg = 16'h24C;
localparam logic [NextHopWidth-1:0] LayoutHopBase = 32'h5EED_0000;

arl_tb_directed_model layout_model = new();

task automatic layout_check_build();
  /*verilator no_inline_task*/
  if (SparePages != LayoutPages || SparePageNodes != LayoutPageNodes ||
      FixedNodeDepth[FixedLevels-1] != LayoutLeaves) begin
    report_error($sformatf(
                 "%s needs the layout size: %0d spare pages of %0d nodes and %0d level 5 nodes, built with %0d, %0d and %0d",
                 test_name, LayoutPages, LayoutPageNodes, LayoutLeaves, SparePages,
                 SparePageNodes, FixedNodeDepth[FixedLevels-1]));
    finish_test();
  end
endtask

// Register words
function automatic logic [31:0] pool_size_word(int in_effect, int size);
  logic [31:0] word = '0;
  word[6:0] = 7'(size);
  word[22:16] = 7'(in_effect);
  return word;
endfunction

function automatic logic [31:0] occupancy_word(int blocks, int high_water);
  logic [31:0] word = '0;
  word[13:0] = 14'(blocks);
  word[29:16] = 14'(high_water);
  return word;
endfunction

function automatic logic [15:0] occupancy_register(int level);
  return level == 0 ? SpareTotalReg : SpareLevel1Reg + 16'(4 * (level - 1));
endfunction

task automatic expect_occupancy(int level, int blocks, int high_water, string what);
  /*verilator no_inline_task*/
  expect_register(occupancy_register(level), '1, occupancy_word(blocks, high_water), $sformatf(
                  "%s: %s", what, level == 0 ? "SPARE_TOTAL" : $sformatf("SPARE_LEVEL%0d", level)));
endtask

// Table words, packed from the field tables of the interface. Leaves use one-byte parts over
// the whole key (window top 128, no alignment, no shared prefix or suffix).
function automatic logic [KeyWidth-1:0] layout_key(logic [31:0] address);
  return {address, 96'd0};
endfunction

function automatic list_entry_t layout_leaf(int address, logic [7:0] lanes[$], int action_base,
                                            int blocks[$], logic [7:0] occupancy[$]);
  logic [TableWriteDataWidth-1:0] word = '0;
  foreach (lanes[n]) word[164+8*n+:8] = lanes[n];
  word[131:127] = 5'(lanes.size());
  word[126:123] = 4'd0;
  word[122:115] = 8'd128;
  word[22:0] = 23'(action_base);
  foreach (blocks[n]) word[420+13*n+:13] = 13'(blocks[n]);
  foreach (occupancy[n]) word[388+8*n+:8] = occupancy[n];
  return table_entry(8'h60, address, word);
endfunction

function automatic list_entry_t layout_spare_node(int node, logic [31:0] bounds[$], int lengths[$],
                                                  int slots[$], int child_block,
                                                  logic [7:0] child_occupancy);
  logic [TableWriteDataWidth-1:0] word = '0;
  foreach (bounds[i]) begin
    word[182+32*i+:32] = bounds[i];
    word[109+10*i+:10] = 10'd1;
  end
  word[181:179] = 3'(bounds.size());
  word[108:96] = 13'(child_block);
  word[95:88] = child_occupancy;
  foreach (lengths[j]) word[24+8*j+:8] = 8'(lengths[j]);
  foreach (slots[j]) word[3*j+:3] = 3'(slots[j]);
  return table_entry(8'h70, node, word);
endfunction

function automatic list_entry_t layout_spare_action(int node, int slot, int hop);
  return table_entry(8'h71, node * 8 + slot, TableWriteDataWidth'(20'(hop)));
endfunction

function automatic list_entry_t layout_owner(int page, int level);
  return table_entry(8'h72, page, TableWriteDataWidth'({1'b1, 2'(level)}));
endfunction

function automatic list_entry_t layout_hop(int hop);
  return table_entry(8'h82, hop, TableWriteDataWidth'(LayoutHopBase + 32'(hop)));
endfunction

// IPv4 root at a level 5 node
function automatic list_entry_t layout_root(int vrf, int leaf, bit default_valid,
                                            logic [ActionWidth-1:0] default_action);
  logic [TableWriteDataWidth-1:0] word = '0;
  word[45] = 1'b1;
  word[44:41] = 4'd5;
  word[40:21] = 20'(leaf);
  word[20] = default_valid;
  word[19:0] = default_action;
  return table_entry(8'h00, vrf, word);
endfunction

// Commit of one root entry, which releases nothing
task automatic layout_commit(list_entry_t target, string what);
  /*verilator no_inline_task*/
  list_entry_t targets[$] = '{target};
  longint unsigned list_addr;
  int unsigned seq;
  u_cpu.write_list(targets, 0, 1, list_addr);
  u_cpu.submit(command_commit(list_addr, 1, 1'b0), 0, seq);
  u_cpu.expect_completion(seq, CplDone, what);
  check(u_cpu.records[seq].reports.size() == 0, $sformatf(
        "%s: %0d block reports", what, u_cpu.records[seq].reports.size()));
endtask

// Expected results
function automatic expect_t layout_forward(int len, int hop);
  expect_t result = '0;
  result.status = ResForward;
  result.len = LenWidth'(len);
  result.action = ActionWidth'(hop);
  result.next_hop = LayoutHopBase + 32'(hop);
  return result;
endfunction

function automatic expect_t layout_default(result_status_e status,
                                           logic [ActionWidth-1:0] action);
  expect_t result = '0;
  result.status = status;
  result.action = action;
  return result;
endfunction

function automatic void layout_expect(int vrf, logic [31:0] address, expect_t result);
  directed_key_t entry;
  entry.vrf = VrfWidth'(vrf);
  entry.family = 1'b0;
  entry.key = layout_key(address);
  directed_keys.push_back(entry);
  layout_model.expect_answer(entry.vrf, entry.family, entry.key, result);
endfunction

// The keys given to layout_expect, one lookup each, with the consumer always ready
task automatic layout_lookups(string what);
  /*verilator no_inline_task*/
  int count = directed_keys.size();
  int unsigned errors_before = error_count;
  model_now = layout_model;
  run_lookups(count, 1, 100);
  check(directed_keys.size() == 0, $sformatf("%s: %0d keys never sent", what,
                                             directed_keys.size()));
  $display("[%0d] %s: %0d lookups, %0d wrong", cycle, what, count, error_count - errors_before);
  layout_model = new();
endtask

// Reset and init, then SPARE_POOL_SIZE written before the enable
task automatic layout_bring_up(int pool_pages);
  /*verilator no_inline_task*/
  layout_check_build();
  apply_reset(8);
  wait_init();
  u_cpu.reg_write(SparePoolSizeReg, 32'(pool_pages));
  u_cpu.setup_rings();
  expect_register(SparePoolSizeReg, '1, pool_size_word(pool_pages, pool_pages),
                  "SPARE_POOL_SIZE after enable");
  expect_register(SpareFreePagesReg, '1, 32'(pool_pages), "SPARE_FREE_PAGES after enable");
  ledger = new();
  layout_model = new();
  model_now = layout_model;
endtask

// An add or delete of an IPv4 route that must complete done with these block reports
task automatic layout_update_seq(logic [7:0] op, int vrf, logic [31:0] address, int len,
                                 int level, int grants, int frees, string what,
                                 output int unsigned seq);
  /*verilator no_inline_task*/
  string name = $sformatf("%s %0d.%0d.%0d.%0d/%0d in VRF %0d", op == OpAdd ? "add" : "delete",
                          address[31:24], address[23:16], address[15:8], address[7:0], len, vrf);
  if (op == OpAdd) begin
    u_cpu.submit(command_add(VrfWidth'(vrf), 1'b0, layout_key(address), len, 20'h00001), 0, seq);
  end else begin
    u_cpu.submit(command_delete(VrfWidth'(vrf), 1'b0, layout_key(address), len), 0, seq);
  end
  u_cpu.expect_completion(seq, CplDone, {what, ", ", name});
  check(count_reports(u_cpu.records[seq], ReportGrant, level) == grants &&
        count_reports(u_cpu.records[seq], ReportFree, level) == frees &&
        u_cpu.records[seq].reports.size() == grants + frees, $sformatf(
        "%s, %s: %0d grants and %0d frees at level %0d in %0d reports, expected %0d and %0d",
        what, name, count_reports(u_cpu.records[seq], ReportGrant, level), count_reports(
        u_cpu.records[seq], ReportFree, level), level, u_cpu.records[seq].reports.size(),
        grants, frees));
endtask

task automatic layout_update(logic [7:0] op, int vrf, logic [31:0] address, int len, int level,
                             int grants, int frees, string what);
  /*verilator no_inline_task*/
  int unsigned seq;
  layout_update_seq(op, vrf, address, len, level, grants, frees, what, seq);
endtask

// SPARE_POOL_SIZE before and after the enable, then spare occupancy and its high-water marks
task automatic test_layout_spare_registers();
  /*verilator no_inline_task*/
  int sizes[$] = '{64, 8, 9, 127, 3};
  logic [7:0] lanes[$];
  list_entry_t list[$];

  layout_check_build();
  apply_reset(8);
  wait_init();
  expect_register(RegCtrl, 32'h1, 32'h0, "CTRL.enable after init");
  expect_register(SparePoolSizeReg, '1, pool_size_word(LayoutPages, LayoutPages),
                  "SPARE_POOL_SIZE after init");

  // A size above the pages of this build is stored as the page count
  foreach (sizes[n]) begin
    int stored = sizes[n] > LayoutPages ? LayoutPages : sizes[n];
    u_cpu.reg_write(SparePoolSizeReg, 32'(sizes[n]));
    expect_register(SparePoolSizeReg, '1, pool_size_word(stored, stored), $sformatf(
                    "SPARE_POOL_SIZE written %0d before enable", sizes[n]));
  end

  // The enable fixes the pool at 3 pages, and a later write moves the size field only
  u_cpu.setup_rings();
  expect_register(SparePoolSizeReg, '1, pool_size_word(3, 3), "SPARE_POOL_SIZE after enable");
  expect_register(SpareFreePagesReg, '1, 32'd3, "SPARE_FREE_PAGES after enable");
  u_cpu.reg_write(SparePoolSizeReg, 32'd64);
  expect_register(SparePoolSizeReg, '1, pool_size_word(3, LayoutPages),
                  "SPARE_POOL_SIZE written 64 after enable");
  u_cpu.reg_write(SparePoolSizeReg, 32'd2);
  expect_register(SparePoolSizeReg, '1, pool_size_word(3, 2),
                  "SPARE_POOL_SIZE written 2 after enable");
  for (int level = 0; level <= SpareLevels; level++) expect_occupancy(level, 0, 0, "before adds");

  // Two leaves of 28 bounds at top bytes 5, 13, ... 221, rooted in VRFs 50 and 51
  ledger = new();
  for (int n = 0; n < MaxBounds; n++) lanes.push_back(8'(8 * n + 5));
  for (int leaf = 0; leaf < 2; leaf++) begin
    list.push_back(layout_leaf(20 + leaf, lanes, 64 * (leaf + 1), '{}, '{}));
    list.push_back(layout_root(50 + leaf, 20 + leaf, 1'b0, '0));
  end
  u_cpu.bulk_load(list, 8, "leaves for the adds");

  // A /7 at top byte 60 spans children 7 and 8 and one at 188 children 23 and 24, so each
  // needs a new level 1 block in two pointer groups
  for (int vrf = 50; vrf <= 51; vrf++) begin
    layout_update(OpAdd, vrf, 32'h3C00_0000, 7, 1, 2, 0, "groups 0 and 1");
    layout_update(OpAdd, vrf, 32'hBC00_0000, 7, 1, 2, 0, "groups 2 and 3");
  end

  // Three /8 routes fill the node of child 7 (bounds 54 to 60), so the /9 inside it takes a
  // level 2 block
  layout_update(OpAdd, 50, 32'h3600_0000, 8, 1, 0, 0, "node of child 7");
  layout_update(OpAdd, 50, 32'h3800_0000, 8, 1, 0, 0, "node of child 7");
  layout_update(OpAdd, 50, 32'h3A00_0000, 8, 1, 0, 0, "node of child 7 full");
  layout_update(OpAdd, 50, 32'h3980_0000, 9, 2, 1, 0, "below the full node");
  expect_occupancy(1, 8, 8, "after the adds");
  expect_occupancy(2, 1, 1, "after the adds");
  expect_occupancy(3, 0, 0, "after the adds");
  expect_occupancy(0, 9, 9, "after the adds");
  expect_register(SpareFreePagesReg, '1, 32'd1, "SPARE_FREE_PAGES after the adds");

  // Deletes free the four blocks of VRF 51, and the high-water marks stay
  layout_update(OpDelete, 51, 32'h3C00_0000, 7, 1, 0, 2, "groups 0 and 1");
  layout_update(OpDelete, 51, 32'hBC00_0000, 7, 1, 0, 2, "groups 2 and 3");
  repeat (200) @(posedge clk);
  expect_occupancy(1, 4, 8, "after the deletes");
  expect_occupancy(2, 1, 1, "after the deletes");
  expect_occupancy(3, 0, 0, "after the deletes");
  expect_occupancy(0, 5, 9, "after the deletes");
  expect_register(SpareFreePagesReg, '1, 32'd1, "SPARE_FREE_PAGES after the deletes");

  // A write sets the mark of its own register to the current blocks
  u_cpu.reg_write(occupancy_register(1), 32'hFFFF_FFFF);
  expect_occupancy(1, 4, 4, "SPARE_LEVEL1 written");
  expect_occupancy(0, 5, 9, "SPARE_LEVEL1 written");
  u_cpu.reg_write(occupancy_register(0), 32'h0);
  expect_occupancy(0, 5, 5, "SPARE_TOTAL written");
  expect_occupancy(2, 1, 1, "SPARE_TOTAL written");
endtask

// Node 3080 with one bound at 10.0.0.0: child j has length 10 + j and next hop j
function automatic void software_node(int node, ref list_entry_t list[$]);
  list.push_back(layout_spare_node(node, '{32'h0A00_0000}, '{10, 11, 12, 13, 14, 15, 16, 17},
                                   '{0, 1, 2, 3, 4, 5, 6, 7}, 0, 8'h00));
  for (int j = 0; j < SpareBlockNodes; j++) list.push_back(layout_spare_action(node, j, j));
endfunction

// A software subtree in page 3 under a leaf's pointer in group 1, then in group 0
task automatic test_layout_software_spare();
  /*verilator no_inline_task*/
  list_entry_t list[$];
  logic [7:0] lanes[$] = '{8'h01, 8'h02, 8'h03, 8'h04, 8'h05, 8'h06, 8'h07, 8'h08};

  layout_bring_up(3);

  // Top byte 8 or more takes child 8, which is bit 0 of group 1: block 385, node 3080
  list.push_back(layout_owner(3, 1));
  for (int hop = 0; hop < 8; hop++) list.push_back(layout_hop(hop));
  list.push_back(layout_leaf(10, lanes, 0, '{0, 385, 0, 0}, '{8'h00, 8'h01, 8'h00, 8'h00}));
  software_node(3080, list);
  u_cpu.bulk_load(list, 32, "software page 3 under leaf 10");
  layout_commit(layout_root(40, 10, 1'b0, '0), "root of VRF 40 at leaf 10");

  layout_expect(40, 32'h0A00_0000, layout_forward(11, 1));
  layout_expect(40, 32'h09FF_FFFF, layout_forward(10, 0));
  layout_expect(40, 32'h0A00_0001, layout_forward(11, 1));
  layout_expect(40, 32'h0800_0000, layout_forward(10, 0));
  layout_expect(40, 32'hFFFF_FFFF, layout_forward(11, 1));
  layout_expect(40, 32'h0A00_0000, layout_forward(11, 1));
  layout_expect(40, 32'h07FF_FFFF, layout_default(ResMiss, '0));
  layout_expect(40, 32'h0100_0000, layout_default(ResMiss, '0));
  layout_expect(40, 32'h0000_0000, layout_default(ResMiss, '0));
  layout_lookups("pointer in group 1");

  // A leaf with no bound sends every key to child 0: block 384, node 3072
  list.delete();
  list.push_back(layout_leaf(12, '{}, 0, '{384, 0, 0, 0}, '{8'h01, 8'h00, 8'h00, 8'h00}));
  software_node(3072, list);
  u_cpu.bulk_load(list, 32, "software node 3072 under leaf 12");
  layout_commit(layout_root(40, 12, 1'b0, '0), "root of VRF 40 at leaf 12");

  layout_expect(40, 32'h0A00_0000, layout_forward(11, 1));
  layout_expect(40, 32'h09FF_FFFF, layout_forward(10, 0));
  layout_expect(40, 32'h0A00_0001, layout_forward(11, 1));
  layout_expect(40, 32'h0000_0000, layout_forward(10, 0));
  layout_expect(40, 32'h0700_0000, layout_forward(10, 0));
  layout_expect(40, 32'hFFFF_FFFF, layout_forward(11, 1));
  layout_lookups("pointer in group 0");
endtask

// Pointers in groups 2 and 3, and a level 1 node with a child block in a level 2 page
task automatic test_layout_spare_groups();
  /*verilator no_inline_task*/
  list_entry_t list[$];
  logic [7:0] lanes[$];

  layout_bring_up(2);
  for (int n = 1; n <= 24; n++) lanes.push_back(8'(n));

  // Top byte 23 takes child 23 (group 2, bit 7: block 387, node 3103), and 24 or more takes
  // child 24 (group 3, bit 0: block 386, node 3088)
  list.push_back(layout_owner(2, 2));
  list.push_back(layout_owner(3, 1));
  for (int hop = 0; hop < 8; hop++) list.push_back(layout_hop(hop));
  list.push_back(layout_leaf(11, lanes, 0, '{0, 0, 387, 386}, '{8'h00, 8'h00, 8'h80, 8'h01}));
  list.push_back(layout_spare_node(3103, '{32'h1780_0000}, '{8, 9}, '{0, 1}, 0, 8'h00));
  list.push_back(layout_spare_action(3103, 0, 2));
  list.push_back(layout_spare_action(3103, 1, 3));

  // Node 3088 splits at 30.0.0.0 and 40.0.0.0, and its child 1 continues at level 2 in
  // block 261 of page 2, node 2089, which splits at 35.0.0.0
  list.push_back(layout_spare_node(3088, '{32'h1E00_0000, 32'h2800_0000}, '{5, 6, 5}, '{0, 1, 0},
                                   261, 8'h02));
  list.push_back(layout_spare_action(3088, 0, 6));
  list.push_back(layout_spare_action(3088, 1, 7));
  list.push_back(layout_spare_node(2089, '{32'h2300_0000}, '{0, 8}, '{0, 1}, 0, 8'h00));
  list.push_back(layout_spare_action(2089, 1, 5));
  u_cpu.bulk_load(list, 32, "software pages 2 and 3 under leaf 11");

  // The default route drops
  layout_commit(layout_root(41, 11, 1'b1, 20'h80000), "root of VRF 41 at leaf 11");
  layout_expect(41, 32'h0000_0000, layout_default(ResDrop, 20'h80000));
  layout_expect(41, 32'h16FF_FFFF, layout_default(ResDrop, 20'h80000));
  layout_expect(41, 32'h1700_0000, layout_forward(8, 2));
  layout_expect(41, 32'h177F_FFFF, layout_forward(8, 2));
  layout_expect(41, 32'h1780_0000, layout_forward(9, 3));
  layout_expect(41, 32'h17FF_FFFF, layout_forward(9, 3));
  layout_expect(41, 32'h1800_0000, layout_forward(5, 6));
  layout_expect(41, 32'h1DFF_FFFF, layout_forward(5, 6));
  layout_expect(41, 32'h1E00_0000, layout_forward(6, 7));
  layout_expect(41, 32'h22FF_FFFF, layout_forward(6, 7));
  layout_expect(41, 32'h2300_0000, layout_forward(8, 5));
  layout_expect(41, 32'h27FF_FFFF, layout_forward(8, 5));
  layout_expect(41, 32'h2800_0000, layout_forward(5, 6));
  layout_expect(41, 32'hFFFF_FFFF, layout_forward(5, 6));
  layout_lookups("pointers in groups 2 and 3, child block");
endtask

// Reports of one kind must name exactly these blocks in R[12:0]. The CPU model checks every
// report's reserved bits, R[15:13] among them.
function automatic void layout_expect_reports(int unsigned seq, logic [7:0] kind, int blocks[$],
                                              string what);
  arl_tb_command_record record = u_cpu.records[seq];
  bit wanted[int];
  bit seen[int];
  foreach (blocks[n]) wanted[blocks[n]] = 1;
  foreach (record.reports[n]) begin
    int block = int'(record.reports[n].block);
    if (record.reports[n].kind != kind) continue;
    check(wanted.exists(block) && !seen.exists(block), $sformatf(
          "%s: report of kind %0d names block %0d (R[12:0]), expected one of %p", what, kind,
          block, blocks));
    seen[block] = 1;
  end
  foreach (blocks[n]) begin
    check(seen.exists(blocks[n]), $sformatf("%s: no report of kind %0d names block %0d", what,
                                            kind, blocks[n]));
  end
endfunction

function automatic block_entry_t layout_release(int block, int parent, int position,
                                               int unsigned grant_seq);
  block_entry_t entry = '0;
  entry.block = BlockFieldWidth'(block);
  entry.level = 2'd1;
  entry.parent = NodeAddrWidth'(parent);
  entry.position = 2'(position);
  entry.grant_seq = grant_seq;
  return entry;
endfunction

// A commit with a malformed release entry: bad command, no report, then skipping until a resume
task automatic layout_malformed_commit(list_entry_t targets[$], block_entry_t releases[$],
                                       string what);
  /*verilator no_inline_task*/
  int delta_slot[$];
  logic [7:0] delta_op[$];
  route_t delta_route[$];
  int unsigned seq;
  int unsigned fence_seq;
  commit_with_releases(targets, releases, delta_slot, delta_op, delta_route, seq);
  u_cpu.expect_completion(seq, CplBadCommand, what);
  check(u_cpu.records[seq].report_count == 0 && !u_cpu.records[seq].reports_lost, $sformatf(
        "%s: %0d reports, reports_lost %0d", what, u_cpu.records[seq].report_count,
        u_cpu.records[seq].reports_lost));
  expect_register(RegStatus, 32'h4, 32'h4, {what, ": STATUS.skipping"});
  u_cpu.submit(command_fence(), 0, fence_seq);
  u_cpu.expect_completion(fence_seq, CplSkipped, {what, ": fence behind it"});
  resume_when_idle();
endtask

// Registers and lookups that no malformed commit may change
task automatic layout_release_unchanged(string what);
  /*verilator no_inline_task*/
  expect_occupancy(1, 2, 2, what);
  expect_occupancy(0, 2, 2, what);
  expect_register(SpareFreePagesReg, '1, 32'd2, {what, ": SPARE_FREE_PAGES"});
  layout_expect(40, 32'h0A00_0000, layout_forward(11, 1));
  layout_expect(40, 32'h09FF_FFFF, layout_forward(10, 0));
  layout_expect(40, 32'hFFFF_FFFF, layout_forward(11, 1));
  layout_expect(40, 32'h0800_0000, layout_forward(10, 0));
  layout_expect(40, 32'h0000_0000, layout_default(ResMiss, '0));
  layout_expect(50, 32'h3C00_0000, layout_forward(7, 1));
  layout_expect(50, 32'h3D00_0000, layout_forward(7, 1));
  layout_expect(50, 32'h3DFF_FFFF, layout_forward(7, 1));
  layout_lookups(what);
endtask

// Release entries with block numbers of 512 and more, which the layout size cannot hold, against
// well-formed releases of software blocks 385 and 511
task automatic test_layout_release_range();
  /*verilator no_inline_task*/
  list_entry_t list[$];
  list_entry_t targets[$];
  block_entry_t releases[$];
  block_entry_t pool_tag;
  logic [7:0] lanes[$] = '{8'h01, 8'h02, 8'h03, 8'h04, 8'h05, 8'h06, 8'h07, 8'h08};
  logic [7:0] add_lanes[$];
  int unsigned add_seq;
  int unsigned seq;
  int delta_slot[$];
  logic [7:0] delta_op[$];
  route_t delta_route[$];

  layout_bring_up(3);

  // Software block 385 under leaf 10 in VRF 40, and leaf 20 of VRF 50 for an add
  list.push_back(layout_owner(3, 1));
  for (int hop = 0; hop < 8; hop++) list.push_back(layout_hop(hop));
  list.push_back(layout_leaf(10, lanes, 0, '{0, 385, 0, 0}, '{8'h00, 8'h01, 8'h00, 8'h00}));
  software_node(3080, list);
  for (int n = 0; n < MaxBounds; n++) add_lanes.push_back(8'(8 * n + 5));
  list.push_back(layout_leaf(20, add_lanes, 64, '{}, '{}));
  list.push_back(layout_root(50, 20, 1'b0, '0));
  u_cpu.bulk_load(list, 32, "software page 3 and leaf 20");
  layout_commit(layout_root(40, 10, 1'b0, '0), "root of VRF 40 at leaf 10");

  // Level 1 takes pool page 0, so the add is granted blocks 0 and 1
  layout_update_seq(OpAdd, 50, 32'h3C00_0000, 7, 1, 2, 0, "pool blocks under leaf 20", add_seq);
  layout_expect_reports(add_seq, ReportGrant, '{0, 1}, "add in VRF 50");
  pool_tag = '0;
  foreach (u_cpu.records[add_seq].reports[n]) begin
    if (u_cpu.records[add_seq].reports[n].block == 0) pool_tag = u_cpu.records[add_seq].reports[n];
  end
  pool_tag.kind = 8'd0;
  layout_release_unchanged("before the releases");

  // Block 512 with the whole owner tag of block 0, which it would name in 9 bits
  releases.delete();
  releases.push_back(pool_tag);
  releases[0].block = BlockFieldWidth'(512);
  layout_malformed_commit(targets, releases, "release of block 512 with the tag of block 0");
  layout_release_unchanged("after the release of block 512");

  // A target and a good entry ahead of block 8191, so the root's new default must not appear
  targets.push_back(layout_root(40, 10, 1'b1, 20'h80000));
  releases.delete();
  releases.push_back(layout_release(385, 10, 1, 0));
  releases.push_back(layout_release(8191, 10, 1, 0));
  layout_malformed_commit(targets, releases, "root of VRF 40 with releases of 385 and 8191");
  layout_release_unchanged("after the release of block 8191");

  // 897 is 512 + 385, the software block under leaf 10
  targets.delete();
  releases.delete();
  releases.push_back(layout_release(897, 10, 1, 0));
  layout_malformed_commit(targets, releases, "release of block 897");
  layout_release_unchanged("after the release of block 897");

  // Software blocks 385 and 511 are well formed, and the allocator refuses both
  releases.delete();
  releases.push_back(layout_release(385, 10, 1, 0));
  releases.push_back(layout_release(511, 10, 1, 0));
  commit_with_releases(targets, releases, delta_slot, delta_op, delta_route, seq);
  u_cpu.expect_completion(seq, CplDone, "release of software blocks 385 and 511");
  check(u_cpu.records[seq].report_count == 2 && !u_cpu.records[seq].reports_lost, $sformatf(
        "release of software blocks 385 and 511: %0d reports, reports_lost %0d",
        u_cpu.records[seq].report_count, u_cpu.records[seq].reports_lost));
  layout_expect_reports(seq, ReportRefused, '{385, 511}, "release of software blocks 385 and 511");
  expect_register(RegStatus, 32'h4, 32'h0, "STATUS.skipping after the refused releases");
  layout_release_unchanged("after the refused releases");
endtask

// Grant and free reports of blocks that the documented page order fixes: level 1 takes the lowest
// pool page and hands out its blocks from 0 upward
task automatic test_layout_report_blocks();
  /*verilator no_inline_task*/
  list_entry_t list[$];
  logic [7:0] lanes[$];
  int unsigned seq;
  int next_block = 2;

  layout_bring_up(4);
  for (int n = 0; n < MaxBounds; n++) lanes.push_back(8'(8 * n + 5));
  for (int index = 0; index <= 32; index++) begin
    list.push_back(layout_leaf(20 + index, lanes, 64 * (index + 1), '{}, '{}));
    list.push_back(layout_root(50 + index, 20 + index, 1'b0, '0));
  end
  u_cpu.bulk_load(list, 16, "33 leaves for the adds");

  // Level 1 takes page 0 and level 2 page 1
  layout_update_seq(OpAdd, 50, 32'h3C00_0000, 7, 1, 2, 0, "first level 1 blocks", seq);
  layout_expect_reports(seq, ReportGrant, '{0, 1}, "first add");
  layout_update(OpAdd, 50, 32'h3600_0000, 8, 1, 0, 0, "node of child 7");
  layout_update(OpAdd, 50, 32'h3800_0000, 8, 1, 0, 0, "node of child 7");
  layout_update(OpAdd, 50, 32'h3A00_0000, 8, 1, 0, 0, "node of child 7 full");
  layout_update_seq(OpAdd, 50, 32'h3980_0000, 9, 2, 1, 0, "first level 2 block", seq);
  layout_expect_reports(seq, ReportGrant, '{128}, "add below the full node");

  // Two blocks per add fill the rest of page 0
  for (int vrf = 50; vrf <= 81; vrf++) begin
    if (vrf != 50) begin
      layout_update_seq(OpAdd, vrf, 32'h3C00_0000, 7, 1, 2, 0, "page 0", seq);
      layout_expect_reports(seq, ReportGrant, '{next_block, next_block + 1}, $sformatf(
                            "add at top byte 60 in VRF %0d", vrf));
      next_block += 2;
    end
    layout_update_seq(OpAdd, vrf, 32'hBC00_0000, 7, 1, 2, 0, "page 0", seq);
    layout_expect_reports(seq, ReportGrant, '{next_block, next_block + 1}, $sformatf(
                          "add at top byte 188 in VRF %0d", vrf));
    next_block += 2;
  end
  check(next_block == LayoutPageBlocks, $sformatf("the adds used %0d blocks of page 0",
                                                  next_block));

  // Page 0 is used up, so level 1 goes on in page 2
  layout_update_seq(OpAdd, 82, 32'h3C00_0000, 7, 1, 2, 0, "page 2", seq);
  layout_expect_reports(seq, ReportGrant, '{256, 257}, "add in VRF 82");
  layout_update_seq(OpDelete, 82, 32'h3C00_0000, 7, 1, 0, 2, "page 2", seq);
  layout_expect_reports(seq, ReportFree, '{256, 257}, "delete in VRF 82");
  repeat (200) @(posedge clk);
  expect_occupancy(1, 128, 130, "after the delete in VRF 82");
  expect_occupancy(2, 1, 1, "after the delete in VRF 82");
  expect_occupancy(0, 129, 131, "after the delete in VRF 82");
  expect_register(SpareFreePagesReg, '1, 32'd1, "SPARE_FREE_PAGES after the delete in VRF 82");
endtask

initial begin
  #1;
  if (test_name == "layout_spare_registers") begin
    test_known = 1;
    test_layout_spare_registers();
    finish_test();
  end
end

initial begin
  #1;
  if (test_name == "layout_software_spare") begin
    test_known = 1;
    test_layout_software_spare();
    finish_test();
  end
end

initial begin
  #1;
  if (test_name == "layout_spare_groups") begin
    test_known = 1;
    test_layout_spare_groups();
    finish_test();
  end
end

initial begin
  #1;
  if (test_name == "layout_release_range") begin
    test_known = 1;
    test_layout_release_range();
    finish_test();
  end
end

initial begin
  #1;
  if (test_name == "layout_report_blocks") begin
    test_known = 1;
    test_layout_report_blocks();
    finish_test();
  end
end

`else

// Every expected value of these tests assumes the layout size
initial begin
  #1;
  if (test_name.substr(0, 6) == "layout_") begin
    test_known = 1;
    report_error($sformatf("%s runs only in the layout-size build (LAYOUT=1 dv/tb/run_top.sh)",
                           test_name));
    finish_test();
  end
end

`endif
