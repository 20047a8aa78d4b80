// Top-level tests of the table-write budget and of clearing writes that meet a new event

// Table-write slots seen at the lookup port. With a lookup offered in every cycle, a consumer
// that never stalls and no update or scrub slot, every cycle with req_ready low is one.
bit budget_watch = 0;
longint unsigned budget_slots[$];

always @(posedge clk) begin
  if (budget_watch && rst_n && req_valid && !req_ready) budget_slots.push_back(cycle);
end

// A slot holds its budget until it has left the pipeline. It passes the same stages as a lookup,
// whose result reaches the result FIFO 60 edges after its acceptance, so no slot gives its budget
// back within 60 cycles of its grant.
localparam int BudgetSlotLifetime = 60;

// Next-hop records that no route or ECMP member of the loaded tables names
localparam int BudgetSpareNextHop = 60000;

task automatic budget_check_slots(int budget, int expected_slots, string what);
  /*verilator no_inline_task*/
  int most = 0;
  longint unsigned closest = 0;
  check(budget_slots.size() == expected_slots, $sformatf(
        "%s: %0d table-write slots, expected %0d", what, budget_slots.size(), expected_slots));

  // Slots in flight together, counted over windows of one slot lifetime
  foreach (budget_slots[n]) begin
    int together = 0;
    for (int m = n; m >= 0 && budget_slots[n] - budget_slots[m] < BudgetSlotLifetime; m--) begin
      together++;
    end
    if (together > most) most = together;
  end
  for (int n = budget; n < budget_slots.size(); n++) begin
    longint unsigned gap = budget_slots[n] - budget_slots[n-budget];
    if (closest == 0 || gap < closest) closest = gap;
  end
  $display("[%0d] %s: %0d slots, at most %0d within %0d cycles, %0d apart at least %0d cycles",
           cycle, what, budget_slots.size(), most, BudgetSlotLifetime, budget, closest);
  $fflush();
  check(most == budget, $sformatf(
        "%s: at most %0d table-write slots within %0d cycles, budget %0d", what, most,
        BudgetSlotLifetime, budget));
endtask

