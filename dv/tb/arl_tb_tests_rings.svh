// Top-level tests of a command ring moved while busy and of IPv4 keys with low bits set

// The moved command ring, and next-hop records that no route or ECMP member names
localparam longint unsigned MovedCmdBase = 64'h0000_0012_3600_0000;
localparam int unsigned MovedCmdSize = 8;
localparam int MoveSpareNextHop = 61000;

// An entry with an opcode outside 0x01 to 0x05. Executed by mistake, it completes with its own
// opcode, which the CPU model compares with the command it wrote for that index.
function automatic logic [511:0] move_decoy();
  logic [511:0] entry = '0;
  entry[7:0] = 8'h06;
  return entry;
endfunction

task automatic move_bulk(int first, int count, output logic [511:0] command);
  /*verilator no_inline_task*/
  list_entry_t list[$];
  longint unsigned addr;
  for (int n = 0; n < count; n++) begin
    list.push_back(next_hop_entry(MoveSpareNextHop + first + n, $urandom | 32'h1));
  end
  submit_list(list, addr);
  command = command_bulk_load(addr, count);
endtask

task automatic move_wait_quiet(string what);
  /*verilator no_inline_task*/
  logic [31:0] status;
  int polls = 0;
  do begin
    u_cpu.reg_read(RegStatus, status);
    polls++;
    if (!status[4]) repeat (20) @(posedge clk);
  end while (!status[4] && polls < 1000);
  check(status[4], $sformatf("%s: STATUS.quiet still clear", what));
endtask

task automatic test_cmd_ring_move_busy();
  /*verilator no_inline_task*/
  logic [511:0] command;
  int unsigned seq;
  int unsigned first;
  int unsigned cons;
  logic [31:0] value;
  bring_up();
  load_resolver();
  load_case("skewed_mixed");
  foreach (tables_now.member[position]) begin
    check(int'(tables_now.member[position]) < MoveSpareNextHop,
          "an ECMP member names a record that the test rewrites");
  end
  foreach (routes_now.routes[slot]) begin
    foreach (routes_now.routes[slot][n]) begin
      check(routes_now.routes[slot][n].action[19:18] != 2'd0 ||
            int'(routes_now.routes[slot][n].action[15:0]) < MoveSpareNextHop,
            "a route names a record that the test rewrites");
    end
  end

  // One table-write slot at a time, so commands take hundreds of cycles and queue up
  u_cpu.reg_write(RegTwBudget, 32'd1);
  start_traffic(1, 100);
  for (int n = 0; n < MovedCmdSize; n++) host.write_bytes64(MovedCmdBase + 64 * n, move_decoy());

  // Base and size written while the processor runs: the fetch must stay on the old ring
  first = u_cpu.cmd_prod;
  for (int n = 0; n < 4; n++) begin
    move_bulk(6 * n, 6, command);
    u_cpu.submit(command, 0, seq);
  end
  u_cpu.reg_write(RegCmdBaseLo, MovedCmdBase[31:0]);
  u_cpu.reg_write(RegCmdBaseHi, MovedCmdBase[63:32]);
  u_cpu.reg_write(RegCmdSize, MovedCmdSize);
  expect_register(RegCmdBaseLo, '1, MovedCmdBase[31:0], "CMD_BASE_LO written while running");
  expect_register(RegCmdBaseHi, '1, MovedCmdBase[63:32], "CMD_BASE_HI written while running");
  expect_register(RegCmdSize, '1, MovedCmdSize, "CMD_SIZE written while running");
  expect_register(RegStatus, 32'h1F, 32'h01, "running, not idle, after the ring writes");
  for (int n = 4; n < 6; n++) begin
    move_bulk(6 * n, 6, command);
    u_cpu.submit(command, 0, seq);
  end
  for (int unsigned n = first; n < u_cpu.cmd_prod; n++) begin
    u_cpu.expect_completion(n, CplDone, $sformatf("bulk load %0d from the old ring", n));
  end
  expect_register(RegCmdCons, '1, u_cpu.cmd_prod, "CMD_CONS after the old ring drained");
  progress("six commands ran from the old ring after its base and size were rewritten");

  // Stop with commands queued. From the restart on, command n must come from the new ring,
  // so a queued command that still runs from the old one completes as a bulk load.
  first = u_cpu.cmd_prod;
  for (int n = 0; n < 4; n++) begin
    move_bulk(40 + 12 * n, 12, command);
    u_cpu.submit(command, 0, seq);
  end
  repeat (300) @(posedge clk);
  u_cpu.reg_write(RegCtrl, 32'h0);
  move_wait_quiet("disabled with commands queued");
  u_cpu.reg_read(RegCmdCons, value);
  cons = value;
  check(cons > first && cons < u_cpu.cmd_prod, $sformatf(
        "CMD_CONS %0d at the stop, commands %0d to %0d sent", cons, first, u_cpu.cmd_prod - 1));
  check(u_cpu.cpl_next_seq == cons, $sformatf(
        "%0d completions written with CMD_CONS at %0d", u_cpu.cpl_next_seq, cons));
  cmd_ring_base = MovedCmdBase;
  cmd_ring_size = MovedCmdSize;
  for (int n = 0; n < CmdSize; n++) host.write_bytes64(CmdBase + 64 * n, move_decoy());
  for (int unsigned n = cons; n < u_cpu.cmd_prod; n++) begin
    host.write_bytes64(cmd_entry_addr(n), command_fence());
    u_cpu.records[n].opcode = OpFence;
    u_cpu.sent_opcode[n] = OpFence;
  end
  expect_register(RegCmdCons, '1, cons, "CMD_CONS before the restart");
  u_cpu.reg_write(RegCtrl, 32'h1);
  for (int unsigned n = cons; n < u_cpu.cmd_prod; n++) begin
    u_cpu.expect_completion(n, CplDone, $sformatf("queued command %0d moved to the new ring", n));
  end
  progress($sformatf("%0d queued commands ran from the new ring", u_cpu.cmd_prod - cons));

  // New commands through the moved ring, one of them a commit that lookups see
  begin
    int group = 0;
    int weight[$];
    logic [511:0] low;
    logic [511:0] high;
    list_entry_t targets[$];
    longint unsigned target_addr;
    arl_tb_resolver_tables tables_after;
    arl_tb_model after;
    logic [7:0] status;
    foreach (tables_now.member_count[candidate]) begin
      if (candidate != 1 && tables_now.member_count[candidate] >= 2) group = candidate;
    end
    for (int m = 0; m < int'(tables_now.member_count[group]); m++) begin
      weight.push_back($urandom_range(100, 1));
    end
    weights_to_thresholds(weight, low, high);
    targets.push_back(group_entry(TableEcmpLow, group, low));
    targets.push_back(group_entry(TableEcmpHigh, group, high));
    submit_list(targets, target_addr);
    tables_after = tables_now.copy();
    foreach (targets[n]) tables_after.apply(targets[n]);
    after = new(routes_now, tables_after);
    for (int n = 0; n < 10; n++) begin
      move_bulk(100 + 2 * n, 2, command);
      u_cpu.submit(command, 0, seq);
    end
    windowed_command(command_commit(target_addr, targets.size(), 1'b0), after,
                     "commit through the moved ring", status);
    if (status == CplDone) tables_now = tables_after;
  end
  expect_register(RegCmdCons, '1, u_cpu.cmd_prod, "CMD_CONS after the moved ring drained");
  drain();
  run_lookups(2000, 0, 90);
endtask

// IPv4 keys whose bits [95:0] are not zero must give the result of key[127:96] alone. For the
// case images the model's longest match gives it, since no IPv4 route is longer than 32 bits and
// no bound has low bits. A directed leaf in VRF 3900 has one bound, 10.0.0.0 followed by a byte
// 0x80 in a fifth part byte, so that an uncleared key of 10.0.0.0 with key[95:88] at 0x80 or
// above would take the upper child. Its own predictor gives the upper child from 10.0.0.1 on.
localparam int LowBitsSlot = 3900;
localparam int LowBitsLeaf = 32'h8_B000;
localparam int LowBitsActionBase = 32'h39_E000;
localparam logic [ActionWidth-1:0] LowBitsUpperAction = 20'h00007;
localparam logic [ActionWidth-1:0] LowBitsDefaultAction = 20'h00009;
localparam int LowBitsUpperLength = 24;

class arl_tb_low_bits_model extends arl_tb_model;
  function new(arl_tb_route_set route_set, arl_tb_resolver_tables resolver_tables);
    super.new(route_set, resolver_tables);
  endfunction

  virtual function expect_t predict(logic [VrfWidth-1:0] vrf, logic family,
                                    logic [KeyWidth-1:0] key, logic [HashWidth-1:0] hash);
    if (int'({family, vrf}) != LowBitsSlot) return super.predict(vrf, family, key, hash);
    if (key[127:96] > 32'h0A00_0000) return resolve(LowBitsUpperLength, LowBitsUpperAction, hash);
    return resolve(0, LowBitsDefaultAction, hash);
  endfunction
endclass

task automatic low_bits_leaf(output list_entry_t list[$]);
  /*verilator no_inline_task*/
  list_entry_t entry = '0;
  list.delete();

  // Root entry: trie at level 5, and a default route
  entry.table_id = 8'h00;
  entry.addr = TableWriteAddrWidth'(LowBitsSlot);
  entry.data[45] = 1'b1;
  entry.data[44:41] = 4'd5;
  entry.data[40:21] = 20'(LowBitsLeaf);
  entry.data[20] = 1'b1;
  entry.data[19:0] = LowBitsDefaultAction;
  list.push_back(entry);

  // Leaf: no window, five part bytes, one bound
  entry = '0;
  entry.table_id = 8'h60;
  entry.addr = TableWriteAddrWidth'(LowBitsLeaf);
  entry.data[164+:8] = 8'h0A;
  entry.data[196+:8] = 8'h80;
  entry.data[131:127] = 5'd1;
  entry.data[126:123] = 4'd4;
  entry.data[122:115] = 8'd128;
  entry.data[22:0] = 23'(LowBitsActionBase);
  list.push_back(entry);

  // Child 1 wins with its length, child 0 leaves the default route
  entry = '0;
  entry.table_id = 8'h61;
  entry.addr = TableWriteAddrWidth'(LowBitsLeaf);
  entry.data[15:8] = 8'(LowBitsUpperLength);
  list.push_back(entry);
  entry = '0;
  entry.table_id = 8'h62;
  entry.addr = TableWriteAddrWidth'(LowBitsLeaf);
  entry.data[9:5] = 5'd1;
  list.push_back(entry);
  entry = '0;
  entry.table_id = 8'h63;
  entry.addr = TableWriteAddrWidth'(LowBitsActionBase + 1);
  entry.data[19:0] = LowBitsUpperAction;
  list.push_back(entry);
endtask

int unsigned low_bits_accepts = 0;
int unsigned low_bits_high_byte = 0;

always @(posedge clk) begin
  if (rst_n && req_valid && req_ready && !req_family && req_addr[95:0] != '0) begin
    low_bits_accepts++;
    if (int'(req_vrf) == LowBitsSlot && req_addr[127:96] == 32'h0A00_0000 && req_addr[95])
      low_bits_high_byte++;
  end
end

task automatic test_ipv4_key_low_bits();
  /*verilator no_inline_task*/
  int unsigned checked_before;
  list_entry_t leaf[$];
  arl_tb_route_set leaf_keys = new();
  arl_tb_low_bits_model model;
  bring_up();
  load_resolver();
  load_case("skewed_mixed");
  check(!routes_now.routes.exists(LowBitsSlot), "the case already uses the directed VRF");
  foreach (image_list[n]) begin
    check(!(image_list[n].table_id == 8'h60 && int'(image_list[n].addr) == LowBitsLeaf) &&
          !(image_list[n].table_id == 8'h63 && int'(image_list[n].addr) == LowBitsActionBase + 1),
          "the case already uses the directed leaf");
  end
  low_bits_leaf(leaf);
  u_cpu.bulk_load(leaf, 8, "directed leaf");
  model = new(routes_now, tables_now);
  model_now = model;
  leaf_keys.add(12'(LowBitsSlot), 1'b0, make_route(1'b0, 128'h0A00_0000, 32, LowBitsUpperAction));

  // Clean keys first, so the leaf and its predictor agree before any low bit is set
  traffic_sets = {leaf_keys};
  run_lookups(1000, 0, 90);

  // Half the draws from the VRFs rooted at fixed level 0, a quarter at the directed leaf
  traffic_sets = {routes_now, routes_reaching(image_list, 0), leaf_keys, leaf_keys};
  check(traffic_sets[1].vrf_list.size() > 0, "no VRF of the case is rooted at fixed level 0");
  traffic_ipv4_low_bits = 1;
  low_bits_accepts = 0;
  low_bits_high_byte = 0;
  checked_before = lookups_checked;
  run_lookups(6000, 0, 90);
  run_lookups(4000, 1, 100);
  traffic_ipv4_low_bits = 0;
  $display("[%0d] %0d IPv4 lookups with nonzero key[95:0] of %0d checked", cycle,
           low_bits_accepts, lookups_checked - checked_before);
  $display("[%0d] %0d of them for 10.0.0.0 in VRF %0d with key[95] set", cycle, low_bits_high_byte,
           LowBitsSlot);
  check(low_bits_accepts > 3000, $sformatf(
        "only %0d IPv4 lookups with nonzero key[95:0]", low_bits_accepts));
  check(low_bits_high_byte > 100, $sformatf(
        "only %0d lookups of 10.0.0.0 in the directed VRF with key[95] set", low_bits_high_byte));
  traffic_sets = {routes_now};
  run_lookups(2000, 0, 90);
endtask

initial begin
  #1;
  if (test_name == "cmd_ring_move_busy") begin
    test_known = 1;
    load_direct = 1;
    test_cmd_ring_move_busy();
    finish_test();
  end
end

initial begin
  #1;
  if (test_name == "ipv4_key_low_bits") begin
    test_known = 1;
    load_direct = 1;
    test_ipv4_key_low_bits();
    finish_test();
  end
end
