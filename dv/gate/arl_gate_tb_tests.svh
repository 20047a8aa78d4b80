// Gate-level test: ring loads, lookups in both families, one add and one delete

// The netlist has no behavioural arrays, so every table goes in through the command ring. The
// classes and port models are those of the top-level testbench, and nothing here looks inside
// the design.

string case_root = "dv/tests/cases";
string case_name = "corner";
longint unsigned watchdog_cycles = 400_000;
int lookups_per_phase = 600;
arl_tb_resolver_tables tables_now;
arl_tb_route_set routes_now;
longint unsigned release_cycle = 0;
int unsigned family_lookups[2];

always @(posedge clk) begin
  if (rst_n && req_valid && req_ready) family_lookups[req_family]++;
end

// Watchdog
always @(posedge clk) begin
  if (cycle > watchdog_cycles) begin
    report_error($sformatf("watchdog: test still running after %0d cycles", watchdog_cycles));
    finish_test();
  end
end

// Bring-up
task automatic apply_reset(int cycles);
  /*verilator no_inline_task*/
  #1;
  rst_n = 1'b0;
  repeat (cycles) @(posedge clk);
  @(negedge clk);
  rst_n = 1'b1;
  release_cycle = cycle;
endtask

task automatic bring_up();
  /*verilator no_inline_task*/
  apply_reset(8);
  u_cpu.init_low_cycle = 0;
  u_cpu.wait_init_done(400);
  check(u_cpu.init_low_cycle < release_cycle + 4096, $sformatf(
        "STATUS.init_done still 0 %0d cycles after reset", u_cpu.init_low_cycle - release_cycle));
  $display("[%0d] init done", cycle);
  u_cpu.setup_rings();
endtask

// Table loads through the ring
task automatic load_resolver();
  /*verilator no_inline_task*/
  list_entry_t list[$];
  tables_now = new();
  tables_now.generate_tables(NextHops, EcmpGroups, list);
  u_cpu.bulk_load(list, 256, "resolver tables");
  $display("[%0d] resolver tables loaded, %0d entries", cycle, list.size());
endtask

task automatic load_case();
  /*verilator no_inline_task*/
  list_entry_t list[$];
  string routes_path = {case_root, "/", case_name, "/routes.txt"};
  string image_path = {case_root, "/", case_name, "/image.txt"};
  routes_now = new();
  if (!routes_now.load(routes_path) || !read_list_file(image_path, list)) begin
    report_error($sformatf("cannot read the %s case under %s", case_name, case_root));
    finish_test();
  end
  u_cpu.bulk_load(list, 512, image_path);
  model_now = new(routes_now, tables_now);
  traffic_sets = {routes_now};
  $display("[%0d] case %s loaded, %0d entries, %0d VRF slots", cycle, case_name, list.size(),
           routes_now.vrf_list.size());
endtask

// Lookup phases
task automatic drain();
  /*verilator no_inline_task*/
  int waited = 0;
  traffic_enable = 0;
  while ((req_valid || results_pending != 0) && waited < 50000) begin
    @(posedge clk);
    waited++;
  end
  check(!req_valid && results_pending == 0, $sformatf(
        "%0d lookups still in flight after the traffic stopped", results_pending));
  repeat (4) @(posedge clk);
  check(!res_valid, "result valid with no lookup in flight");
  latency_exact = 0;
endtask

task automatic run_lookups(int count, bit never_stall, int valid_percent);
  /*verilator no_inline_task*/
  int unsigned checked_before = results_checked;
  consumer_never_stall = never_stall;
  latency_exact = never_stall && results_pending == 0 && !req_valid;
  traffic_valid_percent = valid_percent;
  traffic_sent = 0;
  traffic_limit = count;
  traffic_enable = 1;
  while (traffic_sent < count) begin
    int last_sent = traffic_sent;
    repeat (20000) begin
      @(posedge clk);
      if (traffic_sent != last_sent) break;
    end
    if (traffic_sent == last_sent) begin
      report_error($sformatf("no lookup accepted for 20000 cycles (req_ready %0d)", req_ready));
      finish_test();
    end
  end
  drain();
  check(results_checked - checked_before == count, $sformatf(
        "%0d results checked for %0d lookups", results_checked - checked_before, count));
