// Models and helpers of the ECC, scrub, statistics and ECMP-change tests

/* verilator lint_off DECLFILENAME */
/* verilator lint_off BLKSEQ */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */
package arl_tb_ecc_pkg;

  import arl_pkg::*;
  import arl_tb_pkg::*;

  // Registers of the ECC counters, error log, scrubber and statistics
  localparam logic [15:0] EccCorrectedReg = 16'h070;
  localparam logic [15:0] EccUncorrectableReg = 16'h074;
  localparam logic [31:0] IrqEcc = 32'h4;

  localparam logic [15:0] ScrubPassesReg = 16'h100;
  localparam logic [15:0] ScrubPositionReg = 16'h104;
  localparam logic [15:0] ErrorLogStatusReg = 16'h110;
  localparam logic [15:0] ErrorLogFirstReg = 16'h140;
  localparam int ErrorLogEntries = 8;
  localparam logic [31:0] ScrubIdle = 32'h100;

  localparam logic [15:0] StatsCtrlReg = 16'h200;
  localparam logic [15:0] StatsLookupsLowReg = 16'h204;
  localparam logic [15:0] StatsLookupsHighReg = 16'h208;
  localparam logic [15:0] StatsDefaultLowReg = 16'h20C;
  localparam logic [15:0] StatsDefaultHighReg = 16'h210;
  localparam logic [31:0] StatsClear = 32'h0001_0000;
  localparam logic [31:0] StatsError = 32'h4000_0000;
  localparam logic [31:0] StatsBusy = 32'h8000_0000;

  // Error log entry as the testbench sees it
  typedef enum int {
    SourceLookup = 0,
    SourceUpdate = 1,
    SourceScrub  = 2
  } ecc_source_e;

  typedef struct {
    int table_id;
    int addr;
    bit uncorrectable;
    int source;
  } log_entry_t;

  function automatic string show_log_entry(log_entry_t entry);
    return $sformatf("table %02h addr %h %s source %0d", entry.table_id, entry.addr,
                     entry.uncorrectable ? "uncorrectable" : "corrected", entry.source);
  endfunction

  // Code word as the SECDED encoder writes it: the data in the low bits, then 8 check bits for
  // every 64-bit granule
  localparam logic [EccCheckWidth-1:0][EccGranuleWidth-1:0] SecdedMasks =
      arl_secded_pkg::hsiao_row_masks();

  function automatic logic [1023:0] secded_code(logic [TableWriteDataWidth-1:0] data, int width);
    logic [1023:0] code = '0;
    for (int position = 0; position < width; position++) code[position] = data[position];
    for (int granule = 0; granule * EccGranuleWidth < width; granule++) begin
      logic [EccGranuleWidth-1:0] part = '0;
      int low = granule * EccGranuleWidth;
      for (int offset = 0; offset < EccGranuleWidth && low + offset < width; offset++) begin
        part[offset] = data[low+offset];
      end
      for (int row = 0; row < EccCheckWidth; row++) begin
        code[width+EccCheckWidth*granule+row] = ^(part & SecdedMasks[row]);
      end
    end
    return code;
  endfunction

  // Lookup model with planted uncorrectable words. A lookup that reads one of
  // them ends with error; every other lookup keeps the exact answer.
  class arl_tb_fault_model extends arl_tb_model;
    bit bad_root[int];
    bit bad_next_hop[int];
    bit bad_group[int];
    bit bad_member[int];
    int unsigned fault_hits = 0;
    int unsigned walk_hits = 0;

    function new(arl_tb_route_set route_set, arl_tb_resolver_tables resolver_tables);
      super.new(route_set, resolver_tables);
    endfunction

    function bit reads_fault(logic [VrfWidth-1:0] vrf, logic family, logic [KeyWidth-1:0] key,
                             logic [HashWidth-1:0] hash);
      logic [ActionWidth-1:0] action;
      int len;
      int index;
      if (bad_root.exists(int'({family, vrf}))) return 1;
      len = routes.longest_match(vrf, family, key, action);
      if (len < 0) return 0;
      case (action[19:18])
        2'd0: return bad_next_hop.exists(int'(action[15:0]));
        2'd1: begin
          int group = int'(action[11:0]);
          int count;
          int choice = 0;
          if (bad_group.exists(group)) return 1;
          count = tables.member_count.exists(group) ? int'(tables.member_count[group]) : 0;
          if (count == 0 || count > 64) return 0;
          for (int i = 0; i < count - 1; i++) begin
            logic [15:0] limit = tables.threshold.exists(
                group * 64 + i
            ) ? tables.threshold[group*64+i] : '0;
            if (hash >= limit) choice++;
          end
          if (bad_member.exists(group * 64 + choice)) return 1;
          index = tables.member.exists(group * 64 + choice) ?
              int'(tables.member[group*64+choice]) : 0;
          return bad_next_hop.exists(index);
        end
        default: return 0;
      endcase
    endfunction

    virtual function expect_t predict(logic [VrfWidth-1:0] vrf, logic family,
                                      logic [KeyWidth-1:0] key, logic [HashWidth-1:0] hash);
      expect_t result = super.predict(vrf, family, key, hash);
      if (reads_fault(vrf, family, key, hash)) begin
        fault_hits++;
        if (bad_root.exists(int'({family, vrf}))) walk_hits++;
        result.status = ResError;
        result.next_hop = '0;
      end
      return result;
    endfunction
  endclass

  // Copy of a route set, so one side of a change can be edited
  function automatic arl_tb_route_set copy_routes(arl_tb_route_set source);
    arl_tb_route_set copy = new();
    copy.routes = source.routes;
    copy.vrf_list = source.vrf_list;
    return copy;
  endfunction

  // ECMP thresholds from member weights: member m takes the hashes from the sum
  // of the weights before it, scaled to 2^16
  function automatic void weights_to_thresholds(int weight[$], output logic [511:0] low,
                                                output logic [511:0] high);
    longint total = 0;
    longint running = 0;
    low  = '0;
    high = '0;
    foreach (weight[m]) total += weight[m];
    for (int i = 0; i < weight.size() - 1; i++) begin
      logic [15:0] value;
      running += weight[i];
      value = 16'((running * 65536) / total);
      if (i < 32) low[16*i+:16] = value;
      else high[16*(i-32)+:16] = value;
    end
  endfunction

  function automatic list_entry_t group_entry(logic [7:0] table_id, int group,
                                             logic [511:0] data);
    list_entry_t entry = '0;
    entry.table_id = table_id;
    entry.addr = TableWriteAddrWidth'(group);
    entry.data = data;
    return entry;
  endfunction

  function automatic list_entry_t member_entry(int group, int position, int next_hop);
    list_entry_t entry = '0;
    entry.table_id = TableEcmpMember;
    entry.addr = TableWriteAddrWidth'(group * 64 + position);
    entry.data[15:0] = 16'(next_hop);
    return entry;
  endfunction

  function automatic list_entry_t count_entry(int group, int count);
    list_entry_t entry = '0;
    entry.table_id = TableEcmpCount;
    entry.addr = TableWriteAddrWidth'(group);
    entry.data[6:0] = 7'(count);
    return entry;
  endfunction

  // Commit with a release list
  function automatic logic [511:0] command_commit_release(longint unsigned list_addr, int count,
                                                          longint unsigned release_addr,
                                                          int release_count);
    logic [511:0] entry = command_commit(list_addr, count, count == 0);
    entry[447:384] = release_addr;
    entry[463:448] = 16'(release_count);
    return entry;
  endfunction

  // Delete that names the route taking over its ranges
  function automatic logic [511:0] command_delete_replace(logic [VrfWidth-1:0] vrf, logic family,
                                                          logic [KeyWidth-1:0] prefix, int len,
                                                          bit replacement_valid,
                                                          int replacement_len,
                                                          logic [ActionWidth-1:0] replacement);
    logic [511:0] entry = command_delete(vrf, family, prefix, len);
    entry[9] = replacement_valid;
    entry[47:40] = 8'(replacement_len);
    entry[243:224] = replacement;
    return entry;
  endfunction

  function automatic logic [127:0] release_entry(int block, int level, int parent, int position,
                                                 int grant_seq);
    logic [127:0] entry = '0;
    entry[12:0]  = 13'(block);
    entry[17:16] = 2'(level);
    entry[51:32] = 20'(parent);
    entry[57:56] = 2'(position);
    entry[95:64] = 32'(grant_seq);
    return entry;
  endfunction

  // A small IPv4 trie held in spare level 1: the root points at an empty leaf at
  // fixed level 5, whose child 0 descends into one spare node with five bounds. The node sits
  // in the last page, which the tests keep out of the allocator's pool.
  localparam logic [VrfWidth-1:0] SpareVrf = 12'd4000;
  localparam int SpareLeafAddr = 2040;
  localparam int SpareTestPage = SparePages - 1;
  localparam int SpareBlock = SpareTestPage * SparePageNodes / SpareBlockNodes + 1;
  localparam int SpareNode = SpareBlock * 8;

  function automatic void build_spare_vrf(ref list_entry_t list[$], input arl_tb_route_set routes);
    list_entry_t entry;
    route_t route;
    root_entry_t root = '0;
    logic [31:0] bound[5] = '{32'h0A00_0000, 32'h0A80_0000, 32'h0B00_0000, 32'hC0A8_0000,
                              32'hC0A9_0000};
    int length[6] = '{0, 8, 9, 0, 16, 0};
    int slot[6] = '{0, 0, 1, 0, 2, 0};
    logic [ActionWidth-1:0] action[3] = '{20'h00021, 20'h00022, 20'h80000};

    // Page owner: the last page belongs to spare level 1
    entry = '0;
    entry.table_id = 8'h72;
    entry.addr = TableWriteAddrWidth'(SpareTestPage);
    entry.data[2:0] = 3'b101;
    list.push_back(entry);

    // Spare node and its actions
    entry = '0;
    entry.table_id = 8'h70;
    entry.addr = TableWriteAddrWidth'(SpareNode);
    for (int i = 0; i < 5; i++) begin
      entry.data[182+32*i+:32] = bound[i];
      entry.data[109+10*i+:10] = 10'd1;
    end
    entry.data[181:179] = 3'd5;
    for (int j = 0; j < 6; j++) begin
      entry.data[24+8*j+:8] = 8'(length[j]);
      entry.data[3*j+:3] = 3'(slot[j]);
    end
    list.push_back(entry);
    for (int n = 0; n < 3; n++) begin
      entry = '0;
      entry.table_id = 8'h71;
      entry.addr = TableWriteAddrWidth'(SpareNode * 8 + n);
      entry.data[19:0] = action[n];
      list.push_back(entry);
    end

    // Empty leaf with spare pointer 0, child 0 occupied
    entry = '0;
    entry.table_id = 8'h60;
    entry.addr = TableWriteAddrWidth'(SpareLeafAddr);
    entry.data[420+:13] = 13'(SpareBlock);
    entry.data[388+:8] = 8'h01;
    list.push_back(entry);
    entry.table_id = 8'h61;
    entry.data = '0;
    list.push_back(entry);
    entry.table_id = 8'h62;
    list.push_back(entry);

    // Root of the VRF, no default route
    root.root_valid = 1'b1;
    root.root_level = 4'd5;
    root.root_addr = NodeAddrWidth'(SpareLeafAddr);
    entry = '0;
    entry.table_id = 8'h00;
    entry.addr = TableWriteAddrWidth'({1'b0, SpareVrf});
    entry.data[RootEntryWidth-1:0] = root;
    list.push_back(entry);

    routes.add_vrf(SpareVrf, 1'b0);
    route = '0;
    route.addr = {32'h0A00_0000, 96'd0};
    route.len = 8;
    route.action = action[0];
    routes.add(SpareVrf, 1'b0, route);
    route.addr = {32'h0A80_0000, 96'd0};
    route.len = 9;
    route.action = action[1];
    routes.add(SpareVrf, 1'b0, route);
    route.addr = {32'hC0A8_0000, 96'd0};
    route.len = 16;
    route.action = action[2];
    routes.add(SpareVrf, 1'b0, route);
  endfunction

endpackage
