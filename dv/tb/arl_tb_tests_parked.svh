// Top-level test of a spare page parked by its pool returns (design review row 18)

localparam int ParkPoolPages = 3;
localparam int ParkSetupLeaves = 5;
localparam int ParkSetupChildren = 28;
localparam int ParkLevelTwoRoutes = 70;
localparam int ParkCycleLeaves = 32;

// Setup leaves are IPv6, so a level 1 node is full at two bounds
function automatic int park_setup_slot(int leaf);
  return directed_slot(leaf, 1'b1);
endfunction

// Cycling leaves of set 0 (A) and set 1 (B), both families
function automatic int park_cycle_index(int set, int leaf);
  return 8 + set * ParkCycleLeaves + leaf;
endfunction

function automatic int park_cycle_slot(int set, int leaf);
  return directed_slot(park_cycle_index(set, leaf), 1'(leaf % 2));
endfunction

// A /16 with both bounds inside child j of a wide leaf (top bytes 8j - 3 to 8j + 4)
function automatic route_t park_node_route(int child, logic [ActionWidth-1:0] action);
  return make_route(1'b1, 128'(8 * child + 1) << 120, 16, action);
endfunction

// A /7 from child j into child j + 1, below the full level 1 node of each
function automatic route_t park_split_route(int child, logic [ActionWidth-1:0] action);
  return byte_route(1'b1, 8 * child + 4, 7, action);
endfunction

// The reports of a run of commands: all of one kind, level and page, and as many as expected.
// A page of -1 takes the page of the first report.
task automatic park_check_reports(int unsigned first, int unsigned last, logic [7:0] kind,
                                  int level, inout int page, input int expected, string what);
  /*verilator no_inline_task*/
  int seen = 0;
  int wrong = 0;
  for (int unsigned s = first; s < last; s++) begin
    foreach (u_cpu.records[s].reports[r]) begin
      block_entry_t entry = u_cpu.records[s].reports[r];
      int entry_page = int'(entry.block) / PageBlocks;
      if (page < 0) page = entry_page;
      seen++;
      if (entry.kind != kind || int'(entry.level) != level || entry_page != page) begin
        wrong++;
        if (wrong <= 3) begin
          report_error($sformatf("%s: command %0d reports kind %0d %s in page %0d, expected kind %0d level %0d page %0d",
                                 what, s, entry.kind, show_block(entry), entry_page, kind, level,
                                 page));
        end
      end
    end
  end
  check(seen == expected, $sformatf("%s: %0d block reports, expected %0d", what, seen, expected));
endtask

// One batch of updates that must all complete done
task automatic park_batch(logic [7:0] op, int slots[$], route_t routes[$], int level, inout int page,
                          input int blocks, string what);
  /*verilator no_inline_task*/
  int unsigned first = u_cpu.cmd_prod;
  int unsigned seq;
  foreach (slots[n]) send_update(op, slots[n], routes[n], 1, seq);
  wait_all_complete(1_000_000);
  check_statuses(first, u_cpu.cmd_prod, CplDone, what);
  park_check_reports(first, u_cpu.cmd_prod, op == OpAdd ? ReportGrant : ReportFree, level, page,
                     blocks, what);
endtask

// Routes of one cycling set: a /7 over groups 0 and 1 and one over groups 2 and 3 of each leaf
function automatic void park_cycle_set(int set, int round, ref int slots[$], ref route_t routes[$]);
  slots.delete();
  routes.delete();
  for (int leaf = 0; leaf < ParkCycleLeaves; leaf++) begin
    logic family = 1'(leaf % 2);
    int slot = park_cycle_slot(set, leaf);
    slots.push_back(slot);
    routes.push_back(byte_route(family, 60, 7, 20'(64 + 32 * set + round % 32)));
    slots.push_back(slot);
    routes.push_back(byte_route(family, 188, 7, 20'(128 + 32 * set + leaf)));
  end
endfunction

// Commands first to last - 1 of a list
function automatic void park_range(int all_slots[$], route_t all_routes[$], int first, int last,
                                   ref int slots[$], ref route_t routes[$]);
  slots.delete();
  routes.delete();
  for (int n = first; n < last; n++) begin
    slots.push_back(all_slots[n]);
    routes.push_back(all_routes[n]);
  end
endfunction

// Waits for the allocator's purges, then checks that no FIFO holds an entry of the page and that
// its return count has started again
task automatic park_purged(int page, string where);
  /*verilator no_inline_task*/
  longint unsigned waited = cycle;
  while (u_dut.u_spare_alloc.purge_q != '0 && cycle - waited < 100_000) @(posedge clk);
  check(u_dut.u_spare_alloc.purge_q == '0, {where, ": the purges did not end"});
  check(u_dut.u_spare_alloc.page_waiting_q[page] == '0
        && u_dut.u_spare_alloc.page_returns_q[page] == '0, $sformatf(
        "%s: page %0d has entries waiting or a return count after the purge", where, page));
endtask

task automatic park_traffic(int percent);
  /*verilator no_inline_task*/
  traffic_sets = {routes_cpu};
  start_traffic(0, percent);
endtask

// Each return of the page starts a purge of its entries, so its return count starts again from
// zero once the purge has ended, and the page is never parked, not even with +PARK_LOOPS=254. The
// default of four rounds keeps the run short, because each round is about 34,000 cycles of 256
// updates.
task automatic test_update_parked_page();
  /*verilator no_inline_task*/
  int loops = 4;
  int percent = 30;
  bit plant = $test$plusargs("PLANT_PARK_EXPECT");
  bit parked;
  string expected_state;
  list_entry_t list[$];
  logic [7:0] bytes[$];
  int slots[$];
  route_t routes[$];
  int node_slots[$];
  route_t node_routes[$];
  int split_slots[$];
  route_t split_routes[$];
  int unsigned seq;
  int unsigned stale_before;
  int level_one_page = -1;
  int parked_page = -1;
  int level_two_page = -1;
  int page;
  int chain_slot = park_cycle_slot(0, 1);
  route_t chain_node = make_route(1'b1, 128'h2100 << 112, 16, 20'h000C0);
  route_t chain_two = make_route(1'b1, 128'h2100_80 << 104, 24, 20'h000C1);
  route_t chain_three = make_route(1'b1, 128'h2100_8040 << 96, 32, 20'h000C2);
  longint unsigned loop_start;

  void'($value$plusargs("PARK_LOOPS=%d", loops));
  void'($value$plusargs("PARK_TRAFFIC=%d", percent));
  parked = plant;
  expected_state = "in the pool";
  if (parked) expected_state = "parked";
  watchdog_cycles = 4_000_000 + longint'(loops) * 120_000;
  pool_bring_up(ParkPoolPages);

  wide_leaf_bytes(bytes);
  for (int leaf = 0; leaf < ParkSetupLeaves; leaf++) begin
    directed_leaf(park_setup_slot(leaf), leaf, bytes, 1, 0, list);
  end
  for (int set = 0; set < 2; set++) begin
    for (int leaf = 0; leaf < ParkCycleLeaves; leaf++) begin
      directed_leaf(park_cycle_slot(set, leaf), park_cycle_index(set, leaf), bytes, 1,
                    leaf % 4 == 0 ? 20'(200 + leaf / 4 + 8 * set) : 0, list);
    end
  end
  load_list(list, 64, "parked page leaves");
  park_traffic(percent);

  // Level 1 nodes full at two bounds in children 0 to 27 of every setup leaf
  for (int leaf = 0; leaf < ParkSetupLeaves; leaf++) begin
    for (int child = 0; child < ParkSetupChildren; child++) begin
      node_slots.push_back(park_setup_slot(leaf));
      node_routes.push_back(park_node_route(child, 20'(child + 1)));
    end
  end
  park_batch(OpAdd, node_slots, node_routes, 1, level_one_page, 4 * ParkSetupLeaves,
             "full level 1 nodes");

  // Each /7 takes a level 2 block for two of those nodes: 64 of them fill one page, the
  // other 6 start the next
  for (int leaf = 0; leaf < ParkSetupLeaves; leaf++) begin
    for (int child = 0; child < ParkSetupChildren; child += 2) begin
      split_slots.push_back(park_setup_slot(leaf));
      split_routes.push_back(park_split_route(child, 20'(32 + child)));
    end
  end
  park_range(split_slots, split_routes, 0, 64, slots, routes);
  park_batch(OpAdd, slots, routes, 2, parked_page, 128, "level 2 blocks of the first page");
  check(parked_page != level_one_page, $sformatf("level 2 took page %0d, which level 1 holds",
                                                 parked_page));
  park_range(split_slots, split_routes, 64, ParkLevelTwoRoutes, slots, routes);
  park_batch(OpAdd, slots, routes, 2, level_two_page, 12, "level 2 blocks of the next page");
  check(level_two_page != parked_page && level_two_page != level_one_page, $sformatf(
        "level 2 went on in page %0d, pages %0d and %0d are taken", level_two_page,
        level_one_page, parked_page));
  check_spare_registers(0, "every pool page taken");
  $display("[%0d] level 1 holds page %0d, level 2 pages %0d and %0d", cycle, level_one_page,
           parked_page, level_two_page);

  // A current entry of the level 2 page goes into the level 2 FIFO ahead of the first page's
  // 128 entries, and the first page returns to the pool with them waiting
  park_range(split_slots, split_routes, 64, 65, slots, routes);
  park_batch(OpDelete, slots, routes, 2, level_two_page, 2, "current entries ahead");
  park_range(split_slots, split_routes, 0, 64, slots, routes);
  park_batch(OpDelete, slots, routes, 2, parked_page, 128, "first level 2 page emptied");
  check_spare_registers(1, "first level 2 page back in the pool");
  park_range(split_slots, split_routes, 65, ParkLevelTwoRoutes, slots, routes);
  park_batch(OpDelete, slots, routes, 2, level_two_page, 10, "rest of the level 2 blocks");
  park_batch(OpDelete, node_slots, node_routes, 1, level_one_page, 4 * ParkSetupLeaves,
             "level 1 nodes emptied");
  check(ledger.live_count() == 0, $sformatf("%0d blocks live after the setup",
                                            ledger.live_count()));
  check_spare_registers(1, "setup withdrawn");

  // Set A takes the level 1 page's 20 recycled blocks and its 108 unused ones
  park_cycle_set(0, 0, slots, routes);
  park_batch(OpAdd, slots, routes, 1, level_one_page, 128, "set A fills the level 1 page");
  check_spare_registers(1, "level 1 page full");

  // Every round returns the page to the pool once more through level 1. The purge of its return
  // must leave no entry of it in any FIFO and restart its return count.
  loop_start = cycle;
  for (int round = 1; round <= loops; round++) begin
    string where = $sformatf("round %0d", round);
    page = parked_page;
    park_cycle_set(1, round, slots, routes);
    park_batch(OpAdd, slots, routes, 1, page, 128, {where, ": set B takes the returned page"});
    check_spare_registers(0, {where, ": set B added"});
    page = level_one_page;
    park_cycle_set(0, round - 1, slots, routes);
    park_batch(OpDelete, slots, routes, 1, page, 128, {where, ": set A deleted"});
    check_spare_registers(1, {where, ": set A deleted"});
    park_cycle_set(0, round, slots, routes);
    park_batch(OpAdd, slots, routes, 1, page, 128, {where, ": set A takes its page again"});
    check_spare_registers(0, {where, ": set A added"});
    page = parked_page;
    park_cycle_set(1, round, slots, routes);
    park_batch(OpDelete, slots, routes, 1, page, 128, {where, ": set B deleted"});
    check_spare_registers(1, {where, ": set B deleted"});
    park_purged(parked_page, where);
    if (round % 16 == 0 || round == loops) begin
      $display("[%0d] round %0d: page %0d returned %0d times, %0d cycles a round", cycle, round,
               parked_page, 1 + round, (cycle - loop_start) / longint'(round));
    end
  end

  // Spare levels 1 to 3 under child 4 of an IPv6 leaf of set A. The level 1 block is there
  // already and the level 2 block is the current entry at the level 2 FIFO's head.
  update_done(OpAdd, chain_slot, chain_node, 0, 0, "chain level 1 node", seq);
  update_done(OpAdd, chain_slot, chain_two, 1, 0, "chain level 2 node", seq);
  park_check_reports(seq, seq + 1, ReportGrant, 2, level_two_page, 1, "chain level 2 grant");
  check_spare_registers(1, "before the level 3 add");

  // Every other pool page is owned. The level 3 add must complete done with a block of the
  // returned page, and with no stale answer, as the page is not parked.
  alloc_traffic(null);
  stale_before = pool_answers_stale;
  update_done(OpAdd, chain_slot, chain_three, 1, 0, "level 3 add with one page in the pool", seq);
  park_check_reports(seq, seq + 1, ReportGrant, 3, parked_page, 1, "level 3 grant");
  $display("[%0d] level 3 add after %0d returns: %0d stale answers, page %0d expected %0s", cycle,
           1 + loops, pool_answers_stale - stale_before, parked_page, expected_state);
  if (parked) begin
    check(pool_answers_stale - stale_before >= 1, $sformatf(
          "level 3 add met %0d stale answers, expected one for the parked page",
          pool_answers_stale - stale_before));
  end else begin
    check(pool_answers_stale == stale_before, $sformatf(
          "level 3 add met %0d stale answers with the page not parked",
          pool_answers_stale - stale_before));
  end
  check_spare_registers(0, "level 3 took the page");
  update_lookups(3000, 1, 100);
endtask

initial begin
  #1;
  if (test_name == "update_parked_page") begin
    test_known = 1;
    load_direct = 1;
    test_update_parked_page();
    finish_test();
  end
end
