// Top-level tests of the spare pool size, page owners, allocator retries, replace and action-read ECC

localparam logic [15:0] SpareFreePagesReg = 16'h250;
localparam logic [15:0] SparePoolSizeReg = 16'h254;
localparam int PageBlocks = SparePageNodes / SpareBlockNodes;
localparam int PageActions = SparePageNodes * 8;

// Lookups accepted per probe range, to show that each child of a node was looked up
int probe_slot[$];
logic [KeyWidth-1:0] probe_low[$];
logic [KeyWidth-1:0] probe_high[$];
int unsigned probe_hits[$];

always @(posedge clk) begin
  if (rst_n && req_valid && req_ready) begin
    foreach (probe_slot[n]) begin
      if (probe_slot[n] == int'({req_family, req_vrf}) && req_addr >= probe_low[n] &&
          req_addr <= probe_high[n])
        probe_hits[n]++;
    end
  end
end

function automatic void add_probe(int slot, route_t route);
  logic [KeyWidth-1:0] span = ~length_mask(int'(route.len));
  probe_slot.push_back(slot);
  probe_low.push_back(route.addr);
  probe_high.push_back(route.addr | span);
  probe_hits.push_back(0);
endfunction

task automatic check_probes(string what);
  /*verilator no_inline_task*/
  foreach (probe_slot[n]) begin
    check(probe_hits[n] > 0, $sformatf("%s: no lookup in vrf %0d family %0d %h to %h", what,
                                       probe_slot[n][VrfWidth-1:0], probe_slot[n][VrfWidth],
                                       probe_low[n], probe_high[n]));
    probe_hits[n] = 0;
  end
endtask

// Lookups from an idle pipeline, with every probe range hit among them
task automatic probe_lookups(int count, string what);
  /*verilator no_inline_task*/
  drain();
  foreach (probe_hits[n]) probe_hits[n] = 0;
  run_lookups(count, 1, 100);
  check_probes(what);
endtask

// Table words of software spare pages
function automatic list_entry_t spare_node_entry(int node, logic [31:0] bounds[$], int lengths[$],
                                                 int slots[$], int child_block,
                                                 logic [7:0] occupancy);
  logic [TableWriteDataWidth-1:0] data = '0;
  foreach (bounds[i]) begin
    data[182+32*i+:32] = bounds[i];
    data[109+10*i+:10] = 10'd1;
  end
  data[181:179] = 3'(bounds.size());
  data[108:96] = 13'(child_block);
  data[95:88] = occupancy;
  foreach (lengths[j]) begin
    data[24+8*j+:8] = 8'(lengths[j]);
    data[3*j+:3] = 3'(slots[j]);
  end
  return table_entry(8'h70, node, data);
endfunction

function automatic list_entry_t spare_action_entry(int node, int slot,
                                                   logic [ActionWidth-1:0] action);
  return table_entry(8'h71, node * 8 + slot, TableWriteDataWidth'(action));
endfunction

function automatic list_entry_t owner_entry(int page, int level);
  logic [TableWriteDataWidth-1:0] data = '0;
  data[2:0] = level == 0 ? 3'b000 : {1'b1, 2'(level)};
  return table_entry(8'h72, page, data);
endfunction

// Leaf word of one-byte bounds whose spare pointer 0 names a block
function automatic logic [TableWriteDataWidth-1:0] pointing_leaf(logic [7:0] bytes[$], int index,
                                                                 int block,
                                                                 logic [7:0] occupancy);
  logic [TableWriteDataWidth-1:0] word = node_word(bytes, 1, 0, leaf_action_base(index));
  word[420+:13] = 13'(block);
  word[388+:8] = occupancy;
  return word;
endfunction

// Reset with SPARE_POOL_SIZE written during init. Tests that load spare pages by hand
// keep them out of the allocator's pool this way.
task automatic bring_up_software_pages(int size);
  /*verilator no_inline_task*/
  logic [31:0] value;
  apply_reset(8);
  u_cpu.reg_read(SparePoolSizeReg, value);
  check(value[6:0] == 7'd64, $sformatf("SPARE_POOL_SIZE reads %h after reset, size 64 expected",
                                       value));
  u_cpu.reg_write(SparePoolSizeReg, 32'(size));
  u_cpu.reg_read(RegStatus, value);
  check(!value[0], "init_done already set when SPARE_POOL_SIZE was written");
  wait_init();
  u_cpu.setup_rings();
endtask

// The same with a fresh directed state
task automatic pool_bring_up(int size);
  /*verilator no_inline_task*/
  arl_tb_route_set empty = new();
  int in_effect = size > 64 ? 64 : size;
  bring_up_software_pages(size);
  expect_register(SparePoolSizeReg, 32'h007F_007F, {9'd0, 7'(in_effect), 9'd0, 7'(in_effect)},
                  "SPARE_POOL_SIZE after init");
  expect_register(SpareFreePagesReg, 32'h7F, 32'(in_effect), "SPARE_FREE_PAGES after init");
  ledger = new();
  load_resolver();
  routes_now = empty;
  model_now = new(routes_now, tables_now);
  routes_cpu = new();
  traffic_sets = {routes_cpu};
  $display("[%0d] pool of %0d pages, software pages from %0d", cycle, in_effect, in_effect);
endtask

// Every block named by a report of these commands lies in a pool page
task automatic check_report_pages(int unsigned first, int unsigned last, int size, string what);
  /*verilator no_inline_task*/
  int named = 0;
  for (int unsigned s = first; s < last; s++) begin
    if (!u_cpu.records.exists(s)) continue;
    foreach (u_cpu.records[s].reports[r]) begin
      block_entry_t entry = u_cpu.records[s].reports[r];
      named++;
      if (int'(entry.block) / PageBlocks >= size) begin
        report_error($sformatf("%s: command %0d reports %s in software page %0d", what, s,
                               show_block(entry), int'(entry.block) / PageBlocks));
      end
    end
  end
  $display("[%0d] %s: %0d block reports, all in pool pages", cycle, what, named);
endtask

// A bulk load or commit expected to end with a status; lookups in its window may
// see the tables before or after it
task automatic windowed_expect(logic [511:0] command, arl_tb_model after, logic [7:0] expected,
                               string what);
  /*verilator no_inline_task*/
  int unsigned seq;
  logic [7:0] status;
  model_next  = after;
  window_open = 1;
  u_cpu.submit(command, 0, seq);
  u_cpu.wait_completion(seq, 60000, status);
  model_now   = after;
  window_open = 0;
  model_next  = null;
  check(status == expected, $sformatf("%s: command %0d completed with %h, expected %h", what, seq,
                                      status, expected));
endtask

task automatic alloc_traffic(arl_tb_route_set extra);
  /*verilator no_inline_task*/
  traffic_sets = {routes_cpu};
  if (extra != null) traffic_sets.push_back(extra);
  start_traffic(1, 100);
endtask

// Design review row 12 with decision A: software pages above the pool
task automatic test_software_spare_page();
  /*verilator no_inline_task*/
  int Size = 2;
  list_entry_t list[$];
  list_entry_t targets[$];
  block_entry_t releases[$];
  int delta_slot[$];
  logic [7:0] delta_op[$];
  route_t delta_route[$];
  logic [7:0] bytes[$];
  int unsigned seq;
  int unsigned first;
  int unsigned commit_seq;
  int soft_slot = directed_slot(0, 0);
  int chain = directed_slot(9, 1);
  int soft_page = Size;
  int soft_block = soft_page * PageBlocks;
  int soft_node = soft_block * SpareBlockNodes;
  int adders[$];
  route_t soft_routes[$];
  route_t deepest;
  arl_tb_route_set soft_keys = new();
  arl_tb_resolver_tables tables_after;
  arl_tb_model after;
  block_entry_t victim;
  int live_node;
  logic [31:0] value;
  longint unsigned list_addr;

  pool_bring_up(Size);

  // A write after init changes the size field only
  u_cpu.reg_write(SparePoolSizeReg, 32'd70);
  expect_register(SparePoolSizeReg, 32'h007F_007F, {9'd0, 7'(Size), 9'd0, 7'd64},
                  "SPARE_POOL_SIZE written above 64 after init");
  u_cpu.reg_write(SparePoolSizeReg, 32'd5);
  expect_register(SparePoolSizeReg, 32'h007F_007F, {9'd0, 7'(Size), 9'd0, 7'd5},
                  "SPARE_POOL_SIZE written after init");

  // Software node at level 1 in the first software page: 10/8, 10.128/9, 192.168/16
  soft_routes = {make_route(0, 128'h0A00_0000, 8, 20'h00040),
                 make_route(0, 128'h0A80_0000, 9, 20'h00041),
                 make_route(0, 128'hC0A8_0000, 16, 20'h00042)};
  directed_leaf(soft_slot, 0, '{}, 1, 20'h00043, list);
  list.push_back(owner_entry(soft_page, 1));
  list.push_back(spare_node_entry(soft_node, '{32'h0A00_0000, 32'h0A80_0000, 32'h0B00_0000,
                                              32'hC0A8_0000, 32'hC0A9_0000},
                                  '{0, 8, 9, 0, 16, 0}, '{0, 0, 1, 0, 2, 0}, 0, 8'h00));
  foreach (soft_routes[n]) begin
    list.push_back(spare_action_entry(soft_node, n, soft_routes[n].action));
    soft_keys.add(soft_slot[VrfWidth-1:0], 1'b0, soft_routes[n]);
  end

  // Leaves whose adds take blocks from the pool
  wide_leaf_bytes(bytes);
  for (int n = 0; n < 6; n++) begin
    adders.push_back(directed_slot(1 + n, n % 2));
    directed_leaf(adders[n], 1 + n, bytes, 1, n % 3 == 0 ? 20'(32'h310 + n) : 0, list);
  end
  directed_leaf(chain, 9, '{}, 1, 20'h00320, list);
  u_cpu.bulk_load(list, 64, "software spare page and directed leaves");
  alloc_traffic(soft_keys);
  repeat (300) @(posedge clk);

  // Commit the leaf that points at the software node
  targets = {table_entry(8'h60, leaf_address(0), pointing_leaf('{}, 0, soft_block, 8'h01))};
  foreach (soft_routes[n]) begin
    delta_slot.push_back(soft_slot);
    delta_op.push_back(OpAdd);
    delta_route.push_back(soft_routes[n]);
  end
  commit_with_releases(targets, releases, delta_slot, delta_op, delta_route, commit_seq);
  u_cpu.expect_completion(commit_seq, CplDone, "commit of a leaf over a software page");
  check(u_cpu.records[commit_seq].reports.size() == 0, "commit with no release list reported blocks");
  repeat (500) @(posedge clk);

  // Adds at level 1 next to the software node
  first = u_cpu.cmd_prod;
  foreach (adders[n]) begin
    logic family = adders[n] >> VrfWidth;
    update_done(OpAdd, adders[n], byte_route(family, 60, 7, 20'(32'h330 + n)), 2, 0,
                "pool add, groups 0 and 1", seq);
    update_done(OpAdd, adders[n], byte_route(family, 188, 7, 20'(32'h340 + n)), 2, 0,
                "pool add, groups 2 and 3", seq);
  end
  check_report_pages(first, u_cpu.cmd_prod, Size, "first adds");
  drain();

  // Refused table writes in a pool page, aimed at words that live routes read
  victim = u_cpu.records[first].reports[0];
  live_node = int'(victim.block) * SpareBlockNodes + (victim.position == 0 ? 7 : 0);
  $display("[%0d] refusals aim at %s, node %0d", cycle, show_block(victim), live_node);
  alloc_traffic(soft_keys);
  for (int kind = 0; kind < 3; kind++) begin
    list_entry_t bad;
    case (kind)
      0: bad = table_entry(8'h70, live_node, {TableWriteDataWidth / 32{32'hDEAD_BEEF}});
      1: bad = table_entry(8'h71, live_node * 8, TableWriteDataWidth'(20'hC0000));
      default: bad = owner_entry(int'(victim.block) / PageBlocks, 0);
    endcase
    list.delete();
    list.push_back(next_hop_entry(8'h40, 32'h4000_0000 | 32'(kind + 1)));
    list.push_back(bad);
    list.push_back(next_hop_entry(8'h41, 32'h4100_0000 | 32'(kind + 1)));
    tables_after = tables_now.copy();
    tables_after.apply(list[0]);
    submit_list(list, list_addr);
    after = new(model_now.routes, tables_after);
    windowed_expect(command_bulk_load(list_addr, list.size()), after, CplBadCommand,
                    $sformatf("bulk load of table %02h in pool page %0d", bad.table_id,
                              int'(victim.block) / PageBlocks));
    tables_now = tables_after;
    expect_register(RegStatus, 32'h4, 32'h4, "skipping after a refused bulk load");
    resume_when_idle();
  end
  expect_command(command_fence(), CplDone, "fence after refused bulk loads");

  // Commit targets in a pool page: nothing written and nothing released
  for (int kind = 0; kind < 3; kind++) begin
    case (kind)
      0: targets = {table_entry(8'h70, live_node, '0)};
      1: targets = {table_entry(8'h71, live_node * 8, '0)};
      default: targets = {owner_entry(int'(victim.block) / PageBlocks, 0)};
    endcase
    releases = {victim};
    delta_slot.delete();
    commit_with_releases(targets, releases, delta_slot, delta_op, delta_route, commit_seq);
    u_cpu.expect_completion(commit_seq, CplBadCommand, $sformatf(
                            "commit target of table %02h in a pool page", targets[0].table_id));
    expect_register(RegStatus, 32'h4, 32'h4, "skipping after a refused commit");
    resume_when_idle();
  end
  releases.delete();
  expect_command(command_fence(), CplDone, "fence after refused commits");
  repeat (1000) @(posedge clk);

  // Deletes that free blocks and adds that take them again
  first = u_cpu.cmd_prod;
  for (int n = 0; n < 3; n++) begin
    logic family = adders[n] >> VrfWidth;
    update_done(OpDelete, adders[n], byte_route(family, 60, 7, 0), 0, 2, "pool delete", seq);
    update_done(OpDelete, adders[n], byte_route(family, 188, 7, 0), 0, 2, "pool delete", seq);
  end
  for (int n = 0; n < 3; n++) begin
    logic family = adders[n] >> VrfWidth;
    update_done(OpAdd, adders[n], byte_route(family, 124, 7, 20'(32'h350 + n)), 2, 0,
                "pool add on recycled blocks", seq);
  end
  check_report_pages(first, u_cpu.cmd_prod, Size, "deletes and adds");

  // Three spare levels need three pages and the pool holds two: level 3 finds none
  first = u_cpu.cmd_prod;
  update_done(OpAdd, chain, make_route(1, 128'h4000 << 112, 2, 20'h00360), 1, 0, "chain level 1",
              seq);
  update_done(OpAdd, chain, make_route(1, 128'h5000 << 112, 4, 20'h00361), 1, 0, "chain level 2",
              seq);
  check(count_reports(u_cpu.records[seq], ReportGrant, 2) == 1, "chain level 2 took no level 2 block");
  expect_register(SpareFreePagesReg, 32'h7F, 32'h0, "SPARE_FREE_PAGES with both pool pages taken");
  deepest = make_route(1, 128'h5400 << 112, 6, 20'h00362);
  update_fails(OpAdd, chain, deepest, CplRebuild, "level 3 block with no pool page left", seq);
  check_report_pages(first, u_cpu.cmd_prod, Size, "chain");
  update_lookups(2000, 1, 100);
  resume_when_idle();
  alloc_traffic(soft_keys);

  // Withdraw every added route while the software node keeps answering
  first = u_cpu.cmd_prod;
  foreach (adders[n]) begin
    route_t routes[$] = routes_cpu.routes[adders[n]];
    foreach (routes[r]) if (routes[r].len != 0) send_update(OpDelete, adders[n], routes[r], 1, seq);
  end
  update_done(OpDelete, chain, make_route(1, 128'h5000 << 112, 4, 0), 0, 1, "chain delete", seq);
  update_done(OpDelete, chain, make_route(1, 128'h4000 << 112, 2, 0), 0, 1, "chain delete", seq);
  wait_all_complete(200000);
  check_statuses(first, u_cpu.cmd_prod, CplDone, "withdrawal");
  check_report_pages(first, u_cpu.cmd_prod, Size, "withdrawal");
  check(ledger.live_count() == 0, $sformatf("%0d blocks live after the withdrawal",
                                            ledger.live_count()));
  update_lookups(3000, 1, 100);

  // A pool of no page: an add that needs a block completes rebuild needed
  pool_bring_up(0);
  list.delete();
  directed_leaf(adders[0], 1, '{8'h0A, 8'h0B}, 1, 20'h00370, list);
  u_cpu.bulk_load(list, 8, "leaf with fixed bounds");
  alloc_traffic(null);
  update_fails(OpAdd, adders[0], make_route(0, 128'h0A01_0000, 16, 20'h00371), CplRebuild,
               "add that needs a block with an empty pool", seq);
  update_lookups(1000, 1, 100);
  resume_when_idle();
  alloc_traffic(null);
  update_done(OpAdd, adders[0], make_route(0, 128'h0A00_0000, 8, 20'h00372), 0, 0,
              "add on fixed bounds with an empty pool", seq);
  update_lookups(2000, 1, 100);
endtask

// Decision A, page owner ordering: a software page moves from level 1 to level 2
task automatic test_owner_order();
  /*verilator no_inline_task*/
  int Size = 2;
  list_entry_t list[$];
  list_entry_t targets[$];
  block_entry_t releases[$];
  int delta_slot[$];
  logic [7:0] delta_op[$];
  route_t delta_route[$];
  int unsigned seq;
  int unsigned commit_seq;
  int slot = directed_slot(0, 0);
  int near = directed_slot(1, 0);
  int upper_page = Size;
  int moved_page = Size + 1;
  int upper_block = upper_page * PageBlocks;
  int moved_block = moved_page * PageBlocks;
  int old_node = moved_block * SpareBlockNodes;
  int upper_node = upper_block * SpareBlockNodes;
  int lower_node = moved_block * SpareBlockNodes + 1;
  bit early = $test$plusargs("PROBE_OWNER_EARLY");
  bit ahead = $test$plusargs("PROBE_OWNER_AHEAD");
  route_t old_routes[$];
  route_t new_routes[$];
  arl_tb_route_set keys = new();
  longint unsigned list_addr;

  pool_bring_up(Size);

  // Old subtree: one level 1 node in the page that will move
  old_routes = {make_route(0, 128'h0A00_0000, 8, 20'h00050), make_route(0, 128'h0A80_0000, 9,
                                                                       20'h00051)};
  directed_leaf(slot, 0, '{}, 1, 20'h00052, list);
  directed_leaf(near, 1, '{}, 1, 20'h00053, list);
  list.push_back(owner_entry(moved_page, 1));
  list.push_back(spare_node_entry(old_node, '{32'h0A00_0000, 32'h0A80_0000, 32'h0B00_0000},
                                  '{0, 8, 9, 0}, '{0, 0, 1, 0}, 0, 8'h00));
  foreach (old_routes[n]) begin
    list.push_back(spare_action_entry(old_node, n, old_routes[n].action));
    keys.add(slot[VrfWidth-1:0], 1'b0, old_routes[n]);
  end
  u_cpu.bulk_load(list, 16, "old subtree");

  // New routes 20/8 at level 1 and 20.1/16 at level 2, keyed from the start
  new_routes = {make_route(0, 128'h1400_0000, 8, 20'h00054), make_route(0, 128'h1401_0000, 16,
                                                                       20'h00055)};
  foreach (new_routes[n]) keys.add(slot[VrfWidth-1:0], 1'b0, new_routes[n]);
  alloc_traffic(keys);
  repeat (300) @(posedge clk);

  targets = {table_entry(8'h60, leaf_address(0), pointing_leaf('{}, 0, moved_block, 8'h01))};
  foreach (old_routes[n]) begin
    delta_slot.push_back(slot);
    delta_op.push_back(OpAdd);
    delta_route.push_back(old_routes[n]);
  end
  commit_with_releases(targets, releases, delta_slot, delta_op, delta_route, commit_seq);
  u_cpu.expect_completion(commit_seq, CplDone, "attach of the old subtree");
  repeat (1000) @(posedge clk);

  // A pool block next door, so the allocator works while the page changes hands
  update_done(OpAdd, near, make_route(0, 128'h0A00_0000, 8, 20'h00056), 1, 0, "add beside", seq);

  // Commit away the last pointer, then change the owner once its completion is posted
  targets = {table_entry(8'h60, leaf_address(0), pointing_leaf('{}, 0, 0, 8'h00))};
  foreach (delta_op[n]) delta_op[n] = OpDelete;
  list = {owner_entry(moved_page, 2)};
  if (ahead) begin
    // Probe only: the owner write goes ahead of the detach, while the leaf still points at the page
    submit_list(list, list_addr);
    u_cpu.submit(command_bulk_load(list_addr, 1), 0, seq);
    commit_with_releases(targets, releases, delta_slot, delta_op, delta_route, commit_seq);
    u_cpu.expect_completion(seq, CplDone, "owner change ahead of the detach");
    u_cpu.expect_completion(commit_seq, CplDone, "detach of the old subtree");
    $display("[%0d] probe: owner change ahead of the detach", cycle);
  end else if (early) begin
    // Probe only: the owner write is queued behind the detach before its completion
    commit_with_releases(targets, releases, delta_slot, delta_op, delta_route, commit_seq);
    submit_list(list, list_addr);
    u_cpu.submit(command_bulk_load(list_addr, 1), 0, seq);
    u_cpu.expect_completion(commit_seq, CplDone, "detach of the old subtree");
    u_cpu.expect_completion(seq, CplDone, "early owner change");
    $display("[%0d] probe: owner change queued behind the detach before its completion", cycle);
  end else begin
    commit_with_releases(targets, releases, delta_slot, delta_op, delta_route, commit_seq);
    u_cpu.expect_completion(commit_seq, CplDone, "detach of the old subtree");
    u_cpu.bulk_load(list, 1, "owner change after the detach completed");
  end
  repeat (1000) @(posedge clk);

  // New subtree: a level 1 node in the other software page over a level 2 node in the moved one
  list.delete();
  list.push_back(owner_entry(upper_page, 1));
  list.push_back(spare_node_entry(upper_node, '{32'h1400_0000, 32'h1500_0000}, '{0, 8, 0},
                                  '{0, 0, 0}, moved_block, 8'h02));
  list.push_back(spare_action_entry(upper_node, 0, new_routes[0].action));
  list.push_back(spare_node_entry(lower_node, '{32'h1401_0000, 32'h1402_0000}, '{0, 16, 0},
                                  '{0, 0, 0}, 0, 8'h00));
  list.push_back(spare_action_entry(lower_node, 0, new_routes[1].action));
  u_cpu.bulk_load(list, 16, "new subtree");
  repeat (500) @(posedge clk);

  targets = {table_entry(8'h60, leaf_address(0), pointing_leaf('{}, 0, upper_block, 8'h01))};
  delta_slot.delete();
  delta_op.delete();
  delta_route.delete();
  foreach (new_routes[n]) begin
    delta_slot.push_back(slot);
    delta_op.push_back(OpAdd);
    delta_route.push_back(new_routes[n]);
  end
  commit_with_releases(targets, releases, delta_slot, delta_op, delta_route, commit_seq);
  u_cpu.expect_completion(commit_seq, CplDone, "attach of the new subtree");
  repeat (1000) @(posedge clk);
  update_done(OpDelete, near, make_route(0, 128'h0A00_0000, 8, 0), 0, 1, "delete beside", seq);
  check_report_pages(0, u_cpu.cmd_prod, Size, "owner order");
  drain();
  traffic_sets = {routes_cpu, keys};
  run_lookups(3000, 1, 100);
endtask

// Throughput with adds that meet stale recycle entries or blocks in grace and run again
int unsigned retry_lost_slots = 0;
longint unsigned retry_from = 0;
longint unsigned retry_to = 0;
longint unsigned slot_cycles[$];

always @(posedge clk) begin
  if (rst_n && !req_ready && cycle >= retry_from && cycle < retry_to) begin
    retry_lost_slots++;
    if (slot_cycles.size() < 64) slot_cycles.push_back(cycle - retry_from);
  end
end

// Page of the blocks that these commands report, -1 when they name more than one
function automatic int report_page(int unsigned first, int unsigned last);
  int page = -2;
  for (int unsigned s = first; s < last; s++) begin
    foreach (u_cpu.records[s].reports[r]) begin
      int this_page = int'(u_cpu.records[s].reports[r].block) / PageBlocks;
      if (page == -2) page = this_page;
      else if (page != this_page) page = -1;
    end
  end
  return page;
endfunction

task automatic test_measure_retries();
  /*verilator no_inline_task*/
  int Leaves = PageBlocks / 4;
  int Pairs = 24;
  int Period = 2 * 533;
  list_entry_t list[$];
  logic [7:0] bytes[$];
  int slots[$];
  int unsigned seq;
  int unsigned first;
  int unsigned delete_seq[$];
  int unsigned add_seq[$];
  longint unsigned start;
  int old_page;
  int new_page;
  string timeline;
  real rate;
  real lost_per_pair;
  pool_bring_up(2);
  watchdog_cycles = 3_000_000;

  // Level 1 fills one pool page and takes the other for one more add
  wide_leaf_bytes(bytes);
  for (int n = 0; n <= Leaves; n++) begin
    slots.push_back(directed_slot(n, n % 2));
    directed_leaf(slots[n], n, bytes, 1, n % 4 == 0 ? 20'(200 + n / 4) : 0, list);
  end
  u_cpu.bulk_load(list, 64, "directed leaves");
  alloc_traffic(null);
  first = u_cpu.cmd_prod;
  for (int n = 0; n < Leaves; n++) begin
    logic family = slots[n] >> VrfWidth;
    send_update(OpAdd, slots[n], byte_route(family, 60, 7, 20'(n)), 1, seq);
    send_update(OpAdd, slots[n], byte_route(family, 188, 7, 20'(64 + n)), 1, seq);
  end
  wait_all_complete(400000);
  check_statuses(first, u_cpu.cmd_prod, CplDone, "pool fill");
  check_report_pages(first, u_cpu.cmd_prod, 2, "pool fill");
  old_page = report_page(first, u_cpu.cmd_prod);
  check(old_page >= 0, "the first 128 level 1 blocks do not share one page");
  first = u_cpu.cmd_prod;
  update_done(OpAdd, slots[Leaves], byte_route(slots[Leaves] >> VrfWidth, 60, 7, 20'h00090), 2, 0,
              "add that takes the second pool page", seq);
  new_page = report_page(first, u_cpu.cmd_prod);
  check(new_page >= 0 && new_page != old_page, $sformatf(
        "the add after a full page took blocks of page %0d, the full page is %0d", new_page,
        old_page));
  expect_register(SpareFreePagesReg, 32'h7F, 32'h0, "SPARE_FREE_PAGES with both pool pages taken");

  // Every route of the full page but one is deleted, so its blocks wait in the recycle FIFO
  first = u_cpu.cmd_prod;
  for (int n = 1; n < Leaves; n++) begin
    logic family = slots[n] >> VrfWidth;
    send_update(OpDelete, slots[n], byte_route(family, 60, 7, 0), 1, seq);
    send_update(OpDelete, slots[n], byte_route(family, 188, 7, 0), 1, seq);
  end
  send_update(OpDelete, slots[0], byte_route(0, 188, 7, 0), 1, seq);
  wait_all_complete(400000);
  check_statuses(first, u_cpu.cmd_prod, CplDone, "page emptying");
  check(ledger.live_count() == 4, $sformatf("%0d blocks live, expected 4", ledger.live_count()));
  drain();

  // Pairs of a delete and at once an add that needs the blocks it frees. The first delete
  // returns the old page to the pool, so the first add meets its stale FIFO entries.
  clear_statistics();
  start_traffic(1, 100);
  check(latency_exact, "latency is not checked exactly");
  repeat (300) @(posedge clk);
  start = cycle;
  measure_results = 0;
  measure_from = start + ExpectedLatency;
  measure_to = measure_from + Period * Pairs;
  retry_lost_slots = 0;
  slot_cycles.delete();
  retry_from = start;
  retry_to = start + Period * Pairs;
  for (int p = 0; p < Pairs; p++) begin
    while (cycle < start + Period * p) @(posedge clk);
    send_update(OpDelete, slots[0], byte_route(0, 60, 7, 0), 1, seq);
    delete_seq.push_back(seq);
    send_update(OpAdd, slots[0], byte_route(0, 60, 7, 20'(128 + p)), 1, seq);
    add_seq.push_back(seq);
  end
  while (cycle < measure_to + 10) @(posedge clk);
  wait_all_complete(100000);
  foreach (delete_seq[p]) begin
    u_cpu.expect_completion(delete_seq[p], CplDone, "delete ahead of an add");
    u_cpu.expect_completion(add_seq[p], CplDone, "add behind a delete");
    expect_blocks(delete_seq[p], 0, 2, "delete ahead of an add");
    expect_blocks(add_seq[p], 2, 0, "add behind a delete");
  end
  check(report_page(add_seq[0], add_seq[0] + 1) == new_page, $sformatf(
        "the add after the old page returned took blocks of page %0d, expected %0d",
        report_page(add_seq[0], add_seq[0] + 1), new_page));
  expect_register(SpareFreePagesReg, 32'h7F, 32'h1, "SPARE_FREE_PAGES after the old page returned");
  check_report_pages(delete_seq[0], u_cpu.cmd_prod, 2, "pairs");
  timeline = "";
  foreach (slot_cycles[n]) if (slot_cycles[n] >= Period && slot_cycles[n] < 2 * Period)
    timeline = {timeline, $sformatf(" %0d", slot_cycles[n] - Period)};
  $display("[%0d] slots of pair 1 in cycles after its delete was written:%s", cycle, timeline);
  rate = real'(measure_results) / real'(Period * Pairs);
  lost_per_pair = real'(retry_lost_slots) / real'(Pairs);
  $display("MEASURE retry_results_per_cycle=%0.4f lost_slots_per_pair=%0.2f latency_min=%0d latency_max=%0d",
           rate, lost_per_pair, latency_min, latency_max);
  check(rate >= 528.0 / 533.0, $sformatf(
        "%0.4f results per cycle with retrying adds, below 528/533", rate));
  // A delete and an add take eight slots, so more shows that an add ran again
  check(retry_lost_slots > 8 * Pairs, $sformatf(
        "%0d slots taken by %0d pairs, so no add ran again", retry_lost_slots, Pairs));
  check(latency_min == ExpectedLatency && latency_max == ExpectedLatency, $sformatf(
        "latency from %0d to %0d with retrying adds", latency_min, latency_max));
  drain();
  update_lookups(2000, 0, 90);
endtask

// Design review row 14 with decision D: a replace repoints children of two slots
task automatic replace_steps(int slot, logic [ActionWidth-1:0] base, arl_tb_route_set keys,
                             string where);
  /*verilator no_inline_task*/
  int unsigned seq;
  route_t wide = make_route(0, 128'h0A00_0000, 22, base);
  route_t half = make_route(0, 128'h0A00_0200, 23, 20'(base + 1));
  route_t replaced = wide;
  replaced.action = 20'(base + 2);
  update_done(OpAdd, slot, wide, 0, 0, {where, ": /22 over four children"}, seq);
  probe_lookups(800, {where, ": after the /22"});
  alloc_traffic(keys);
  update_done(OpAdd, slot, half, 0, 0, {where, ": /23 over two of them"}, seq);
  probe_lookups(800, {where, ": after the /23"});
  alloc_traffic(keys);
  update_done(OpDelete, slot, half, 0, 0, {where, ": /23 deleted with the /22 as replacement"},
              seq);
  probe_lookups(800, {where, ": after the /23 delete"});
  alloc_traffic(keys);
  update_done(OpAdd, slot, replaced, 0, 0, {where, ": /22 replaced"}, seq);
  if ($test$plusargs("PLANT_REPLACE_OLD")) begin
    int index = model_now.routes.find(slot, wide);
    if (index >= 0) model_now.routes.routes[slot][index].action = wide.action;
  end
  probe_lookups(1500, {where, ": after the replace"});
  alloc_traffic(keys);
  update_done(OpDelete, slot, replaced, 0, 0, {where, ": /22 deleted"}, seq);
  probe_lookups(800, {where, ": after the /22 delete"});
endtask

task automatic test_replace_two_slots();
  /*verilator no_inline_task*/
  list_entry_t list[$];
  logic [7:0] bytes[$];
  int unsigned seq;
  int fixed_slot = directed_slot(0, 0);
  int spare_slot = directed_slot(1, 0);
  arl_tb_route_set keys = new();
  directed_bring_up();
  for (int n = 0; n <= 4; n++) bytes = {bytes, 8'h0A, 8'h00, 8'(n)};
  directed_leaf(fixed_slot, 0, bytes, 3, 20'h00080, list);
  directed_leaf(spare_slot, 1, '{}, 1, 20'h00081, list);
  u_cpu.bulk_load(list, 8, "directed leaves");
  for (int n = 0; n < 4; n++) begin
    route_t child = make_route(0, 128'h0A00_0000 | (128'(n) << 8), 24, 0);
    add_probe(fixed_slot, child);
    add_probe(spare_slot, child);
    keys.add(fixed_slot[VrfWidth-1:0], 1'b0, child);
    keys.add(spare_slot[VrfWidth-1:0], 1'b0, child);
  end
  alloc_traffic(keys);

  // Spare node with bounds 10.0.0 to 10.0.4 at zero count: the node first fills up, takes a
  // child block, and keeps its bounds when the /24s that made them are deleted
  for (int n = 0; n < 4; n++) begin
    update_done(OpAdd, spare_slot, make_route(0, 128'h0A00_0000 | (128'(n) << 8), 24,
                                               20'(32'h90 + n)), n == 0 ? 1 : 0, 0,
                "/24 making a spare bound", seq);
  end
  update_done(OpAdd, spare_slot, byte_route(0, 20, 8, 20'h00094), 0, 0, "node at seven bounds", seq);
  update_done(OpAdd, spare_slot, byte_route(0, 30, 8, 20'h00095), 1, 0, "child block", seq);
  check(count_reports(u_cpu.records[seq], ReportGrant, 2) == 1, "the child block is not at level 2");
  for (int n = 0; n < 4; n++) begin
    update_done(OpDelete, spare_slot, make_route(0, 128'h0A00_0000 | (128'(n) << 8), 24, 0), 0, 0,
                "/24 delete leaving a zero-count bound", seq);
  end
  traffic_sets = {routes_cpu, keys};
  probe_lookups(1000, "spare node prepared");

  // Every step of the review's sequence, then lookups in all four children
  alloc_traffic(keys);
  replace_steps(fixed_slot, 20'h000A0, keys, "fixed level 5");
  alloc_traffic(keys);
  replace_steps(spare_slot, 20'h000B0, keys, "spare level 1");
  traffic_sets = {routes_cpu, keys};
  update_lookups(2000, 0, 90);
endtask

// Design review row 16 with decision E: uncorrectable action words read by a token
task automatic spare_action_flip(int address);
  /*verilator no_inline_task*/
  int page = address / PageActions;
  int row = address % PageActions;
  case (page)
    0: begin
      u_dut.u_spare_mem.u_pages.gen_page[0].u_action_ram.gen_behavioral.mem[row][0] ^= 1'b1;
      u_dut.u_spare_mem.u_pages.gen_page[0].u_action_ram.gen_behavioral.mem[row][1] ^= 1'b1;
    end
    1: begin
      u_dut.u_spare_mem.u_pages.gen_page[1].u_action_ram.gen_behavioral.mem[row][0] ^= 1'b1;
      u_dut.u_spare_mem.u_pages.gen_page[1].u_action_ram.gen_behavioral.mem[row][1] ^= 1'b1;
    end
    2: begin
      u_dut.u_spare_mem.u_pages.gen_page[2].u_action_ram.gen_behavioral.mem[row][0] ^= 1'b1;
      u_dut.u_spare_mem.u_pages.gen_page[2].u_action_ram.gen_behavioral.mem[row][1] ^= 1'b1;
    end
    3: begin
      u_dut.u_spare_mem.u_pages.gen_page[3].u_action_ram.gen_behavioral.mem[row][0] ^= 1'b1;
      u_dut.u_spare_mem.u_pages.gen_page[3].u_action_ram.gen_behavioral.mem[row][1] ^= 1'b1;
    end
    default: report_error($sformatf("no backdoor path to spare action %h", address));
  endcase
endtask

// The add aborts, writes nothing, and the commands behind it are skipped
task automatic abort_and_skip(int slot, route_t route, route_t other, int table_id, string what);
  /*verilator no_inline_task*/
  int unsigned seq;
  int unsigned delete_seq;
  logic [31:0] count;
  log_entry_t entries[$];
  bit overflow;
  update_fails(OpAdd, slot, route, CplEccAbort, what, seq);
  send_update(OpDelete, slot, other, 0, delete_seq);
  u_cpu.expect_completion(delete_seq, CplSkipped, {what, ": delete behind the abort"});
  expect_command(command_fence(), CplSkipped, {what, ": fence behind the abort"});
  expect_register(RegStatus, 32'h4, 32'h4, {what, ": skipping"});
  u_cpu.reg_read(RegEccUncorrectable, count);
  check(count > 0, {what, ": ECC_UNCORRECTABLE did not count the read"});
  read_error_log(entries, overflow);
  check(log_holds(entries, table_id, 1, SourceUpdate), $sformatf(
        "%s: no uncorrectable update entry of table %02h in the error log", what, table_id));
endtask

task automatic test_ecc_abort_action();
  /*verilator no_inline_task*/
  list_entry_t list[$];
  int unsigned seq;
  int four = directed_slot(0, 0);
  int six = directed_slot(1, 1);
  route_t upper = byte_route(0, 128, 1, 20'h000C0);
  route_t inner = make_route(0, 128'hC0A8_0000, 16, 20'h000C1);
  route_t chain[$];
  route_t replaced;
  int level_three = -1;
  int node;
  int live_before;
  bit plant = $test$plusargs("PLANT_ECC_NO_FAULT");
  directed_bring_up();
  directed_leaf(four, 0, '{8'h80}, 1, 20'h000C2, list);
  directed_leaf(six, 1, '{}, 1, 20'h000C3, list);
  u_cpu.bulk_load(list, 8, "directed leaves");
  alloc_traffic(null);

  // Level 5: 128/1 on the leaf's top child, its action in slot 0
  update_done(OpAdd, four, upper, 0, 0, "/1 on a fixed bound and the top of space", seq);

  // Spare levels 1 to 3 of IPv6 nodes full at two bounds, with F000::/4 on the top child of
  // the level 3 node, so every key from F000:: on wins there
  chain = {make_route(1, 128'hC000 << 112, 2, 20'h000D0), make_route(1, 128'hA000 << 112, 3,
                                                                      20'h000D1),
           make_route(1, 128'hE000 << 112, 3, 20'h000D2), make_route(1, 128'hD000 << 112, 4,
                                                                      20'h000D3),
           make_route(1, 128'hF000 << 112, 4, 20'h000D4)};
  foreach (chain[n]) begin
    update_done(OpAdd, six, chain[n], n % 2 == 0 ? 1 : 0, 0, "IPv6 chain", seq);
    if (n % 2 == 0) begin
      check(count_reports(u_cpu.records[seq], ReportGrant, n / 2 + 1) == 1, $sformatf(
            "IPv6 chain route %0d took no level %0d block", n, n / 2 + 1));
    end
  end
  for (int b = 0; b < PoolBlocks; b++) begin
    if (ledger.live.exists(b) && ledger.live[b].level == 3) level_three = b;
  end
  check(level_three >= 0, "no level 3 block after the chain");
  drain();
  add_probe(four, upper);
  add_probe(six, chain[4]);

  // The add's low bound wins at the leaf and reads the bad action word
  clear_ecc_counters();
  clear_error_log();
  plant_error(8'h63, leaf_action_base(0), 2);
  if (!plant) model_now.poisoned[four] = upper.addr;
  live_before = ledger.live_count();
  abort_and_skip(four, inner, upper, 8'h63, "add whose low bound reads a bad level 5 action");
  check(ledger.live_count() == live_before, "blocks changed hands in an aborted add");
  foreach (probe_hits[n]) probe_hits[n] = 0;
  alloc_traffic(null);
  repeat (2000) @(posedge clk);
  drain();
  check(probe_hits[0] > 0, "no lookup read the bad level 5 action");
  restore_planted();
  model_now.poisoned.delete(four);
  update_lookups(2000, 1, 100);
  resume_when_idle();

  // Spare level 3: node of level 2 child 2, its top child in slot 0
  node = level_three * SpareBlockNodes + 2;
  $display("[%0d] level 3 block %0d, node %0d, action %h", cycle, level_three, node, node * 8);
  clear_ecc_counters();
  clear_error_log();
  spare_action_flip(node * 8);
  planted.push_back('{8'h71, node * 8, '0});
  if (!plant) model_now.poisoned[six] = chain[4].addr;
  replaced = chain[4];
  replaced.action = 20'h000C4;
  abort_and_skip(six, replaced, chain[4], 8'h71,
                 "replace whose low bound reads a bad level 3 action");
  check(ledger.live_count() == live_before, "blocks changed hands in an aborted replace");
  foreach (probe_hits[n]) probe_hits[n] = 0;
  alloc_traffic(null);
  repeat (2000) @(posedge clk);
  drain();
  check(probe_hits[1] > 0, "no lookup read the bad level 3 action");
  spare_action_flip(node * 8);
  planted.delete();
  model_now.poisoned.delete(six);
  update_lookups(2000, 1, 100);
  resume_when_idle();

  // Both commands again on clean words
  alloc_traffic(null);
  update_done(OpAdd, four, inner, 1, 0, "add after the level 5 repair", seq);
  update_done(OpAdd, six, replaced, 0, 0, "replace after the level 3 repair", seq);
  update_done(OpDelete, four, inner, 0, 1, "delete of the added route", seq);
  drain();
  update_lookups(2000, 0, 90);
endtask

// Test selection
initial begin
  #1;
  if (test_name == "update_software_spare_page") begin
    test_known = 1;
    test_software_spare_page();
    finish_test();
  end
end

initial begin
  #1;
  if (test_name == "update_owner_order") begin
    test_known = 1;
    test_owner_order();
    finish_test();
  end
end

initial begin
  #1;
  if (test_name == "update_measure_retries") begin
    test_known = 1;
    test_measure_retries();
    finish_test();
  end
end

initial begin
  #1;
  if (test_name == "update_replace_two_slots") begin
    test_known = 1;
    test_replace_two_slots();
    finish_test();
  end
end

initial begin
  #1;
  if (test_name == "update_ecc_abort_action") begin
    test_known = 1;
    test_ecc_abort_action();
    finish_test();
  end
end
