// Top-level tests of adds, deletes, block reports and commits

// Directed tries sit in VRFs and table regions that no case image uses
localparam logic [NodeAddrWidth-1:0] DirectedLeafBase = 20'h10000;
localparam logic [NodeAddrWidth-1:0] DirectedInnerBase = 20'h8000;
localparam logic [ActionAddrWidth-1:0] DirectedActionBase = 23'h100000;
localparam int DirectedActionStride = 32;
localparam logic [VrfWidth-1:0] DirectedVrfBase = 12'd3000;
localparam int PoolBlocks = SparePages * SparePageNodes / SpareBlockNodes;

// Routes as the CPU model expects them after every update it has written
arl_tb_route_set routes_cpu;
int unsigned sent_slot[int unsigned];
route_t sent_route[int unsigned];
logic [7:0] sent_op[int unsigned];

// Command stream generator, seeded per phase so that a stream repeats exactly
longint unsigned stream_state = 64'h9E37_79B9_7F4A_7C15;

function automatic void stream_seed(int seed);
  stream_state = 64'h9E37_79B9_7F4A_7C15 ^ (longint'(seed) * 64'hBF58_476D_1CE4_E5B9);
  if (stream_state == 0) stream_state = 1;
endfunction

function automatic int unsigned stream_next();
  stream_state ^= stream_state << 13;
  stream_state ^= stream_state >> 7;
  stream_state ^= stream_state << 17;
  return stream_state[47:16];
endfunction

function automatic int stream_range(int low, int high);
  if (high <= low) return low;
  return low + int'(stream_next() % (high - low + 1));
endfunction

function automatic logic [KeyWidth-1:0] length_mask(int len);
  return (len == 0) ? '0 : ~((128'd1 << (KeyWidth - len)) - 128'd1);
endfunction

