// Top-level tests of interface rules where requests meet on one address or resource

// Lookups in flight as these tests follow them, oldest first
typedef struct packed {
  logic [VrfWidth:0] slot;
  logic [1:0] watch;
  logic settled;
  expect_t answer;
} iface_flight_t;

localparam logic [1:0] WatchNone = 2'd0;
localparam logic [1:0] WatchNew = 2'd1;
localparam logic [1:0] WatchOld = 2'd2;

iface_flight_t iface_flight[$];

// Set by the tests of this file only, so that the monitor below does no work in other tests. The
// model's prediction has side effects in some models (the ECC tests' model counts the lookups that
// read a planted word), so other tests must not predict here.
bit iface_monitor_on = 0;

// Results by VRF slot and status, counted as slot * 8 + status
int unsigned iface_slot_status[int];

// Results that differ from the model, per slot, for lookups accepted with no command in flight
int unsigned iface_slot_wrong[int];

// Lookups of one route's keys that must see it (WatchNew) or not yet (WatchOld)
int iface_watch_slot = -1;
route_t iface_watch_route;
logic [1:0] iface_watch_mode = WatchNone;
int unsigned iface_watch_checked[4];

// Next-hop records returned by forward results of one slot
int iface_hop_slot = -1;
bit iface_hops_seen[logic [NextHopWidth-1:0]];

// Acceptances in consecutive cycles of one VRF in both families, per VRF
int unsigned iface_family_switches[int];
longint unsigned iface_last_accept = 0;
int iface_last_slot = -1;

// Lookups of a bound of the routes in this set, in their own slot
arl_tb_route_set iface_bound_set;
int unsigned iface_bound_hits = 0;

function automatic int slot_status_count(int slot, result_status_e status);
  int index = slot * 8 + int'(status);
  return iface_slot_status.exists(index) ? int'(iface_slot_status[index]) : 0;
endfunction

function automatic bit key_on_bound(int slot, logic [KeyWidth-1:0] key);
  logic family = slot[VrfWidth];
  int width = family ? 128 : 32;
  logic [128:0] value = family ? {1'b0, key} : {97'd0, key[127:96]};
  logic [128:0] top = 129'd1 << width;
  if (iface_bound_set == null || !iface_bound_set.routes.exists(slot)) return 0;
  foreach (iface_bound_set.routes[slot][n]) begin
    route_t route = iface_bound_set.routes[slot][n];
    logic [128:0] low = family ? {1'b0, route.addr} : {97'd0, route.addr[127:96]};
    logic [128:0] high = low + (129'd1 << (width - int'(route.len)));
    if (value == low || (high < top && value == high)) return 1;
  end
  return 0;
endfunction