// No route or ECMP member may name a record from BudgetSpareNextHop on. Routes whose action is an
// ECMP group are collected on the way.
function automatic void budget_check_spare_records(arl_tb_route_set ecmp_routes);
  foreach (routes_now.routes[slot]) begin
    foreach (routes_now.routes[slot][n]) begin
      route_t route = routes_now.routes[slot][n];
      if (route.action[19:18] == 2'd1) ecmp_routes.add(slot[VrfWidth-1:0], slot[VrfWidth], route);
      check(route.action[19:18] != 2'd0 || int'(route.action[15:0]) < BudgetSpareNextHop,
            $sformatf("route action %05h names a record that the test rewrites", route.action));
    end
  end
  foreach (tables_now.member[position]) begin
    check(int'(tables_now.member[position]) < BudgetSpareNextHop,
          "an ECMP member names a record that the test rewrites");
  end
endfunction

// One budget setting: a bulk load of records that no lookup reads, and right behind it a
// commit of one ECMP group's three words with lookups at full rate
task automatic budget_phase(logic [31:0] written, int budget, int entries, int group);
  /*verilator no_inline_task*/
  list_entry_t bulk[$];
  list_entry_t targets[$];
  longint unsigned bulk_addr;
  longint unsigned target_addr;
  arl_tb_resolver_tables tables_after;
  int weight[$];
  int count;
  logic [511:0] low;
  logic [511:0] high;
  int unsigned bulk_seq;
  int unsigned commit_seq;
  string what = $sformatf("TW_BUDGET written %0d", written);

  u_cpu.reg_write(RegTwBudget, written);
  expect_register(RegTwBudget, 32'hFFFF_FFFF, 32'(budget), what);

  // Records past every index in use, so the bulk load changes no answer
  for (int n = 0; n < entries; n++) begin
    bulk.push_back(next_hop_entry(BudgetSpareNextHop + n, $urandom | 32'h1));
  end
  submit_list(bulk, bulk_addr);

  // The group loses its last member and gets new weights
  count = int'(tables_now.member_count[group]) - 1;
  for (int m = 0; m < count; m++) weight.push_back($urandom_range(100, 1));
  weights_to_thresholds(weight, low, high);
  targets.push_back(count_entry(group, count));
  targets.push_back(group_entry(TableEcmpLow, group, low));
  targets.push_back(group_entry(TableEcmpHigh, group, high));
  submit_list(targets, target_addr);
  tables_after = tables_now.copy();
  foreach (bulk[n]) tables_after.apply(bulk[n]);
  foreach (targets[n]) tables_after.apply(targets[n]);

  start_traffic(1, 100);
  repeat (100) @(posedge clk);
  budget_slots.delete();
  budget_watch = 1;
  model_next = new(routes_now, tables_after);
  window_open = 1;
  u_cpu.submit(command_bulk_load(bulk_addr, entries), 0, bulk_seq);
  u_cpu.submit(command_commit(target_addr, targets.size(), 1'b0), 0, commit_seq);
  u_cpu.expect_completion(bulk_seq, CplDone, {what, ": bulk load"});
  u_cpu.expect_completion(commit_seq, CplDone, {what, ": commit of three group words"});
  tables_now = tables_after;
  model_now = model_next;
  repeat (200) @(posedge clk);
  budget_watch = 0;
  window_open = 0;
  model_next = null;
  drain();
  budget_check_slots(budget, entries + 1, what);
endtask

// TW_BUDGET at each end of its range and clamped from outside it, with a commit of three words
// queued right behind a bulk load, so that the commit's target waits for a table-write slot
task automatic test_tw_budget_commit();
  /*verilator no_inline_task*/
  arl_tb_route_set ecmp_routes = new();
  int groups[$];
  bring_up();
  load_resolver();
  load_case("skewed_mixed");
  budget_check_spare_records(ecmp_routes);
  foreach (tables_now.member_count[group]) begin
    if (tables_now.member_count[group] >= 3 && group != 1) groups.push_back(group);
  end
  check(ecmp_routes.vrf_list.size() > 0 && groups.size() >= 5, "too few ECMP routes or groups");
  traffic_sets = {routes_now, ecmp_routes};
  model_compare = model_now;
  changed_lookups = 0;

  // Short host latency, so the commit's targets are back while the bulk load still holds slots
  u_mem.delay_min = 1;
  u_mem.delay_max = 3;
  u_mem.ready_percent = 100;

  budget_phase(32'd0, 1, 12, groups[0]);
  budget_phase(32'd2, 2, 16, groups[1]);
  budget_phase(32'd7, 4, 24, groups[2]);
  budget_phase(32'd5, 4, 24, groups[3]);
  budget_phase(32'd1, 1, 6, groups[4]);

  u_mem.delay_min = 2;
  u_mem.delay_max = 40;
  u_mem.ready_percent = 70;
  check(changed_lookups > 0, "no lookup saw a group that a commit changed");
  $display("[%0d] %0d lookups saw a changed group", cycle, changed_lookups);
  model_compare = null;
  run_lookups(2000, 0, 90);
endtask

initial begin
  #1;
  if (test_name == "tw_budget_commit") begin
    test_known = 1;
    load_direct = 1;
    test_tw_budget_commit();
    finish_test();
  end
end

// TW_BUDGET writes seen at the register port, each with the value that it puts in use. A write
// takes effect in the cycle after its transfer edge.
longint unsigned budget_write_cycles[$];
int budget_write_values[$];
longint unsigned budget_watch_from = 0;
int budget_watch_value = 4;

function automatic int budget_clamp(logic [31:0] data);
  int value = int'(data[2:0]);
  if (value == 0) value = 1;
  if (value > 4) value = 4;
  return value;
endfunction

always @(posedge clk) begin
  if (budget_watch && rst_n && s_axil_awvalid && s_axil_awready &&
      s_axil_awaddr[15:2] == RegTwBudget[15:2]) begin
    budget_write_cycles.push_back(cycle);
    budget_write_values.push_back(budget_clamp(s_axil_wdata));
  end
end

// Bulk loads and trials of the lowered budget
localparam int BudgetLoads = 3;
localparam int BudgetLoadEntries = 300;
localparam int BudgetRaised[6] = '{2, 3, 4, 4, 5, 7};

// Writes that must land while a slot waits with at least the new value of slots in flight, in
// all and with a budget of 1 against three slots in flight
localparam int BudgetHitsLeast = 30;
localparam int BudgetHitsThreeLeast = 5;

// Fewest edges seen from a write's call, made at a falling edge, to its transfer edge
int budget_write_delay = 0;

// Value in use in cycle `at`
function automatic int budget_in_use(longint unsigned at);
  int value = budget_watch_value;
  foreach (budget_write_cycles[n]) if (budget_write_cycles[n] < at) value = budget_write_values[n];
  return value;
endfunction

// Slots that still hold their budget at the grant of slot `slot`
function automatic int budget_in_flight(int slot);
  int count = 0;
  for (int m = slot - 1; m >= 0; m--) begin
    if (budget_slots[slot] - budget_slots[m] > longint'(BudgetSlotLifetime)) break;
    count++;
  end
  return count;
endfunction

// Write and read-back, from a falling edge
task automatic budget_write(logic [31:0] data);
  /*verilator no_inline_task*/
  longint unsigned called;
  int writes = budget_write_cycles.size();
  @(negedge clk);
  called = cycle;
  u_cpu.reg_write(RegTwBudget, data);
  if (budget_watch && budget_write_cycles.size() == writes + 1) begin
    int delay = int'(budget_write_cycles[writes] - called);
    if (budget_write_delay == 0 || delay < budget_write_delay) budget_write_delay = delay;
  end
  expect_register(RegTwBudget, 32'hFFFF_FFFF, 32'(budget_clamp(data)), $sformatf(
                  "TW_BUDGET written %0d", data));
endtask

// Once the slots run in their period, slot n is granted one period after slot n - budget, and the
// write is aimed one to three edges ahead of that grant. Each new slot makes a new plan.
task automatic budget_lower_aimed(logic [31:0] data, int budget, int first_slot,
                                  int unsigned last_seq);
  /*verilator no_inline_task*/
  int planned = -1;
  int n;
  longint unsigned call_at = 0;
  for (int waited = 0; waited < 2000 && !u_cpu.completions.exists(last_seq); waited++) begin
    @(negedge clk);
    n = budget_slots.size();
    if (n >= first_slot + 2 * budget && n > budget && n != planned) begin
      longint unsigned predicted = budget_slots[n-budget] + budget_slots[n-1]
          - budget_slots[n-1-budget];
      planned = n;
      call_at = predicted - longint'($urandom_range(3, 1)) - longint'(budget_write_delay);
    end
    if (planned == n && cycle + 1 == call_at) break;
  end
  budget_write(data);
endtask

// Every slot within the largest budget in use from the previous grant to the cycle before its
// own, which covers the cycle in which it was posted. Only the first slot granted after a lowering
// write can thus keep the old value. Then the lowering writes whose first grant after them came
// with at least the new value of slots in flight, which only a slot posted before them may do.
task automatic budget_check_lowered(int expected_slots);
  /*verilator no_inline_task*/
  int lowered = 0;
  int hits = 0;
  int hits_by[5][5];
  string line = "";
  check(budget_slots.size() == expected_slots, $sformatf(
        "%0d table-write slots, expected %0d", budget_slots.size(), expected_slots));

  foreach (budget_slots[slot]) begin
    longint unsigned previous = (slot == 0) ? budget_watch_from : budget_slots[slot-1];
    int allowed = budget_in_use(previous);
    int in_flight = budget_in_flight(slot);
    foreach (budget_write_cycles[n]) begin
      if (budget_write_cycles[n] >= previous && budget_write_cycles[n] + 2 <= budget_slots[slot] &&
          budget_write_values[n] > allowed) begin
        allowed = budget_write_values[n];
      end
    end
    check(in_flight < allowed, $sformatf(
          "slot %0d granted at %0d with %0d slots granted up to %0d cycles before, budget %0d",
          slot, budget_slots[slot], in_flight, BudgetSlotLifetime, allowed));
  end

  for (int value = 0; value < 5; value++) begin
    for (int count = 0; count < 5; count++) hits_by[value][count] = 0;
  end
  foreach (budget_write_cycles[n]) begin
    int old_value = (n == 0) ? budget_watch_value : budget_write_values[n-1];
    int value = budget_write_values[n];
    int slot = 0;
    int in_flight;
    if (value >= old_value) continue;
    lowered++;
    while (slot < budget_slots.size() && budget_slots[slot] <= budget_write_cycles[n]) slot++;
    if (slot == budget_slots.size()) continue;
    if (n + 1 < budget_write_cycles.size() && budget_write_cycles[n+1] < budget_slots[slot]) begin
      continue;
    end
    in_flight = budget_in_flight(slot);
    if (in_flight >= value && in_flight < 5) begin
      if (hits == 0) begin
        line = $sformatf(", first a write of %0d at edge %0d and slot %0d at %0d, %0d in flight",
                         value, budget_write_cycles[n], slot, budget_slots[slot], in_flight);
      end
      hits++;
      hits_by[value][in_flight]++;
    end
  end

  $display("[%0d] %0d slots, %0d lowering writes, %0d granted once more under the old value%s",
           cycle, budget_slots.size(), lowered, hits, line);
  line = "";
  for (int value = 1; value <= 3; value++) begin
    for (int count = value; count <= 3; count++) begin
      line = {line, $sformatf(" %0d/%0d:%0d", value, count, hits_by[value][count])};
    end
  end
  $display("[%0d] budget/in flight:count%s", cycle, line);
  $fflush();
  check(hits >= BudgetHitsLeast, $sformatf(
        "%0d lowering writes landed while a slot waited, expected at least %0d", hits,
        BudgetHitsLeast));
  check(hits_by[1][3] >= BudgetHitsThreeLeast, $sformatf(
        "%0d writes of budget 1 landed while a slot waited with three in flight, expected %0d",
        hits_by[1][3], BudgetHitsThreeLeast));
endtask

// TW_BUDGET lowered many times while long bulk loads run with a lookup offered in every cycle.
// Each trial raises the budget to 2, 3 or 4, mostly 4, waits until the slots run in their period
// and lowers it to a random smaller value, aimed at the waiting time of the next slot.
task automatic test_tw_budget_lowered_waiting();
  /*verilator no_inline_task*/
  arl_tb_route_set ecmp_routes = new();
  arl_tb_resolver_tables tables_after;
  longint unsigned addrs[$];
  int unsigned seqs[$];
  int trials = 0;
  bring_up();
  load_resolver();
  load_case("skewed_mixed");
  budget_check_spare_records(ecmp_routes);
  traffic_sets = {routes_now, ecmp_routes};

  // Short host latency, so the executor posts as soon as the budget lets it
  u_mem.delay_min = 1;
  u_mem.delay_max = 3;
  u_mem.ready_percent = 100;
  budget_write(32'd4);

  tables_after = tables_now.copy();
  for (int load = 0; load < BudgetLoads; load++) begin
    list_entry_t bulk[$];
    longint unsigned addr;
    for (int n = 0; n < BudgetLoadEntries; n++) begin
      bulk.push_back(next_hop_entry(BudgetSpareNextHop + load * BudgetLoadEntries + n,
                                    $urandom | 32'h1));
    end
    submit_list(bulk, addr);
    foreach (bulk[n]) tables_after.apply(bulk[n]);
    addrs.push_back(addr);
  end

  start_traffic(1, 100);
  repeat (100) @(posedge clk);
  budget_slots.delete();
  budget_write_cycles.delete();
  budget_write_values.delete();
  budget_watch_value = 4;
  budget_watch_from = cycle;
  budget_watch = 1;
  model_next = new(routes_now, tables_after);
  window_open = 1;
  foreach (addrs[load]) begin
    int unsigned seq;
    u_cpu.submit(command_bulk_load(addrs[load], BudgetLoadEntries), 0, seq);
    seqs.push_back(seq);
  end

  // Raise, then lower
  while (!u_cpu.completions.exists(seqs[$])) begin
    logic [31:0] high = 32'(BudgetRaised[$urandom_range(5)]);
    int budget = budget_clamp(high);
    int first_slot;
    budget_write(high);
    first_slot = budget_slots.size();
    budget_lower_aimed(32'($urandom_range(budget - 1)), budget, first_slot, seqs[$]);
    repeat (BudgetSlotLifetime + $urandom_range(20)) @(posedge clk);
    trials++;
  end
  budget_write(32'd4);
  foreach (seqs[n]) u_cpu.expect_completion(seqs[n], CplDone, $sformatf("bulk load %0d", n));
  tables_now = tables_after;
  model_now = model_next;
  repeat (200) @(posedge clk);
  budget_watch = 0;
  window_open = 0;
  model_next = null;
  drain();
  $display("[%0d] %0d trials, write delay %0d", cycle, trials, budget_write_delay);
  budget_check_lowered(BudgetLoads * BudgetLoadEntries);

  u_mem.delay_min = 2;
  u_mem.delay_max = 40;
  u_mem.ready_percent = 70;
  run_lookups(2000, 0, 90);
endtask

initial begin
  #1;
  if (test_name == "tw_budget_lowered_waiting") begin
    test_known = 1;
    load_direct = 1;
    test_tw_budget_lowered_waiting();
    finish_test();
  end
end

// A clearing write in the cycle of a new ECC event. One lookup reads a planted root entry and
// one register write clears the log, a counter or the interrupt cause some cycles later. Each
// outcome is kept by the distance from the lookup's acceptance edge to the write's edge. Every
// register must keep the event up to one distance and lose it from the next, and all registers
// must agree on that distance, which is where the event meets the write.
typedef enum int {
  ClearLogCorrected,
  ClearCountCorrected,
  ClearLogUncorrectable,
  ClearCountUncorrectable,
  ClearIrqUncorrectable
} clear_kind_e;

localparam int ClearKinds = 5;
localparam int ClearNearest = 10;
localparam int ClearFarthest = 40;
localparam int ClearTrials = 200;

bit clear_watch = 0;
longint unsigned clear_accept_cycle = 0;
int clear_accept_slot = -1;
int unsigned clear_accepts = 0;
longint unsigned clear_write_cycle = 0;
logic [15:0] clear_write_addr = '0;

always @(posedge clk) begin
  if (clear_watch && rst_n) begin
    if (req_valid && req_ready) begin
      clear_accepts++;
      clear_accept_cycle = cycle;
      clear_accept_slot  = int'({req_family, req_vrf});
    end
    if (s_axil_awvalid && s_axil_awready) begin
      clear_write_cycle = cycle;
      clear_write_addr  = s_axil_awaddr;
    end
  end
end

function automatic string clear_kind_name(int kind);
  case (kind)
    ClearLogCorrected: return "ELOG_STATUS, corrected event";
    ClearCountCorrected: return "ECC_CORRECTED, corrected event";
    ClearLogUncorrectable: return "ELOG_STATUS, uncorrectable event";
    ClearCountUncorrectable: return "ECC_UNCORRECTABLE, uncorrectable event";
    default: return "IRQ_STATUS.ecc, uncorrectable event";
  endcase
endfunction

// Log, counters and interrupt causes empty with nothing in flight
task automatic clear_all_events(string what);
  /*verilator no_inline_task*/
  u_cpu.reg_write(ErrorLogStatusReg, 32'h0);
  u_cpu.reg_write(EccCorrectedReg, 32'h0);
  u_cpu.reg_write(EccUncorrectableReg, 32'h0);
  u_cpu.reg_write(RegIrqStatus, 32'h7);
  expect_register(ErrorLogStatusReg, 32'h10F, 32'h0, {what, ": ELOG_STATUS after the clear"});
  expect_register(EccCorrectedReg, '1, 32'h0, {what, ": ECC_CORRECTED after the clear"});
  expect_register(EccUncorrectableReg, '1, 32'h0, {what, ": ECC_UNCORRECTABLE after the clear"});
  expect_register(RegIrqStatus, 32'h4, 32'h0, {what, ": IRQ_STATUS.ecc after the clear"});
endtask

// The one entry that the lookup's event leaves in the log
task automatic expect_one_entry(int slot, bit uncorrectable, string what);
  /*verilator no_inline_task*/
  log_entry_t entries[$];
  bit overflow;
  read_error_log(entries, overflow);
  check(entries.size() == 1 && !overflow, $sformatf(
        "%s: %0d log entries, overflow %0d, expected one", what, entries.size(), overflow));
  if (entries.size() > 0) begin
    check(entries[0].table_id == 0 && entries[0].addr == slot && entries[0].source == 0 &&
          entries[0].uncorrectable == uncorrectable, $sformatf(
          "%s: log entry %s, expected the root entry %h of a lookup", what,
          show_log_entry(entries[0]), slot));
  end
endtask

// One trial: the lookup, and the clearing write `delay` cycles after its request is raised.
// Returns 1 when the register still shows the event, and the distance in edges.
task automatic clear_trial(int kind, int slot, int delay, output int kept, output int distance);
  /*verilator no_inline_task*/
  logic [15:0] addr;
  logic [31:0] data;
  logic [31:0] value;
  bit uncorrectable = kind >= ClearLogUncorrectable;
  string what = $sformatf("%s, write %0d cycles after the request", clear_kind_name(kind), delay);
  case (kind)
    ClearLogCorrected, ClearLogUncorrectable: addr = ErrorLogStatusReg;
    ClearCountCorrected: addr = EccCorrectedReg;
    ClearCountUncorrectable: addr = EccUncorrectableReg;
    default: addr = RegIrqStatus;
  endcase
  data = (kind == ClearIrqUncorrectable) ? IrqEcc : 32'h0;
  kept = -1;
  distance = 0;

  clear_all_events(what);
  clear_accepts = 0;
  clear_accept_slot = -1;
  clear_write_cycle = 0;
  clear_watch = 1;
  start_traffic(1, 100);
  traffic_limit = 1;
  repeat (delay) @(posedge clk);
  u_cpu.reg_write(addr, data);
  repeat (150) @(posedge clk);
  clear_watch = 0;
  drain();
  check(clear_accepts == 1 && clear_write_addr == addr, $sformatf(
        "%s: %0d lookups and a write of %h seen", what, clear_accepts, clear_write_addr));

  // A lookup of another VRF reads no planted word, so the trial is left out
  if (clear_accept_slot != slot) return;
  distance = int'(clear_write_cycle) - int'(clear_accept_cycle);

  // The register not cleared must show the event once, the other shows it or not
  case (kind)
    ClearLogCorrected, ClearLogUncorrectable: begin
      u_cpu.reg_read(uncorrectable ? EccUncorrectableReg : EccCorrectedReg, value);
      check(value == 1, $sformatf("%s: %0d events counted, expected one", what, value));
      u_cpu.reg_read(ErrorLogStatusReg, value);
      check(value[3:0] <= 1 && !value[8], $sformatf("%s: ELOG_STATUS %h", what, value));
      kept = int'(value[3:0]);
      if (kept == 1) expect_one_entry(slot, uncorrectable, what);
    end
    ClearCountCorrected, ClearCountUncorrectable: begin
      expect_one_entry(slot, uncorrectable, what);
      u_cpu.reg_read(addr, value);
      check(value <= 1, $sformatf("%s: counter reads %0d", what, value));
      kept = int'(value);
    end
    default: begin
      expect_one_entry(slot, uncorrectable, what);
      u_cpu.reg_read(EccUncorrectableReg, value);
      check(value == 1, $sformatf("%s: %0d events counted, expected one", what, value));
      u_cpu.reg_read(RegIrqStatus, value);
      kept = int'(value[2]);
    end
  endcase
endtask

task automatic test_clear_meets_event();
  /*verilator no_inline_task*/
  arl_tb_route_set corrected_set = new();
  arl_tb_route_set uncorrectable_set = new();
  int slots[2];
  int outcome[ClearKinds][int];
  int boundary[ClearKinds];
  bring_up();
  load_resolver();
  load_case("skewed_mixed");

  // Two VRF slots with routes, one root entry corrected on every read, the other uncorrectable
  slots[0] = routes_now.vrf_list[0];
  slots[1] = routes_now.vrf_list[routes_now.vrf_list.size() / 2];
  foreach (routes_now.routes[slots[0]][n]) begin
    corrected_set.add(slots[0][VrfWidth-1:0], slots[0][VrfWidth], routes_now.routes[slots[0]][n]);
  end
  foreach (routes_now.routes[slots[1]][n]) begin
    uncorrectable_set.add(slots[1][VrfWidth-1:0], slots[1][VrfWidth],
                          routes_now.routes[slots[1]][n]);
  end
  plant_error(8'h00, slots[0], 1);
  plant_error(8'h00, slots[1], 2);
  model_now.poisoned[slots[1]] = '0;

  // Short delays, repeated until the distances around the meeting point have all been seen,
  // and a few long ones where every register must have lost the event
  for (int kind = 0; kind < ClearKinds; kind++) begin
    int slot = slots[kind >= ClearLogUncorrectable];
    traffic_sets = {kind >= ClearLogUncorrectable ? uncorrectable_set : corrected_set};
    for (int trial = 0; trial < ClearTrials; trial++) begin
      int kept;
      int distance;
      int delay = (trial % 4 == 3) ? $urandom_range(ClearFarthest, ClearNearest) :
          $urandom_range(ClearNearest - 1, 0);
      bit complete = 1;
      clear_trial(kind, slot, delay, kept, distance);
      if (kept < 0) continue;
      if (outcome[kind].exists(distance)) begin
        check(outcome[kind][distance] == kept, $sformatf(
              "%s: distance %0d kept the event once and lost it once", clear_kind_name(kind),
              distance));
      end
      outcome[kind][distance] = kept;
      for (int near = 2; near < ClearNearest; near++) complete &= outcome[kind].exists(near);
      if (complete && trial >= 24) break;
    end
  end

  // Kept up to the meeting distance and lost after it, with both sides seen
  for (int kind = 0; kind < ClearKinds; kind++) begin
    string line = "";
    boundary[kind] = -1000;
    foreach (outcome[kind][distance]) begin
      line = {line, $sformatf(" %0d:%0d", distance, outcome[kind][distance])};
      if (outcome[kind][distance] == 1 && distance > boundary[kind]) boundary[kind] = distance;
    end
    $display("[%0d] %s, distance:kept%s", cycle, clear_kind_name(kind), line);
    foreach (outcome[kind][distance]) begin
      check((outcome[kind][distance] == 1) == (distance <= boundary[kind]), $sformatf(
            "%s: kept at distance %0d is %0d, last distance kept %0d", clear_kind_name(kind),
            distance, outcome[kind][distance], boundary[kind]));
    end
    check(boundary[kind] > -1000 && outcome[kind].exists(boundary[kind] + 1), $sformatf(
          "%s: the sweep does not show the last distance kept and the next",
          clear_kind_name(kind)));
    check(boundary[kind] == boundary[0], $sformatf(
          "%s keeps the event up to distance %0d, %s up to %0d", clear_kind_name(kind),
          boundary[kind], clear_kind_name(0), boundary[0]));
  end
  $fflush();

  restore_planted();
  model_now.poisoned.delete();
  traffic_sets = {routes_now};
  clear_all_events("after the sweep");
  run_lookups(2000, 0, 90);
  expect_register(EccCorrectedReg, '1, 32'h0, "no event once the planted words are restored");
endtask

initial begin
  #1;
  if (test_name == "clear_meets_event") begin
    test_known = 1;
    load_direct = 1;
    test_clear_meets_event();
    finish_test();
  end
end