// Route from a value in the family's own width
function automatic route_t make_route(logic family, logic [127:0] value, int len,
                                      logic [ActionWidth-1:0] action);
  route_t route;
  route.addr = family_key(family, {1'b0, value}) & length_mask(len);
  route.len = LenWidth'(len);
  route.action = action;
  return route;
endfunction

function automatic logic [ActionWidth-1:0] stream_action();
  int choice = stream_range(0, 99);
  if (choice < 70) return {2'd0, 2'd0, 16'(stream_range(0, 255))};
  if (choice < 85) return {2'd1, 2'd0, 16'(stream_range(0, 15))};
  if (choice < 93) return {2'd2, 2'd0, 16'(stream_next())};
  return {2'd3, 2'd0, 16'(stream_next())};
endfunction

function automatic int stream_length(logic family, bit uniform);
  int choice = stream_range(0, 99);
  if (choice < 2) return 0;
  if (uniform) return stream_range(1, family ? 128 : 32);
  if (!family) begin
    if (choice < 5) return 8;
    if (choice < 15) return stream_range(12, 16);
    if (choice < 40) return stream_range(17, 23);
    if (choice < 75) return 24;
    if (choice < 88) return stream_range(25, 31);
    return 32;
  end
  if (choice < 8) return stream_range(16, 31);
  if (choice < 20) return 32;
  if (choice < 35) return stream_range(33, 47);
  if (choice < 65) return 48;
  if (choice < 78) return stream_range(49, 63);
  if (choice < 88) return 64;
  if (choice < 95) return stream_range(65, 127);
  return 128;
endfunction

// A new route of the slot: most are nested in a route it holds
function automatic route_t stream_route(int slot, bit uniform);
  logic family = slot[VrfWidth];
  int len = stream_length(family, uniform);
  logic [KeyWidth-1:0] noise = {stream_next(), stream_next(), stream_next(), stream_next()};
  logic [KeyWidth-1:0] key = family ? noise : {noise[127:96], 96'd0};
  if (stream_range(0, 99) < 60 && routes_cpu.routes.exists(slot) &&
      routes_cpu.routes[slot].size() > 0) begin
    route_t outer = routes_cpu.routes[slot][stream_range(0, routes_cpu.routes[slot].size() - 1)];
    if (int'(outer.len) < len) key = (outer.addr & length_mask(int'(outer.len))) |
        (key & ~length_mask(int'(outer.len)));
  end
  return make_route(family, family ? key : {96'd0, key[127:96]}, len, stream_action());
endfunction

// Update commands
task automatic send_update(logic [7:0] op, int slot, route_t route, bit lookups_see_it,
                           output int unsigned seq);
  /*verilator no_inline_task*/
  route_t other = '0;
  bit flag = 0;
  if (op == OpAdd) begin
    flag = routes_cpu.find(slot, route) >= 0;
  end else begin
    int best = routes_cpu.replacement_of(slot, route, other);
    // A /0 that contains the route changes nothing, so name it or not at random
    flag = best > 0 || (best == 0 && $urandom_range(1) == 1);
    if (!flag) other = '0;
  end
  if (lookups_see_it) begin
    u_cpu.armed_slot.push_back(slot);
    u_cpu.armed_op.push_back(op);
    u_cpu.armed_route.push_back(route);
  end
  u_cpu.submit(command_update(op, slot[VrfWidth-1:0], slot[VrfWidth], route, flag, other), 0,
               seq);
  sent_slot[seq]  = slot;
  sent_route[seq] = route;
  sent_op[seq]    = op;
  if (lookups_see_it) routes_cpu.apply_update(slot, op, route);
endtask

function automatic string show_route(int slot, route_t route);
  return $sformatf("vrf %0d family %0d %h/%0d action %05h", slot[VrfWidth-1:0], slot[VrfWidth],
                   route.addr, route.len, route.action);
endfunction

function automatic int count_reports(arl_tb_command_record record, logic [7:0] kind, int level);
  int total = 0;
  foreach (record.reports[n]) begin
    if (record.reports[n].kind == kind && (level == 0 || int'(record.reports[n].level) == level))
      total++;
  end
  return total;
endfunction

task automatic expect_blocks(int unsigned seq, int grants, int frees, string what);
  /*verilator no_inline_task*/
  arl_tb_command_record record = u_cpu.records[seq];
  check(count_reports(record, ReportGrant, 0) == grants && count_reports(
        record, ReportFree, 0) == frees, $sformatf(
        "%s: %0d grants and %0d frees reported, expected %0d and %0d", what, count_reports(
        record, ReportGrant, 0), count_reports(record, ReportFree, 0), grants, frees));
endtask

// An update expected to complete done, with the blocks it must report
task automatic update_done(logic [7:0] op, int slot, route_t route, int grants, int frees,
                           string what, output int unsigned seq);
  /*verilator no_inline_task*/
  send_update(op, slot, route, 1, seq);
  u_cpu.expect_completion(seq, CplDone, {what, ": ", show_route(slot, route)});
  if (grants >= 0) expect_blocks(seq, grants, frees, what);
endtask

// An update expected to fail: lookups must never see it
task automatic update_fails(logic [7:0] op, int slot, route_t route, logic [7:0] status,
                            string what, output int unsigned seq);
  /*verilator no_inline_task*/
  send_update(op, slot, route, 0, seq);
  u_cpu.expect_completion(seq, status, {what, ": ", show_route(slot, route)});
  expect_blocks(seq, 0, 0, what);
endtask

task automatic wait_all_complete(int limit);
  /*verilator no_inline_task*/
  logic [7:0] status;
  if (u_cpu.cmd_prod > 0) u_cpu.wait_completion(u_cpu.cmd_prod - 1, limit, status);
endtask

task automatic check_statuses(int unsigned first, int unsigned last, logic [7:0] expected,
                              string what);
  /*verilator no_inline_task*/
  int wrong = 0;
  for (int unsigned seq = first; seq < last; seq++) begin
    if (u_cpu.records.exists(seq) && u_cpu.records[seq].status != expected) begin
      wrong++;
      if (wrong <= 5) begin
        report_error($sformatf("%s: command %0d (opcode %h%s) completed %h, expected %h", what,
                               seq, u_cpu.records[seq].opcode, sent_route.exists(seq) ?
                               {", ", show_route(sent_slot[seq], sent_route[seq])} : "",
                               u_cpu.records[seq].status, expected));
      end
    end
  end
endtask

// CTRL.resume only while STATUS.idle
task automatic resume_when_idle();
  /*verilator no_inline_task*/
  logic [31:0] status;
  int polls = 0;
  do begin
    u_cpu.reg_read(RegStatus, status);
    polls++;
    if (!status[3]) repeat (20) @(posedge clk);
  end while (!status[3] && polls < 2000);
  check(status[3], "STATUS.idle never set after a failed update");
  if (status[3]) u_cpu.reg_write(RegCtrl, 32'h3);
  expect_register(RegStatus, 32'h4, 32'h0, "skipping after resume");
endtask

// Lookups counted from an idle pipeline, after any free-running traffic
task automatic update_lookups(int count, bit never_stall, int valid_percent);
  /*verilator no_inline_task*/
  drain();
  run_lookups(count, never_stall, valid_percent);
endtask

// Fresh state after a bring-up, with a spare pool of pool_pages when it is not negative
task automatic update_bring_up(int pool_pages = -1);
  /*verilator no_inline_task*/
  if (pool_pages < 0) bring_up();
  else bring_up_pool(pool_pages);
  ledger = new();
  load_resolver();
endtask

task automatic update_attach_case();
  /*verilator no_inline_task*/
  ledger = new();
  routes_cpu = routes_now.clone();
  traffic_sets = {routes_cpu};
endtask

task automatic update_case(string case_name);
  /*verilator no_inline_task*/
  update_bring_up();
  load_case(case_name);
  update_attach_case();
endtask

// Directed tries: a root entry and hand-built fixed nodes with g-byte parts
// over the whole key (window top 128, no alignment, no shared fields)
function automatic logic [TableWriteDataWidth-1:0] node_word(logic [7:0] bytes[$], int part_bytes,
                                                             int child_base, int action_base);
  fixed_node_t node = '0;
  logic [TableWriteDataWidth-1:0] word = '0;
  node.count = 5'(bytes.size() / part_bytes);
  foreach (bytes[n]) node.lane[n] = bytes[n];
  node.part_bytes_m1 = 4'(part_bytes - 1);
  node.window_top = 8'd128;
  node.child_base = NodeAddrWidth'(child_base);
  node.action_base = ActionAddrWidth'(action_base);
  word[FixedNodeWidth-1:0] = node;
  return word;
endfunction

function automatic list_entry_t table_entry(logic [7:0] table_id, int addr,
                                            logic [TableWriteDataWidth-1:0] data);
  list_entry_t entry = '0;
  entry.table_id = table_id;
  entry.addr = TableWriteAddrWidth'(addr);
  entry.data = data;
  return entry;
endfunction

function automatic list_entry_t directed_root(int slot, int level, int addr, bit default_valid,
                                              logic [ActionWidth-1:0] default_action);
  root_entry_t root = '0;
  logic [TableWriteDataWidth-1:0] data = '0;
  root.root_valid = 1'b1;
  root.root_level = LevelIdWidth'(level);
  root.root_addr = NodeAddrWidth'(addr);
  root.default_valid = default_valid;
  root.default_action = default_action;
  data[RootEntryWidth-1:0] = root;
  return table_entry(8'h00, slot, data);
endfunction

function automatic int directed_slot(int index, logic family);
  return int'({family, VrfWidth'(int'(DirectedVrfBase) + index)});
endfunction

function automatic int leaf_address(int index);
  return int'(DirectedLeafBase) + index;
endfunction

function automatic int leaf_action_base(int index);
  return int'(DirectedActionBase) + DirectedActionStride * index;
endfunction

// A VRF slot rooted at one leaf; with a default route when the action is not zero
task automatic directed_leaf(int slot, int index, logic [7:0] bytes[$], int part_bytes,
                             logic [ActionWidth-1:0] default_action, ref list_entry_t list[$]);
  /*verilator no_inline_task*/
  route_t route;
  list.push_back(table_entry(8'h60, leaf_address(index), node_word(
                 bytes, part_bytes, 0, leaf_action_base(index))));
  list.push_back(directed_root(slot, 5, leaf_address(index), default_action != 0, default_action));
  routes_cpu.add_vrf(slot[VrfWidth-1:0], slot[VrfWidth]);
  model_now.routes.add_vrf(slot[VrfWidth-1:0], slot[VrfWidth]);
  if (default_action != 0) begin
    route = '0;
    route.action = default_action;
    routes_cpu.add(slot[VrfWidth-1:0], slot[VrfWidth], route);
    model_now.routes.add(slot[VrfWidth-1:0], slot[VrfWidth], route);
  end
endtask

// Start from directed tries only, with no case image
task automatic directed_bring_up(int pool_pages = -1);
  /*verilator no_inline_task*/
  arl_tb_route_set empty = new();
  update_bring_up(pool_pages);
  routes_now = empty;
  model_now = new(routes_now, tables_now);
  routes_cpu = new();
  traffic_sets = {routes_cpu};
endtask

// Keys of a route for the traffic: the route itself is enough
task automatic start_update_traffic(bit never_stall);
  /*verilator no_inline_task*/
  traffic_sets = {routes_cpu};
  start_traffic(never_stall, 100);
endtask

// Root slots of a case image
function automatic void image_root_slots(string case_name, ref int slots[$]);
  list_entry_t list[$];
  void'(read_list_file({case_root, "/", case_name, "/image.txt"}, list));
  foreach (list[n]) begin
    if (list[n].table_id == 8'h00 && list[n].data[RootEntryWidth-1]) slots.push_back(
        int'(list[n].addr));
  end
endfunction

// Random add, replace and delete stream
task automatic random_stream(int count, bit uniform, int slots[$], output int unsigned first,
                             output int unsigned last);
  /*verilator no_inline_task*/
  first = u_cpu.cmd_prod;
  for (int n = 0; n < count; n++) begin
    int slot = slots[stream_range(0, slots.size() - 1)];
    int choice = stream_range(0, 99);
    int size = routes_cpu.routes.exists(slot) ? routes_cpu.routes[slot].size() : 0;
    route_t route;
    int unsigned seq;
    if (choice < 50 || size == 0) begin
      route = stream_route(slot, uniform);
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
  last = u_cpu.cmd_prod;
endtask

// Statuses of a run of updates. Rebuild needed is a legal answer when the spare
// levels have no room for a bound, and every command behind it must then be
// skipped; the CPU model drops what was skipped and resumes once idle.
int unsigned stream_rebuilds = 0;
int unsigned stream_commands = 0;

task automatic settle_stream(int unsigned first, int unsigned last, string what);
  /*verilator no_inline_task*/
  bit failed = 0;
  wait_all_complete(400000);
  for (int unsigned seq = first; seq < last; seq++) begin
    logic [7:0] status = u_cpu.records[seq].status;
    stream_commands++;
    if (!failed && status == CplRebuild && u_cpu.records[seq].opcode == OpAdd) begin
      failed = 1;
      stream_rebuilds++;
      $display("[%0d] %s: rebuild needed for %s", cycle, what, show_route(sent_slot[seq],
                                                                         sent_route[seq]));
    end else if (status != (failed ? CplSkipped : CplDone)) begin
      report_error($sformatf("%s: command %0d (opcode %h%s) completed %h, expected %h", what, seq,
                             u_cpu.records[seq].opcode, sent_route.exists(seq) ?
                             {", ", show_route(sent_slot[seq], sent_route[seq])} : "", status,
                             failed ? CplSkipped : CplDone));
    end
  end
  if (failed) begin
    routes_cpu = model_now.routes.clone();
    traffic_sets = {routes_cpu};
    resume_when_idle();
  end
endtask

// Random updates in runs of one ring's worth
task automatic random_stream_settled(int count, bit uniform, int slots[$], string what);
  /*verilator no_inline_task*/
  for (int done_count = 0; done_count < count; done_count += CmdSize) begin
    int unsigned first;
    int unsigned last;
    random_stream(CmdSize, uniform, slots, first, last);
    settle_stream(first, last, what);
  end
  check(stream_rebuilds * 20 <= stream_commands, $sformatf(
        "%s: %0d of %0d updates needed a rebuild", what, stream_rebuilds, stream_commands));
endtask

task automatic test_update_random(string case_name, bit uniform, int seeds[$]);
  /*verilator no_inline_task*/
  foreach (seeds[s]) begin
    int slots[$];
    int unsigned first;
    int unsigned last;
    update_case(case_name);
    image_root_slots(case_name, slots);
    check(slots.size() > 0, "case image has no root entry");
    stream_seed(seeds[s]);
    $display("[%0d] stream seed %0d over %0d root slots", cycle, seeds[s], slots.size());
    start_update_traffic(0);
    first = u_cpu.cmd_prod;
    random_stream_settled(512, uniform, slots, $sformatf("stream seed %0d", seeds[s]));
    last = u_cpu.cmd_prod;
    drain();
    $display("[%0d] seed %0d: %0d updates, %0d rebuilds, %0d grants, %0d frees, %0d blocks live",
             cycle, seeds[s], last - first, stream_rebuilds, ledger.grants, ledger.frees,
             ledger.live_count());
    check(ledger.grants > 0, "no spare block was granted in the whole stream");
    update_lookups(3000, 0, 90);
  end
endtask

// /0, host and top-of-space routes in both families
task automatic test_update_host_default();
  /*verilator no_inline_task*/
  int slots[$];
  int unsigned seq;
  update_case("skewed_mixed");
  image_root_slots("skewed_mixed", slots);
  start_update_traffic(0);
  for (int f = 0; f < 2; f++) begin
    logic family = f[0];
    int slot = -1;
    int width = family ? 128 : 32;
    route_t routes[$];
    foreach (slots[n]) if (slots[n][VrfWidth] == family && slot < 0) slot = slots[n];
    check(slot >= 0, $sformatf("no root slot in family %0d", family));
    routes.push_back(make_route(family, '0, 0, 20'h00031));
    routes.push_back(make_route(family, '0, width, 20'h00032));
    routes.push_back(make_route(family, family ? {128{1'b1}} : 128'hFFFF_FFFF, width, 20'h00033));
    routes.push_back(make_route(family, family ? 128'h2001_0DB8_0000_0000_0000_0000_0000_0001 :
                                128'h0A0B_0C0D, width, 20'h80000));
    routes.push_back(make_route(family, family ? {1'b1, 127'd0} : 128'h8000_0000, 1, 20'h00034));
    foreach (routes[n]) update_done(OpAdd, slot, routes[n], -1, 0, "host or default add", seq);
    update_lookups(1500, 0, 100);
    start_update_traffic(0);
    routes[0].action = 20'hC0000;
    update_done(OpAdd, slot, routes[0], 0, 0, "default replace", seq);
    routes[2].action = 20'h00035;
    update_done(OpAdd, slot, routes[2], 0, 0, "top host replace", seq);
    foreach (routes[n]) update_done(OpDelete, slot, routes[n], -1, 0, "host or default delete", seq);
    update_done(OpAdd, slot, routes[0], 0, 0, "default add again", seq);
    update_lookups(1500, 0, 100);
    start_update_traffic(0);
  end
  // A node that had a child block when its bounds reached zero keeps them, so some
  // blocks can stay live here
  drain();
  $display("[%0d] %0d grants, %0d frees, %0d blocks live after the deletes", cycle, ledger.grants,
           ledger.frees, ledger.live_count());
  update_lookups(2000, 0, 90);
endtask

// Bounds equal to a fixed bound and to a spare bound
task automatic test_update_equal_bound();
  /*verilator no_inline_task*/
  list_entry_t list[$];
  int unsigned seq;
  directed_bring_up();
  for (int f = 0; f < 2; f++) begin
    logic family = f[0];
    int slot_one = directed_slot(0, family);
    int slot_two = directed_slot(1, family);
    logic [127:0] unit = family ? 128'd1 << 120 : 128'd1 << 24;
    directed_leaf(slot_one, 2 * family, '{8'h0A}, 1, 20'h00007, list);
    directed_leaf(slot_two, 2 * family + 1, '{8'h0A, 8'h0B}, 1, 20'h0, list);
  end
  u_cpu.bulk_load(list, 64, "directed leaves");
  start_update_traffic(0);
  for (int f = 0; f < 2; f++) begin
    logic family = f[0];
    int slot_one = directed_slot(0, family);
    int slot_two = directed_slot(1, family);
    int shift = family ? 96 : 0;
    logic [127:0] ten = 128'h0A00_0000 << shift;
    route_t wide = make_route(family, ten, 8, 20'h00011);
    route_t low = make_route(family, ten, 16, 20'h00012);
    route_t next = make_route(family, ten | (128'h0001_0000 << shift), 16, 20'h00013);
    route_t inner = make_route(family, ten | (128'h0001_0000 << shift), 24, 20'h00014);
    // Both bounds on fixed bounds: only the leaf changes
    update_done(OpAdd, slot_two, wide, 0, 0, "route between two fixed bounds", seq);
    // Low bound on the fixed bound, high bound new
    update_done(OpAdd, slot_one, low, 1, 0, "low bound on a fixed bound", seq);
    // Low bound on the spare bound just placed
    update_done(OpAdd, slot_one, next, 0, 0, "low bound on a spare bound", seq);
    // An IPv6 node is full at two bounds, so the third bound takes a child block
    update_done(OpAdd, slot_one, inner, family, 0, "second route on the spare bound", seq);
    update_lookups(1000, 0, 100);
    start_update_traffic(0);
    update_done(OpDelete, slot_one, low, 0, 0, "delete leaving a shared spare bound", seq);
    update_done(OpDelete, slot_one, next, 0, 0, "delete of one of two routes on a bound", seq);
    update_lookups(1000, 0, 100);
    start_update_traffic(0);
    // The IPv6 node keeps its zero-count bounds, because it had a child block when
    // they reached zero, so only its child block is freed
    update_done(OpDelete, slot_one, inner, 0, 1, "delete of the last spare route", seq);
    update_done(OpDelete, slot_two, wide, 0, 0, "delete between fixed bounds", seq);
  end
  drain();
  check(ledger.live_count() == 1 && ledger.count_level(1) == 1, $sformatf(
        "%0d blocks live at the end, expected the IPv6 level 1 block", ledger.live_count()));
  update_lookups(2000, 0, 90);
endtask

// IPv4 routes [b.0.0.0, (b+1).0.0.0) for b = base, base + 2, ...
function automatic route_t byte_route(logic family, int top_byte, int len,
                                      logic [ActionWidth-1:0] action);
  logic [127:0] value = family ? 128'(top_byte) << 120 : 128'(top_byte) << 24;
  return make_route(family, value, len, action);
endfunction

// Node with six bounds, then a route with two new bounds: the node gets a child
// block and both bounds go down. A delete then leaves zero counts in place.
task automatic test_update_counter_zero();
  /*verilator no_inline_task*/
  list_entry_t list[$];
  int unsigned seq;
  route_t first;
  route_t routes[$];
  directed_bring_up();
  directed_leaf(directed_slot(0, 0), 0, '{}, 1, 20'h00021, list);
  u_cpu.bulk_load(list, 8, "directed leaf");
  start_update_traffic(0);
  for (int n = 0; n < 4; n++) routes.push_back(byte_route(0, 20 + 2 * n, 8, 20'(32'h40 + n)));
  update_done(OpAdd, directed_slot(0, 0), routes[0], 1, 0, "first route of the node", seq);
  update_done(OpAdd, directed_slot(0, 0), routes[1], 0, 0, "node at four bounds", seq);
  update_done(OpAdd, directed_slot(0, 0), routes[2], 0, 0, "node at six bounds", seq);
  update_done(OpAdd, directed_slot(0, 0), routes[3], 1, 0, "two new bounds at six", seq);
  check(count_reports(u_cpu.records[seq], ReportGrant, 2) == 1,
        "the child block of a full level 1 node is not a level 2 block");
  update_done(OpAdd, directed_slot(0, 0), byte_route(0, 26, 9, 20'h00048), 0, 0,
              "route in the child node", seq);
  update_lookups(1000, 0, 100);
  start_update_traffic(0);

  // Counters of the second route reach zero while the node has a child block
  update_done(OpDelete, directed_slot(0, 0), routes[1], 0, 0, "counter to zero", seq);
  update_lookups(1500, 0, 100);
  start_update_traffic(0);
  update_done(OpAdd, directed_slot(0, 0), routes[1], 0, 0, "add on zero-count bounds", seq);
  update_done(OpDelete, directed_slot(0, 0), routes[1], 0, 0, "counter to zero again", seq);
  update_done(OpAdd, directed_slot(0, 0), byte_route(0, 22, 7, 20'h00049), 0, 0,
              "route over zero-count bounds", seq);
  update_lookups(1500, 0, 100);
  start_update_traffic(0);
  update_done(OpDelete, directed_slot(0, 0), byte_route(0, 26, 9, 0), 0, 0, "child route delete",
              seq);
  update_done(OpDelete, directed_slot(0, 0), routes[3], 0, 1, "child block emptied", seq);
  check(count_reports(u_cpu.records[seq], ReportFree, 2) == 1,
        "emptying the child node did not free the level 2 block");
  drain();
  update_lookups(2000, 0, 90);
endtask

// Design review row 2: pairs judged against the low bound's tentative image
task automatic test_update_pair_forward();
  /*verilator no_inline_task*/
  list_entry_t list[$];
  int unsigned seq;
  int four = directed_slot(0, 0);
  int six = directed_slot(1, 1);
  int split4 = directed_slot(2, 0);
  int split6 = directed_slot(3, 1);
  directed_bring_up();
  directed_leaf(four, 0, '{}, 1, 20'h00021, list);
  directed_leaf(six, 1, '{}, 1, 20'h00022, list);
  directed_leaf(split4, 2, '{8'h0A}, 1, 20'h00023, list);
  directed_leaf(split6, 3, '{8'h21}, 1, 20'h00024, list);
  u_cpu.bulk_load(list, 16, "directed leaves");
  start_update_traffic(0);

  // Both bounds new in an IPv4 node with six bounds
  for (int n = 0; n < 3; n++) begin
    update_done(OpAdd, four, byte_route(0, 40 + 2 * n, 8, 20'(32'h50 + n)), n == 0 ? 1 : 0, 0,
                "IPv4 node filling", seq);
  end
  update_done(OpAdd, four, byte_route(0, 60, 8, 20'h00053), 1, 0,
              "both bounds new at an IPv4 node with six bounds", seq);

  // Both bounds new in an IPv6 node with one bound
  update_done(OpAdd, six, byte_route(1, 128, 1, 20'h00054), 1, 0, "IPv6 node with one bound",
              seq);
  update_done(OpAdd, six, byte_route(1, 160, 3, 20'h00055), 1, 0,
              "both bounds new at an IPv6 node with one bound", seq);
  check(count_reports(u_cpu.records[seq], ReportGrant, 2) == 1,
        "IPv6 pair did not share one level 2 block");

  // Both bounds need the same missing level 1 block
  update_done(OpAdd, split4, byte_route(0, 8, 6, 20'h00056), 1, 0,
              "both IPv4 bounds need one block", seq);
  update_done(OpAdd, split6, byte_route(1, 32, 7, 20'h00057), 1, 0,
              "both IPv6 bounds need one block", seq);
  update_lookups(2000, 0, 100);
  start_update_traffic(0);

  // A delete that empties two nodes of one block frees it once
  update_done(OpDelete, split4, byte_route(0, 8, 6, 0), 0, 1, "IPv4 delete emptying two nodes",
              seq);
  update_done(OpDelete, split6, byte_route(1, 32, 7, 0), 0, 1, "IPv6 delete emptying two nodes",
              seq);
  update_done(OpDelete, six, byte_route(1, 160, 3, 0), 0, 1, "IPv6 child node emptied", seq);
  update_done(OpDelete, six, byte_route(1, 128, 1, 0), 0, 1, "IPv6 node emptied", seq);
  drain();
  check(ledger.live_count() == 2, $sformatf(
        "%0d blocks live, expected the two of the IPv4 node", ledger.live_count()));
  update_lookups(2000, 0, 90);
endtask

// Design review row 1: slots of children that keep a longer route survive
task automatic test_update_slot_nesting();
  /*verilator no_inline_task*/
  list_entry_t list[$];
  int unsigned seq;
  int slot = directed_slot(0, 0);
  route_t pool[$];
  logic [7:0] bytes[$];
  directed_bring_up();
  // Leaf bounds 10.0.0, 10.0.1, ... 10.0.8 as three-byte parts
  for (int n = 0; n <= 8; n++) bytes = {bytes, 8'h0A, 8'h00, 8'(n)};
  directed_leaf(slot, 0, bytes, 3, 20'h00061, list);
  u_cpu.bulk_load(list, 8, "directed leaf");
  start_update_traffic(0);

  // The example of the update semantics, then the aggregate first
  update_done(OpAdd, slot, make_route(0, 128'h0A00_0000, 22, 20'h00062), 0, 0, "/22", seq);
  update_done(OpAdd, slot, make_route(0, 128'h0A00_0300, 24, 20'h00063), 0, 0, "/24 in /22",
              seq);
  update_done(OpAdd, slot, make_route(0, 128'h0A00_0200, 23, 20'h00064), 0, 0,
              "/23 over a /24 with its own slot", seq);
  update_lookups(1000, 0, 100);
  start_update_traffic(0);
  update_done(OpDelete, slot, make_route(0, 128'h0A00_0200, 23, 0), 0, 0, "aggregate delete",
              seq);
  update_done(OpDelete, slot, make_route(0, 128'h0A00_0300, 24, 0), 0, 0, "specific delete",
              seq);
  update_done(OpAdd, slot, make_route(0, 128'h0A00_0200, 23, 20'h00065), 0, 0, "aggregate first",
              seq);
  update_done(OpAdd, slot, make_route(0, 128'h0A00_0300, 24, 20'h00066), 0, 0, "specific second",
              seq);
  update_done(OpDelete, slot, make_route(0, 128'h0A00_0200, 23, 0), 0, 0,
              "aggregate delete under a specific", seq);
  update_lookups(1000, 0, 100);
  start_update_traffic(0);

  // Random nesting on the leaf's own bounds
  for (int n = 0; n < 8; n++) pool.push_back(make_route(0, 128'h0A00_0000 | (128'(n) << 8), 24, 0));
  for (int n = 0; n < 4; n++) pool.push_back(make_route(0, 128'h0A00_0000 | (128'(n) << 9), 23, 0));
  for (int n = 0; n < 2; n++) pool.push_back(make_route(0, 128'h0A00_0000 | (128'(n) << 10), 22, 0));
  pool.push_back(make_route(0, 128'h0A00_0000, 21, 0));
  stream_seed(11);
  for (int n = 0; n < 120; n++) begin
    route_t route = pool[stream_range(0, pool.size() - 1)];
    bit present = routes_cpu.find(slot, route) >= 0;
    route.action = stream_action();
    if (present && stream_range(0, 1) == 0) send_update(OpDelete, slot, route, 1, seq);
    else send_update(OpAdd, slot, route, 1, seq);
  end
  wait_all_complete(200000);
  check_statuses(0, u_cpu.cmd_prod, CplDone, "nesting stream");
  drain();
  update_lookups(3000, 0, 90);
endtask

// Release list entry of a block the ledger holds
task automatic write_release_list(block_entry_t releases[$], output longint unsigned addr);
  /*verilator no_inline_task*/
  addr = host.allocate(16 * (releases.size() + 1));
  foreach (releases[n]) host.write_line(addr + 16 * n, encode_block_entry(releases[n]), '1);
endtask

// Commit of up to three words of one fixed node with a release list. Lookups may
// see the deltas from the commit on.
task automatic commit_with_releases(list_entry_t targets[$], block_entry_t releases[$],
                                    int delta_slot[$], logic [7:0] delta_op[$],
                                    route_t delta_route[$], output int unsigned seq);
  /*verilator no_inline_task*/
  longint unsigned target_addr = 0;
  longint unsigned release_addr = 0;
  if (targets.size() > 0) submit_list(targets, target_addr);
  if (releases.size() > 0) write_release_list(releases, release_addr);
  foreach (delta_slot[n]) begin
    u_cpu.armed_slot.push_back(delta_slot[n]);
    u_cpu.armed_op.push_back(delta_op[n]);
    u_cpu.armed_route.push_back(delta_route[n]);
    routes_cpu.apply_update(delta_slot[n], delta_op[n], delta_route[n]);
  end
  u_cpu.submit(command_release(target_addr, targets.size(), release_addr, releases.size()), 0,
               seq);
  u_cpu.records[seq].releases = releases;
endtask

function automatic void leaf_blocks(int leaf, ref block_entry_t list[$]);
  for (int position = 0; position < LeafSparePointers; position++)
    ledger.subtree(1, leaf, position, list);
endfunction

// Design review row 3 and a commit of the same range as an update, in both orders
task automatic test_update_commit_order();
  /*verilator no_inline_task*/
  list_entry_t list[$];
  list_entry_t targets[$];
  block_entry_t releases[$];
  int delta_slot[$];
  logic [7:0] delta_op[$];
  route_t delta_route[$];
  int unsigned seq;
  int unsigned commit_seq;
  int slot = directed_slot(0, 0);
  int tree = directed_slot(1, 1);
  logic [7:0] bytes[$];
  logic [TableWriteDataWidth-1:0] lengths;
  logic [TableWriteDataWidth-1:0] pointers;
  route_t wide = make_route(0, 128'h0A00_0000, 22, 20'h00071);
  route_t narrow = make_route(0, 128'h0A00_0100, 24, 20'h00072);
  route_t spare = make_route(0, 128'h0A00_0280, 25, 20'h00073);
  route_t outer = byte_route(1, 32, 8, 20'h00074);
  route_t deep = make_route(1, 128'h2000_1234 << 96, 32, 20'h00075);
  directed_bring_up();
  for (int n = 0; n <= 4; n++) bytes = {bytes, 8'h0A, 8'h00, 8'(n)};
  directed_leaf(slot, 0, bytes, 3, 20'h00070, list);

  // IPv6 trie rooted at level 4 over leaf 2, with leaf 3 as its shadow
  list.push_back(table_entry(8'h50, DirectedInnerBase, node_word('{}, 1, leaf_address(2), 0)));
  list.push_back(table_entry(8'h60, leaf_address(2), node_word('{8'h20, 8'h21}, 1, 0,
                                                               leaf_action_base(2))));
  list.push_back(directed_root(tree, 4, DirectedInnerBase, 1'b0, 0));
  routes_cpu.add_vrf(tree[VrfWidth-1:0], 1'b1);
  model_now.routes.add_vrf(tree[VrfWidth-1:0], 1'b1);

  // Shadow images: the leaf holding the /22 at action base 4, the leaf holding /22 and /24 at
  // action base 5, leaf 3 holding 2000::/8 at action base 3. The second leaf needs its own action
  // area because base 4 is live once the first commit has run, and updates rewrite its slots.
  list.push_back(table_entry(8'h63, leaf_action_base(4), TableWriteDataWidth'(wide.action)));
  list.push_back(table_entry(8'h63, leaf_action_base(5), TableWriteDataWidth'(wide.action)));
  list.push_back(table_entry(8'h63, leaf_action_base(5) + 1, TableWriteDataWidth'(narrow.action)));
  list.push_back(table_entry(8'h63, leaf_action_base(3), TableWriteDataWidth'(outer.action)));
  list.push_back(table_entry(8'h60, leaf_address(3), node_word('{8'h20, 8'h21}, 1, 0,
                                                               leaf_action_base(3))));
  lengths = '0;
  lengths[8*1+:8] = 8'd8;
  list.push_back(table_entry(8'h61, leaf_address(3), lengths));
  u_cpu.bulk_load(list, 64, "directed tries and shadows");
  start_update_traffic(0);

  // Add, then at once a commit of the leaf holding only the /22
  update_done(OpAdd, slot, wide, 0, 0, "/22 on fixed bounds", seq);
  lengths = '0;
  for (int n = 1; n <= 4; n++) lengths[8*n+:8] = 8'd22;
  targets = {table_entry(8'h60, leaf_address(0), node_word(bytes, 3, 0, leaf_action_base(4))),
             table_entry(8'h61, leaf_address(0), lengths), table_entry(8'h62, leaf_address(0), '0)};
  send_update(OpAdd, slot, narrow, 1, seq);
  delta_slot = {slot};
  delta_op = {OpDelete};
  delta_route = {narrow};
  commit_with_releases(targets, releases, delta_slot, delta_op, delta_route, commit_seq);
  u_cpu.expect_completion(seq, CplDone, "add ahead of a commit of its leaf");
  u_cpu.expect_completion(commit_seq, CplDone, "commit behind an add");
  update_lookups(1000, 0, 100);
  start_update_traffic(0);

  // Delete, then at once a commit of the leaf holding /22 and /24
  update_done(OpAdd, slot, narrow, 0, 0, "/24 again", seq);
  lengths[8*2+:8] = 8'd24;
  pointers = '0;
  pointers[5*2+:5] = 5'd1;
  targets = {table_entry(8'h60, leaf_address(0), node_word(bytes, 3, 0, leaf_action_base(5))),
             table_entry(8'h61, leaf_address(0), lengths), table_entry(
             8'h62, leaf_address(0), pointers)};
  send_update(OpDelete, slot, narrow, 1, seq);
  delta_op = {OpAdd};
  commit_with_releases(targets, releases, delta_slot, delta_op, delta_route, commit_seq);
  u_cpu.expect_completion(seq, CplDone, "delete ahead of a commit of its leaf");
  u_cpu.expect_completion(commit_seq, CplDone, "commit behind a delete");
  update_done(OpAdd, slot, spare, 1, 0, "update on the committed leaf", seq);
  update_lookups(1000, 0, 100);
  start_update_traffic(0);

  // Subtree commit behind an add into the same range: the add lands in the old
  // leaf, so its block is released by a later commit with no target
  update_done(OpAdd, tree, outer, 0, 0, "IPv6 route on fixed bounds", seq);
  send_update(OpAdd, tree, deep, 1, seq);
  targets = {table_entry(8'h50, DirectedInnerBase, node_word('{}, 1, leaf_address(3), 0))};
  delta_slot = {tree};
  delta_op = {OpDelete};
  delta_route = {deep};
  commit_with_releases(targets, releases, delta_slot, delta_op, delta_route, commit_seq);
  u_cpu.expect_completion(seq, CplDone, "add ahead of a subtree commit");
  expect_blocks(seq, 1, 0, "add ahead of a subtree commit");
  u_cpu.expect_completion(commit_seq, CplDone, "subtree commit behind an add");
  releases.delete();
  leaf_blocks(leaf_address(2), releases);
  check(releases.size() == 1, $sformatf("%0d blocks below the detached leaf", releases.size()));
  targets.delete();
  delta_slot.delete();
  commit_with_releases(targets, releases, delta_slot, delta_op, delta_route, commit_seq);
  u_cpu.expect_completion(commit_seq, CplDone, "release of the detached leaf's block");

  // Subtree commit back to leaf 2, then at once an add into the same range. Leaf 2
  // still points at the released block, so its node word is first loaded again
  // without spare pointers while no lookup reaches it.
  list = {table_entry(8'h60, leaf_address(2), node_word('{8'h20, 8'h21}, 1, 0, leaf_action_base(2)
                      ))};
  u_cpu.bulk_load(list, 8, "leaf 2 without spare pointers");
  targets = {table_entry(8'h50, DirectedInnerBase, node_word('{}, 1, leaf_address(2), 0))};
  releases.delete();
  delta_slot.delete();
  commit_with_releases(targets, releases, delta_slot, delta_op, delta_route, commit_seq);
  send_update(OpAdd, tree, deep, 1, seq);
  u_cpu.expect_completion(commit_seq, CplDone, "subtree commit ahead of an add");
  u_cpu.expect_completion(seq, CplDone, "add behind a subtree commit");
  expect_blocks(seq, 1, 0, "add behind a subtree commit");
  drain();
  check(ledger.live_count() == 2, $sformatf("%0d blocks live, expected 2", ledger.live_count()));
  update_lookups(2000, 0, 90);
endtask

// Leaf of 28 bounds at top bytes 5, 13, ... 221, so that a /7 at top byte 60
// spans children 7 and 8 (pointer groups 0 and 1) and one at 188 spans
// children 23 and 24 (groups 2 and 3)
function automatic void wide_leaf_bytes(ref logic [7:0] bytes[$]);
  bytes.delete();
  for (int n = 0; n < MaxBounds; n++) bytes.push_back(8'(8 * n + 5));
endfunction

function automatic int pool_slot(int index);
  return int'({index[0], VrfWidth'(1000 + index / 2)});
endfunction

// Spare registers against the block ledger at a quiet point
task automatic check_spare_registers(int free_pages, string what);
  /*verilator no_inline_task*/
  logic [31:0] value;
  for (int level = 1; level <= SpareLevels; level++) begin
    u_cpu.reg_read(arl_stats_pkg::RegSpareLevel1 + 16'(4 * (level - 1)), value);
    check(int'(value[13:0]) == ledger.count_level(level), $sformatf(
          "%s: SPARE_LEVEL%0d holds %0d blocks, the ledger %0d", what, level, value[13:0],
          ledger.count_level(level)));
  end
  u_cpu.reg_read(arl_stats_pkg::RegSpareTotal, value);
  check(int'(value[13:0]) == ledger.live_count(), $sformatf(
        "%s: SPARE_TOTAL holds %0d blocks, the ledger %0d", what, value[13:0],
        ledger.live_count()));
  u_cpu.reg_read(arl_stats_pkg::RegSpareFreePages, value);
  check(int'(value) == free_pages, $sformatf("%s: SPARE_FREE_PAGES reads %0d, expected %0d", what,
                                            value, free_pages));
endtask

// Allocator answers, counted for update_pool_empty
int unsigned pool_answers_empty = 0;
int unsigned pool_answers_wait = 0;
int unsigned pool_answers_stale = 0;

always @(posedge clk) begin
  if (u_dut.u_spare_alloc.request_valid_q) begin
    if (u_dut.u_spare_alloc.answer == arl_walk_pkg::AllocEmpty) pool_answers_empty++;
    if (u_dut.u_spare_alloc.answer == arl_walk_pkg::AllocWait) pool_answers_wait++;
    if (u_dut.u_spare_alloc.answer == arl_walk_pkg::AllocStale) pool_answers_stale++;
  end
end

// Design review rows 6 and e and the pool running out between the two bounds. SPARE_POOL_SIZE
// gives the allocator two pages, so the pool runs out after 127 adds.
localparam int PoolEmptyPages = 2;

task automatic test_update_pool_empty();
  /*verilator no_inline_task*/
  list_entry_t list[$];
  logic [7:0] bytes[$];
  int unsigned seq;
  int unsigned delete_seq;
  int unsigned first;
  int unsigned last;
  int pool_blocks = PoolEmptyPages * SparePageNodes / SpareBlockNodes;
  int leaves = pool_blocks / 4 + 1;
  int owner_seq[int];
  int doomed[int];
  int current_page;
  int withdrawn;
  int level_two_slot;
  int kept_block;
  int unsigned answers_before;
  directed_bring_up(PoolEmptyPages);
  watchdog_cycles = 2_000_000;
  wide_leaf_bytes(bytes);
  for (int n = 0; n < leaves; n++) directed_leaf(pool_slot(n), n, bytes, 1, 0, list);
  u_cpu.bulk_load(list, 512, "pool leaves");
  check_spare_registers(PoolEmptyPages, "after init");
  start_update_traffic(0);

  // Fill the pool to one block: four level 1 blocks per leaf, three in the last
  first = u_cpu.cmd_prod;
  for (int n = 0; n < leaves - 1; n++) begin
    logic family = pool_slot(n) >> VrfWidth;
    send_update(OpAdd, pool_slot(n), byte_route(family, 60, 7, 20'(32'h100 + n % 200)), 1, seq);
    if (n < leaves - 2) begin
      send_update(OpAdd, pool_slot(n), byte_route(family, 188, 7, 20'h00101), 1, seq);
    end else begin
      send_update(OpAdd, pool_slot(n), byte_route(family, 128, 8, 20'h00102), 1, seq);
    end
  end
  last = u_cpu.cmd_prod;
  wait_all_complete(400_000);
  check_statuses(first, last, CplDone, "pool fill");
  for (int unsigned s = first; s < last; s++) begin
    int expected = (s == last - 1) ? 1 : 2;
    if (count_reports(u_cpu.records[s], ReportGrant, 1) != expected) begin
      report_error($sformatf("pool fill command %0d: %0d level 1 grants, expected %0d", s,
                             count_reports(u_cpu.records[s], ReportGrant, 1), expected));
    end
    foreach (u_cpu.records[s].reports[r]) begin
      if (u_cpu.records[s].reports[r].kind == ReportGrant) begin
        owner_seq[int'(u_cpu.records[s].reports[r].block)] = s;
      end
    end
  end
  check(ledger.live_count() == pool_blocks - 1, $sformatf(
        "%0d blocks live after the fill, expected %0d", ledger.live_count(), pool_blocks - 1));
  foreach (ledger.live[block]) begin
    check(block / (SparePageNodes / SpareBlockNodes) < PoolEmptyPages, $sformatf(
          "block %0d granted outside the %0d pool pages", block, PoolEmptyPages));
  end
  check_spare_registers(0, "pool filled");
  $display("[%0d] pool filled to %0d blocks", cycle, ledger.live_count());

  // The low bound takes the last block and the high bound finds none
  answers_before = pool_answers_empty;
  update_fails(OpAdd, pool_slot(leaves - 1), byte_route(0, 60, 7, 20'h00103), CplRebuild,
               "add with one block left for two bounds", seq);
  send_update(OpAdd, pool_slot(leaves - 1), byte_route(0, 2, 8, 20'h00104), 0, seq);
  send_update(OpDelete, pool_slot(0), byte_route(0, 60, 7, 0), 0, delete_seq);
  u_cpu.expect_completion(seq, CplSkipped, "add behind a failed add");
  u_cpu.expect_completion(delete_seq, CplSkipped, "delete behind a failed add");
  expect_command(command_fence(), CplSkipped, "fence behind a failed add");
  expect_register(RegStatus, 32'h4, 32'h4, "skipping after rebuild needed");
  check(pool_answers_empty > answers_before, "the failed add saw no empty answer");
  check(ledger.live_count() == pool_blocks - 1, "blocks changed hands in a failed add");
  check_spare_registers(0, "after the failed add");
  update_lookups(1000, 0, 100);
  resume_when_idle();
  start_update_traffic(0);

  // The cancelled grant is the one block left
  update_done(OpAdd, pool_slot(leaves - 1), byte_route(0, 2, 8, 20'h00104), 1, 0,
              "add into the last block", seq);
  current_page = u_cpu.records[seq].reports.size() > 0 ?
      int'(u_cpu.records[seq].reports[0].block) / (SparePageNodes / SpareBlockNodes) : 0;
  check(ledger.live_count() == pool_blocks, $sformatf(
        "%0d blocks live with the pool empty, expected %0d", ledger.live_count(), pool_blocks));
  update_fails(OpAdd, pool_slot(leaves - 1), byte_route(0, 128, 8, 20'h00105), CplRebuild,
               "add with the pool empty", seq);
  check_spare_registers(0, "pool empty");
  resume_when_idle();
  start_update_traffic(0);

  // A delete followed at once by an add that needs the two blocks it frees
  answers_before = pool_answers_wait;
  send_update(OpDelete, pool_slot(5), byte_route(1, 60, 7, 0), 1, delete_seq);
  send_update(OpAdd, pool_slot(leaves - 1), byte_route(0, 188, 7, 20'h00106), 1, seq);
  u_cpu.expect_completion(delete_seq, CplDone, "delete with the pool empty");
  u_cpu.expect_completion(seq, CplDone, "add at once behind a delete with the pool empty");
  expect_blocks(delete_seq, 0, 2, "delete with the pool empty");
  expect_blocks(seq, 2, 0, "add behind a delete with the pool empty");
  $display("[%0d] %0d wait answers for the add behind the delete", cycle,
           pool_answers_wait - answers_before);
  foreach (u_cpu.records[seq].reports[r]) begin
    block_entry_t grant = u_cpu.records[seq].reports[r];
    bit freed = 0;
    foreach (u_cpu.records[delete_seq].reports[f]) begin
      if (u_cpu.records[delete_seq].reports[f].block == grant.block) freed = 1;
    end
    check(freed, $sformatf("add granted %s, which the delete did not free", show_block(grant)));
    if (grant.kind == ReportGrant) owner_seq[int'(grant.block)] = seq;
  end

  // Free the level 1 page that is not the current one
  withdrawn = (current_page == 0) ? 1 : 0;
  foreach (ledger.live[block]) begin
    if (block / (SparePageNodes / SpareBlockNodes) == withdrawn && owner_seq.exists(block)) begin
      doomed[owner_seq[block]] = 1;
    end
  end
  first = u_cpu.cmd_prod;
  foreach (doomed[s]) begin
    send_update(OpDelete, int'(sent_slot[s]), sent_route[s], 1, seq);
  end
  last = u_cpu.cmd_prod;
  wait_all_complete(400_000);
  check_statuses(first, last, CplDone, "page withdrawal");
  foreach (ledger.live[block]) begin
    check(block / (SparePageNodes / SpareBlockNodes) != withdrawn, $sformatf(
          "block %0d of withdrawn page %0d still live", block, withdrawn));
  end
  check_spare_registers(1, "page withdrawn");
  $display("[%0d] page %0d withdrawn by %0d deletes, %0d blocks live", cycle, withdrawn,
           last - first, ledger.live_count());

  // Level 2 takes the page: fill one level 1 node of a live leaf, then split it
  level_two_slot = -1;
  for (int n = leaves - 2; n > 0 && level_two_slot < 0; n--) begin
    if (!(pool_slot(n) >> VrfWidth) && routes_cpu.find(pool_slot(n), byte_route(0, 60, 7, 0)) >= 0)
      level_two_slot = pool_slot(n);
  end
  check(level_two_slot >= 0, "no IPv4 leaf kept its /7 for the level 2 split");
  for (int n = 0; n < 3; n++) begin
    update_done(OpAdd, level_two_slot, byte_route(0, 54 + 2 * n, 8, 20'(32'h110 + n)), 0, 0,
                "level 1 node filling", seq);
  end
  update_done(OpAdd, level_two_slot, make_route(0, 128'h3640_0000, 10, 20'h00114), 1, 0,
              "first level 2 block after level 1 held every page", seq);
  check(count_reports(u_cpu.records[seq], ReportGrant, 2) == 1, "the split took no level 2 block");
  foreach (u_cpu.records[seq].reports[r]) begin
    check(int'(u_cpu.records[seq].reports[r].block) / (SparePageNodes / SpareBlockNodes) ==
          withdrawn, $sformatf("level 2 took %s, not a block of page %0d", show_block(
          u_cpu.records[seq].reports[r]), withdrawn));
  end
  check_spare_registers(0, "level 2 took the page");

  // A level 1 block of the current page goes back into the FIFO behind the stale entries of the
  // withdrawn page
  kept_block = -1;
  foreach (ledger.live[block]) begin
    int s = owner_seq.exists(block) ? owner_seq[block] : -1;
    if (kept_block < 0 && s >= 0 && int'(ledger.live[block].level) == 1 && sent_op[s] == OpAdd &&
        int'(sent_slot[s]) != level_two_slot && int'(sent_slot[s]) != pool_slot(leaves - 1) &&
        routes_cpu.find(int'(sent_slot[s]), sent_route[s]) >= 0)
      kept_block = block;
  end
  check(kept_block >= 0, "no level 1 route left to delete");
  update_done(OpDelete, int'(sent_slot[owner_seq[kept_block]]), sent_route[owner_seq[kept_block]],
              -1, 0, "delete of a route on the current level 1 page", delete_seq);
  check(count_reports(u_cpu.records[delete_seq], ReportFree, 1) > 0,
        "the delete on the current page freed no block");

  // Level 1 again. The withdrawn page's entries went stale at its return, and the purge has
  // removed them from its recycle FIFO since, so the add is granted the block just freed.
  check(u_dut.u_spare_alloc.page_waiting_q[withdrawn] == '0, $sformatf(
        "entries of withdrawn page %0d still wait in a recycle FIFO", withdrawn));
  answers_before = pool_answers_stale;
  update_done(OpAdd, pool_slot(leaves - 1), byte_route(0, 88, 8, 20'h00115), 1, 0,
              "level 1 add after the purge", seq);
  check(pool_answers_stale == answers_before, $sformatf(
        "the add met %0d stale recycle entries after the purge", pool_answers_stale - answers_before));
  foreach (u_cpu.records[seq].reports[r]) begin
    bit freed = 0;
    foreach (u_cpu.records[delete_seq].reports[f]) begin
      if (u_cpu.records[delete_seq].reports[f].block == u_cpu.records[seq].reports[r].block)
        freed = 1;
    end
    check(freed, $sformatf("add after the purge granted %s, which the last delete did not free",
                           show_block(u_cpu.records[seq].reports[r])));
  end
  drain();
  check_spare_registers(0, "end");
  update_lookups(3000, 0, 90);
endtask

// Design review row 4 and its mirror
task automatic test_update_stale_release();
  /*verilator no_inline_task*/
  list_entry_t list[$];
  list_entry_t targets[$];
  block_entry_t releases[$];
  int delta_slot[$];
  logic [7:0] delta_op[$];
  route_t delta_route[$];
  logic [7:0] bytes[$];
  int unsigned seq;
  int unsigned commit_seq;
  block_entry_t first_block;
  int old_leaf = directed_slot(0, 0);
  int other_vrf = directed_slot(1, 0);
  int third = directed_slot(2, 0);
  int mirror = directed_slot(3, 1);
  route_t route = byte_route(0, 20, 8, 20'h00120);
  directed_bring_up();
  directed_leaf(old_leaf, 0, '{}, 1, 20'h00121, list);
  directed_leaf(other_vrf, 1, '{}, 1, 0, list);
  directed_leaf(third, 2, '{}, 1, 20'h00122, list);
  for (int n = 0; n < 9; n++) bytes.push_back(8'(16 * n + 16));
  directed_leaf(mirror, 3, bytes, 1, 20'h00123, list);
  u_cpu.bulk_load(list, 16, "directed leaves");
  start_update_traffic(0);

  // B1 under the old leaf, freed by a delete and granted again in another VRF
  update_done(OpAdd, old_leaf, route, 1, 0, "add under the old leaf", seq);
  first_block = u_cpu.records[seq].reports[0];
  update_done(OpDelete, old_leaf, route, 0, 1, "delete freeing B1", seq);
  update_done(OpAdd, other_vrf, route, 1, 0, "add in another VRF", seq);
  check(u_cpu.records[seq].reports[0].block == first_block.block, $sformatf(
        "recycled grant is block %0d, the recycle FIFO held only block %0d",
        u_cpu.records[seq].reports[0].block, first_block.block));

  // The stale list still names B1 under the old leaf
  targets = {table_entry(8'h60, leaf_address(0), node_word('{}, 1, 0, leaf_action_base(0)))};
  releases = {first_block};
  commit_with_releases(targets, releases, delta_slot, delta_op, delta_route, commit_seq);
  u_cpu.expect_completion(commit_seq, CplDone, "commit with a stale release");
  check(count_reports(u_cpu.records[commit_seq], ReportRefused, 0) == 1,
        "stale release of a re-granted block was not refused");
  update_done(OpAdd, third, route, 1, 0, "add after the refused release", seq);
  update_lookups(1500, 0, 100);
  start_update_traffic(0);

  // Mirror: a detach whose list misses one block, released by a later commit
  update_done(OpAdd, mirror, byte_route(1, 2, 8, 20'h00124), 1, 0, "mirror group 0", seq);
  update_done(OpAdd, mirror, byte_route(1, 150, 8, 20'h00125), 1, 0, "mirror group 1", seq);
  releases.delete();
  leaf_blocks(leaf_address(3), releases);
  check(releases.size() == 2, $sformatf("%0d blocks below the mirror leaf", releases.size()));
  void'(releases.pop_back());
  targets = {table_entry(8'h60, leaf_address(3), node_word(bytes, 1, 0, leaf_action_base(3)))};
  delta_slot = {mirror, mirror};
  delta_op = {OpDelete, OpDelete};
  delta_route = {byte_route(1, 2, 8, 0), byte_route(1, 150, 8, 0)};
  commit_with_releases(targets, releases, delta_slot, delta_op, delta_route, commit_seq);
  u_cpu.expect_completion(commit_seq, CplDone, "detach with one block missing from its list");
  check(count_reports(u_cpu.records[commit_seq], ReportRefused, 0) == 0, "detach refused a release");
  releases.delete();
  leaf_blocks(leaf_address(3), releases);
  check(releases.size() == 1, $sformatf("%0d blocks left below the mirror leaf", releases.size()));
  targets.delete();
  delta_slot.delete();
  commit_with_releases(targets, releases, delta_slot, delta_op, delta_route, commit_seq);
  u_cpu.expect_completion(commit_seq, CplDone, "release-only commit of the leaked block");
  releases.delete();
  leaf_blocks(leaf_address(3), releases);
  check(releases.size() == 0, "leaked block still owned after its release");
  update_done(OpAdd, mirror, byte_route(1, 150, 8, 20'h00126), 1, 0, "mirror leaf reused", seq);
  drain();
  update_lookups(2000, 0, 90);
endtask

// Design review row b: detach, release, re-grant to the same position, stale release
task automatic test_update_release_regrant();
  /*verilator no_inline_task*/
  list_entry_t list[$];
  list_entry_t targets[$];
  block_entry_t releases[$];
  int delta_slot[$];
  logic [7:0] delta_op[$];
  route_t delta_route[$];
  int unsigned seq;
  int unsigned commit_seq;
  block_entry_t granted;
  int slot = directed_slot(0, 1);
  int other = directed_slot(1, 1);
  route_t route = byte_route(1, 36, 8, 20'h00130);
  directed_bring_up();
  directed_leaf(slot, 0, '{}, 1, 20'h00131, list);
  directed_leaf(other, 1, '{}, 1, 20'h00132, list);
  u_cpu.bulk_load(list, 8, "directed leaves");
  start_update_traffic(0);

  update_done(OpAdd, slot, route, 1, 0, "first grant", seq);
  granted = u_cpu.records[seq].reports[0];
  targets = {table_entry(8'h60, leaf_address(0), node_word('{}, 1, 0, leaf_action_base(0)))};
  releases = {granted};
  delta_slot = {slot};
  delta_op = {OpDelete};
  delta_route = {route};
  commit_with_releases(targets, releases, delta_slot, delta_op, delta_route, commit_seq);
  u_cpu.expect_completion(commit_seq, CplDone, "detach and release");
  check(count_reports(u_cpu.records[commit_seq], ReportRefused, 0) == 0, "release refused");

  update_done(OpAdd, slot, route, 1, 0, "grant to the same position", seq);
  check(u_cpu.records[seq].reports[0].block == granted.block &&
        u_cpu.records[seq].reports[0].parent == granted.parent &&
        u_cpu.records[seq].reports[0].position == granted.position, $sformatf(
        "re-grant %s, expected block and position of %s", show_block(
        u_cpu.records[seq].reports[0]), show_block(granted)));
  targets.delete();
  delta_slot.delete();
  commit_with_releases(targets, releases, delta_slot, delta_op, delta_route, commit_seq);
  u_cpu.expect_completion(commit_seq, CplDone, "stale release after the re-grant");
  check(count_reports(u_cpu.records[commit_seq], ReportRefused, 0) == 1,
        "stale release with an old sequence number was not refused");
  update_done(OpAdd, other, route, 1, 0, "grant after the refused release", seq);
  drain();
  update_lookups(2000, 0, 90);
endtask

// Design review row h: a skipped commit changes no block owner
task automatic test_update_skipped_commit();
  /*verilator no_inline_task*/
  list_entry_t list[$];
  list_entry_t targets[$];
  block_entry_t releases[$];
  int delta_slot[$];
  logic [7:0] delta_op[$];
  route_t delta_route[$];
  int unsigned seq;
  int unsigned commit_seq;
  int slot = directed_slot(0, 0);
  int other = directed_slot(1, 0);
  int rootless = directed_slot(2, 0);
  route_t route = byte_route(0, 44, 8, 20'h00140);
  directed_bring_up();
  directed_leaf(slot, 0, '{}, 1, 20'h00141, list);
  directed_leaf(other, 1, '{}, 1, 20'h00142, list);
  u_cpu.bulk_load(list, 8, "directed leaves");
  start_update_traffic(0);

  update_done(OpAdd, slot, route, 1, 0, "add under the leaf", seq);
  update_fails(OpAdd, rootless, route, CplRebuild, "add to a VRF without a trie", seq);
  targets = {table_entry(8'h60, leaf_address(0), node_word('{}, 1, 0, leaf_action_base(0)))};
  leaf_blocks(leaf_address(0), releases);
  commit_with_releases(targets, releases, delta_slot, delta_op, delta_route, commit_seq);
  u_cpu.expect_completion(commit_seq, CplSkipped, "detach behind a failed add");
  check(u_cpu.records[commit_seq].reports.size() == 0, "skipped commit reported blocks");
  update_lookups(1000, 0, 100);
  resume_when_idle();
  check(ledger.live_count() == 1, "block of the leaf lost its owner");
  start_update_traffic(0);
  update_done(OpAdd, other, route, 1, 0, "grant after the skipped commit", seq);
  update_done(OpDelete, slot, route, 0, 1, "delete under the leaf the skipped commit kept", seq);
  drain();
  update_lookups(2000, 0, 90);
endtask

// Design review row 5: a released block whose other nodes were populated
task automatic test_update_block_reuse();
  /*verilator no_inline_task*/
  list_entry_t list[$];
  list_entry_t targets[$];
  block_entry_t releases[$];
  int delta_slot[$];
  logic [7:0] delta_op[$];
  route_t delta_route[$];
  logic [7:0] bytes[$];
  int unsigned seq;
  int unsigned commit_seq;
  int old_slot = directed_slot(0, 0);
  int new_slot = directed_slot(1, 0);
  int block;
  arl_tb_route_set probe = new();
  directed_bring_up();
  for (int n = 1; n < 8; n++) bytes.push_back(8'(16 * n));
  directed_leaf(old_slot, 0, bytes, 1, 20'h00151, list);
  directed_leaf(new_slot, 1, bytes, 1, 20'h00152, list);
  u_cpu.bulk_load(list, 8, "directed leaves");
  start_update_traffic(0);

  for (int n = 0; n < 8; n++) begin
    route_t route = byte_route(0, 16 * n + 4, 8, 20'(32'h160 + n));
    update_done(OpAdd, old_slot, route, n == 0 ? 1 : 0, 0, "node in every child", seq);
    delta_slot.push_back(old_slot);
    delta_op.push_back(OpDelete);
    delta_route.push_back(route);
    probe.add(new_slot[VrfWidth-1:0], 1'b0, route);
  end
  leaf_blocks(leaf_address(0), releases);
  block = int'(releases[0].block);
  targets = {table_entry(8'h60, leaf_address(0), node_word(bytes, 1, 0, leaf_action_base(0)))};
  commit_with_releases(targets, releases, delta_slot, delta_op, delta_route, commit_seq);
  u_cpu.expect_completion(commit_seq, CplDone, "detach of the populated block");

  update_done(OpAdd, new_slot, byte_route(0, 20, 8, 20'h00170), 1, 0, "one node in the reused block",
              seq);
  check(int'(u_cpu.records[seq].reports[0].block) == block, $sformatf(
        "grant of block %0d, the released block %0d was the only one recycled",
        u_cpu.records[seq].reports[0].block, block));
  traffic_sets = {routes_cpu, probe};
  start_traffic(0, 100);
  repeat (4000) @(posedge clk);
  drain();
  update_lookups(2000, 0, 90);
endtask

// Pipeline model run pipeline_no_grace: a freed block is granted again only
// after the freeing write slots
task automatic test_update_free_grace();
  /*verilator no_inline_task*/
  list_entry_t list[$];
  int unsigned seq;
  int unsigned first;
  int left = directed_slot(0, 0);
  int right = directed_slot(1, 0);
  route_t left_route = byte_route(0, 66, 8, 20'h00180);
  route_t right_route = byte_route(0, 66, 8, 20'h00181);
  directed_bring_up();
  directed_leaf(left, 0, '{}, 1, 20'h00182, list);
  directed_leaf(right, 1, '{}, 1, 20'h00183, list);
  u_cpu.bulk_load(list, 8, "directed leaves");
  start_update_traffic(1);
  update_done(OpAdd, left, left_route, 1, 0, "first add", seq);
  first = u_cpu.cmd_prod;
  for (int n = 0; n < 24; n++) begin
    // Each delete frees the block that the next add needs
    send_update(OpDelete, n % 2 ? right : left, n % 2 ? right_route : left_route, 1, seq);
    send_update(OpAdd, n % 2 ? left : right, n % 2 ? left_route : right_route, 1, seq);
  end
  wait_all_complete(200000);
  check_statuses(first, u_cpu.cmd_prod, CplDone, "delete and add pairs");
  for (int unsigned s = first; s < u_cpu.cmd_prod; s++) begin
    expect_blocks(s, (s - first) % 2, 1 - (s - first) % 2, "delete and add pairs");
  end
  drain();
  update_lookups(2000, 0, 90);
endtask

// Three spare levels of IPv6 nodes, each full at two bounds
task automatic ipv6_chain(int slot, output route_t deepest);
  /*verilator no_inline_task*/
  int unsigned seq;
  update_done(OpAdd, slot, make_route(1, 128'h4000 << 112, 2, 20'h00190), 1, 0, "chain level 1",
              seq);
  update_done(OpAdd, slot, make_route(1, 128'h5000 << 112, 4, 20'h00191), 1, 0, "chain level 2",
              seq);
  deepest = make_route(1, 128'h5400 << 112, 6, 20'h00192);
  update_done(OpAdd, slot, deepest, 1, 0, "chain level 3", seq);
endtask

// Design review row a, with rebuild needed for want of room at spare level 3
task automatic test_update_failed_skip();
  /*verilator no_inline_task*/
  list_entry_t list[$];
  int unsigned seq;
  int unsigned delete_seq;
  int unsigned other_seq;
  int slot = directed_slot(0, 1);
  route_t deepest;
  route_t failing = make_route(1, 128'h5400 << 112, 9, 20'h00193);
  route_t sharing = make_route(1, 128'h5400 << 112, 7, 20'h00194);
  directed_bring_up();
  directed_leaf(slot, 0, '{}, 1, 20'h00195, list);
  u_cpu.bulk_load(list, 8, "directed leaf");
  start_update_traffic(0);
  ipv6_chain(slot, deepest);

  // Shares the low bound of the deepest route, and its new high bound has no room
  update_fails(OpAdd, slot, failing, CplRebuild, "add into a full level 3 node", seq);
  send_update(OpDelete, slot, failing, 0, delete_seq);
  send_update(OpAdd, slot, sharing, 0, other_seq);
  u_cpu.expect_completion(delete_seq, CplSkipped, "delete of the failed route");
  u_cpu.expect_completion(other_seq, CplSkipped, "add on the same bound");
  update_lookups(1500, 0, 100);
  resume_when_idle();
  start_update_traffic(0);

  // The shared bound kept its count: the deepest route still deletes cleanly
  update_done(OpDelete, slot, deepest, 0, 1, "delete of the route that shares the bound", seq);
  update_done(OpAdd, slot, failing, 1, 0, "failed route once there is room", seq);
  drain();
  update_lookups(2000, 0, 90);
endtask

// A long add and delete churn with commits; every block ends released or freed
task automatic test_update_churn();
  /*verilator no_inline_task*/
  list_entry_t list[$];
  list_entry_t targets[$];
  block_entry_t releases[$];
  int delta_slot[$];
  logic [7:0] delta_op[$];
  route_t delta_route[$];
  logic [7:0] bytes[$];
  int slots[$];
  int unsigned seq;
  int unsigned first;
  int unsigned refused_before;
  directed_bring_up();
  wide_leaf_bytes(bytes);
  for (int n = 0; n < 16; n++) begin
    slots.push_back(directed_slot(n, n % 2));
    directed_leaf(slots[n], n, bytes, 1, n % 3 == 0 ? 20'(32'h200 + n) : 0, list);
  end
  u_cpu.bulk_load(list, 64, "directed leaves");
  start_update_traffic(0);
  stream_seed(21);
  first = u_cpu.cmd_prod;
  for (int round = 0; round < 4; round++) begin
    int unsigned chunk = u_cpu.cmd_prod;
    for (int n = 0; n < 128; n++) begin
      int slot = slots[stream_range(0, slots.size() - 1)];
      logic family = slot[VrfWidth];
      int size = routes_cpu.routes[slot].size();
      if (n % CmdSize == 0 && n > 0) begin
        settle_stream(chunk, u_cpu.cmd_prod, "churn");
        chunk = u_cpu.cmd_prod;
        size = routes_cpu.routes[slot].size();
      end
      if (stream_range(0, 99) < 60 || size <= 1) begin
        int len = stream_range(8, family ? 48 : 28);
        logic [127:0] value = {stream_next(), stream_next(), stream_next(), stream_next()};
        route_t route = make_route(family, family ? value : {96'd0, value[31:0]}, len,
                                   stream_action());
        send_update(OpAdd, slot, route, 1, seq);
      end else begin
        route_t route = routes_cpu.routes[slot][stream_range(0, size - 1)];
        if (route.len != 0) send_update(OpDelete, slot, route, 1, seq);
      end
    end

    settle_stream(chunk, u_cpu.cmd_prod, "churn");

    // Release-only commit of stale tags: freed blocks and a live one with an old sequence
    releases.delete();
    foreach (ledger.gone[block]) if (releases.size() < 6) releases.push_back(ledger.gone[block]);
    foreach (ledger.live[block]) begin
      if (releases.size() < 8) begin
        block_entry_t stale = ledger.live[block];
        stale.grant_seq = stale.grant_seq - 1;
        releases.push_back(stale);
      end
    end
    refused_before = ledger.refused;
    targets.delete();
    delta_slot.delete();
    commit_with_releases(targets, releases, delta_slot, delta_op, delta_route, seq);
    u_cpu.expect_completion(seq, CplDone, "release-only commit of stale tags");
    check(ledger.refused - refused_before == releases.size(), $sformatf(
          "%0d of %0d stale releases refused", ledger.refused - refused_before, releases.size()));
  end
  check(stream_rebuilds * 20 <= stream_commands, $sformatf(
        "churn: %0d of %0d updates needed a rebuild", stream_rebuilds, stream_commands));

  // Withdraw every route, then detach each leaf with the blocks below it
  first = u_cpu.cmd_prod;
  foreach (slots[n]) begin
    route_t routes[$] = routes_cpu.routes[slots[n]];
    foreach (routes[r]) if (routes[r].len != 0) send_update(OpDelete, slots[n], routes[r], 1, seq);
  end
  wait_all_complete(400000);
  check_statuses(first, u_cpu.cmd_prod, CplDone, "withdrawal");
  $display("[%0d] churn: %0d grants, %0d frees, %0d blocks live before the detaches", cycle,
           ledger.grants, ledger.frees, ledger.live_count());
  foreach (slots[n]) begin
    releases.delete();
    leaf_blocks(leaf_address(n), releases);
    if (releases.size() > 0) begin
      targets = {table_entry(8'h60, leaf_address(n), node_word(bytes, 1, 0, leaf_action_base(n)))};
      delta_slot.delete();
      commit_with_releases(targets, releases, delta_slot, delta_op, delta_route, seq);
    end
  end
  wait_all_complete(400000);
  check(ledger.live_count() == 0, $sformatf(
        "%0d blocks unaccounted for after every leaf was detached", ledger.live_count()));
  check(ledger.grants == ledger.frees + ledger.released, $sformatf(
        "%0d grants, %0d frees and %0d releases", ledger.grants, ledger.frees, ledger.released));
  drain();
  update_lookups(2000, 0, 90);
endtask

// Inner node at level 4 with one bound at top byte 0x81 over two empty leaves, so
// that 128.0.0.0/7 puts its low bound below one leaf and its high bound below the other
task automatic split_trie(int slot, int index, logic [ActionWidth-1:0] default_action,
                          ref list_entry_t list[$]);
  /*verilator no_inline_task*/
  route_t route;
  list.push_back(table_entry(8'h50, int'(DirectedInnerBase) + index, node_word(
                 '{8'h81}, 1, leaf_address(index), 0)));
  for (int n = 0; n < 2; n++) begin
    list.push_back(table_entry(8'h60, leaf_address(index + n), node_word(
                   '{}, 1, 0, leaf_action_base(index + n))));
  end
  list.push_back(directed_root(slot, 4, int'(DirectedInnerBase) + index, default_action != 0,
                               default_action));
  routes_cpu.add_vrf(slot[VrfWidth-1:0], slot[VrfWidth]);
  model_now.routes.add_vrf(slot[VrfWidth-1:0], slot[VrfWidth]);
  if (default_action != 0) begin
    route = '0;
    route.action = default_action;
    routes_cpu.add(slot[VrfWidth-1:0], slot[VrfWidth], route);
    model_now.routes.add(slot[VrfWidth-1:0], slot[VrfWidth], route);
  end
endtask

// Two bits of granule 0 of a level 5 node word
task automatic flip_leaf_bits(int leaf);
  /*verilator no_inline_task*/
  u_dut.g_fixed[5].u_fixed_level.u_mem.u_node_ram.gen_behavioral.mem[leaf][3] ^= 1'b1;
  u_dut.g_fixed[5].u_fixed_level.u_mem.u_node_ram.gen_behavioral.mem[leaf][41] ^= 1'b1;
endtask

// Uncorrectable leaf word on the high bound's path (design review row a with ECC)
task automatic test_update_ecc_abort();
  /*verilator no_inline_task*/
  list_entry_t list[$];
  int unsigned seq;
  int unsigned delete_seq;
  int unsigned other_seq;
  logic [31:0] count;
  int slot = directed_slot(0, 0);
  route_t straddle = byte_route(0, 128, 7, 20'h001A0);
  route_t sharing = byte_route(0, 128, 8, 20'h001A1);
  directed_bring_up();
  split_trie(slot, 0, 20'h001A2, list);
  u_cpu.bulk_load(list, 8, "split trie");
  start_update_traffic(0);
  update_done(OpAdd, slot, byte_route(0, 120, 8, 20'h001A3), 1, 0, "route below the low leaf",
              seq);
  drain();

  // Lookups that reach the high leaf end in error while the word is bad
  u_cpu.reg_write(RegEccUncorrectable, 0);
  flip_leaf_bits(leaf_address(1));
  model_now.poisoned[slot] = 128'h81 << 120;
  start_update_traffic(0);
  repeat (500) @(posedge clk);
  update_fails(OpAdd, slot, straddle, CplEccAbort, "add whose high bound reads a bad leaf", seq);
  send_update(OpDelete, slot, straddle, 0, delete_seq);
  send_update(OpAdd, slot, sharing, 0, other_seq);
  u_cpu.expect_completion(delete_seq, CplSkipped, "delete of the aborted route");
  u_cpu.expect_completion(other_seq, CplSkipped, "add on the aborted route's low bound");
  expect_register(RegStatus, 32'h4, 32'h4, "skipping after ECC abort");
  u_cpu.reg_read(RegEccUncorrectable, count);
  check(count > 0, "ECC_UNCORRECTABLE did not count the bad leaf");
  drain();

  // Nothing of the aborted add was written
  flip_leaf_bits(leaf_address(1));
  model_now.poisoned.delete(slot);
  update_lookups(3000, 0, 100);
  resume_when_idle();
  start_update_traffic(0);
  update_done(OpAdd, slot, straddle, 1, 0, "add after the word was repaired", seq);
  update_done(OpAdd, slot, sharing, 0, 0, "add on the shared low bound", seq);
  update_done(OpDelete, slot, straddle, 0, 1, "delete of the straddling route", seq);
  drain();
  update_lookups(2000, 0, 90);
endtask

// Pipeline model run pipeline_scrub_writes_pending: scrubbing during updates,
// including one that fails after its low bound parked words
task automatic test_update_scrub_pending();
  /*verilator no_inline_task*/
  list_entry_t list[$];
  int slots[$];
  int unsigned seq;
  int unsigned first;
  int unsigned last;
  int chain = directed_slot(0, 1);
  int split = directed_slot(1, 0);
  route_t deepest;
  update_case("skewed_mixed");
  image_root_slots("skewed_mixed", slots);
  directed_leaf(chain, 0, '{}, 1, 20'h001B0, list);
  split_trie(split, 2, 0, list);
  u_cpu.bulk_load(list, 8, "directed tries");
  u_cpu.reg_write(RegScrubInterval, 32'h102);
  start_update_traffic(1);
  ipv6_chain(chain, deepest);
  for (int round = 0; round < 3; round++) begin
    update_fails(OpAdd, chain, make_route(1, 128'h5400 << 112, 9, 20'h001B1), CplRebuild,
                 "add failing at spare level 3 while scrubbing", seq);
    resume_when_idle();
    start_update_traffic(1);
    stream_seed(31 + round);
    random_stream_settled(64, 0, slots, "stream while scrubbing");
    update_done(OpAdd, split, byte_route(0, 128, 7, 20'h001B2), 2, 0, "two leaves while scrubbing",
                seq);
    update_done(OpDelete, split, byte_route(0, 128, 7, 0), 0, 2, "two leaves while scrubbing",
                seq);
  end
  drain();
  u_cpu.reg_write(RegScrubInterval, 32'h0);
  update_lookups(3000, 0, 90);
endtask

// The directed node words themselves, loaded with lengths and actions in place of
// updates, so that a directed test cannot fail on its own trie encoding
task automatic test_update_directed_image();
  /*verilator no_inline_task*/
  list_entry_t list[$];
  logic [7:0] bytes[$];
  logic [TableWriteDataWidth-1:0] lengths;
  logic [TableWriteDataWidth-1:0] pointers;
  int three = directed_slot(0, 0);
  int one = directed_slot(1, 0);
  int inner = directed_slot(2, 1);
  route_t routes[$];
  directed_bring_up();
  for (int n = 0; n <= 4; n++) bytes = {bytes, 8'h0A, 8'h00, 8'(n)};
  directed_leaf(three, 0, bytes, 3, 20'h001C0, list);
  directed_leaf(one, 1, '{8'h0A, 8'h0B}, 1, 0, list);
  list.push_back(table_entry(8'h50, DirectedInnerBase, node_word('{8'h80}, 1, leaf_address(2), 0)));
  for (int n = 0; n < 2; n++) begin
    list.push_back(table_entry(8'h60, leaf_address(2 + n), node_word(
                   '{}, 1, 0, leaf_action_base(2 + n))));
  end
  list.push_back(directed_root(inner, 4, DirectedInnerBase, 1'b0, 0));
  routes_cpu.add_vrf(inner[VrfWidth-1:0], 1'b1);
  model_now.routes.add_vrf(inner[VrfWidth-1:0], 1'b1);

  // 10.0.0.0/22 on children 1 to 4 and 10.0.1.0/24 on child 2 of the three-byte leaf
  routes = {make_route(0, 128'h0A00_0000, 22, 20'h001C1), make_route(0, 128'h0A00_0100, 24,
                                                                     20'h001C2)};
  lengths = '0;
  for (int n = 1; n <= 4; n++) lengths[8*n+:8] = 8'd22;
  lengths[8*2+:8] = 8'd24;
  pointers = '0;
  pointers[5*2+:5] = 5'd1;
  list.push_back(table_entry(8'h61, leaf_address(0), lengths));
  list.push_back(table_entry(8'h62, leaf_address(0), pointers));
  list.push_back(table_entry(8'h63, leaf_action_base(0), TableWriteDataWidth'(routes[0].action)));
  list.push_back(table_entry(8'h63, leaf_action_base(0) + 1, TableWriteDataWidth'(routes[1].action)));
  foreach (routes[n]) model_now.routes.add(three[VrfWidth-1:0], 1'b0, routes[n]);

  // 10.0.0.0/8 on child 1 of the one-byte leaf
  routes = {byte_route(0, 10, 8, 20'h001C3)};
  lengths = '0;
  lengths[8*1+:8] = 8'd8;
  list.push_back(table_entry(8'h61, leaf_address(1), lengths));
  list.push_back(table_entry(8'h63, leaf_action_base(1), TableWriteDataWidth'(routes[0].action)));
  model_now.routes.add(one[VrfWidth-1:0], 1'b0, routes[0]);

  // ::/1 and 8000::/1 on the two leaves below the level 4 node
  routes = {byte_route(1, 0, 1, 20'h001C4), byte_route(1, 128, 1, 20'h001C5)};
  for (int n = 0; n < 2; n++) begin
    lengths = '0;
    lengths[7:0] = 8'd1;
    list.push_back(table_entry(8'h61, leaf_address(2 + n), lengths));
    list.push_back(table_entry(8'h63, leaf_action_base(2 + n), TableWriteDataWidth'(
                   routes[n].action)));
    model_now.routes.add(inner[VrfWidth-1:0], 1'b1, routes[n]);
  end
  u_cpu.bulk_load(list, 64, "directed tries with their routes");
  routes_cpu = model_now.routes.clone();
  traffic_sets = {routes_cpu};
  update_lookups(4000, 0, 100);
  for (int status = 0; status <= 1; status++) begin
    check(status_count[status] > 0, $sformatf("no directed lookup ended with status %0d", status));
  end
endtask

// Lookup rate, command rate and latency with updates running
int unsigned measure_results = 0;
int unsigned measure_update_lookups = 0;
longint unsigned measure_from = 0;
longint unsigned measure_to = 0;

always @(posedge clk) begin
  if (rst_n && res_valid && res_ready && cycle >= measure_from && cycle < measure_to)
    measure_results++;
  if (rst_n && req_valid && req_ready && flight_seq.size() > 0 && cycle >= measure_from &&
      cycle < measure_to)
    measure_update_lookups++;
end

// A route of the case image and an update of it that needs no spare block
function automatic void measure_pick(int slots[$], output int slot, output route_t route);
  do begin
    slot = slots[$urandom_range(slots.size() - 1)];
  end while (!routes_now.routes.exists(slot) || routes_now.routes[slot].size() < 2);
  do begin
    route = routes_now.routes[slot][$urandom_range(routes_now.routes[slot].size() - 1)];
  end while (route.len == 0);
endfunction

task automatic no_block_update(int slots[$], int index, output int unsigned seq);
  /*verilator no_inline_task*/
  int slot;
  route_t route;
  measure_pick(slots, slot, route);
  if (index % 3 == 1) begin
    send_update(OpDelete, slot, route, 1, seq);
    send_update(OpAdd, slot, route, 1, seq);
  end else begin
    route.action = {2'd0, 2'd0, 16'($urandom_range(255))};
    send_update(OpAdd, slot, route, 1, seq);
  end
endtask

task automatic test_update_measure();
  /*verilator no_inline_task*/
  int slots[$];
  int unsigned seq;
  int unsigned first;
  int unsigned last;
  int updates = 40;
  int slot;
  route_t route;
  longint unsigned start;
  real rate;
  real per_command;
  update_case("uniform_mixed");
  image_root_slots("uniform_mixed", slots);
  clear_statistics();
  start_update_traffic(1);
  check(latency_exact, "latency is not checked exactly");
  repeat (300) @(posedge clk);

  // One update every 533 cycles
  start = cycle;
  measure_results = 0;
  measure_update_lookups = 0;
  measure_from = start + ExpectedLatency;
  measure_to = measure_from + 533 * updates;
  first = u_cpu.cmd_prod;
  for (int n = 0; n < updates; n++) begin
    while (cycle < start + 533 * n) @(posedge clk);
    // A case route deleted, then added back with a new action
    if (n % 2 == 0) begin
      measure_pick(slots, slot, route);
      send_update(OpDelete, slot, route, 1, seq);
    end else begin
      route.action = {2'd0, 2'd0, 16'($urandom_range(255))};
      send_update(OpAdd, slot, route, 1, seq);
    end
  end
  while (cycle < measure_to + 10) @(posedge clk);
  wait_all_complete(100000);
  check_statuses(first, u_cpu.cmd_prod, CplDone, "paced updates");
  for (int unsigned s = first; s < u_cpu.cmd_prod; s++) expect_blocks(s, 0, 0, "paced update");
  rate = real'(measure_results) / real'(533 * updates);
  $display("MEASURE update_results_per_cycle=%0.4f lookups_during_updates=%0d", rate,
           measure_update_lookups);
  check(rate >= 528.0 / 533.0, $sformatf(
        "%0.4f results per cycle with updates, below 528/533", rate));
  check(measure_update_lookups > 0, "no lookup was accepted while an update ran");

  // Commands back to back from the ring
  first = u_cpu.cmd_prod;
  for (int n = 0; n < 48; n++) no_block_update(slots, n, seq);
  last = u_cpu.cmd_prod;
  wait_all_complete(100000);
  check_statuses(first, last, CplDone, "back-to-back updates");
  for (int unsigned s = first; s < last; s++) expect_blocks(s, 0, 0, "back-to-back update");
  per_command = real'(u_cpu.records[last-1].complete_cycle - u_cpu.records[first].complete_cycle)
      / real'(last - 1 - first);
  drain();
  $display("MEASURE update_cycles_per_command=%0.1f latency_min=%0d latency_max=%0d", per_command,
           latency_min, latency_max);
  check(per_command <= 133.0, $sformatf("%0.1f cycles per update command, above 133", per_command));
  check(latency_max <= MaxLatency && latency_min == latency_max, $sformatf(
        "latency from %0d to %0d with updates running", latency_min, latency_max));
endtask

// Test selection
initial begin
  #1;
  if (test_name == "update_random_skewed") begin
    test_known = 1;
    load_direct = 1;
    test_update_random("skewed_mixed", 0, '{1});
    finish_test();
  end
end

initial begin
  #1;
  if (test_name == "update_random_uniform") begin
    test_known = 1;
    load_direct = 1;
    test_update_random("uniform_mixed", 1, '{3});
    finish_test();
  end
end

initial begin
  #1;
  if (test_name == "update_host_default") begin
    test_known = 1;
    load_direct = 1;
    test_update_host_default();
    finish_test();
  end
end

initial begin
  #1;
  if (test_name == "update_equal_bound") begin
    test_known = 1;
    test_update_equal_bound();
    finish_test();
  end
end

initial begin
  #1;
  if (test_name == "update_counter_zero") begin
    test_known = 1;
    test_update_counter_zero();
    finish_test();
  end
end

initial begin
  #1;
  if (test_name == "update_pair_forward") begin
    test_known = 1;
    test_update_pair_forward();
    finish_test();
  end
end

initial begin
  #1;
  if (test_name == "update_slot_nesting") begin
    test_known = 1;
    test_update_slot_nesting();
    finish_test();
  end
end

initial begin
  #1;
  if (test_name == "update_commit_order") begin
    test_known = 1;
    test_update_commit_order();
    finish_test();
  end
end

initial begin
  #1;
  if (test_name == "update_pool_empty") begin
    test_known = 1;
    test_update_pool_empty();
    finish_test();
  end
end

initial begin
  #1;
  if (test_name == "update_stale_release") begin
    test_known = 1;
    test_update_stale_release();
    finish_test();
  end
end

initial begin
  #1;
  if (test_name == "update_release_regrant") begin
    test_known = 1;
    test_update_release_regrant();
    finish_test();
  end
end

initial begin
  #1;
  if (test_name == "update_skipped_commit") begin
    test_known = 1;
    test_update_skipped_commit();
    finish_test();
  end
end

initial begin
  #1;
  if (test_name == "update_block_reuse") begin
    test_known = 1;
    test_update_block_reuse();
    finish_test();
  end
end

initial begin
  #1;
  if (test_name == "update_free_grace") begin
    test_known = 1;
    test_update_free_grace();
    finish_test();
  end
end

initial begin
  #1;
  if (test_name == "update_failed_skip") begin
    test_known = 1;
    test_update_failed_skip();
    finish_test();
  end
end

initial begin
  #1;
  if (test_name == "update_churn") begin
    test_known = 1;
    test_update_churn();
    finish_test();
  end
end

initial begin
  #1;
  if (test_name == "update_ecc_abort") begin
    test_known = 1;
    test_update_ecc_abort();
    finish_test();
  end
end

initial begin
  #1;
  if (test_name == "update_scrub_pending") begin
    test_known = 1;
    load_direct = 1;
    test_update_scrub_pending();
    finish_test();
  end
end

initial begin
  #1;
  if (test_name == "update_measure") begin
    test_known = 1;
    load_direct = 1;
    test_update_measure();
    finish_test();
  end
end

initial begin
  #1;
  if (test_name == "update_directed_image") begin
    test_known = 1;
    test_update_directed_image();
    finish_test();
  end
end
