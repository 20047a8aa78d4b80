// Top-level tests of skipping after failed bulk loads and commits, the pool size window and
// releases under rewritten software nodes

// Routes of the software page, with their keys and probe ranges
function automatic void rules_soft_routes(int slot, ref route_t routes[$],
                                          ref arl_tb_route_set keys);
  routes = {
    make_route(0, 128'h0A00_0000, 8, 20'h00040),
    make_route(0, 128'h0A80_0000, 9, 20'h00041),
    make_route(0, 128'hC0A8_0000, 16, 20'h00042),
    make_route(0, 128'hC800_0000, 8, 20'h00044)
  };
  foreach (routes[n]) begin
    keys.add(slot[VrfWidth-1:0], 1'b0, routes[n]);
    add_probe(slot, routes[n]);
  end
endfunction

// Full level 1 node of the software page over the whole IPv4 space
function automatic list_entry_t rules_soft_node(int node, int child_block, logic [7:0] occupancy);
  logic [31:0] bounds[$] = '{
      32'h0A00_0000,
      32'h0A80_0000,
      32'h0B00_0000,
      32'hC0A8_0000,
      32'hC0A9_0000,
      32'hC800_0000,
      32'hC900_0000
  };
  return spare_node_entry(node, bounds, '{0, 8, 9, 0, 16, 0, 8, 0}, '{0, 0, 1, 0, 2, 0, 3, 0},
                          child_block, occupancy);
endfunction