endtask

// One phase of lookups, half with the consumer stalling at random, over both families and at
// least three VRFs that the case holds routes for. With a model to compare, some answers must
// differ from it.
task automatic lookup_phase(string what, arl_tb_model compare);
  /*verilator no_inline_task*/
  int unsigned checked_before = lookups_checked;
  int unsigned errors_before = error_count;
  int case_vrfs = 0;
  family_lookups = '{0, 0};
  vrf_lookups.delete();
  model_compare = compare;
  changed_lookups = 0;
  run_lookups(lookups_per_phase / 2, 0, 90);
  run_lookups(lookups_per_phase - lookups_per_phase / 2, 1, 100);
  model_compare = null;
  check(family_lookups[0] > 0 && family_lookups[1] > 0, $sformatf(
        "%s: %0d IPv4 and %0d IPv6 lookups", what, family_lookups[0], family_lookups[1]));
  foreach (vrf_lookups[vrf]) begin
    if (routes_now.routes.exists(int'({1'b0, VrfWidth'(vrf)})) ||
        routes_now.routes.exists(int'({1'b1, VrfWidth'(vrf)})))
      case_vrfs++;
  end
  check(case_vrfs >= 3, $sformatf("%s: lookups in %0d VRFs of the case", what, case_vrfs));
  if (compare != null) begin
    check(changed_lookups > 0, $sformatf("%s: no lookup saw an answer the update changed", what));
  end
  $display("[%0d] %s: %0d lookups checked (%0d IPv4, %0d IPv6, %0d VRFs of the case), %0d changed, %0d errors",
           cycle, what, lookups_checked - checked_before, family_lookups[0], family_lookups[1],
           case_vrfs, changed_lookups, error_count - errors_before);
endtask

// Updates
task automatic update(logic [7:0] op, int slot, route_t route, string what);
  /*verilator no_inline_task*/
  route_t other = '0;
  bit flag = 0;
  int unsigned seq;
  if (op == OpAdd) begin
    check(routes_now.find(slot, route) < 0, $sformatf("%s: the route is already in the case", what));
  end else begin
    flag = routes_now.replacement_of(slot, route, other) >= 0;
  end
  u_cpu.armed_slot.push_back(slot);
  u_cpu.armed_op.push_back(op);
  u_cpu.armed_route.push_back(route);
  u_cpu.submit(command_update(op, slot[VrfWidth-1:0], slot[VrfWidth], route, flag, other), 0,
               seq);
  u_cpu.expect_completion(seq, CplDone, what);
  $display("[%0d] %s: vrf %0d family %0d %h/%0d action %05h, completion %h", cycle, what,
           slot[VrfWidth-1:0], slot[VrfWidth], route.addr, route.len, route.action,
           u_cpu.records[seq].status);
endtask

function automatic arl_tb_model model_copy();
  arl_tb_model copy = new(routes_now.clone(), tables_now);
  return copy;
endfunction

task automatic test_gate_top();
  /*verilator no_inline_task*/
  int slot = int'({FamilyIpv4, 12'd0});
  route_t route;
  arl_tb_route_set added = new();
  arl_tb_model previous;
  route.addr = {32'h0A0B_0C00, 96'd0};
  route.len = 8'd24;
  route.action = {2'd0, 2'd0, 16'd201};

  bring_up();
  load_resolver();
  load_case();
  lookup_phase("before the add", null);

  // Keys at and around the new route's bounds from here on
  added.add(slot[VrfWidth-1:0], slot[VrfWidth], route);
  traffic_sets = {routes_now, added};
  previous = model_copy();
  update(OpAdd, slot, route, "add");
  check(routes_now.find(slot, route) >= 0, "the add never reached the reference model");
  lookup_phase("after the add", previous);

  previous = model_copy();
  update(OpDelete, slot, route, "delete");
  check(routes_now.find(slot, route) < 0, "the delete never reached the reference model");
  lookup_phase("after the delete", previous);
endtask

initial begin
  test_name = "gate_top";
  void'($value$plusargs("CASES=%s", case_root));
  void'($value$plusargs("LOOKUPS=%d", lookups_per_phase));
  void'($value$plusargs("WATCHDOG=%d", watchdog_cycles));
  test_gate_top();
  finish_test();
end