always @(posedge clk or negedge rst_n) begin
  if (!rst_n) begin
    iface_flight.delete();
  end else if (iface_monitor_on) begin
    if (res_valid && res_ready && iface_flight.size() > 0) begin
      iface_flight_t done;
      int index;
      done = iface_flight.pop_front();
      index = int'(done.slot) * 8 + int'(res_status);
      iface_slot_status[index] = iface_slot_status.exists(index) ? iface_slot_status[index] + 1 : 1;
      if (done.watch == WatchNew) begin
        check(res_len == iface_watch_route.len && res_action == iface_watch_route.action, $sformatf(
              "lookup tag %h accepted after the completion was written: len %0d action %05h, the added route is %h/%0d action %05h",
              res_tag, res_len, res_action, iface_watch_route.addr, iface_watch_route.len,
              iface_watch_route.action));
      end
      if (done.watch == WatchOld) begin
        check(res_len == 0, $sformatf(
              "lookup tag %h of an add that cannot have started yet: len %0d action %05h",
              res_tag, res_len, res_action));
      end
      iface_watch_checked[done.watch]++;
      if (done.settled && (res_status != done.answer.status || (res_status != ResError &&
          (res_len != done.answer.len || res_action != done.answer.action ||
           res_next_hop != done.answer.next_hop)))) begin
        iface_slot_wrong[int'(done.slot)] = iface_slot_wrong.exists(int'(done.slot)) ?
            iface_slot_wrong[int'(done.slot)] + 1 : 1;
      end
      if (int'(done.slot) == iface_hop_slot && res_status == ResForward)
        iface_hops_seen[res_next_hop] = 1'b1;
    end

    if (req_valid && req_ready) begin
      iface_flight_t entry;
      int slot;
      slot = int'({req_family, req_vrf});
      entry.slot = {req_family, req_vrf};
      entry.watch = WatchNone;
      entry.settled = model_now != null && flight_seq.size() == 0 && !window_open;
      entry.answer = entry.settled ? model_now.predict(req_vrf, req_family, req_addr, req_hash) : '0;
      if (iface_watch_mode != WatchNone && slot == iface_watch_slot &&
          prefix_contains(iface_watch_route.addr, int'(iface_watch_route.len), req_addr))
        entry.watch = iface_watch_mode;
      iface_flight.push_back(entry);
      if (iface_last_slot >= 0 && iface_last_accept + 1 == cycle &&
          iface_last_slot[VrfWidth-1:0] == req_vrf && iface_last_slot[VrfWidth] != req_family) begin
        iface_family_switches[int'(req_vrf)] = iface_family_switches.exists(int'(req_vrf)) ?
            iface_family_switches[int'(req_vrf)] + 1 : 1;
      end
      iface_last_slot = slot;
      iface_last_accept = cycle;
      if (key_on_bound(slot, req_addr)) iface_bound_hits++;
    end
  end
end

// Adds, replaces and deletes with bits the block must clear
// -----------------------------------------------------------------------------

// Bits below the route's length in the family's width, and for IPv4 key[95:0], at least one set
function automatic logic [KeyWidth-1:0] dirty_address(logic family, route_t route);
  logic [KeyWidth-1:0] noise = {$urandom, $urandom, $urandom, $urandom};
  logic [KeyWidth-1:0] address = route.addr | (noise & ~length_mask(int'(route.len)));
  if (!family) address[95:0] = noise[95:0] | 96'h1;
  return address;
endfunction

function automatic bit dirty_below_length(logic family, route_t route, logic [KeyWidth-1:0] address);
  logic [KeyWidth-1:0] width_mask = family ? {128{1'b1}} : {{32{1'b1}}, 96'd0};
  return ((address ^ route.addr) & width_mask) != '0;
endfunction

// As send_update, with the command's address replaced when dirty is set
task automatic send_dirty_update(logic [7:0] op, int slot, route_t route, bit dirty,
                                 output int unsigned seq, output logic [KeyWidth-1:0] address);
  /*verilator no_inline_task*/
  route_t other = '0;
  bit flag;
  logic [511:0] entry;
  if (op == OpAdd) flag = routes_cpu.find(slot, route) >= 0;
  else flag = routes_cpu.replacement_of(slot, route, other) >= 0;
  address = dirty ? dirty_address(slot[VrfWidth], route) : route.addr;
  entry = command_update(op, slot[VrfWidth-1:0], slot[VrfWidth], route, flag, other);
  entry[191:64] = address;
  u_cpu.armed_slot.push_back(slot);
  u_cpu.armed_op.push_back(op);
  u_cpu.armed_route.push_back(route);
  u_cpu.submit(entry, 0, seq);
  sent_slot[seq]  = slot;
  sent_route[seq] = route;
  sent_op[seq]    = op;
  routes_cpu.apply_update(slot, op, route);
endtask

task automatic test_update_dirty_address();
  /*verilator no_inline_task*/
  int slots[$];
  arl_tb_route_set dirty_keys = new();
  int dirty_done[3] = '{0, 0, 0};
  int below_done = 0;
  int low_done = 0;
  int family_done[2] = '{0, 0};
  int rebuilds = 0;
  update_case("skewed_mixed");
  image_root_slots("skewed_mixed", slots);
  check(slots.size() > 0, "case image has no root entry");
  stream_seed(int'($urandom_range(1_000_000)));
  iface_bound_set = dirty_keys;
  iface_bound_hits = 0;
  traffic_sets = {routes_cpu, dirty_keys, dirty_keys};
  start_traffic(0, 100);

  for (int n = 0; n < 90; n++) begin
    int slot = slots[$urandom_range(slots.size() - 1)];
    int choice = $urandom_range(99);
    int size = routes_cpu.routes.exists(slot) ? routes_cpu.routes[slot].size() : 0;
    bit dirty = $urandom_range(99) < 80;
    int kind = 0;
    logic [7:0] op = OpAdd;
    logic [7:0] status;
    logic [KeyWidth-1:0] address;
    route_t route;
    int unsigned seq;
    if (choice < 45 || size == 0) begin
      route = stream_route(slot, 0);
    end else if (choice < 65) begin
      route = routes_cpu.routes[slot][$urandom_range(size - 1)];
      route.action = stream_action();
    end else begin
      route = routes_cpu.routes[slot][$urandom_range(size - 1)];
      op = OpDelete;
      kind = 2;
    end
    if (op == OpAdd && routes_cpu.find(slot, route) >= 0) kind = 1;
    dirty_keys.add(slot[VrfWidth-1:0], slot[VrfWidth], route);
    send_dirty_update(op, slot, route, dirty, seq, address);
    u_cpu.wait_completion(seq, 60000, status);
    if (status == CplDone && dirty) begin
      dirty_done[kind]++;
      family_done[slot[VrfWidth]]++;
      if (!slot[VrfWidth]) low_done++;
      if (dirty_below_length(slot[VrfWidth], route, address)) below_done++;
    end
    if (status != CplDone) begin
      // No room in the spare levels is a legal answer to an add. The model never applied the
      // command, and the run goes on after a resume so that later commands are still checked.
      if (status == CplRebuild && kind == 0) begin
        rebuilds++;
        $display("[%0d] rebuild needed for %s", cycle, show_route(slot, route));
      end else begin
        report_error($sformatf("%s of %s sent with address %h: status %h", kind == 2 ? "delete" :
                               kind == 1 ? "replace" : "add", show_route(slot, route), address,
                               status));
      end
      routes_cpu = model_now.routes.clone();
      traffic_sets = {routes_cpu, dirty_keys, dirty_keys};
      resume_when_idle();
    end
  end
  drain();
  $display(
      "[%0d] dirty commands done: %0d adds, %0d replaces, %0d deletes, %0d IPv4 and %0d IPv6, %0d with bits below the length, %0d with key[95:0] set, %0d rebuilds",
      cycle, dirty_done[0], dirty_done[1], dirty_done[2], family_done[0], family_done[1],
      below_done, low_done, rebuilds);
  $display("[%0d] %0d lookups on a bound of a route sent dirty", cycle, iface_bound_hits);
  check(dirty_done[0] >= 15 && dirty_done[1] >= 5 && dirty_done[2] >= 12, $sformatf(
        "too few dirty commands done: %0d adds, %0d replaces, %0d deletes", dirty_done[0],
        dirty_done[1], dirty_done[2]));
  check(family_done[0] >= 10 && family_done[1] >= 10, "too few dirty commands in one family");
  check(below_done >= 25, $sformatf("only %0d commands with bits below the length", below_done));
  check(low_done >= 10, $sformatf("only %0d IPv4 commands with key[95:0] set", low_done));
  check(iface_bound_hits >= 300, $sformatf(
        "only %0d lookups on a bound of a route sent dirty", iface_bound_hits));
  check(rebuilds <= 4, $sformatf("%0d adds needed a rebuild", rebuilds));
  update_lookups(3000, 0, 90);
  iface_bound_set = null;
endtask

// Default routes of VRF slots without a trie
// -----------------------------------------------------------------------------

localparam logic [VrfWidth-1:0] RootlessVrf = 12'd4095;
localparam logic [VrfWidth-1:0] StaleDefaultVrf = 12'd4094;
localparam logic [ActionWidth-1:0] StaleDefaultAction = 20'h81234;

longint unsigned rootless_base[int];
longint unsigned rootless_base_default[int];

// Root entry with no trie and no default route, but a default action left in its field
function automatic list_entry_t stale_default_root(int slot, logic [ActionWidth-1:0] action);
  list_entry_t entry = '0;
  root_entry_t root = '0;
  root.root_level = LevelNone;
  root.default_action = action;
  entry.table_id = 8'h00;
  entry.addr = TableWriteAddrWidth'(slot);
  entry.data[RootEntryWidth-1:0] = root;
  return entry;
endfunction

// A /0 command with the replace and replacement fields given; the model sees it as an add of
// the resulting default action, or as a delete
task automatic send_default(logic [7:0] op, int slot, bit flag, logic [ActionWidth-1:0] action,
                           bit model_add, output int unsigned seq);
  /*verilator no_inline_task*/
  route_t route = '0;
  route_t other = '0;
  route_t model_route = '0;
  route.action = action;
  other.action = action;
  model_route.action = action;
  u_cpu.armed_slot.push_back(slot);
  u_cpu.armed_op.push_back(model_add ? OpAdd : OpDelete);
  u_cpu.armed_route.push_back(model_route);
  u_cpu.submit(command_update(op, slot[VrfWidth-1:0], slot[VrfWidth], route, flag, other), 0, seq);
  routes_cpu.apply_update(slot, model_add ? OpAdd : OpDelete, model_route);
endtask

// Both VRFs' counters with clear, against the scoreboard since the last clear. The scoreboard
// counts a default hit from the answer before any command in flight, so with commands during
// the span only the lookup count is exact.
task automatic rootless_counters(bit exact_defaults, string what);
  /*verilator no_inline_task*/
  logic [VrfWidth-1:0] vrfs[2] = '{RootlessVrf, StaleDefaultVrf};
  foreach (vrfs[n]) begin
    int vrf = int'(vrfs[n]);
    longint unsigned lookups;
    longint unsigned defaults;
    longint unsigned seen = vrf_lookups.exists(vrf) ? vrf_lookups[vrf] : 0;
    longint unsigned seen_default = vrf_default_hits.exists(vrf) ? vrf_default_hits[vrf] : 0;
    longint unsigned base = rootless_base.exists(vrf) ? rootless_base[vrf] : 0;
    longint unsigned base_default = rootless_base_default.exists(vrf) ?
        rootless_base_default[vrf] : 0;
    stats_snapshot(vrf, 1'b1, lookups, defaults);
    check(lookups == seen - base && defaults <= lookups, $sformatf(
          "%s: VRF %0d counted %0d lookups and %0d default hits, the scoreboard %0d lookups",
          what, vrf, lookups, defaults, seen - base));
    if (exact_defaults) begin
      check(defaults == seen_default - base_default, $sformatf(
            "%s: VRF %0d counted %0d default hits, the scoreboard %0d", what, vrf, defaults,
            seen_default - base_default));
    end
    rootless_base[vrf] = seen;
    rootless_base_default[vrf] = seen_default;
  end
endtask

// Lookups with no command in flight, then results per slot and status must reach the limit
task automatic rootless_phase(int slots[4], result_status_e expected[4], string what);
  /*verilator no_inline_task*/
  int earlier[4];
  foreach (slots[n]) earlier[n] = slot_status_count(slots[n], expected[n]);
  drain();
  rootless_counters(1'b0, {what, ", commands before"});
  run_lookups(4000, 0, 100);
  foreach (slots[n]) begin
    int reached = slot_status_count(slots[n], expected[n]) - earlier[n];
    $display("[%0d] %s: %0d results of status %0d in VRF %0d family %0d", cycle, what, reached,
             expected[n], slots[n][VrfWidth-1:0], slots[n][VrfWidth]);
    check(reached >= 150, $sformatf("%s: only %0d results of status %0d in VRF %0d family %0d",
                                    what, reached, expected[n], slots[n][VrfWidth-1:0],
                                    slots[n][VrfWidth]));
  end
  rootless_counters(1'b1, what);
endtask

task automatic test_default_rootless_vrf();
  /*verilator no_inline_task*/
  int image_slots[$];
  list_entry_t list[$];
  arl_tb_route_set rootless_keys = new();
  int unsigned seq;
  int switches;
  int v4 = int'({1'b0, RootlessVrf});
  int v6 = int'({1'b1, RootlessVrf});
  int stale4 = int'({1'b0, StaleDefaultVrf});
  int stale6 = int'({1'b1, StaleDefaultVrf});
  int phase_slots[4];
  phase_slots = '{v4, v6, stale4, stale6};
  update_case("skewed_mixed");
  image_root_slots("skewed_mixed", image_slots);
  foreach (phase_slots[n]) begin
    check(!routes_now.routes.exists(phase_slots[n]), "the case already uses a rootless VRF");
    foreach (image_slots[m]) check(image_slots[m] != phase_slots[n], "the case has a root there");
    rootless_keys.add_vrf(phase_slots[n][VrfWidth-1:0], phase_slots[n][VrfWidth]);
    routes_cpu.add_vrf(phase_slots[n][VrfWidth-1:0], phase_slots[n][VrfWidth]);
  end

  // A miss returns the default-action field even with default_valid clear
  list.push_back(stale_default_root(stale4, StaleDefaultAction));
  u_cpu.bulk_load(list, 8, "root entry with a default action and no default route");
  routes_now.default_field[stale4] = StaleDefaultAction;
  routes_cpu.default_field[stale4] = StaleDefaultAction;
  traffic_sets = {routes_cpu, rootless_keys, rootless_keys};
  rootless_base.delete();
  rootless_base_default.delete();
  rootless_phase(phase_slots, '{ResMiss, ResMiss, ResMiss, ResMiss}, "no default route");

  // /0 adds need no trie, any other route does
  start_traffic(0, 100);
  update_done(OpAdd, v6, make_route(1'b1, '0, 0, 20'h00005), 0, 0, "IPv6 /0 add without a trie",
              seq);
  update_done(OpAdd, v4, make_route(1'b0, '0, 0, 20'h80077), 0, 0, "IPv4 /0 add without a trie",
              seq);
  update_done(OpAdd, stale4, make_route(1'b0, '0, 0, 20'h40002), 0, 0,
              "/0 add over a stale default action", seq);
  update_fails(OpAdd, v4, make_route(1'b0, 128'h0A00_0000, 8, 20'h00006), CplRebuild,
               "/8 add beside a /0 without a trie", seq);
  expect_command(command_fence(), CplSkipped, "fence behind the failed /8 add");
  resume_when_idle();
  update_fails(OpDelete, v6, make_route(1'b1, 128'h2001 << 112, 16, 0), CplRebuild,
               "/16 delete without a trie", seq);
  resume_when_idle();
  drain();
  rootless_phase(phase_slots, '{ResDrop, ResForward, ResForward, ResMiss}, "/0 routes added");

  // Replace with and without the replace flag, and a delete with a /0 replacement
  start_traffic(0, 100);
  send_default(OpAdd, v6, 1'b1, 20'hC0000, 1'b1, seq);
  u_cpu.expect_completion(seq, CplDone, "IPv6 /0 replace");
  send_default(OpAdd, stale4, 1'b0, 20'h00009, 1'b1, seq);
  u_cpu.expect_completion(seq, CplDone, "IPv4 /0 add over a /0 without the replace flag");
  send_default(OpDelete, v4, 1'b1, 20'h0000B, 1'b1, seq);
  u_cpu.expect_completion(seq, CplDone, "IPv4 /0 delete with a /0 replacement");
  drain();
  rootless_phase(phase_slots, '{ResForward, ResTrap, ResForward, ResMiss}, "/0 routes replaced");

  // Deletes leave action 0 in the field, the stale one included
  start_traffic(0, 100);
  update_done(OpDelete, v6, make_route(1'b1, '0, 0, 0), 0, 0, "IPv6 /0 delete", seq);
  update_done(OpDelete, stale4, make_route(1'b0, '0, 0, 0), 0, 0, "/0 delete over a stale action",
              seq);
  drain();
  rootless_phase(phase_slots, '{ResForward, ResMiss, ResMiss, ResMiss}, "/0 routes deleted");

  switches = iface_family_switches.exists(int'(RootlessVrf)) ?
      int'(iface_family_switches[int'(RootlessVrf)]) : 0;
  $display("[%0d] %0d lookups of VRF %0d right after one of the other family", cycle, switches,
           RootlessVrf);
  check(switches >= 200, $sformatf(
        "only %0d lookups of VRF %0d right after one of the other family", switches, RootlessVrf));
  traffic_sets = {routes_cpu};
  update_lookups(2000, 0, 90);
endtask

// Completions that wait for ring room, one entry at a time
// -----------------------------------------------------------------------------

// Returns ring room by hand, for entries that the CPU model has read
task automatic held_release(int count);
  /*verilator no_inline_task*/
  check(u_cpu.cpl_cons + count <= u_cpu.cpl_seen, $sformatf(
        "releasing %0d entries, only %0d read", count, u_cpu.cpl_seen - u_cpu.cpl_cons));
  for (int n = 0; n < count; n++) begin
    host.write_line(cpl_entry_addr(u_cpu.cpl_cons), CplEmpty, '1);
    u_cpu.cpl_cons++;
  end
  while (u_cpu.records.exists(u_cpu.cmd_consumed) && u_cpu.records[u_cpu.cmd_consumed].complete &&
         u_cpu.records[u_cpu.cmd_consumed].last_entry < u_cpu.cpl_cons)
    u_cpu.cmd_consumed++;
  u_cpu.reg_write(RegCplCons, u_cpu.cpl_cons);
endtask

task automatic held_wait_entry(int unsigned index, int limit, string what);
  /*verilator no_inline_task*/
  int waited = 0;
  while (u_cpu.cpl_seen <= index && waited < limit) begin
    @(posedge clk);
    waited++;
  end
  if (u_cpu.cpl_seen <= index) begin
    report_error($sformatf("%s: completion entry %0d not written within %0d cycles", what, index,
                           limit));
    finish_test();
  end
endtask

// No entry may land, and CPL_PROD must count exactly the entries written
task automatic held_expect_none(int cycles, string what);
  /*verilator no_inline_task*/
  int unsigned seen = u_cpu.cpl_seen;
  repeat (cycles) @(posedge clk);
  check(u_cpu.cpl_seen == seen, $sformatf(
        "%s: %0d completion entries written with the ring full", what, u_cpu.cpl_seen - seen));
  expect_register(RegCplProd, '1, u_cpu.cpl_seen, {what, ": CPL_PROD"});
endtask

// Well-formed releases whose tags no block has
function automatic void bogus_releases(int count, int first_block, ref block_entry_t list[$]);
  list.delete();
  for (int n = 0; n < count; n++) begin
    block_entry_t entry = '0;
    entry.block = BlockFieldWidth'(first_block + n);
    entry.level = 2'd1;
    entry.grant_seq = 32'hFFFF_0000 + 32'(n);
    list.push_back(entry);
  end
endfunction

task automatic bogus_commit(int count, int first_block, output int unsigned seq);
  /*verilator no_inline_task*/
  list_entry_t targets[$];
  block_entry_t releases[$];
  int delta_slot[$];
  logic [7:0] delta_op[$];
  route_t delta_route[$];
  bogus_releases(count, first_block, releases);
  commit_with_releases(targets, releases, delta_slot, delta_op, delta_route, seq);
endtask

task automatic expect_refusals(int unsigned seq, int reported, bit lost, string what);
  /*verilator no_inline_task*/
  arl_tb_command_record record = u_cpu.records[seq];
  check(record.status == CplDone && record.report_count == reported &&
        record.reports_lost == lost, $sformatf(
        "%s: status %h, %0d reports, reports_lost %0d, expected done, %0d and %0d", what,
        record.status, record.report_count, record.reports_lost, reported, lost));
endtask

task automatic test_completion_room_reports();
  /*verilator no_inline_task*/
  list_entry_t list[$];
  arl_tb_route_set held_keys = new();
  int slot = directed_slot(0, 0);
  route_t seen_route = byte_route(0, 66, 8, 20'h00141);
  route_t held_route = byte_route(0, 200, 8, 20'h00142);
  int unsigned seq;
  int unsigned fence_seq;
  int unsigned first;
  logic [31:0] value;
  directed_bring_up();
  directed_leaf(slot, 0, '{}, 1, 20'h00140, list);
  u_cpu.bulk_load(list, 8, "directed leaf");
  held_keys.add(slot[VrfWidth-1:0], slot[VrfWidth], seen_route);
  held_keys.add(slot[VrfWidth-1:0], slot[VrfWidth], held_route);
  traffic_sets = {routes_cpu, held_keys, held_keys};
  start_traffic(1, 100);

  // Start one entry before the ring's last one, with every entry returned
  while (u_cpu.cpl_seen % CplSize != CplSize - 1) begin
    expect_command(command_fence(), CplDone, "fence to place the ring");
  end
  held_release(u_cpu.cpl_seen - u_cpu.cpl_cons);
  u_cpu.reg_write(RegIrqStatus, 32'h7);
  first = u_cpu.cpl_seen;

  // 31 entries leave one free; a commit's completion then goes in and its reports wait
  bogus_commit(20, 100, seq);
  bogus_commit(9, 200, seq);
  held_wait_entry(first + 30, 20000, "ring filled to one free entry");
  expect_refusals(seq - 1, 20, 0, "first filling commit");
  expect_refusals(seq, 9, 0, "second filling commit");
  bogus_commit(5, 300, seq);
  u_cpu.submit(command_fence(), 0, fence_seq);
  held_wait_entry(first + 31, 20000, "completion into the last free entry");
  check(u_cpu.records[seq].status == CplDone && u_cpu.records[seq].report_count == 5, $sformatf(
        "commit of five refusals: status %h, %0d reports", u_cpu.records[seq].status,
        u_cpu.records[seq].report_count));
  held_expect_none(400, "reports behind a full ring");
  expect_register(RegStatus, 32'h8, 32'h0, "STATUS.idle with reports waiting");
  for (int k = 1; k <= 6; k++) begin
    string what = $sformatf("entry %0d after the ring end", k);
    u_cpu.reg_write(RegIrqStatus, 32'h1);
    held_release(1);
    held_wait_entry(first + 31 + k, 5000, what);
    held_expect_none(60, what);
    expect_register(RegIrqStatus, 32'h1, 32'h1, {what, ": IRQ_STATUS.completion"});
    if (k <= 5) begin
      check(u_cpu.records[seq].reports.size() == k && !u_cpu.completions.exists(fence_seq),
            $sformatf("%s: %0d reports of the commit read, fence complete %0d", what,
                      u_cpu.records[seq].reports.size(), u_cpu.completions.exists(fence_seq)));
    end else begin
      check(u_cpu.completions.exists(seq) && u_cpu.completions.exists(fence_seq), $sformatf(
            "%s: the fence behind the reports is not complete", what));
    end
  end

  // An add's completion written while its grant report waits: lookups from then on see it
  held_release(1);
  send_update(OpAdd, slot, seen_route, 1, seq);
  held_wait_entry(u_cpu.cpl_seen, 20000, "add completion into the one free entry");
  check(u_cpu.records[seq].status == CplDone && u_cpu.records[seq].report_count == 1, $sformatf(
        "add: status %h with %0d reports", u_cpu.records[seq].status,
        u_cpu.records[seq].report_count));
  iface_watch_slot = slot;
  iface_watch_route = seen_route;
  iface_watch_checked[WatchNew] = 0;
  iface_watch_mode = WatchNew;
  held_expect_none(800, "grant report behind a full ring");
  iface_watch_mode = WatchNone;
  repeat (80) @(posedge clk);
  $display("[%0d] %0d lookups of the add accepted after its completion was written", cycle,
           iface_watch_checked[WatchNew]);
  check(iface_watch_checked[WatchNew] >= 50, $sformatf(
        "only %0d lookups of the add accepted after its completion", iface_watch_checked[WatchNew]));
  held_release(u_cpu.cpl_seen - u_cpu.cpl_cons);
  held_wait_entry(u_cpu.cpl_seen, 5000, "grant report");
  check(u_cpu.completions.exists(seq), "add not complete after its report");
  expect_blocks(seq, 1, 0, "add behind a full ring");

  // A full ring, then a commit of 40 refusals: the queue holds 31 of them and nothing drains
  held_release(u_cpu.cpl_seen - u_cpu.cpl_cons);
  first = u_cpu.cpl_seen;
  bogus_commit(31, 400, seq);
  held_wait_entry(first + 31, 20000, "ring filled");
  expect_refusals(seq, 31, 0, "filling commit");
  bogus_commit(40, 500, seq);

  // The add behind it needs 16 free queue entries, so no lookup may see it
  iface_watch_route = held_route;
  iface_watch_checked[WatchOld] = 0;
  iface_watch_mode = WatchOld;
  send_update(OpAdd, slot, held_route, 1, fence_seq);
  held_expect_none(3000, "commit of 40 refusals behind a full ring");
  expect_register(RegStatus, 32'h18, 32'h0, "STATUS idle and quiet with a full queue");
  iface_watch_mode = WatchNone;
  repeat (80) @(posedge clk);
  $display("[%0d] %0d lookups of the queued add while the queue was full", cycle,
           iface_watch_checked[WatchOld]);
  check(iface_watch_checked[WatchOld] >= 100, $sformatf(
        "only %0d lookups of the queued add while the queue was full",
        iface_watch_checked[WatchOld]));
  held_release(32);
  held_wait_entry(first + 32, 5000, "commit of 40 refusals");
  expect_refusals(seq, 31, 1, "commit of 40 refusals with nothing drained");
  held_wait_entry(first + 63, 5000, "reports of the commit of 40 refusals");
  u_cpu.expect_completion(fence_seq, CplDone, "add behind a full queue");
  expect_blocks(fence_seq, 0, 0, "add into the spare node of the first add");

  // 1,024 refusals from a list that starts 16 bytes below a 4 KB boundary, ring serviced
  begin
    block_entry_t releases[$];
    longint unsigned base = host.allocate(16 * 1024 + 8192);
    longint unsigned addr = ((base + 4096) & ~64'd4095) - 16;
    logic [511:0] command;
    bogus_releases(1024, 1000, releases);
    foreach (releases[n]) host.write_line(addr + 16 * n, encode_block_entry(releases[n]), '1);
    command = command_release(0, 0, addr, 1024);
    u_cpu.submit(command, 0, seq);
    u_cpu.records[seq].releases = releases;
    u_cpu.expect_completion(seq, CplDone, "commit of 1,024 refusals");
    $display("[%0d] commit of 1,024 refusals reported %0d, reports_lost %0d", cycle,
             u_cpu.records[seq].report_count, u_cpu.records[seq].reports_lost);
    check(u_cpu.records[seq].report_count >= 31 && u_cpu.records[seq].reports_lost ==
          (u_cpu.records[seq].report_count < 1024), $sformatf(
          "commit of 1,024 refusals: %0d reports, reports_lost %0d",
          u_cpu.records[seq].report_count, u_cpu.records[seq].reports_lost));
  end
  expect_register(RegStatus, 32'h6, 32'h0, "neither halted nor skipping");
  u_cpu.reg_read(RegCmdCons, value);
  check(value == u_cpu.cmd_prod, $sformatf("CMD_CONS %0d, %0d commands written", value,
                                           u_cpu.cmd_prod));
  drain();
  update_lookups(2000, 0, 90);
endtask

// CTRL, TW_BUDGET and SCRUB_INTERVAL written while commands execute
// -----------------------------------------------------------------------------

localparam int BusySpareNextHop = 60000;

bit busy_writer_run = 0;
bit busy_writer_done = 0;
int unsigned busy_resumes = 0;
int unsigned busy_disables = 0;
int unsigned busy_held_stops = 0;
int unsigned busy_budget_writes = 0;

// Commands written and not yet completed
function automatic bit busy_commands_pending();
  return u_cpu.cmd_prod != u_cpu.cpl_next_seq;
endfunction

task automatic busy_register_writer();
  /*verilator no_inline_task*/
  busy_writer_done = 0;
  while (busy_writer_run) begin
    int choice;
    bit pending;
    choice = $urandom_range(99);
    repeat ($urandom_range(300, 40)) @(posedge clk);
    if (!busy_writer_run) break;
    pending = busy_commands_pending();
    if (choice < 40) begin
      u_cpu.reg_write(RegCtrl, 32'h3);
      if (pending) busy_resumes++;
    end else if (choice < 50) begin
      u_cpu.reg_write(RegCtrl, 32'h1);
    end else if (choice < 80) begin
      u_cpu.reg_write(RegCtrl, 32'h0);
      if (pending) busy_disables++;
      if ($urandom_range(1) == 1) begin
        // Once quiet, the processor must stand still with commands queued
        logic [31:0] status;
        logic [31:0] cons_before;
        logic [31:0] cons_after;
        int polls = 0;
        logic [31:0] control;
        do begin
          u_cpu.reg_read(RegStatus, status);
          polls++;
        end while (!status[4] && polls < 400);
        check(status[4], "STATUS.quiet never set after CTRL.enable was cleared");
        u_cpu.reg_read(RegCmdCons, cons_before);
        repeat (200) @(posedge clk);
        u_cpu.reg_read(RegCmdCons, cons_after);
        u_cpu.reg_read(RegCtrl, control);
        // The resume after a rebuild sets CTRL.enable again, so such a window proves nothing
        if (!control[0]) begin
          check(cons_after == cons_before, $sformatf(
                "CMD_CONS moved from %0d to %0d with CTRL.enable clear", cons_before, cons_after));
          if (u_cpu.cmd_prod != cons_after) busy_held_stops++;
        end
      end else begin
        repeat ($urandom_range(40)) @(posedge clk);
      end
      u_cpu.reg_write(RegCtrl, 32'h1);
    end else if (choice < 92) begin
      u_cpu.reg_write(RegTwBudget, 32'($urandom_range(4, 1)));
      busy_budget_writes++;
    end else begin
      case ($urandom_range(2))
        0: u_cpu.reg_write(RegScrubInterval, 32'd0);
        1: u_cpu.reg_write(RegScrubInterval, 32'd16);
        default: u_cpu.reg_write(RegScrubInterval, ScrubIdle | 32'd8);
      endcase
    end
  end
  busy_writer_done = 1;
endtask

task automatic test_ctrl_writes_busy();
  /*verilator no_inline_task*/
  int slots[$];
  int bulk_loads = 0;
  logic [31:0] value;
  update_case("skewed_mixed");
  image_root_slots("skewed_mixed", slots);
  check(slots.size() > 0, "case image has no root entry");
  foreach (tables_now.member[position]) begin
    check(int'(tables_now.member[position]) < BusySpareNextHop,
          "an ECMP member names a record that the test rewrites");
  end
  foreach (routes_now.routes[slot]) begin
    foreach (routes_now.routes[slot][n]) begin
      check(routes_now.routes[slot][n].action[19:18] != 2'd0 ||
            int'(routes_now.routes[slot][n].action[15:0]) < BusySpareNextHop,
            "a route names a record that the test rewrites");
    end
  end
  stream_seed(int'($urandom_range(1_000_000)));
  start_update_traffic(0);
  busy_writer_run = 1;
  fork
    busy_register_writer();
  join_none

  // Batches of one ring's worth: updates with bulk loads of unused next-hop records among them
  for (int batch = 0; batch < 10; batch++) begin
    int unsigned first = u_cpu.cmd_prod;
    for (int n = 0; n < CmdSize; n++) begin
      int slot = slots[stream_range(0, slots.size() - 1)];
      int choice = stream_range(0, 99);
      int size = routes_cpu.routes.exists(slot) ? routes_cpu.routes[slot].size() : 0;
      route_t route;
      int unsigned seq;
      if (n % 5 == 4) begin
        list_entry_t list[$];
        longint unsigned addr;
        int count = $urandom_range(12, 3);
        for (int e = 0; e < count; e++) begin
          list.push_back(next_hop_entry(BusySpareNextHop + $urandom_range(999), $urandom | 32'h1));
        end
        submit_list(list, addr);
        u_cpu.submit(command_bulk_load(addr, count), 0, seq);
        bulk_loads++;
      end else if (choice < 50 || size == 0) begin
        route = stream_route(slot, 0);
        send_update(OpAdd, slot, route, 1, seq);
      end else if (choice < 65) begin
        route = routes_cpu.routes[slot][stream_range(0, size - 1)];
        route.action = stream_action();
        send_update(OpAdd, slot, route, 1, seq);
      end else begin
        route = routes_cpu.routes[slot][stream_range(0, size - 1)];
        send_update(OpDelete, slot, route, 1, seq);
      end
    end
    settle_stream(first, u_cpu.cmd_prod, $sformatf("batch %0d", batch));
  end
  busy_writer_run = 0;
  while (!busy_writer_done) @(posedge clk);
  u_cpu.reg_write(RegCtrl, 32'h1);
  u_cpu.reg_write(RegScrubInterval, 32'd0);
  expect_command(command_fence(), CplDone, "fence after the register writes");
  u_cpu.reg_read(RegCmdCons, value);
  check(value == u_cpu.cmd_prod, $sformatf("CMD_CONS %0d, %0d commands written", value,
                                           u_cpu.cmd_prod));
  u_cpu.reg_read(RegCplProd, value);
  check(value == u_cpu.cpl_seen, $sformatf("CPL_PROD %0d, %0d entries read", value,
                                           u_cpu.cpl_seen));
  expect_register(RegStatus, 32'h6, 32'h0, "neither halted nor skipping");
  drain();
  $display(
      "[%0d] %0d commands (%0d bulk loads, %0d rebuilds), %0d resumes and %0d disables with commands pending, %0d stops held with commands queued, %0d budget writes",
      cycle, u_cpu.cmd_prod, bulk_loads, stream_rebuilds, busy_resumes, busy_disables,
      busy_held_stops, busy_budget_writes);
  check(busy_resumes >= 15, $sformatf("only %0d resumes with commands pending", busy_resumes));
  check(busy_disables >= 10, $sformatf("only %0d disables with commands pending", busy_disables));
  check(busy_held_stops >= 3, $sformatf("only %0d stops with commands queued", busy_held_stops));
  check(stream_rebuilds <= 4, $sformatf("%0d updates needed a rebuild", stream_rebuilds));
  update_lookups(3000, 0, 90);
endtask

// Statistics snapshots whose only free slots are update slots
// -----------------------------------------------------------------------------

// Cycles in which a lookup was offered and not taken, which with the consumer never stalling and
// no scrub slot are the slots of updates
bit token_watch = 0;
longint unsigned token_slot_cycles[$];
bit token_reader_done = 0;
int unsigned token_waited = 0;
int unsigned token_slot_bounded = 0;
int unsigned token_at_once = 0;
int unsigned token_snapshots = 0;

always @(posedge clk) begin
  if (rst_n && token_watch && req_valid && !req_ready) token_slot_cycles.push_back(cycle);
end

// STATS_CTRL polled with a gap after every read, because back to back polls would keep the
// update process off the register port, and with it every update slot
task automatic token_wait_idle(output logic [31:0] control);
  /*verilator no_inline_task*/
  int polls = 0;
  do begin
    u_cpu.reg_read(StatsCtrlReg, control);
    polls++;
    if (control[31]) repeat (4) @(posedge clk);
  end while (control[31] && polls < 4000);
  check(!control[31], "STATS_CTRL.busy still set after 4000 polls");
endtask

// A snapshot under traffic lies between the lookups answered before the request and those
// accepted by the end of the read, and it completes within the pipeline after the first update
// slot that follows the request
task automatic token_snapshot(int vrf, bit clear, string what);
  /*verilator no_inline_task*/
  logic [31:0] control;
  logic [31:0] low;
  logic [31:0] high;
  longint unsigned requested;
  longint unsigned busy;
  longint unsigned next_slot = 0;
  longint unsigned lookups;
  longint unsigned defaults;
  longint unsigned base_count = vrf_cleared.exists(vrf) ? vrf_cleared[vrf] : 0;
  longint unsigned base_default = vrf_cleared.exists(vrf) ? vrf_cleared_default[vrf] : 0;
  longint unsigned done_count;
  longint unsigned done_default;
  longint unsigned low_count;
  longint unsigned low_default;
  longint unsigned high_count;
  longint unsigned high_default;
  token_wait_idle(control);
  done_count = vrf_done.exists(vrf) ? vrf_done[vrf] : 0;
  done_default = vrf_done.exists(vrf) ? vrf_done_default[vrf] : 0;
  u_cpu.reg_write(StatsCtrlReg, (clear ? StatsClear : 32'h0) | 32'(vrf));
  requested = cycle;
  token_wait_idle(control);
  busy = cycle - requested;
  high_count = (vrf_accepted.exists(vrf) ? vrf_accepted[vrf] : 0) - base_count;
  high_default = (vrf_accepted.exists(vrf) ? vrf_accepted_default[vrf] : 0) - base_default;
  // An update slot granted up to one latency before the request can still reach the resolver
  // after it, so the first such slot bounds the wait. The next lookup of the parked VRF also
  // empties the buffer, so a wait can end before any update slot, which the test cannot see.
  foreach (token_slot_cycles[n]) begin
    if (next_slot == 0 && token_slot_cycles[n] + longint'(ExpectedLatency) >= requested)
      next_slot = token_slot_cycles[n];
  end
  if (next_slot != 0 && busy > 30) begin
    check(requested + busy <= next_slot + longint'(ExpectedLatency) + 6 + 30, $sformatf(
          "%s: snapshot of VRF %0d busy for %0d cycles, an update slot was granted %0d cycles after the request",
          what, vrf, busy, longint'(next_slot) - longint'(requested)));
  end
  if (busy > 30) begin
    token_waited++;
    $display("[%0d] %s: snapshot of VRF %0d busy for %0d cycles, first update slot in reach granted at %0d from the request",
             cycle, what, vrf, busy, next_slot == 0 ? 0 : longint'(next_slot) - longint'(requested));
  end else begin
    token_at_once++;
  end
  if (busy > 30 && next_slot != 0 && next_slot <= requested + busy) token_slot_bounded++;
  token_snapshots++;
  check(control[11:0] == 12'(vrf) && !control[30], $sformatf(
        "%s: STATS_CTRL reads %h after a snapshot of VRF %0d", what, control, vrf));
  u_cpu.reg_read(StatsLookupsLowReg, low);
  u_cpu.reg_read(StatsLookupsHighReg, high);
  lookups = {high, low};
  u_cpu.reg_read(StatsDefaultLowReg, low);
  u_cpu.reg_read(StatsDefaultHighReg, high);
  defaults = {high, low};
  low_count = done_count > base_count ? done_count - base_count : 0;
  low_default = done_default > base_default ? done_default - base_default : 0;
  check(lookups >= low_count && lookups <= high_count, $sformatf(
        "%s: VRF %0d lookup counter %0d outside %0d..%0d", what, vrf, lookups, low_count,
        high_count));
  check(defaults >= low_default && defaults <= high_default, $sformatf(
        "%s: VRF %0d default-hit counter %0d outside %0d..%0d", what, vrf, defaults, low_default,
        high_default));
  if (clear) begin
    vrf_cleared[vrf] = base_count + lookups;
    vrf_cleared_default[vrf] = base_default + defaults;
  end
endtask

// Pairs of snapshots back to back, so that the second often finds the first one's parked count
task automatic token_reader(int vrfs[$]);
  /*verilator no_inline_task*/
  token_reader_done = 0;
  for (int pair = 0; pair < 80; pair++) begin
    int first = $urandom_range(vrfs.size() - 1);
    int second = (first + $urandom_range(vrfs.size() - 1, 1)) % vrfs.size();
    repeat ($urandom_range(400, 50)) @(posedge clk);
    token_snapshot(vrfs[first], pair % 3 == 2, "first of a pair");
    token_snapshot(vrfs[second], pair % 4 == 1, "second of a pair");
  end
  token_reader_done = 1;
endtask

task automatic test_stats_token_slots();
  /*verilator no_inline_task*/
  int slots[$];
  int update_slots[$];
  int vrfs[$];
  int batches = 0;
  arl_tb_route_set rare_vrfs = new();
  update_case("skewed_mixed");
  image_root_slots("skewed_mixed", slots);

  // Updates go to even VRFs, snapshots read odd ones, so every counted answer is exact
  foreach (slots[n]) if (slots[n][0] == 1'b0) update_slots.push_back(slots[n]);
  foreach (routes_now.vrf_list[n]) begin
    int vrf = routes_now.vrf_list[n] & 12'hFFF;
    bit listed = 0;
    foreach (vrfs[m]) if (vrfs[m] == vrf) listed = 1;
    if (vrf % 2 == 1 && !listed) vrfs.push_back(vrf);
  end
  check(update_slots.size() > 4 && vrfs.size() > 4, $sformatf(
        "%0d update slots and %0d snapshot VRFs", update_slots.size(), vrfs.size()));
  stream_seed(int'($urandom_range(1_000_000)));
  stats_watch = 1;
  vrf_cleared.delete();
  vrf_cleared_default.delete();
  foreach (vrfs[n]) check_vrf_counters(vrfs[n], 1, 0, "before traffic");

  // No scrub slot, a lookup offered in every cycle and a consumer that never stalls. Half the
  // lookups go to 2,000 VRFs without routes, so a parked count is seldom emptied by the next
  // lookup of its VRF and the snapshot behind it waits for an update slot.
  for (int vrf = 100; vrf < 2100; vrf++) rare_vrfs.add_vrf(12'(vrf), vrf[0]);
  u_cpu.reg_write(RegScrubInterval, 32'd0);
  traffic_sets = {routes_cpu, rare_vrfs};
  start_traffic(1, 100);
  token_slot_cycles.delete();
  token_watch = 1;
  fork
    token_reader(vrfs);
  join_none
  while (!token_reader_done && batches < 60) begin
    int unsigned first;
    int unsigned last;
    random_stream(CmdSize, 0, update_slots, first, last);
    settle_stream(first, last, "updates beside the snapshots");
    batches++;
  end
  check(token_reader_done, "snapshots still running after 60 batches of updates");
  token_watch = 0;
  drain();
  foreach (vrfs[n]) check_vrf_counters(vrfs[n], 1, 0, "after traffic");
  $display(
      "[%0d] %0d snapshots beside %0d update batches: %0d waited, %0d of them with an update slot in flight or granted in the wait, %0d took the read at once, %0d update slots",
      cycle, token_snapshots, batches, token_waited, token_slot_bounded, token_at_once,
      token_slot_cycles.size());
  check(token_waited >= 8, $sformatf("only %0d snapshots waited", token_waited));
  check(token_slot_bounded >= 8, $sformatf(
        "only %0d snapshots waited with an update slot in flight or granted in the wait",
        token_slot_bounded));
  check(token_at_once >= 5, $sformatf("only %0d snapshots took the read at once", token_at_once));
  stats_watch = 0;
  update_lookups(2000, 0, 90);
endtask

// Last rows of every table, and the depth right after them
// -----------------------------------------------------------------------------

localparam logic [VrfWidth-1:0] LastVrf = 12'hFFF;
localparam int LastGroup = EcmpGroups - 1;
localparam int LastHop = NextHops - 1;
localparam int LastLeaf = FixedNodeDepth[FixedLevels-1] - 1;
localparam int LastAction = FixedActionDepth[FixedLevels-1] - 1;
localparam logic [NextHopWidth-1:0] LastHopRecord = 32'hFEED_0000;

function automatic void table_depths(ref int ids[$], ref int depths[$]);
  ids = '{8'h00};
  depths = '{RootEntries};
  for (int level = 0; level < FixedLevels; level++) begin
    for (int mem = 0; mem < 3; mem++) begin
      ids.push_back(16 * (level + 1) + mem);
      depths.push_back(FixedNodeDepth[level]);
    end
    ids.push_back(16 * (level + 1) + 3);
    depths.push_back(FixedActionDepth[level]);
  end
  ids = {ids, 8'h70, 8'h71, 8'h72, 8'h80, 8'h81, 8'h82, 8'h83, 8'h84};
  depths = {depths, SpareNodes, SpareNodes * SpareBlockNodes, SparePages, EcmpGroups,
            EcmpGroups * EcmpMaxMembers, NextHops, EcmpGroups, EcmpGroups};
endfunction

// Threshold words of the last group, member m taking 1,024 hashes from offset up
function automatic void last_group_words(int offset, output logic [TableWriteDataWidth-1:0] low,
                                         output logic [TableWriteDataWidth-1:0] high);
  low  = '0;
  high = '0;
  for (int i = 0; i < EcmpMaxMembers - 1; i++) begin
    logic [HashWidth-1:0] limit = HashWidth'(1024 * (i + 1) - offset);
    if (i < 32) low[16*i+:16] = limit;
    else high[16*(i-32)+:16] = limit;
  end
endfunction

// Leaf with bounds at 0x40, 0x80 and 0xC0 of the top key byte, in either family. Children 1 and
// 3 hold /2 routes with action slots 0 and 3, and action slot 3 is the base plus 3.
task automatic last_leaf(int leaf, int action_base, logic [ActionWidth-1:0] first_action,
                         logic [ActionWidth-1:0] last_action, ref list_entry_t list[$]);
  /*verilator no_inline_task*/
  logic [TableWriteDataWidth-1:0] length = '0;
  logic [TableWriteDataWidth-1:0] pointer = '0;
  logic [TableWriteDataWidth-1:0] action = '0;
  length[8*1+:8] = 8'd2;
  length[8*3+:8] = 8'd2;
  pointer[5*3+:5] = 5'd3;
  list.push_back(table_entry(8'h60, leaf, node_word('{8'h40, 8'h80, 8'hC0}, 1, 0, action_base)));
  list.push_back(table_entry(8'h61, leaf, length));
  list.push_back(table_entry(8'h62, leaf, pointer));
  action[ActionWidth-1:0] = first_action;
  list.push_back(table_entry(8'h63, action_base, action));
  action[ActionWidth-1:0] = last_action;
  list.push_back(table_entry(8'h63, action_base + 3, action));
endtask

task automatic test_table_last_rows();
  /*verilator no_inline_task*/
  int ids[$];
  int depths[$];
  list_entry_t list[$];
  list_entry_t group_list[$];
  longint unsigned addr;
  logic [TableWriteDataWidth-1:0] low;
  logic [TableWriteDataWidth-1:0] high;
  logic [TableWriteDataWidth-1:0] data;
  arl_tb_resolver_tables tables_after;
  arl_tb_model model_after;
  int v4 = int'({1'b0, LastVrf});
  int v6 = int'({1'b1, LastVrf});
  int unsigned seq;
  int hops = 0;
  route_t route;

  // Page 63 belongs to software, so the spare tables have a last row that a bulk load may write
  directed_bring_up(SparePages - 1);
  table_depths(ids, depths);

  // The last row of every table takes a bulk load, the row after it is a bad command
  foreach (ids[n]) begin
    list.delete();
    list.push_back(table_entry(8'(ids[n]), depths[n] - 1, '0));
    submit_list(list, addr);
    expect_command(command_bulk_load(addr, 1), CplDone, $sformatf(
                   "bulk load of table %02h row %h, its last", ids[n], depths[n] - 1));
    list.delete();
    list.push_back(table_entry(8'(ids[n]), depths[n], '0));
    submit_list(list, addr);
    expect_bad_then_skip(command_bulk_load(addr, 1), $sformatf(
                         "bulk load of table %02h row %h, its depth", ids[n], depths[n]));
  end

  // IPv4 leaf below the last one, IPv6 leaf on the last row, both in the last VRF. The IPv6
  // leaf's child 3 names the last group, whose members name the last next-hop records.
  list.delete();
  last_leaf(LastLeaf - 1, LastAction - 7, 20'h81234, 20'hC0042, list);
  last_leaf(LastLeaf, LastAction - 3, 20'(LastHop), {4'h4, 4'hF, 12'(LastGroup)}, list);
  list.push_back(directed_root(v4, FixedLevels - 1, LastLeaf - 1, 1'b0, '0));
  list.push_back(directed_root(v6, FixedLevels - 1, LastLeaf, 1'b1, 20'(LastHop - 64)));
  for (int m = 0; m < EcmpMaxMembers; m++) begin
    data = '0;
    data[15:0] = 16'(LastHop - 1 - m);
    group_list.push_back(table_entry(TableEcmpMember, LastGroup * EcmpMaxMembers + m, data));
  end
  for (int h = LastHop - 64; h <= LastHop; h++) begin
    group_list.push_back(next_hop_entry(h, LastHopRecord | 32'(h)));
  end
  last_group_words(0, low, high);
  group_list.push_back(table_entry(TableEcmpLow, LastGroup, low));
  group_list.push_back(table_entry(TableEcmpHigh, LastGroup, high));
  data = '0;
  data[6:0] = 7'(EcmpMaxMembers);
  group_list.push_back(table_entry(TableEcmpCount, LastGroup, data));
  foreach (group_list[n]) begin
    tables_now.apply(group_list[n]);
    list.push_back(group_list[n]);
  end
  u_cpu.bulk_load(list, 64, "tries and group on the last rows");
  routes_cpu.add_vrf(LastVrf, 1'b0);
  model_now.routes.add_vrf(LastVrf, 1'b0);
  begin
    route_t routes4[$] = '{make_route(1'b0, 128'h4000_0000, 2, 20'h81234),
                           make_route(1'b0, 128'hC000_0000, 2, 20'hC0042)};
    route_t routes6[$] = '{make_route(1'b1, '0, 0, 20'(LastHop - 64)),
                           make_route(1'b1, 128'h4 << 124, 2, 20'(LastHop)),
                           make_route(1'b1, 128'hC << 124, 2, {4'h4, 4'hF, 12'(LastGroup)})};
    foreach (routes4[n]) begin
      routes_cpu.add(LastVrf, 1'b0, routes4[n]);
      model_now.routes.add(LastVrf, 1'b0, routes4[n]);
    end
    foreach (routes6[n]) begin
      routes_cpu.add(LastVrf, 1'b1, routes6[n]);
      model_now.routes.add(LastVrf, 1'b1, routes6[n]);
    end
  end

  // Lookups of both families, with every member of the last group reached
  traffic_sets = {routes_cpu};
  iface_hop_slot = v6;
  iface_hops_seen.delete();
  run_lookups(5000, 0, 100);
  foreach (iface_hops_seen[record]) if ((record & 32'hFFFF_0000) == LastHopRecord) hops++;
  $display("[%0d] %0d last next-hop records returned, %0d drops, %0d traps and %0d misses in IPv4",
           cycle, hops, slot_status_count(v4, ResDrop), slot_status_count(v4, ResTrap),
           slot_status_count(v4, ResMiss));
  check(hops >= 60, $sformatf("only %0d of the last 65 next-hop records returned", hops));
  check(slot_status_count(v4, ResDrop) >= 200 && slot_status_count(v4, ResTrap) >= 200 &&
        slot_status_count(v4, ResMiss) >= 200, "too few IPv4 results of one child kind");

  // Updates under the last leaves take blocks whose parent is the last row
  start_update_traffic(0);
  route = make_route(1'b1, 128'h4100 << 112, 16, 20'h00007);
  update_done(OpAdd, v6, route, 1, 0, "IPv6 add under the last leaf", seq);
  check(u_cpu.records[seq].reports[0].parent == NodeAddrWidth'(LastLeaf), $sformatf(
        "grant under the last leaf names parent %h", u_cpu.records[seq].reports[0].parent));
  update_done(OpAdd, v4, make_route(1'b0, 128'hC801_0000, 16, 20'h00008), 1, 0,
              "IPv4 add under the leaf before it", seq);
  check(u_cpu.records[seq].reports[0].parent == NodeAddrWidth'(LastLeaf - 1), $sformatf(
        "grant under the leaf before the last names parent %h",
        u_cpu.records[seq].reports[0].parent));
  update_done(OpAdd, v6, make_route(1'b1, 128'h4 << 124, 2, 20'(LastHop - 2)), 0, 0,
              "replace in the last leaf over the add below it", seq);
  update_done(OpDelete, v6, route, 0, 1, "IPv6 delete under the last leaf", seq);

  // Commits of the last group and of the last root entry, and a commit target past the depth
  last_group_words(512, low, high);
  list.delete();
  list.push_back(table_entry(TableEcmpLow, LastGroup, low));
  list.push_back(table_entry(TableEcmpHigh, LastGroup, high));
  data = '0;
  data[6:0] = 7'(EcmpMaxMembers);
  list.push_back(table_entry(TableEcmpCount, LastGroup, data));
  tables_after = tables_now.copy();
  foreach (list[n]) tables_after.apply(list[n]);
  submit_list(list, addr);
  model_after = new(model_now.routes, tables_after);
  windowed_expect(command_commit(addr, 3, 1'b0), model_after, CplDone, "commit of the last group");
  tables_now = tables_after;
  list.delete();
  list.push_back(table_entry(TableEcmpCount, LastGroup + 1, data));
  submit_list(list, addr);
  expect_bad_then_skip(command_commit(addr, 1, 1'b0), "commit of the group past the last");
  list.delete();
  list.push_back(table_entry(8'h60, LastLeaf + 1, '0));
  submit_list(list, addr);
  expect_bad_then_skip(command_commit(addr, 1, 1'b0), "commit of the leaf past the last");
  drain();
  iface_hops_seen.delete();
  update_lookups(4000, 0, 100);
  hops = 0;
  foreach (iface_hops_seen[record]) if ((record & 32'hFFFF_0000) == LastHopRecord) hops++;
  check(hops >= 60, $sformatf("only %0d of the last next-hop records after the commit", hops));
  iface_hop_slot = -1;
endtask

// Register reset values after a reset in mid-activity
// -----------------------------------------------------------------------------

typedef struct packed {
  logic [15:0] addr;
  logic [31:0] value;
  bit moved;
} reset_value_t;

// Every register of the map with its reset value, and whether the activity before the reset
// must have moved it away from that value
function automatic reset_value_t reset_value(logic [15:0] addr, logic [31:0] value, bit moved);
  reset_value_t entry;
  entry.addr = addr;
  entry.value = value;
  entry.moved = moved;
  return entry;
endfunction

function automatic void register_reset_values(ref reset_value_t list[$]);
  list.delete();
  list.push_back(reset_value(RegId, IdValue, 1'b0));
  list.push_back(reset_value(RegParams, 32'h0000_3D36, 1'b0));
  list.push_back(reset_value(RegCtrl, 32'h0, 1'b1));
  list.push_back(reset_value(RegStatus, 32'h18, 1'b1));
  list.push_back(reset_value(RegIrqStatus, 32'h0, 1'b1));
  list.push_back(reset_value(RegIrqEnable, 32'h0, 1'b1));
  list.push_back(reset_value(RegTwBudget, 32'h4, 1'b1));
  list.push_back(reset_value(RegScrubInterval, 32'h0, 1'b1));
  list.push_back(reset_value(RegCmdBaseLo, 32'h0, 1'b1));
  list.push_back(reset_value(RegCmdBaseHi, 32'h0, 1'b1));
  list.push_back(reset_value(RegCmdSize, 32'h0, 1'b1));
  list.push_back(reset_value(RegCmdProd, 32'h0, 1'b1));
  list.push_back(reset_value(RegCmdCons, 32'h0, 1'b1));
  list.push_back(reset_value(RegCplBaseLo, 32'h0, 1'b1));
  list.push_back(reset_value(RegCplBaseHi, 32'h0, 1'b1));
  list.push_back(reset_value(RegCplSize, 32'h0, 1'b1));
  list.push_back(reset_value(RegCplProd, 32'h0, 1'b1));
  list.push_back(reset_value(RegCplCons, 32'h0, 1'b1));
  list.push_back(reset_value(RegErrStatus, 32'h0, 1'b1));
  list.push_back(reset_value(RegErrAddrLo, 32'h0, 1'b1));
  list.push_back(reset_value(RegErrAddrHi, 32'h0, 1'b1));
  list.push_back(reset_value(RegEccCorrected, 32'h0, 1'b1));
  list.push_back(reset_value(RegEccUncorrectable, 32'h0, 1'b0));
  list.push_back(reset_value(16'h100, 32'h0, 1'b1));
  list.push_back(reset_value(16'h104, 32'h0, 1'b1));
  list.push_back(reset_value(16'h110, 32'h0, 1'b1));
  list.push_back(reset_value(StatsCtrlReg, 32'h0, 1'b1));
  list.push_back(reset_value(StatsLookupsLowReg, 32'h0, 1'b1));
  list.push_back(reset_value(StatsLookupsLowReg + 16'h4, 32'h0, 1'b0));
  list.push_back(reset_value(StatsDefaultLowReg, 32'h0, 1'b1));
  list.push_back(reset_value(StatsDefaultLowReg + 16'h4, 32'h0, 1'b0));
  list.push_back(reset_value(arl_stats_pkg::RegSpareTotal - 16'hC, 32'h0, 1'b1));
  list.push_back(reset_value(arl_stats_pkg::RegSpareTotal - 16'h8, 32'h0, 1'b0));
  list.push_back(reset_value(arl_stats_pkg::RegSpareTotal - 16'h4, 32'h0, 1'b0));
  list.push_back(reset_value(arl_stats_pkg::RegSpareTotal, 32'h0, 1'b1));
  list.push_back(reset_value(arl_stats_pkg::RegSpareFreePages, 32'h0, 1'b1));
  list.push_back(reset_value(arl_stats_pkg::RegSparePoolSize, 32'h0040_0040, 1'b1));
  for (int n = 0; n < 8; n++) begin
    list.push_back(reset_value(16'(16'h140 + 8 * n), 32'h0, n == 0));
    list.push_back(reset_value(16'(16'h144 + 8 * n), 32'h0, n == 0));
  end
endfunction

task automatic test_reset_register_values();
  /*verilator no_inline_task*/
  reset_value_t registers[$];
  list_entry_t list[$];
  logic [31:0] value;
  longint unsigned entry_addr;
  longint unsigned lookups;
  longint unsigned defaults;
  int unsigned seq;
  int moved = 0;
  int slot = directed_slot(0, 0);
  arl_tb_route_set directed_keys = new();
  update_case("skewed_mixed");
  directed_leaf(slot, 0, '{}, 1, 20'h00150, list);
  u_cpu.bulk_load(list, 8, "directed leaf");
  directed_keys.add(slot[VrfWidth-1:0], slot[VrfWidth], byte_route(0, 66, 8, 20'h00151));
  traffic_sets = {routes_cpu, directed_keys};
  start_traffic(0, 100);

  // Spare blocks, a corrected root entry, statistics, the scrubber and a halt
  update_done(OpAdd, slot, byte_route(0, 66, 8, 20'h00151), 1, 0, "add taking a block", seq);
  u_cpu.reg_write(RegTwBudget, 32'h2);
  u_cpu.reg_write(arl_stats_pkg::RegSparePoolSize, 32'd50);
  plant_error(8'h00, slot, 1);
  u_cpu.reg_write(RegScrubInterval, ScrubIdle | 32'd16);
  u_cpu.reg_write(16'h104, 32'hA100_0FF0);
  repeat (3000) @(posedge clk);
  stats_snapshot(slot & 12'hFFF, 1'b0, lookups, defaults);
  check(lookups > 0 && defaults > 0, "no lookup or default hit of the directed VRF to snapshot");
  entry_addr = cmd_entry_addr(u_cpu.cmd_prod);
  u_mem.set_error(entry_addr, entry_addr + 64, AxiSlvErr, 1'b1, 1'b0);
  u_cpu.submit(command_fence(), 0, seq);
  wait_irq(5000, "ring fetch error");
  expect_register(RegStatus, 32'h2, 32'h2, "halted before the reset");

  register_reset_values(registers);
  foreach (registers[n]) begin
    u_cpu.reg_read(registers[n].addr, value);
    if (registers[n].moved) begin
      if (value != registers[n].value) moved++;
      else report_error($sformatf("register %h still reads its reset value %h before the reset",
                                  registers[n].addr, value));
    end
  end
  $display("[%0d] %0d registers away from their reset value before the reset", cycle, moved);

  // A snapshot starts right before the reset, with lookups running
  u_cpu.reg_write(StatsCtrlReg, StatsClear | 32'd5);
  reset_assert();
  u_mem.set_error(0, 0, AxiOkay, 1'b0, 1'b0);
  reset_release();

  // During init and once it is done, every register holds its reset value
  for (int pass = 0; pass < 2; pass++) begin
    int wrong = 0;
    foreach (registers[n]) begin
      logic [31:0] expected = registers[n].value;
      if (pass == 1 && registers[n].addr == RegStatus) expected = 32'h19;
      // The register table gives SPARE_FREE_PAGES a reset value of 0, but the allocator has
      // every pool page back from the first read after the release, so the field is not checked
      if (registers[n].addr == arl_stats_pkg::RegSpareFreePages) continue;
      u_cpu.reg_read(registers[n].addr, value);
      if (value != expected) begin
        wrong++;
        report_error($sformatf("%s: register %h reads %h after the reset, expected %h",
                               pass == 0 ? "during init" : "after init", registers[n].addr, value,
                               expected));
      end
    end
    if (pass == 0) begin
      u_cpu.reg_read(RegStatus, value);
      check(!value[0], "STATUS.init_done already set when the reset values were read");
      wait_init();
    end
  end

  // The block starts again from nothing, with no lookup in flight while the model changes
  drain();
  u_cpu.setup_rings();
  ledger = new();
  load_resolver();
  routes_now = new();
  model_now = new(routes_now, tables_now);
  routes_cpu = new();
  list.delete();
  directed_leaf(slot, 0, '{}, 1, 20'h00152, list);
  u_cpu.bulk_load(list, 8, "directed leaf after the reset");
  traffic_sets = {routes_cpu};
  start_traffic(0, 100);
  update_done(OpAdd, slot, byte_route(0, 66, 8, 20'h00153), 1, 0, "add after the reset", seq);
  expect_register(arl_stats_pkg::RegSpareTotal, 32'h3FFF_3FFF, 32'h0001_0001,
                  "SPARE_TOTAL after one grant since the reset");
  expect_register(RegEccCorrected, '1, 32'h0, "ECC_CORRECTED after the reset");
  update_lookups(2000, 0, 90);
endtask

// Deletes of routes that are not stored, whose bounds are
// -----------------------------------------------------------------------------

// A delete that the completion table answers with bad command must leave every lookup as it was
task automatic unstored_delete(int slot, route_t route, string what, inout int answered_bad);
  /*verilator no_inline_task*/
  int unsigned seq;
  logic [7:0] status;
  send_update(OpDelete, slot, route, 0, seq);
  u_cpu.wait_completion(seq, 60000, status);
  check(status == CplBadCommand, $sformatf("%s: %s completed with %h, expected bad command", what,
                                           show_route(slot, route), status));
  if (status == CplBadCommand) answered_bad++;
  if (status != CplDone) resume_when_idle();
  expect_blocks(seq, 0, 0, what);
endtask

task automatic test_delete_unstored_route();
  /*verilator no_inline_task*/
  list_entry_t list[$];
  int unsigned seq;
  int answered_bad = 0;
  int spare = directed_slot(0, 0);
  int fixed = directed_slot(1, 1);
  int before_spare;
  int before_fixed;
  int reached_spare;
  int reached_fixed;
  route_t first = make_route(1'b0, 128'h4200_0000, 16, 20'h00161);
  route_t second = make_route(1'b0, 128'h4201_0000, 16, 20'h00162);
  route_t upper = make_route(1'b1, 128'h8 << 124, 3, 20'h00164);
  route_t lower = make_route(1'b1, 128'hA << 124, 3, 20'h00165);
  directed_bring_up();

  // Two /16 routes side by side at spare level 1, and two /3 routes on the bounds of a leaf
  directed_leaf(spare, 0, '{}, 1, 20'h00160, list);
  directed_leaf(fixed, 1, '{8'h80, 8'hA0, 8'hC0}, 1, 20'h00163, list);
  u_cpu.bulk_load(list, 8, "directed leaves");
  start_update_traffic(0);
  update_done(OpAdd, spare, first, 1, 0, "first /16", seq);
  update_done(OpAdd, spare, second, 0, 0, "second /16 beside it", seq);
  update_done(OpAdd, fixed, upper, 0, 0, "/3 on leaf bounds", seq);
  update_done(OpAdd, fixed, lower, 0, 0, "second /3 on leaf bounds", seq);
  update_lookups(2000, 0, 100);

  // The /15 over both /16 routes and the /2 over both /3 routes have every bound stored
  before_spare = slot_status_count(spare, ResForward);
  before_fixed = slot_status_count(fixed, ResForward);
  start_update_traffic(0);
  unstored_delete(spare, make_route(1'b0, 128'h4200_0000, 15, 0), "unstored /15 on spare bounds",
                  answered_bad);
  unstored_delete(fixed, make_route(1'b1, 128'h8 << 124, 2, 0), "unstored /2 on leaf bounds",
                  answered_bad);
  iface_slot_wrong.delete();
  update_lookups(4000, 0, 100);
  reached_spare = slot_status_count(spare, ResForward) - before_spare;
  reached_fixed = slot_status_count(fixed, ResForward) - before_fixed;
  $display(
      "[%0d] %0d of 2 unstored deletes answered bad command, then %0d and %0d results, %0d and %0d of them wrong",
      cycle, answered_bad, reached_spare, reached_fixed,
      iface_slot_wrong.exists(spare) ? iface_slot_wrong[spare] : 0,
      iface_slot_wrong.exists(fixed) ? iface_slot_wrong[fixed] : 0);
  check(reached_spare >= 500 && reached_fixed >= 500, $sformatf(
        "only %0d and %0d results in the two slots after the deletes", reached_spare,
        reached_fixed));

  // The stored routes still delete cleanly
  start_update_traffic(0);
  update_done(OpDelete, spare, first, -1, 0, "first /16", seq);
  update_done(OpDelete, spare, second, -1, 0, "second /16", seq);
  update_done(OpDelete, fixed, upper, 0, 0, "first /3", seq);
  update_done(OpDelete, fixed, lower, 0, 0, "second /3", seq);
  update_lookups(2000, 0, 90);
endtask

initial begin
  #1;
  if (test_name == "update_dirty_address") begin
    test_known = 1;
    iface_monitor_on = 1;
    load_direct = 1;
    test_update_dirty_address();
    finish_test();
  end
end

initial begin
  #1;
  if (test_name == "default_rootless_vrf") begin
    test_known = 1;
    iface_monitor_on = 1;
    load_direct = 1;
    test_default_rootless_vrf();
    finish_test();
  end
end

initial begin
  #1;
  if (test_name == "completion_room_reports") begin
    test_known = 1;
    iface_monitor_on = 1;
    load_direct = 1;
    test_completion_room_reports();
    finish_test();
  end
end

initial begin
  #1;
  if (test_name == "ctrl_writes_busy") begin
    test_known = 1;
    iface_monitor_on = 1;
    load_direct = 1;
    test_ctrl_writes_busy();
    finish_test();
  end
end

initial begin
  #1;
  if (test_name == "stats_token_slots") begin
    test_known = 1;
    iface_monitor_on = 1;
    load_direct = 1;
    test_stats_token_slots();
    finish_test();
  end
end

initial begin
  #1;
  if (test_name == "table_last_rows") begin
    test_known = 1;
    iface_monitor_on = 1;
    load_direct = 1;
    test_table_last_rows();
    finish_test();
  end
end

initial begin
  #1;
  if (test_name == "reset_register_values") begin
    test_known = 1;
    iface_monitor_on = 1;
    load_direct = 1;
    test_reset_register_values();
    finish_test();
  end
end

initial begin
  #1;
  if (test_name == "delete_unstored_route") begin
    test_known = 1;
    iface_monitor_on = 1;
    load_direct = 1;
    test_delete_unstored_route();
    finish_test();
  end
end