// Owner entry, node and actions of the software page
function automatic void rules_soft_image(int page, int node, ref route_t routes[$],
                                         ref list_entry_t image[$]);
  image.delete();
  image.push_back(owner_entry(page, 1));
  image.push_back(rules_soft_node(node, 0, 8'h00));
  foreach (routes[n]) image.push_back(spare_action_entry(node, n, routes[n].action));
endfunction

// Commit of a leaf that points at a software block, with the software routes as its deltas
task automatic rules_attach(int slot, int leaf, int block, ref route_t routes[$],
                            input logic [7:0] expected, input string what);
  /*verilator no_inline_task*/
  list_entry_t targets[$];
  block_entry_t releases[$];
  int delta_slot[$];
  logic [7:0] delta_op[$];
  route_t delta_route[$];
  int unsigned seq;
  targets = {table_entry(8'h60, leaf_address(leaf), pointing_leaf('{}, leaf, block, 8'h01))};
  foreach (routes[n]) begin
    delta_slot.push_back(slot);
    delta_op.push_back(OpAdd);
    delta_route.push_back(routes[n]);
  end
  commit_with_releases(targets, releases, delta_slot, delta_op, delta_route, seq);
  u_cpu.expect_completion(seq, expected, what);
endtask

task automatic expect_skipping(bit skipping, string what);
  /*verilator no_inline_task*/
  expect_register(RegStatus, 32'h4, skipping ? 32'h4 : 32'h0, what);
endtask

// Design review row 19: a bulk load that stops in a pool page starts skipping, so the commit
// queued behind it leaves the leaf alone
task automatic test_bulk_load_stop_skip();
  /*verilator no_inline_task*/
  int Size = 2;
  bit plant = $test$plusargs("PLANT_STIMULUS_FAULT");
  int slot = directed_slot(0, 0);
  int soft_page = Size;
  int soft_block = soft_page * PageBlocks;
  int soft_node = soft_block * SpareBlockNodes;
  route_t soft_routes[$];
  arl_tb_route_set soft_keys = new();
  list_entry_t list[$];
  list_entry_t image[$];
  list_entry_t targets[$];
  block_entry_t releases[$];
  int delta_slot[$];
  logic [7:0] delta_op[$];
  route_t delta_route[$];
  longint unsigned list_addr;
  int unsigned load_seq;
  int unsigned commit_seq;
  int unsigned fence_seq;

  pool_bring_up(Size);
  directed_leaf(slot, 0, '{}, 1, 20'h00043, list);
  u_cpu.bulk_load(list, 8, "directed leaf");
  rules_soft_routes(slot, soft_routes, soft_keys);
  rules_soft_image(soft_page, soft_node, soft_routes, image);
  alloc_traffic(soft_keys);
  repeat (300) @(posedge clk);

  // One stop per spare table, each at a later entry of the page image
  targets = {table_entry(8'h60, leaf_address(0), pointing_leaf('{}, 0, soft_block, 8'h01))};
  for (int kind = 0; kind < 3; kind++) begin
    list_entry_t bad;
    int stop = 2 + kind;
    // The plant puts the entry in a software page, so nothing stops
    int page = plant ? Size + 1 : (kind == 1 ? 0 : Size - 1);
    case (kind)
      0: bad = spare_node_entry((page + 1) * SparePageNodes - 1, '{32'h0A00_0000}, '{0, 8}, '{0, 0},
                                0, 8'h00);
      1: bad = spare_action_entry(page * SparePageNodes, 0, 20'h80000);
      default: bad = owner_entry(page, 2);
    endcase
    list.delete();
    foreach (image[n]) begin
      if (n == stop) list.push_back(bad);
      list.push_back(image[n]);
    end
    submit_list(list, list_addr);
    u_cpu.submit(command_bulk_load(list_addr, list.size()), 0, load_seq);
    commit_with_releases(targets, releases, delta_slot, delta_op, delta_route, commit_seq);
    u_cpu.submit(command_fence(), 0, fence_seq);
    u_cpu.expect_completion(load_seq, CplBadCommand, $sformatf(
                            "bulk load with table %02h in pool page %0d at entry %0d",
                            bad.table_id, page, stop));
    u_cpu.expect_completion(commit_seq, CplSkipped, "commit of the leaf behind the stopped load");
    u_cpu.expect_completion(fence_seq, CplSkipped, "fence behind the stopped load");
    check(u_cpu.records[commit_seq].reports.size() == 0, "skipped commit reported blocks");
    expect_skipping(1, "skipping after a stopped bulk load");

    // The leaf still gives the default route over the whole range
    probe_lookups(2000, "lookups under the leaf while skipping");
    resume_when_idle();
    alloc_traffic(soft_keys);
    repeat (200) @(posedge clk);
  end

  // A whole load and the commit once skipping is over
  u_cpu.bulk_load(image, 8, "software page image after resume");
  rules_attach(slot, 0, soft_block, soft_routes, CplDone, "commit of the leaf after resume");
  expect_command(command_fence(), CplDone, "fence after the commit");
  expect_skipping(0, "no skipping after the commit");
  probe_lookups(3000, "lookups under the committed leaf");
endtask

// Design review row 19: SPARE_POOL_SIZE written between init_done and the first enable
task automatic test_pool_size_before_enable();
  /*verilator no_inline_task*/
  int Size = 2;
  int Late = 5;
  bit plant = $test$plusargs("PLANT_STIMULUS_FAULT");
  int slot = directed_slot(0, 0);
  int chain = directed_slot(9, 1);
  int soft_page = Late - 1;
  int soft_block = soft_page * PageBlocks;
  int soft_node = soft_block * SpareBlockNodes;
  route_t soft_routes[$];
  arl_tb_route_set soft_keys = new();
  arl_tb_route_set empty = new();
  list_entry_t list[$];
  list_entry_t image[$];
  longint unsigned list_addr;
  int unsigned seq;
  int unsigned first;

  apply_reset(8);
  wait_init();
  expect_register(SparePoolSizeReg, 32'h007F_007F, 32'h0040_0040, "SPARE_POOL_SIZE at init_done");
  expect_register(RegCtrl, 32'h1, 32'h0, "CTRL.enable at init_done");

  // Both writes land after init_done, and size_in_effect follows each of them
  if (!plant) begin
    u_cpu.reg_write(SparePoolSizeReg, 32'd40);
    expect_register(SparePoolSizeReg, 32'h007F_007F, 32'h0028_0028,
                    "SPARE_POOL_SIZE written after init_done");
    u_cpu.reg_write(SparePoolSizeReg, 32'(Size));
    expect_register(SparePoolSizeReg, 32'h007F_007F, {9'd0, 7'(Size), 9'd0, 7'(Size)},
                    "SPARE_POOL_SIZE written again before the enable");
  end
  expect_register(RegStatus, 32'h1, 32'h1, "init_done before the enable");
  u_cpu.setup_rings();
  if (plant) u_cpu.reg_write(SparePoolSizeReg, 32'(Size));
  expect_register(SparePoolSizeReg, 32'h007F_007F, {9'd0, 7'(Size), 9'd0, 7'(Size)},
                  "SPARE_POOL_SIZE after the enable");
  expect_register(SpareFreePagesReg, 32'h7F, 32'(Size), "SPARE_FREE_PAGES after the enable");

  // Later writes change size only, also while the block is disabled again
  u_cpu.reg_write(SparePoolSizeReg, 32'(Late));
  expect_register(SparePoolSizeReg, 32'h007F_007F, {9'd0, 7'(Size), 9'd0, 7'(Late)},
                  "SPARE_POOL_SIZE written after the enable");
  u_cpu.reg_write(RegCtrl, 32'h0);
  u_cpu.reg_write(SparePoolSizeReg, 32'd7);
  expect_register(SparePoolSizeReg, 32'h007F_007F, {9'd0, 7'(Size), 9'd0, 7'd7},
                  "SPARE_POOL_SIZE written with the enable cleared again");
  u_cpu.reg_write(SparePoolSizeReg, 32'(Late));
  u_cpu.reg_write(RegCtrl, 32'h1);
  expect_register(SparePoolSizeReg, 32'h007F_007F, {9'd0, 7'(Size), 9'd0, 7'(Late)},
                  "SPARE_POOL_SIZE after the second enable");
  expect_register(SpareFreePagesReg, 32'h7F, 32'(Size), "SPARE_FREE_PAGES after the second enable");

  ledger = new();
  load_resolver();
  routes_now = empty;
  model_now = new(routes_now, tables_now);
  routes_cpu = new();
  traffic_sets = {routes_cpu};

  // Page Late - 1 belongs to software, and the last node of the pool does not
  directed_leaf(slot, 0, '{}, 1, 20'h00043, list);
  directed_leaf(chain, 9, '{}, 1, 20'h00032, list);
  u_cpu.bulk_load(list, 8, "directed leaves");
  rules_soft_routes(slot, soft_routes, soft_keys);
  rules_soft_image(soft_page, soft_node, soft_routes, image);
  alloc_traffic(soft_keys);
  list = {spare_node_entry(Size * SparePageNodes - 1, '{32'h0A00_0000}, '{0, 8}, '{0, 0}, 0, 8'h00)};
  submit_list(list, list_addr);
  expect_command(command_bulk_load(list_addr, 1), CplBadCommand, $sformatf(
                 "bulk load of spare node %0d, the last of the pool", Size * SparePageNodes - 1));
  expect_skipping(1, "skipping after the refused bulk load");
  expect_command(command_fence(), CplSkipped, "fence behind the refused bulk load");
  resume_when_idle();
  u_cpu.bulk_load(image, 8, $sformatf("software page %0d", soft_page));
  rules_attach(slot, 0, soft_block, soft_routes, CplDone, "commit of a leaf over the software page");
  probe_lookups(2000, "lookups under the software page");
  alloc_traffic(soft_keys);

  // Three spare levels need three pages, and the pool holds two
  first = u_cpu.cmd_prod;
  update_done(OpAdd, chain, make_route(1, 128'h4000 << 112, 2, 20'h00036), 1, 0, "chain level 1",
              seq);
  update_done(OpAdd, chain, make_route(1, 128'h5000 << 112, 4, 20'h00037), 1, 0, "chain level 2",
              seq);
  check(count_reports(u_cpu.records[seq], ReportGrant, 2) == 1, "chain level 2 took no level 2 block");
  check_spare_registers(0, "both pool pages taken");
  update_fails(OpAdd, chain, make_route(1, 128'h5400 << 112, 6, 20'h00038), CplRebuild,
               "level 3 block with no pool page left", seq);
  check_report_pages(first, u_cpu.cmd_prod, Size, "chain");
  update_lookups(2000, 1, 100);
  resume_when_idle();
  traffic_sets = {routes_cpu, soft_keys};
  probe_lookups(3000, "lookups after the chain");
endtask

// Design review row 20: a commit that fails its checks starts skipping, so the release-only
// commit queued behind it frees none of the blocks the failed commit still points to
task automatic test_commit_fail_release();
  /*verilator no_inline_task*/
  bit plant = $test$plusargs("PLANT_STIMULUS_FAULT");
  int old_slot = directed_slot(0, 0);
  int kept_slot = directed_slot(1, 1);
  int later_slot = directed_slot(2, 0);
  list_entry_t list[$];
  list_entry_t targets[$];
  list_entry_t no_targets[$];
  block_entry_t releases[$];
  block_entry_t first_list[$];
  block_entry_t second_list[$];
  block_entry_t malformed;
  int delta_slot[$];
  logic [7:0] delta_op[$];
  route_t delta_route[$];
  logic [7:0] bytes[$];
  bit owned[int];
  bit released[int];
  int unsigned seq;
  int unsigned failed_seq;
  int unsigned release_seq;
  int unsigned fence_seq;
  int unsigned add_seq;
  int unsigned first;

  directed_bring_up();
  wide_leaf_bytes(bytes);
  directed_leaf(old_slot, 0, bytes, 1, 20'h00051, list);
  directed_leaf(kept_slot, 1, bytes, 1, 20'h00052, list);
  directed_leaf(later_slot, 2, bytes, 1, 0, list);
  u_cpu.bulk_load(list, 16, "directed leaves");
  start_update_traffic(0);

  // Four level 1 blocks under each of two leaves
  for (int n = 0; n < 2; n++) begin
    int slot = n == 0 ? old_slot : kept_slot;
    logic family = slot[VrfWidth];
    route_t low = byte_route(family, 60, 7, 20'(32'h60 + n));
    route_t high = byte_route(family, 188, 7, 20'(32'h70 + n));
    update_done(OpAdd, slot, low, 2, 0, "route over pointer groups 0 and 1", seq);
    update_done(OpAdd, slot, high, 2, 0, "route over pointer groups 2 and 3", seq);
    add_probe(slot, low);
    add_probe(slot, high);
  end
  foreach (ledger.live[block]) owned[block] = 1;
  check(owned.num() == 8, $sformatf("%0d blocks live under the two leaves", owned.num()));
  leaf_blocks(leaf_address(0), releases);
  check(releases.size() == 4, $sformatf("%0d blocks below the old leaf", releases.size()));
  update_lookups(1500, 0, 100);
  start_update_traffic(0);

  // The first commit detaches the old leaf and releases two of its blocks, and its last entry
  // names a parent beyond level 5. A release-only commit of the other two follows at once.
  // The plant gives that entry a parent in range, so the first commit runs.
  malformed = releases[2];
  malformed.parent = plant ? NodeAddrWidth'(leaf_address(7)) : NodeAddrWidth'(FixedNodeDepth[FixedLevels-1]);
  first_list = {releases[0], releases[1], malformed};
  second_list = {releases[2], releases[3]};
  targets = {table_entry(8'h60, leaf_address(0), node_word(bytes, 1, 0, leaf_action_base(0)))};
  commit_with_releases(targets, first_list, delta_slot, delta_op, delta_route, failed_seq);
  commit_with_releases(no_targets, second_list, delta_slot, delta_op, delta_route, release_seq);
  u_cpu.submit(command_fence(), 0, fence_seq);
  send_update(OpAdd, later_slot, byte_route(0, 60, 7, 20'h00080), 0, add_seq);
  u_cpu.expect_completion(failed_seq, CplBadCommand, "commit with a parent beyond level 5");
  u_cpu.expect_completion(release_seq, CplSkipped, "release-only commit behind the failed commit");
  u_cpu.expect_completion(fence_seq, CplSkipped, "fence behind the failed commit");
  u_cpu.expect_completion(add_seq, CplSkipped, "add behind the failed commit");
  check(u_cpu.records[failed_seq].reports.size() == 0, "failed commit reported blocks");
  check(u_cpu.records[release_seq].reports.size() == 0, "skipped release-only commit reported blocks");
  expect_skipping(1, "skipping after the failed commit");
  check_spare_registers(SparePages - 1, "after the skipped release");

  // Every old leaf keeps its routes
  probe_lookups(3000, "lookups under the old leaves while skipping");
  resume_when_idle();
  start_update_traffic(0);

  // None of the eight blocks is granted again
  first = u_cpu.cmd_prod;
  update_done(OpAdd, later_slot, byte_route(0, 60, 7, 20'h00081), 2, 0, "add after resume", seq);
  update_done(OpAdd, later_slot, byte_route(0, 188, 7, 20'h00082), 2, 0, "add after resume", seq);
  for (int unsigned s = first; s < u_cpu.cmd_prod; s++) begin
    foreach (u_cpu.records[s].reports[r]) begin
      block_entry_t grant = u_cpu.records[s].reports[r];
      check(!owned.exists(int'(grant.block)), $sformatf(
            "command %0d was granted %s, which an old leaf still points to", s, show_block(grant)));
    end
  end
  update_lookups(2000, 0, 100);
  start_update_traffic(0);

  // The detach done right: every release is taken, and the blocks come back
  delta_slot = {old_slot, old_slot};
  delta_op = {OpDelete, OpDelete};
  delta_route = {byte_route(0, 60, 7, 0), byte_route(0, 188, 7, 0)};
  commit_with_releases(targets, releases, delta_slot, delta_op, delta_route, seq);
  u_cpu.expect_completion(seq, CplDone, "detach of the old leaf with all four releases");
  check(count_reports(u_cpu.records[seq], ReportRefused, 0) == 0,
        "a release of the old leaf's blocks was refused");
  foreach (releases[n]) released[int'(releases[n].block)] = 1;
  update_done(OpAdd, old_slot, byte_route(0, 124, 7, 20'h00083), 2, 0,
              "add over the recycled blocks", seq);
  foreach (u_cpu.records[seq].reports[r]) begin
    check(released.exists(int'(u_cpu.records[seq].reports[r].block)), $sformatf(
          "add granted %s, not a block released from the old leaf", show_block(
          u_cpu.records[seq].reports[r])));
  end
  drain();
  update_lookups(2000, 0, 90);
endtask

// Design review row 24: a pool block under a full software node is released once a bulk load
// has rewritten the node with a child block of software's own and completed done
task automatic test_update_software_parent_release();
  /*verilator no_inline_task*/
  int Size = 2;
  bit plant = $test$plusargs("PLANT_STIMULUS_FAULT");
  int slot = directed_slot(0, 0);
  int chain = directed_slot(9, 1);
  int soft_page = Size;
  int soft_block = soft_page * PageBlocks;
  int soft_node = soft_block * SpareBlockNodes;
  int child_page = Size + 1;
  int child_block = child_page * PageBlocks;
  int child_node = child_block * SpareBlockNodes + 6;
  route_t soft_routes[$];
  route_t inner = make_route(0, 128'hC801_0000, 16, 20'h00045);
  route_t moved = make_route(0, 128'hC801_0000, 16, 20'h00046);
  arl_tb_route_set soft_keys = new();
  arl_tb_route_set routes_after;
  arl_tb_model after;
  list_entry_t list[$];
  list_entry_t image[$];
  list_entry_t no_targets[$];
  block_entry_t releases[$];
  block_entry_t pool_block;
  int delta_slot[$];
  logic [7:0] delta_op[$];
  route_t delta_route[$];
  longint unsigned list_addr;
  int unsigned seq;
  int unsigned load_seq;

  pool_bring_up(Size);
  directed_leaf(slot, 0, '{}, 1, 20'h00043, list);
  directed_leaf(chain, 9, '{}, 1, 20'h00032, list);
  u_cpu.bulk_load(list, 8, "directed leaves");
  rules_soft_routes(slot, soft_routes, soft_keys);
  soft_keys.add(slot[VrfWidth-1:0], 1'b0, inner);
  add_probe(slot, inner);
  rules_soft_image(soft_page, soft_node, soft_routes, image);
  u_cpu.bulk_load(image, 8, "software page");
  alloc_traffic(soft_keys);
  rules_attach(slot, 0, soft_block, soft_routes, CplDone, "commit of a leaf over the software page");

  // 200.1/16 falls in child 6 of the full software node, which takes a pool block
  update_done(OpAdd, slot, inner, 1, 0, "add below the full software node", seq);
  pool_block = u_cpu.records[seq].reports[0];
  check(pool_block.level == 2 && int'(pool_block.parent) == soft_node && pool_block.position == 0,
        $sformatf("grant %s, expected level 2 below software node %0d", show_block(pool_block),
                  soft_node));
  check(int'(pool_block.block) / PageBlocks < Size, $sformatf("grant %s outside the pool",
                                                               show_block(pool_block)));
  check_spare_registers(Size - 1, "pool block below the software node");
  probe_lookups(2000, "lookups through the pool block");
  alloc_traffic(soft_keys);

  // A rewrite that stops in a pool page ahead of the node entry, with the release queued
  // behind it. The release completes skipped, and the node still points at the pool block.
  list = {owner_entry(child_page, 2),
          spare_node_entry(child_node, '{32'hC801_0000, 32'hC802_0000}, '{0, 16, 0}, '{0, 0, 0}, 0,
                           8'h00), spare_action_entry(child_node, 0, moved.action),
          spare_node_entry(Size * SparePageNodes - 1, '{32'h0A00_0000}, '{0, 8}, '{0, 0}, 0, 8'h00),
          rules_soft_node(soft_node, child_block, 8'h40)};
  submit_list(list, list_addr);
  u_cpu.submit(command_bulk_load(list_addr, list.size()), 0, load_seq);
  releases = {pool_block};
  commit_with_releases(no_targets, releases, delta_slot, delta_op, delta_route, seq);
  u_cpu.expect_completion(load_seq, CplBadCommand, "rewrite that stops in a pool page");
  u_cpu.expect_completion(seq, CplSkipped, "release behind the stopped rewrite");
  check(u_cpu.records[seq].reports.size() == 0, "skipped release reported blocks");
  check_spare_registers(Size - 1, "after the skipped release");
  probe_lookups(2000, "lookups through the pool block after the stopped rewrite");
  resume_when_idle();
  alloc_traffic(soft_keys);

  // The node is rewritten with a child block in another software page, written last
  list = {owner_entry(child_page, 2),
          spare_node_entry(child_node, '{32'hC801_0000, 32'hC802_0000}, '{0, 16, 0}, '{0, 0, 0}, 0,
                           8'h00), spare_action_entry(child_node, 0, moved.action),
          rules_soft_node(soft_node, child_block, 8'h40)};
  submit_list(list, list_addr);
  routes_after = model_now.routes.clone();
  routes_after.apply_update(slot, OpAdd, moved);
  routes_cpu.apply_update(slot, OpAdd, moved);
  after = new(routes_after, tables_now);
  windowed_expect(command_bulk_load(list_addr, list.size()), after, CplDone,
                  "rewrite of the software node with its own child block");
  probe_lookups(2000, "lookups through the software child block");
  alloc_traffic(soft_keys);

  // Release of the pool block with the reported tag
  releases = {pool_block};
  if (plant) releases[0].grant_seq = releases[0].grant_seq + 1;
  commit_with_releases(no_targets, releases, delta_slot, delta_op, delta_route, seq);
  u_cpu.expect_completion(seq, CplDone, "release of the pool block below the rewritten node");
  check(count_reports(u_cpu.records[seq], ReportRefused, 0) == 0, $sformatf(
        "release of %s refused", show_block(releases[0])));
  check(!ledger.live.exists(int'(pool_block.block)), "pool block still owned after its release");
  check_spare_registers(Size - 1, "after the release");

  // The next level 2 request takes it from the recycle FIFO
  update_done(OpAdd, chain, make_route(1, 128'h4000 << 112, 2, 20'h00036), 1, 0, "chain level 1",
              seq);
  update_done(OpAdd, chain, make_route(1, 128'h5000 << 112, 4, 20'h00037), 1, 0, "chain level 2",
              seq);
  foreach (u_cpu.records[seq].reports[r]) begin
    block_entry_t grant = u_cpu.records[seq].reports[r];
    check(grant.level == 2 && grant.block == pool_block.block, $sformatf(
          "level 2 grant %s, expected the released block %0d", show_block(grant),
          pool_block.block));
  end
  check_report_pages(0, u_cpu.cmd_prod, Size, "software parent release");
  drain();
  traffic_sets = {routes_cpu, soft_keys};
  probe_lookups(3000, "lookups at the end");
endtask

initial begin
  #1;
  if (test_name == "bulk_load_stop_skip") begin
    test_known = 1;
    test_bulk_load_stop_skip();
    finish_test();
  end
end

initial begin
  #1;
  if (test_name == "pool_size_before_enable") begin
    test_known = 1;
    test_pool_size_before_enable();
    finish_test();
  end
end

initial begin
  #1;
  if (test_name == "commit_fail_release") begin
    test_known = 1;
    test_commit_fail_release();
    finish_test();
  end
end

initial begin
  #1;
  if (test_name == "update_software_parent_release") begin
    test_known = 1;
    test_update_software_parent_release();
    finish_test();
  end
end
