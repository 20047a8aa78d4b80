// Top-level testbench types, host memory, reference model and shared state

// The testbench classes live in this one package file. Testbench processes update
// their own state with blocking assignments, drive a few signals from more than one
// process and take helper arguments wider than they use, so those lint rules are off
// for every testbench file that follows.
/* verilator lint_off DECLFILENAME */
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */
/* verilator lint_off MULTIDRIVEN */
/* verilator lint_off SYNCASYNCNET */
package arl_tb_pkg;

  import arl_pkg::*;

  // Lookup timing from the interface specification
  localparam int unsigned ExpectedLatency = 61;
  localparam int unsigned MaxLatency = 64;

  // Host-visible command opcodes and completion status
  localparam logic [7:0] OpAdd = 8'h01;
  localparam logic [7:0] OpDelete = 8'h02;
  localparam logic [7:0] OpBulkLoad = 8'h03;
  localparam logic [7:0] OpCommit = 8'h04;
  localparam logic [7:0] OpFence = 8'h05;

  localparam logic [7:0] CplDone = 8'h00;
  localparam logic [7:0] CplRebuild = 8'h01;
  localparam logic [7:0] CplEccAbort = 8'h02;
  localparam logic [7:0] CplBadCommand = 8'h03;
  localparam logic [7:0] CplNotSupported = 8'h04;
  localparam logic [7:0] CplSkipped = 8'h05;

  // Register map
  localparam logic [15:0] RegId = 16'h000;
  localparam logic [15:0] RegParams = 16'h004;
  localparam logic [15:0] RegCtrl = 16'h008;
  localparam logic [15:0] RegStatus = 16'h00C;
  localparam logic [15:0] RegIrqStatus = 16'h010;
  localparam logic [15:0] RegIrqEnable = 16'h014;
  localparam logic [15:0] RegTwBudget = 16'h018;
  localparam logic [15:0] RegScrubInterval = 16'h01C;
  localparam logic [15:0] RegCmdBaseLo = 16'h020;
  localparam logic [15:0] RegCmdBaseHi = 16'h024;
  localparam logic [15:0] RegCmdSize = 16'h028;
  localparam logic [15:0] RegCmdProd = 16'h02C;
  localparam logic [15:0] RegCmdCons = 16'h030;
  localparam logic [15:0] RegCplBaseLo = 16'h040;
  localparam logic [15:0] RegCplBaseHi = 16'h044;
  localparam logic [15:0] RegCplSize = 16'h048;
  localparam logic [15:0] RegCplProd = 16'h04C;
  localparam logic [15:0] RegCplCons = 16'h050;
  localparam logic [15:0] RegErrStatus = 16'h060;
  localparam logic [15:0] RegErrAddrLo = 16'h064;
  localparam logic [15:0] RegErrAddrHi = 16'h068;
  localparam logic [15:0] RegEccCorrected = 16'h070;
  localparam logic [15:0] RegEccUncorrectable = 16'h074;

  localparam logic [31:0] IdValue = 32'h41524C01;

  // Ring placement in host memory; the bases sit above 4 GB
  localparam longint unsigned CmdBase = 64'h0000_0012_3400_0000;
  localparam longint unsigned CplBase = 64'h0000_0012_3500_0000;
  localparam int unsigned CmdSize = 16;
  localparam int unsigned CplSize = 32;
  localparam logic [127:0] CplEmpty = '1;

  // Command ring in use, which a test may move from the reset placement above
  longint unsigned cmd_ring_base = CmdBase;
  int unsigned cmd_ring_size = CmdSize;

  function automatic longint unsigned cmd_entry_addr(int unsigned seq);
    int unsigned slot = seq % cmd_ring_size;
    return cmd_ring_base + 64 * longint'(slot);
  endfunction

  function automatic longint unsigned cpl_entry_addr(int unsigned index);
    int unsigned slot = index % CplSize;
    return CplBase + 16 * longint'(slot);
  endfunction

  localparam logic [1:0] AxiOkay = 2'd0;
  localparam logic [1:0] AxiSlvErr = 2'd2;
  localparam logic [1:0] AxiDecErr = 2'd3;

  // Resolver table ids written by the testbench itself
  localparam logic [7:0] TableEcmpCount = 8'h80;
  localparam logic [7:0] TableEcmpMember = 8'h81;
  localparam logic [7:0] TableNextHop = 8'h82;
  localparam logic [7:0] TableEcmpLow = 8'h83;
  localparam logic [7:0] TableEcmpHigh = 8'h84;

  typedef struct packed {
    logic [KeyWidth-1:0] addr;
    logic [LenWidth-1:0] len;
    logic [ActionWidth-1:0] action;
  } route_t;

  typedef struct packed {
    result_status_e status;
    logic [LenWidth-1:0] len;
    logic [ActionWidth-1:0] action;
    logic [NextHopWidth-1:0] next_hop;
  } expect_t;

  typedef struct packed {
    logic [7:0] table_id;
    logic [TableWriteAddrWidth-1:0] addr;
    logic [TableWriteDataWidth-1:0] data;
  } list_entry_t;

  typedef struct packed {
    logic [31:0] seq;
    logic [7:0] status;
    logic [7:0] opcode;
    longint unsigned cycle;
  } completion_t;

  // Shared state and error accounting
  int unsigned error_count = 0;
  string first_error = "";
  longint unsigned cycle = 0;
  // Edges at which the port checker compared the outputs with their reset values
  int unsigned reset_port_checks = 0;

  function automatic void report_error(string message);
    error_count++;
    if (first_error == "") first_error = message;
    if (error_count <= 20) $display("[%0d] ERROR %s", cycle, message);
  endfunction

  string test_name = "";

  // Verdict line, then stop
  int unsigned status_count[8];
  int unsigned lookups_checked = 0;

  // Checked lookups per VRF, and those whose expected result came from the default route alone
  longint unsigned vrf_lookups[int unsigned];
  longint unsigned vrf_default_hits[int unsigned];
  int unsigned window_lookups = 0;

  task automatic finish_test();
    $display(
        "[%0d] %0d lookups checked (forward %0d, miss %0d, drop %0d, trap %0d, error %0d), %0d inside command windows",
        cycle, lookups_checked, status_count[0], status_count[1], status_count[2], status_count[3],
        status_count[4], window_lookups);
    check(reset_port_checks != 0, "no output compared with its reset value");
    if (error_count == 0) begin
      $display("TEST PASSED %s", test_name);
      $finish;
    end else begin
      $display("TEST FAILED %s: %s (%0d errors)", test_name, first_error, error_count);
      // A coverage run ends with $finish, because a run stopped by $fatal writes no data file
      // and a test listed in dv/known_failures.txt still needs one. The runner fails the test
      // on the missing PASSED line whatever the exit status.
      if ($test$plusargs("verilator+coverage+file+")) $finish;
      else $fatal(1, "top-level test failed");
    end
  endtask

  function automatic void check(bit condition, string message);
    if (!condition) report_error(message);
  endfunction

  // Host memory, 16-byte lines
  class arl_tb_host_memory;
    logic [127:0] line[longint unsigned];
    longint unsigned next_free = 64'h0000_0040_0000_0000;

    function logic [127:0] read_line(longint unsigned addr);
      longint unsigned index = addr >> 4;
      if (line.exists(index)) return line[index];
      return {4{32'hA5A5_0F0F}};
    endfunction

    function void write_line(longint unsigned addr, logic [127:0] data, logic [15:0] strobe);
      longint unsigned index = addr >> 4;
      logic [127:0] old_data = read_line(addr);
      for (int b = 0; b < 16; b++) begin
        if (strobe[b]) old_data[8*b+:8] = data[8*b+:8];
      end
      line[index] = old_data;
    endfunction

    function void write_bytes64(longint unsigned addr, logic [511:0] entry);
      for (int n = 0; n < 4; n++) write_line(addr + 16 * n, entry[128*n+:128], '1);
    endfunction

    function logic [511:0] read_bytes64(longint unsigned addr);
      logic [511:0] entry;
      for (int n = 0; n < 4; n++) entry[128*n+:128] = read_line(addr + 16 * n);
      return entry;
    endfunction

    function void write_list_entry(longint unsigned addr, list_entry_t entry);
      logic [127:0] header = '0;
      header[7:0]   = entry.table_id;
      header[55:32] = entry.addr;
      write_line(addr, header, '1);
      for (int n = 0; n < 4; n++) write_line(addr + 16 + 16 * n, entry.data[128*n+:128], '1);
    endfunction

    // Bump allocator for lists, kept inside one region per call
    function longint unsigned allocate(longint unsigned bytes);
      longint unsigned base = next_free;
      next_free = (next_free + bytes + 4095) & ~64'd4095;
      return base;
    endfunction
  endclass

  function automatic bit prefix_contains(logic [KeyWidth-1:0] prefix, int len,
                                        logic [KeyWidth-1:0] key);
    logic [KeyWidth-1:0] mask = (len == 0) ? '0 : ~((128'd1 << (KeyWidth - len)) - 128'd1);
    return ((key ^ prefix) & mask) == '0;
  endfunction

  // Route set of every VRF and family, read from a route file
  class arl_tb_route_set;
    route_t routes[int][$];
    int vrf_list[$];
    // Default action field of each root entry, which a miss returns. Deleting the /0 route
    // clears it, since no route of the model is shorter than a /0 and can replace it
    logic [ActionWidth-1:0] default_field[int];

    function int slot_key(logic [VrfWidth-1:0] vrf, logic family);
      return int'({family, vrf});
    endfunction

    function void add_vrf(logic [VrfWidth-1:0] vrf, logic family);
      int key = slot_key(vrf, family);
      if (!routes.exists(key)) begin
        vrf_list.push_back(key);
        routes[key] = {};
      end
    endfunction

    function int count_length(logic family, int len);
      int total = 0;
      foreach (routes[key]) begin
        if (key[VrfWidth] == family) begin
          foreach (routes[key][n]) if (int'(routes[key][n].len) == len) total++;
        end
      end
      return total;
    endfunction

    function void add(logic [VrfWidth-1:0] vrf, logic family, route_t route);
      int key = slot_key(vrf, family);
      if (!routes.exists(key)) vrf_list.push_back(key);
      routes[key].push_back(route);
      if (route.len == 0) default_field[key] = route.action;
    endfunction

    function bit load(string path);
      int file;
      string text;
      int vrf;
      int family;
      logic [127:0] addr;
      int len;
      logic [19:0] action;
      route_t route;
      file = $fopen(path, "r");
      if (file == 0) return 0;
      while (!$feof(
          file
      )) begin
        text = "";
        void'($fgets(text, file));
        if (text.len() < 3 || text.substr(0, 0) == "#") continue;
        if ($sscanf(text, "%d %d %h %d %h", vrf, family, addr, len, action) != 5) begin
          report_error($sformatf("bad route line in %s: %s", path, text));
          continue;
        end
        route.addr = addr;
        route.len = LenWidth'(len);
        route.action = action;
        add(VrfWidth'(vrf), family == 6, route);
      end
      $fclose(file);
      return 1;
    endfunction

    // Route edits of adds and deletes
    function arl_tb_route_set clone();
      clone = new();
      clone.routes = routes;
      clone.vrf_list = vrf_list;
      clone.default_field = default_field;
    endfunction

    function int find(int key, route_t route);
      if (!routes.exists(key)) return -1;
      foreach (routes[key][n]) begin
        if (routes[key][n].len == route.len && routes[key][n].addr == route.addr) return n;
      end
      return -1;
    endfunction

    function void apply_update(int key, logic [7:0] op, route_t route);
      int index = find(key, route);
      if (!routes.exists(key)) begin
        vrf_list.push_back(key);
        routes[key] = {};
      end
      if (route.len == 0) default_field[key] = (op == 8'h02) ? '0 : route.action;
      if (op == 8'h02) begin
        if (index >= 0) routes[key].delete(index);
      end else if (index >= 0) begin
        routes[key][index].action = route.action;
      end else begin
        routes[key].push_back(route);
      end
    endfunction

    // Longest remaining route that contains the route, -1 when none
    function int replacement_of(int key, route_t route, output route_t found);
      int best = -1;
      found = '0;
      if (!routes.exists(key)) return -1;
      foreach (routes[key][n]) begin
        route_t other = routes[key][n];
        if (other.len < route.len && int'(other.len) > best &&
            prefix_contains(other.addr, int'(other.len), route.addr)) begin
          best  = int'(other.len);
          found = other;
        end
      end
      return best;
    endfunction

    // Longest matching route, -1 when none
    function int longest_match(logic [VrfWidth-1:0] vrf, logic family, logic [KeyWidth-1:0] key,
                               output logic [ActionWidth-1:0] action);
      int best = -1;
      int key_index = slot_key(vrf, family);
      action = '0;
      if (!routes.exists(key_index)) return -1;
      foreach (routes[key_index][n]) begin
        route_t route = routes[key_index][n];
        logic [KeyWidth-1:0] mask = ~((128'd1 << (KeyWidth - int'(route.len))) - 128'd1);
        if (route.len == 0) mask = '0;
        if (((key ^ route.addr) & mask) == '0 && int'(route.len) > best) begin
          best   = int'(route.len);
          action = route.action;
        end
      end
      return best;
    endfunction
  endclass

  // Next-hop and ECMP tables as written by the control CPU model
  class arl_tb_resolver_tables;
    logic [NextHopWidth-1:0] next_hop[int];
    logic [EcmpMemberWidth:0] member_count[int];
    logic [HashWidth-1:0] threshold[int];
    logic [NextHopIndexWidth-1:0] member[int];

    function arl_tb_resolver_tables copy();
      copy = new();
      copy.next_hop = next_hop;
      copy.member_count = member_count;
      copy.threshold = threshold;
      copy.member = member;
    endfunction

    function logic [NextHopWidth-1:0] read_next_hop(int index);
      return next_hop.exists(index) ? next_hop[index] : '0;
    endfunction

    // Apply one table-write list entry of a resolver table
    function void apply(list_entry_t entry);
      int addr = int'(entry.addr);
      case (entry.table_id)
        TableNextHop: next_hop[addr] = entry.data[NextHopWidth-1:0];
        TableEcmpCount: member_count[addr] = entry.data[EcmpMemberWidth:0];
        TableEcmpMember: member[addr] = entry.data[NextHopIndexWidth-1:0];
        TableEcmpLow: for (int i = 0; i < 32; i++) threshold[addr*64+i] = entry.data[16*i+:16];
        TableEcmpHigh: for (int i = 0; i < 32; i++) threshold[addr*64+32+i] = entry.data[16*i+:16];
        default: ;
      endcase
    endfunction

    // Random records and weights; the list is what the CPU model writes
    function void generate_tables(int next_hops, int groups, ref list_entry_t list[$]);
      list_entry_t entry;
      for (int n = 0; n < next_hops; n++) begin
        entry = '0;
        entry.table_id = TableNextHop;
        entry.addr = TableWriteAddrWidth'(n);
        entry.data[31:0] = {8'($urandom_range(255, 1)), 24'($urandom)};
        list.push_back(entry);
        apply(entry);
      end
      for (int group = 0; group < groups; group++) begin
        int count;
        int weight[64];
        int total = 0;
        int running = 0;
        logic [TableWriteDataWidth-1:0] low = '0;
        logic [TableWriteDataWidth-1:0] high = '0;
        // Group 1 is left empty, so its routes resolve to error
        count = (group == 1) ? 0 : (group % 4 == 0 ? 64 : $urandom_range(8, 1));
        for (int m = 0; m < count; m++) begin
          weight[m] = $urandom_range(100, 1);
          total += weight[m];
        end
        for (int i = 0; i < count - 1; i++) begin
          running += weight[i];
          if (i < 32) low[16*i+:16] = 16'((longint'(running) * 65536) / total);
          else high[16*(i-32)+:16] = 16'((longint'(running) * 65536) / total);
        end
        entry = '0;
        entry.table_id = TableEcmpLow;
        entry.addr = TableWriteAddrWidth'(group);
        entry.data = low;
        list.push_back(entry);
        apply(entry);
        entry.table_id = TableEcmpHigh;
        entry.data = high;
        list.push_back(entry);
        apply(entry);
        for (int m = 0; m < count; m++) begin
          entry = '0;
          entry.table_id = TableEcmpMember;
          entry.addr = TableWriteAddrWidth'(group * 64 + m);
          entry.data[15:0] = 16'($urandom_range(next_hops - 1, 0));
          list.push_back(entry);
          apply(entry);
        end
        entry = '0;
        entry.table_id = TableEcmpCount;
        entry.addr = TableWriteAddrWidth'(group);
        entry.data[6:0] = 7'(count);
        list.push_back(entry);
        apply(entry);
      end
    endfunction
  endclass

  // Brute-force LPM and next-hop resolution
  class arl_tb_model;
    arl_tb_route_set routes;
    arl_tb_resolver_tables tables;

    function new(arl_tb_route_set route_set, arl_tb_resolver_tables resolver_tables);
      routes = route_set;
      tables = resolver_tables;
    endfunction

    // VRF slots whose keys from this value up reach a word with an uncorrectable error
    logic [KeyWidth-1:0] poisoned[int];

    virtual function expect_t predict(logic [VrfWidth-1:0] vrf, logic family,
                                      logic [KeyWidth-1:0] key, logic [HashWidth-1:0] hash);
      logic [ActionWidth-1:0] action;
      int len = routes.longest_match(vrf, family, key, action);
      if (poisoned.exists(int'({family, vrf})) && key >= poisoned[int'({family, vrf})]) begin
        expect_t result = '0;
        result.status = ResError;
        return result;
      end
      if (len < 0) return miss_of(int'({family, vrf}));
      return resolve(len, action, hash);
    endfunction

    // Same answer from a route list of one VRF and family
    function expect_t predict_list(ref route_t list[$], input logic [KeyWidth-1:0] key,
                                   input logic [HashWidth-1:0] hash);
      int best = -1;
      logic [ActionWidth-1:0] action = '0;
      foreach (list[n]) begin
        if (prefix_contains(list[n].addr, int'(list[n].len), key) && int'(list[n].len) > best) begin
          best   = int'(list[n].len);
          action = list[n].action;
        end
      end
      return resolve(best, action, hash);
    endfunction

    function expect_t miss_of(int slot);
      expect_t result = '0;
      result.status = ResMiss;
      if (routes.default_field.exists(slot)) result.action = routes.default_field[slot];
      return result;
    endfunction

    function expect_t resolve(int len, logic [ActionWidth-1:0] action, logic [HashWidth-1:0] hash);
      expect_t result = '0;
      if (len < 0) begin
        result.status = ResMiss;
        return result;
      end
      result.len = LenWidth'(len);
      result.action = action;
      case (action[19:18])
        2'd0: begin
          result.status   = ResForward;
          result.next_hop = tables.read_next_hop(int'(action[15:0]));
        end
        2'd1: begin
          int group = int'(action[11:0]);
          int count = tables.member_count.exists(group) ? int'(tables.member_count[group]) : 0;
          if (count == 0 || count > 64) begin
            result.status = ResError;
          end else begin
            int choice = 0;
            int index;
            for (int i = 0; i < count - 1; i++) begin
              logic [15:0] limit = tables.threshold.exists(
                  group * 64 + i
              ) ? tables.threshold[group*64+i] : '0;
              if (hash >= limit) choice++;
            end
            index = tables.member.exists(group * 64 + choice) ?
                int'(tables.member[group*64+choice]) : 0;
            result.status = ResForward;
            result.next_hop = tables.read_next_hop(index);
          end
        end
        2'd2: result.status = ResDrop;
        default: result.status = ResTrap;
      endcase
      return result;
    endfunction
  endclass

  // Answers worked out by hand for a fixed list of keys, for tests that load their own tables.
  // A key without an answer is an error of the test.
  class arl_tb_directed_model extends arl_tb_model;
    expect_t answer[string];

    function new();
      super.new(null, null);
    endfunction

    function string key_name(logic [VrfWidth-1:0] vrf, logic family, logic [KeyWidth-1:0] key);
      return $sformatf("vrf %0d family %0d key %h", vrf, family, key);
    endfunction

    function void expect_answer(logic [VrfWidth-1:0] vrf, logic family, logic [KeyWidth-1:0] key,
                                expect_t result);
      answer[key_name(vrf, family, key)] = result;
    endfunction

    virtual function expect_t predict(logic [VrfWidth-1:0] vrf, logic family,
                                      logic [KeyWidth-1:0] key, logic [HashWidth-1:0] hash);
      string name = key_name(vrf, family, key);
      if (!answer.exists(name)) begin
        report_error($sformatf("no answer given for the lookup of %s", name));
        return '0;
      end
      return answer[name];
    endfunction
  endclass

  arl_tb_host_memory host = new();

  // Models a lookup is checked against: the current one, and during a
  // command window also the one after it
  arl_tb_model model_now;
  arl_tb_model model_next;
  bit window_open = 0;

  // Updates written to the ring and not yet completed, oldest first. A lookup
  // accepted meanwhile may see the routes with any prefix of them applied.
  int unsigned flight_seq[$];
  int unsigned flight_number[$];
  int flight_slot[$];
  logic [7:0] flight_op[$];
  route_t flight_route[$];
  int unsigned update_number = 0;
  int unsigned applied_number = 0;

  // When set, lookups whose answer differs from this older model are counted
  arl_tb_model model_compare;
  int unsigned changed_lookups = 0;

  // Traffic source control. With traffic_ipv4_low_bits set, every IPv4 key carries nonzero bits
  // in [95:0], which the block must ignore.
  bit traffic_enable = 0;
  bit traffic_ipv4_low_bits = 0;
  int traffic_limit = 0;
  int traffic_sent = 0;
  int traffic_valid_percent = 100;
  arl_tb_route_set traffic_sets[$];

  // Keys that the traffic source sends, in order, before it draws keys of its own
  typedef struct packed {
    logic [VrfWidth-1:0] vrf;
    logic family;
    logic [KeyWidth-1:0] key;
  } directed_key_t;
  directed_key_t directed_keys[$];

  // Result consumer control
  bit consumer_never_stall = 1;
  int consumer_ready_percent = 60;

  // Scoreboard statistics
  int unsigned results_checked = 0;
  int unsigned results_pending = 0;
  int unsigned latency_min = 0;
  int unsigned latency_max = 0;
  bit latency_exact = 0;
  longint unsigned first_result_cycle = 0;
  longint unsigned last_result_cycle = 0;
  int unsigned window_result_count = 0;

  function automatic void clear_statistics();
    results_checked = 0;
    latency_min = 32'hFFFF_FFFF;
    latency_max = 0;
    first_result_cycle = 0;
    last_result_cycle = 0;
  endfunction

  function automatic logic [KeyWidth-1:0] family_key(logic family, logic [128:0] value);
    return family ? value[127:0] : {value[31:0], 96'd0};
  endfunction

  // Keys near route bounds, edge keys and random keys
  function automatic void draw_request(output logic [VrfWidth-1:0] vrf, output logic family,
                                       output logic [KeyWidth-1:0] key);
    int choice = $urandom_range(99);
    arl_tb_route_set set;
    logic [KeyWidth-1:0] noise = {$urandom, $urandom, $urandom, $urandom};
    int slot;
    vrf = VrfWidth'($urandom);
    family = 1'($urandom);
    key = family_key(family, {1'b0, noise});
    if (directed_keys.size() > 0) begin
      directed_key_t entry = directed_keys.pop_front();
      vrf = entry.vrf;
      family = entry.family;
      key = entry.key;
      return;
    end
    if (traffic_sets.size() == 0 || choice >= 95) return;
    set = traffic_sets[$urandom_range(traffic_sets.size()-1)];
    if (set.vrf_list.size() == 0) return;
    slot = set.vrf_list[$urandom_range(set.vrf_list.size()-1)];
    vrf = slot[VrfWidth-1:0];
    family = slot[VrfWidth];
    if (choice < 75 && set.routes[slot].size() > 0) begin
      route_t route = set.routes[slot][$urandom_range(set.routes[slot].size()-1)];
      int width = family ? 128 : 32;
      logic [128:0] base = family ? {1'b0, route.addr} : {97'd0, route.addr[127:96]};
      logic [128:0] span = 129'd1 << (width - int'(route.len));
      logic [128:0] low = base & ~(span - 129'd1);
      logic [128:0] high = low + span;
      logic [128:0] top = 129'd1 << width;
      logic [128:0] value;
      case ($urandom_range(
          4
      ))
        0: value = (low == 0) ? low : low - 129'd1;
        1: value = low;
        2: value = high - 129'd1;
        3: value = (high == top) ? high - 129'd1 : high;
        default: value = low + ({1'b0, noise} & (span - 129'd1));
      endcase
      key = family_key(family, value);
    end else if (choice < 85) begin
      key = family_key(family, $urandom_range(1) == 1 ? 129'd0 : {1'b0, {128{1'b1}}});
    end else begin
      key = family_key(family, {1'b0, noise});
    end
  endfunction

  // File helpers
  function automatic bit read_list_file(string path, ref list_entry_t list[$]);
    int file;
    string text;
    int table_id;
    int addr;
    logic [TableWriteDataWidth-1:0] data;
    list_entry_t entry;
    file = $fopen(path, "r");
    if (file == 0) return 0;
    while (!$feof(
        file
    )) begin
      text = "";
      void'($fgets(text, file));
      if (text.len() < 3 || text.substr(0, 0) == "#") continue;
      if ($sscanf(text, "%h %h %h", table_id, addr, data) != 3) begin
        report_error($sformatf("bad image line in %s: %s", path, text));
        continue;
      end
      entry.table_id = 8'(table_id);
      entry.addr = TableWriteAddrWidth'(addr);
      entry.data = data;
      list.push_back(entry);
    end
    $fclose(file);
    return 1;
  endfunction

  // Command entries
  function automatic logic [511:0] command_bulk_load(longint unsigned list_addr, int count);
    logic [511:0] entry = '0;
    entry[7:0] = OpBulkLoad;
    entry[319:256] = list_addr;
    entry[351:320] = count;
    return entry;
  endfunction

  function automatic logic [511:0] command_commit(longint unsigned list_addr, int count,
                                                  bit release_only);
    logic [511:0] entry = '0;
    entry[7:0] = OpCommit;
    entry[10] = release_only;
    entry[319:256] = list_addr;
    entry[351:320] = count;
    return entry;
  endfunction

  function automatic logic [511:0] command_fence();
    logic [511:0] entry = '0;
    entry[7:0] = OpFence;
    return entry;
  endfunction

  function automatic logic [511:0] command_add(logic [VrfWidth-1:0] vrf, logic family,
                                               logic [KeyWidth-1:0] prefix, int len,
                                               logic [ActionWidth-1:0] action);
    logic [511:0] entry = '0;
    entry[7:0] = OpAdd;
    entry[27:16] = vrf;
    entry[31] = family;
    entry[39:32] = 8'(len);
    entry[191:64] = prefix;
    entry[211:192] = action;
    return entry;
  endfunction

  function automatic logic [511:0] command_delete(logic [VrfWidth-1:0] vrf, logic family,
                                                  logic [KeyWidth-1:0] prefix, int len);
    logic [511:0] entry = '0;
    entry[7:0] = OpDelete;
    entry[27:16] = vrf;
    entry[31] = family;
    entry[39:32] = 8'(len);
    entry[191:64] = prefix;
    return entry;
  endfunction

  // Block reports that follow a completion, and release list entries
  localparam logic [7:0] ReportGrant = 8'd1;
  localparam logic [7:0] ReportFree = 8'd2;
  localparam logic [7:0] ReportRefused = 8'd3;

  // Block numbers keep their documented 13 bits at every build size
  localparam int BlockFieldWidth = 13;

  typedef struct packed {
    logic [7:0] kind;
    logic [BlockFieldWidth-1:0] block;
    logic [1:0] level;
    logic [NodeAddrWidth-1:0] parent;
    logic [1:0] position;
    logic [31:0] grant_seq;
  } block_entry_t;

  function automatic block_entry_t decode_block_entry(logic [127:0] line);
    block_entry_t entry;
    entry.block = line[12:0];
    entry.level = line[17:16];
    entry.parent = line[51:32];
    entry.position = line[57:56];
    entry.grant_seq = line[95:64];
    entry.kind = line[103:96];
    return entry;
  endfunction

  function automatic logic [127:0] encode_block_entry(block_entry_t entry);
    logic [127:0] line = '0;
    line[12:0] = entry.block;
    line[17:16] = entry.level;
    line[51:32] = entry.parent;
    line[57:56] = entry.position;
    line[95:64] = entry.grant_seq;
    line[103:96] = entry.kind;
    return line;
  endfunction

  function automatic bit same_owner(block_entry_t left, block_entry_t right);
    return left.block == right.block && left.level == right.level &&
        left.parent == right.parent && left.position == right.position &&
        left.grant_seq == right.grant_seq;
  endfunction

  function automatic string show_block(block_entry_t entry);
    return $sformatf("block %0d level %0d parent %h position %0d seq %0d", entry.block,
                     entry.level, entry.parent, entry.position, entry.grant_seq);
  endfunction

  // One command as the CPU model wrote it, and what came back
  class arl_tb_command_record;
    int unsigned seq;
    logic [7:0] opcode;
    logic [7:0] status = 8'hFF;
    bit complete = 0;
    longint unsigned submit_cycle;
    longint unsigned complete_cycle;
    int unsigned last_entry;
    int report_count;
    bit reports_lost = 0;
    block_entry_t releases[$];
    block_entry_t reports[$];
  endclass

  // Every spare block that completions reported granted and not yet freed or
  // released, with its owner tag
  class arl_tb_block_ledger;
    block_entry_t live[int];
    block_entry_t gone[int];
    int unsigned grants = 0;
    int unsigned frees = 0;
    int unsigned released = 0;
    int unsigned refused = 0;

    function int live_count();
      return live.num();
    endfunction

    function int count_level(int level);
      int total = 0;
      foreach (live[block]) if (int'(live[block].level) == level) total++;
      return total;
    endfunction

    // Blocks below one leaf pointer or spare node, children before parents
    function void subtree(int level, int parent, int position, ref block_entry_t list[$]);
      foreach (live[block]) begin
        block_entry_t entry = live[block];
        if (int'(entry.level) == level && int'(entry.parent) == parent &&
            (level != 1 || int'(entry.position) == position)) begin
          if (level < 3) begin
            for (int node = 0; node < SpareBlockNodes; node++) begin
              subtree(level + 1, block * SpareBlockNodes + node, 0, list);
            end
          end
          list.push_back(entry);
        end
      end
    endfunction

    function void check_tag(block_entry_t entry, string what);
      check(entry.level >= 1 && entry.level <= 3, $sformatf("%s: level %0d", what, entry.level));
      if (entry.level == 1) begin
        check(entry.parent < FixedNodeDepth[FixedLevels-1], $sformatf(
              "%s: leaf parent %h beyond level 5", what, entry.parent));
      end else begin
        check(entry.parent < SpareNodes && entry.position == 0, $sformatf(
              "%s: spare parent %h position %0d", what, entry.parent, entry.position));
      end
    endfunction

    // Reports of one completed command against the ledger
    function void apply(arl_tb_command_record record);
      int refused_index = 0;
      string what = $sformatf("command %0d (opcode %h, status %h)", record.seq, record.opcode,
                              record.status);
      foreach (record.reports[n]) begin
        block_entry_t entry = record.reports[n];
        case (entry.kind)
          ReportGrant: begin
            check(record.status == CplDone && (record.opcode == OpAdd || record.opcode == OpDelete),
                  $sformatf("%s reports a grant of %s", what, show_block(entry)));
            check(entry.grant_seq == record.seq, $sformatf(
                  "%s: grant of %s carries another sequence number", what, show_block(entry)));
            check_tag(entry, {what, " grant"});
            if (live.exists(int'(entry.block))) begin
              report_error($sformatf("%s: %s granted while %s still holds it", what, show_block(
                           entry), show_block(live[int'(entry.block)])));
            end
            live[int'(entry.block)] = entry;
            grants++;
          end
          ReportFree: begin
            check(record.status == CplDone && (record.opcode == OpAdd || record.opcode == OpDelete),
                  $sformatf("%s reports a free of %s", what, show_block(entry)));
            if (!live.exists(int'(entry.block))) begin
              report_error($sformatf("%s frees %s, which no completion granted", what, show_block(
                           entry)));
            end else begin
              check(same_owner(live[int'(entry.block)], entry), $sformatf(
                    "%s frees %s, owned by %s", what, show_block(entry), show_block(
                    live[int'(entry.block)])));
              gone[int'(entry.block)] = live[int'(entry.block)];
              live.delete(int'(entry.block));
            end
            frees++;
          end
          ReportRefused: ;
          default: report_error($sformatf("%s: report of kind %0d", what, entry.kind));
        endcase
      end

      // Releases act in list order; every refusal is reported, in the same order
      if (record.opcode == OpCommit && record.status == CplDone) begin
        foreach (record.releases[n]) begin
          block_entry_t entry = record.releases[n];
          bit match = live.exists(int'(entry.block)) && same_owner(live[int'(entry.block)], entry);
          bit reported = 0;
          while (refused_index < record.reports.size() &&
                 record.reports[refused_index].kind != ReportRefused)
            refused_index++;
          if (refused_index < record.reports.size()) begin
            block_entry_t refusal = record.reports[refused_index];
            reported = same_owner(refusal, entry);
          end
          if (match) begin
            check(!reported, $sformatf("%s: release of owned %s refused", what, show_block(entry)
                  ));
            gone[int'(entry.block)] = live[int'(entry.block)];
            live.delete(int'(entry.block));
            released++;
          end else begin
            check(reported || record.reports_lost, $sformatf(
                  "%s: release of %s not reported refused (owner %s)", what,
                                      show_block(entry), live.exists(int'(entry.block)) ?
                                      show_block(live[int'(entry.block)]) : "none"));
            refused++;
          end
          if (reported) refused_index++;
        end
      end
      while (refused_index < record.reports.size()) begin
        if (record.reports[refused_index].kind == ReportRefused) begin
          report_error($sformatf("%s: refusal of %s matches no release of its list", what,
                                 show_block(record.reports[refused_index])));
        end
        refused_index++;
      end
      if (record.status != CplDone) begin
        check(record.reports.size() == 0, $sformatf(
              "%s: %0d block reports with a failed status", what, record.reports.size()));
      end
    endfunction
  endclass

  arl_tb_block_ledger ledger = new();

  function automatic logic [511:0] command_update(logic [7:0] op, logic [VrfWidth-1:0] vrf,
                                                  logic family, route_t route, bit flag,
                                                  route_t other);
    logic [511:0] entry = '0;
    entry[7:0] = op;
    entry[27:16] = vrf;
    entry[31] = family;
    entry[39:32] = route.len;
    entry[191:64] = route.addr;
    if (op == OpAdd) begin
      entry[8] = flag;
      entry[211:192] = route.action;
    end else begin
      entry[9] = flag;
      entry[47:40] = other.len;
      entry[243:224] = other.action;
    end
    return entry;
  endfunction

  function automatic logic [511:0] command_release(longint unsigned list_addr, int count,
                                                   longint unsigned release_addr,
                                                   int release_count);
    logic [511:0] entry = command_commit(list_addr, count, count == 0);
    entry[447:384] = release_addr;
    entry[463:448] = 16'(release_count);
    return entry;
  endfunction

endpackage
