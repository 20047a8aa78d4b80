// Top-level tests of the reset of the block alone and of the scrub rules for dead words and
// held allocator reads (design review rows 21, 22 and 23)

// Transfers open on the block's AXI4 manager port, as the testbench sees them. The counts
// restart at every assertion of rst_n, and while quiet_watch is set that assertion must find
// them at zero, because a reset of the block alone forgets nothing the host still holds.
bit quiet_watch = 0;
bit quiet_hold = 0;
int quiet_reads_open = 0;
int quiet_writes_open = 0;
int quiet_beat_balance = 0;
bit quiet_window = 0;
bit quiet_window_all = 0;
bit quiet_window_any = 0;
bit quiet_reported = 0;

function automatic bit manager_busy();
  return quiet_reads_open != 0 || quiet_writes_open != 0 || quiet_beat_balance != 0 ||
      m_axi_arvalid || m_axi_awvalid || m_axi_wvalid;
endfunction

function automatic void quiet_error(string message);
  if (!quiet_reported) report_error(message);
  quiet_reported = 1;
endfunction

always @(posedge clk) begin
  bit busy;
  busy = manager_busy();
  if (quiet_window) begin
    quiet_window_all &= busy;
    quiet_window_any |= busy;
  end
  if (quiet_watch && quiet_hold && busy) begin
    quiet_error($sformatf("AXI4 manager transfer started after STATUS.quiet read 1 (AR %0d AW %0d W %0d)",
                          m_axi_arvalid, m_axi_awvalid, m_axi_wvalid));
  end

  // A beat or response may only come for a transfer the block issued since its reset
  if (quiet_watch && m_axi_rvalid && quiet_reads_open == 0) begin
    quiet_error($sformatf("read beat of ID %0d reached the block with no read outstanding",
                          m_axi_rid));
  end
  if (quiet_watch && m_axi_bvalid && quiet_writes_open == 0) begin
    quiet_error($sformatf("write response of ID %0d reached the block with no write outstanding",
                          m_axi_bid));
  end
  if (rst_n) begin
    if (m_axi_rvalid && m_axi_rready && m_axi_rlast && quiet_reads_open > 0) quiet_reads_open--;
    if (m_axi_bvalid && m_axi_bready && quiet_writes_open > 0) quiet_writes_open--;
    if (m_axi_arvalid && m_axi_arready) quiet_reads_open++;
    if (m_axi_awvalid && m_axi_awready) begin
      quiet_writes_open++;
      quiet_beat_balance -= int'(m_axi_awlen) + 1;
    end
    if (m_axi_wvalid && m_axi_wready) quiet_beat_balance++;
  end
end

always @(negedge rst_n) begin
  if (quiet_watch && manager_busy()) begin
    quiet_error($sformatf(
                "rst_n asserted with AXI4 manager transfers open: %0d reads, %0d writes, W balance %0d",
                quiet_reads_open, quiet_writes_open, quiet_beat_balance));
  end
  quiet_reads_open = 0;
  quiet_writes_open = 0;
  quiet_beat_balance = 0;
  quiet_hold = 0;
end

// STATUS read, with whether the port was busy in every cycle of the read and in any
task automatic quiet_status(output logic [31:0] status, output bit busy_all, output bit busy_any);
  /*verilator no_inline_task*/
  quiet_window_all = 1;
  quiet_window_any = 0;
  quiet_window = 1;
  u_cpu.reg_read(RegStatus, status);
  quiet_window = 0;
  busy_all = quiet_window_all;
  busy_any = quiet_window_any;
endtask

task automatic expect_quiet(bit expected, string what);
  /*verilator no_inline_task*/
  logic [31:0] status;
  u_cpu.reg_read(RegStatus, status);
  check(status[4] == expected, $sformatf("%s: STATUS %h, quiet expected %0d", what, status,
                                         expected));
endtask

// Clear CTRL.enable and poll STATUS until quiet. Returns whether quiet was seen.
task automatic wait_quiet(output bit quiet_seen, output int busy_zero_reads);
  /*verilator no_inline_task*/
  logic [31:0] status;
  bit busy_all;
  bit busy_any;
  int polls = 0;
  quiet_seen = 0;
  busy_zero_reads = 0;
  u_cpu.reg_write(RegCtrl, 32'h0);
  while (!quiet_seen && polls < 3000) begin
    quiet_status(status, busy_all, busy_any);
    polls++;
    if (status[4]) begin
      quiet_seen = 1;
      check(!busy_all, "STATUS.quiet read 1 while an AXI4 transfer was open in every cycle of the read");
      check(!manager_busy(), "AXI4 manager transfer open after STATUS.quiet read 1");
      quiet_hold = 1;
    end else begin
      if (busy_all) busy_zero_reads++;
      repeat ($urandom_range(20)) @(posedge clk);
    end
  end
  progress($sformatf("quiet %0d after %0d STATUS reads, %0d of them with transfers open",
                     quiet_seen, polls, busy_zero_reads));
endtask

// Reset of the block alone with the interconnects running (design review row 21)
localparam int QuietListEntries = 600;
localparam int QuietNextHopBase = 1024;
localparam logic [VrfWidth-1:0] QuietCommitVrf = 12'd4050;

task automatic test_reset_alone_quiet();
  /*verilator no_inline_task*/
  list_entry_t list[$];
  longint unsigned list_addr;
  int unsigned bulk_seq;
  int unsigned seq;
  int unsigned fences[$];
  int unsigned peer_open_at_reset;
  int unsigned peer_reads_before;
  int unsigned peer_writes_before;
  int unsigned checked_before;
  int busy_zero_reads;
  bit quiet_seen;
  bit plant_busy = $test$plusargs("PLANT_RESET_BUSY");
  logic [31:0] status;
  arl_tb_route_set no_routes = new();
  arl_tb_resolver_tables no_tables = new();
  arl_tb_route_set committed = new();
  arl_tb_route_set routes_after;
  arl_tb_model after;
  route_t route;
  logic [7:0] cpl_status;

  // Quiet from reset on, and clear once the block is enabled
  apply_reset(8);
  expect_quiet(1, "during init");
  wait_init();
  expect_quiet(1, "after init with CTRL.enable clear");
  u_cpu.setup_rings();
  expect_quiet(0, "with CTRL.enable set");
  load_resolver();
  load_case("skewed_mixed");

  // From here the host memory and the register master stay out of reset, and a
  // second manager shares the host memory
  host_follows_reset = $test$plusargs("PLANT_PEER_RESET");
  peer_follows_reset = 0;
  quiet_reported = 0;
  quiet_watch = 1;
  u_peer.fill();
  u_peer.enable = 1;
  start_traffic(0, 90);
  repeat (500) @(posedge clk);

  // Completions and a long bulk load of the same next hops, with slow host reads
  u_mem.delay_min = 80;
  u_mem.delay_max = 240;
  for (int n = 0; n < 3; n++) begin
    u_cpu.submit(command_fence(), 0, seq);
    fences.push_back(seq);
  end
  for (int n = 0; n < QuietListEntries; n++) begin
    int index = QuietNextHopBase + n;
    list.push_back(next_hop_entry(index, tables_now.read_next_hop(index)));
  end
  u_cpu.write_list(list, 0, list.size(), list_addr);
  u_cpu.submit(command_bulk_load(list_addr, list.size()), 0, bulk_seq);
  u_cpu.submit(command_fence(), 0, seq);
  fences.push_back(seq);
  u_cpu.submit(command_fence(), 0, seq);
  fences.push_back(seq);
  repeat (200) @(posedge clk);
  expect_quiet(0, "while commands run with CTRL.enable set");
  begin
    longint unsigned waited = cycle;
    while (quiet_reads_open == 0 && cycle - waited < 20000) @(posedge clk);
  end
  repeat ($urandom_range(400, 100)) @(posedge clk);
  begin
    longint unsigned waited = cycle;
    while (quiet_reads_open == 0 && cycle - waited < 20000) @(posedge clk);
  end
  check(quiet_reads_open > 0, "no list read open before CTRL.enable was cleared");
  progress($sformatf("CTRL.enable cleared with %0d reads and %0d writes open", quiet_reads_open,
                     quiet_writes_open));

  if (plant_busy) begin
    // Self-check: reset while the list is still being read
    u_cpu.reg_write(RegCtrl, 32'h0);
    while (!manager_busy()) @(posedge clk);
    quiet_seen = 1;
    busy_zero_reads = 1;
  end else begin
    wait_quiet(quiet_seen, busy_zero_reads);
    check(quiet_seen, "STATUS.quiet never read 1 after CTRL.enable was cleared");
    check(busy_zero_reads > 0, "no STATUS read returned quiet 0 while AXI4 transfers were open");
    if (!quiet_seen) begin
      // Carry on from what the testbench sees, so the rest of the test still runs
      int idle_cycles = 0;
      while (idle_cycles < 2000) begin
        @(posedge clk);
        idle_cycles = manager_busy() ? 0 : idle_cycles + 1;
      end
      quiet_hold = 1;
    end

    // The executing bulk load finishes, and nothing behind it starts
    check(u_cpu.completions.exists(bulk_seq) && u_cpu.completions[bulk_seq].status == CplDone,
          "the bulk load executing when CTRL.enable was cleared did not complete done");
    for (int n = 3; n < fences.size(); n++) begin
      check(!u_cpu.completions.exists(fences[n]), $sformatf(
            "fence %0d behind the bulk load completed with CTRL.enable clear", fences[n]));
    end
    repeat ($urandom_range(300, 50)) @(posedge clk);
  end

  // Reset in mid-traffic, released on a clock edge as the AXI rule asks
  peer_open_at_reset = u_peer.outstanding();
  peer_reads_before = u_peer.reads_done;
  peer_writes_before = u_peer.writes_done;
  check(!u_cpu.bus_busy, "register access outstanding at the reset");
  u_cpu.rings_ready = 0;
  u_cpu.window_armed = 0;
  #(HalfPeriod / 3);
  rst_n = 1'b0;
  model_now = new(no_routes, no_tables);
  model_next = null;
  window_open = 0;
  u_mem.delay_min = 2;
  u_mem.delay_max = 40;
  repeat ($urandom_range(12, 4)) @(posedge clk);
  check(!req_ready && !res_valid, "ready or result valid during reset");
  #1;
  rst_n = 1'b1;
  release_cycle = cycle;
  progress($sformatf("reset released, peer manager had %0d bursts open at the reset",
                     peer_open_at_reset));

  // Quiet again from reset on, and nothing on the manager port before the rings are set up
  u_cpu.reg_read(RegStatus, status);
  check(status[4] && !status[0], $sformatf("STATUS %h right after reset, expected quiet", status));
  wait_init();
  expect_quiet(1, "after the second init");
  repeat (2000) @(posedge clk);
  check(ctrl_manager_transfers == 0, $sformatf(
        "%0d AXI4 manager transfers after the reset, before the rings were set up",
        ctrl_manager_transfers));
  drain();

  // A new bulk load and commit give exactly their tables
  u_cpu.setup_rings();
  expect_quiet(0, "enabled again after the reset");
  load_resolver();
  load_case("corner");
  route = '0;
  route.action = 20'h00011;
  routes_after = copy_routes(routes_now);
  routes_after.add(QuietCommitVrf, 1'b0, route);
  committed.add_vrf(QuietCommitVrf, 1'b0);
  committed.add(QuietCommitVrf, 1'b0, route);
  traffic_sets = {routes_now, committed};
  list.delete();
  list.push_back(root_entry(QuietCommitVrf, 1'b0, route.action));
  u_cpu.write_list(list, 0, list.size(), list_addr);
  after = new(routes_after, tables_now);
  start_traffic(0, 90);
  windowed_command(command_commit(list_addr, 1, 1'b0), after, "commit after the reset",
                   cpl_status);
  drain();
  routes_now = routes_after;
  checked_before = results_checked;
  run_lookups(3000, 0, 90);
  check(vrf_lookups.exists(int'(QuietCommitVrf)), "no lookup of the committed VRF");

  // Every transfer of the second manager completed with its data
  u_peer.enable = 0;
  begin
    longint unsigned waited = cycle;
    while (u_peer.outstanding() > 0 && cycle - waited < 20000) @(posedge clk);
  end
  progress($sformatf("peer manager: %0d of %0d reads and %0d of %0d writes, %0d beats checked",
                     u_peer.reads_done, u_peer.reads_issued, u_peer.writes_done,
                     u_peer.writes_issued, u_peer.beats_checked));
  check(u_peer.outstanding() == 0 && u_peer.reads_done == u_peer.reads_issued &&
        u_peer.writes_done == u_peer.writes_issued, "peer manager transfers never completed");
  check(peer_open_at_reset > 0, "the peer manager had nothing open at the reset");
  check(u_peer.reads_done > peer_reads_before && u_peer.writes_done > peer_writes_before,
        "the peer manager completed nothing after the reset");
  quiet_watch = 0;
  host_follows_reset = 1;
  peer_follows_reset = 1;
endtask

initial begin
  #1;
  if (test_name == "reset_alone_quiet") begin
    test_known = 1;
    load_direct = 1;
    test_reset_alone_quiet();
    finish_test();
  end
end

// Uncorrectable words with and without live data under scrub passes (design review row 22)
localparam int DeadPoolPages = 62;
localparam int BlocksPerPage = SparePageNodes / SpareBlockNodes;

typedef struct {
  int table_id;
  int addr;
  bit live;
  logic [1023:0] bad;
  logic [1023:0] clean;
  string what;
} dead_word_t;

dead_word_t dead_words[$];

task automatic plant_dead_word(int table_id, int addr, bit live, string what);
  /*verilator no_inline_task*/
  dead_word_t word;
  bit found;
  plant_scrub_error(table_id, addr, 2, word.clean, word.bad, found);
  word.table_id = table_id;
  word.addr = addr;
  word.live = live;
  word.what = what;
  if (found) dead_words.push_back(word);
  progress($sformatf("uncorrectable %s word planted: table %02h address %0d (%s)",
                     live ? "live" : "dead", table_id, addr, what));
endtask

// Scrub walks over the allocator and statistics RAMs. A word there takes four cycles, so a whole
// pass from table 0x90 is about 164,000 cycles. The walks below visit only the words a test
// planted, then move the scrubber to the last 16 words of table 0xA1 to end the pass. Reads
// launched before a move of SCRUB_POSITION are still taken, so no visited word is lost.
typedef struct {
  logic [31:0] first;
  logic [31:0] stop;
} scrub_visit_t;

localparam logic [31:0] ScrubOrderEnd = 32'hA100_0FF0;

// Wait until the scrubber names a word at or beyond stop (tables 0x90 to 0xA1, whose ids rise
// along the order), or has completed the pass that was running
task automatic scrub_wait_past(logic [31:0] stop, logic [31:0] passes_before, string what,
                               output bit pass_done, output logic [31:0] position);
  /*verilator no_inline_task*/
  logic [31:0] passes;
  longint unsigned started = cycle;
  bit past = 0;
  pass_done = 0;
  while (!past && !pass_done && cycle - started < 50_000) begin
    repeat (100) @(posedge clk);
    u_cpu.reg_read(ScrubPositionReg, position);
    read_scrub_pass(passes);
    past = position >= stop;
    pass_done = passes != passes_before;
  end
  check(past || pass_done, $sformatf("%s: scrubber at %h after %0d cycles, short of %h", what,
                                     position, cycle - started, stop));
endtask

// Jump to the end of the order unless the pass is over, then wait for SCRUB_PASSES to count it
task automatic scrub_end_pass(logic [31:0] passes_before, bit pass_done, string what);
  /*verilator no_inline_task*/
  logic [31:0] passes = passes_before;
  longint unsigned started = cycle;
  if (!pass_done) u_cpu.reg_write(ScrubPositionReg, ScrubOrderEnd);
  do begin
    repeat (100) @(posedge clk);
    read_scrub_pass(passes);
  end while (passes == passes_before && cycle - started < 20_000);
  check(passes == passes_before + 1, $sformatf("%s: SCRUB_PASSES went from %0d to %0d", what,
                                               passes_before, passes));
endtask

// One pass with every slot given to the scrubber, over the given ranges in order, then stop
task automatic scrub_allocator_pass(scrub_visit_t visits[$], string what);
  /*verilator no_inline_task*/
  logic [31:0] passes_before;
  logic [31:0] position = '0;
  longint unsigned started;
  bit pass_done = 0;
  read_scrub_pass(passes_before);
  u_cpu.reg_write(RegScrubInterval, ScrubIdle);
  started = cycle;
  foreach (visits[n]) begin
    if (pass_done) break;
    // Never move back, or a word would be read twice in the pass
    if (n == 0 || position < visits[n].first) u_cpu.reg_write(ScrubPositionReg, visits[n].first);
    scrub_wait_past(visits[n].stop, passes_before, what, pass_done, position);
  end
  scrub_end_pass(passes_before, pass_done, what);
  u_cpu.reg_write(RegScrubInterval, 32'd0);
  progress($sformatf("%s: %0d ranges scrubbed in %0d cycles", what, visits.size(),
                     cycle - started));
  repeat (20) @(posedge clk);
endtask

// A few words on both sides of each planted word, in scrub order
function automatic void dead_word_visits(ref scrub_visit_t visits[$]);
  logic [31:0] positions[$];
  visits.delete();
  foreach (dead_words[n]) positions.push_back({8'(dead_words[n].table_id), 24'(dead_words[n].addr)});
  positions.sort();
  foreach (positions[n]) begin
    scrub_visit_t visit;
    visit.first = positions[n][23:0] > 2 ? positions[n] - 2 : {positions[n][31:24], 24'd0};
    visit.stop = positions[n] + 2;
    if (visits.size() > 0 && visit.first <= visits[visits.size() - 1].stop + 64)
      visits[visits.size() - 1].stop = visit.stop;
    else visits.push_back(visit);
  end
endfunction

task automatic check_dead_pass(int pass);
  /*verilator no_inline_task*/
  log_entry_t entries[$];
  bit overflow;
  logic [31:0] count;
  int expected = 0;
  u_cpu.reg_read(EccUncorrectableReg, count);
  read_error_log(entries, overflow);
  foreach (dead_words[n]) begin
    int seen = 0;
    bit logged = pass == 0 || dead_words[n].live;
    logic [1023:0] row;
    bit found;
    if (logged) expected++;
    foreach (entries[m]) begin
      if (entries[m].table_id == dead_words[n].table_id && entries[m].addr == dead_words[n].addr)
      begin
        seen++;
        check(entries[m].uncorrectable && entries[m].source == SourceScrub, $sformatf(
              "pass %0d, %s: log entry %s", pass, dead_words[n].what, show_log_entry(entries[m])));
      end
    end
    check(seen == (logged ? 1 : 0), $sformatf(
          "pass %0d, %s word (table %02h address %0d): %0d log entries, expected %0d", pass,
          dead_words[n].live ? "live" : "dead", dead_words[n].table_id, dead_words[n].addr, seen,
          logged ? 1 : 0));
    alloc_stats_access(dead_words[n].table_id, dead_words[n].addr, 0, row, found);
    if (dead_words[n].live) begin
      check(row == dead_words[n].bad, $sformatf(
            "pass %0d, %s: live uncorrectable word rewritten to %0h", pass, dead_words[n].what,
            row));
    end else begin
      check(row == '0, $sformatf("pass %0d, %s: dead word reads %0h, expected the cleared word",
                                 pass, dead_words[n].what, row));
    end
  end
  check(int'(count) == expected, $sformatf("pass %0d: ECC_UNCORRECTABLE %0d, expected %0d", pass,
                                           count, expected));
  check(entries.size() == expected && !overflow, $sformatf(
        "pass %0d: %0d error log entries (overflow %0d), expected %0d", pass, entries.size(),
        overflow, expected));
  foreach (entries[m]) begin
    check(entries[m].table_id >= 8'h90, $sformatf("pass %0d: log entry %s outside the planted words",
                                                 pass, show_log_entry(entries[m])));
  end
  clear_ecc_counters();
  clear_error_log();
endtask

// VRFs above the case's that no lookup has counted
function automatic void idle_vrfs(ref int vrfs[$]);
  vrfs.delete();
  for (int vrf = 4095; vrf > 4000 && vrfs.size() < 2; vrf--) begin
    if (!vrf_lookups.exists(vrf)) vrfs.push_back(vrf);
  end
endfunction

task automatic test_scrub_dead_words();
  /*verilator no_inline_task*/
  list_entry_t list[$];
  logic [7:0] bytes[$];
  int unsigned seq;
  route_t kept_route = byte_route(0, 60, 7, 20'h00131);
  route_t freed[$];
  int freed_slot[$];
  int kept_slot = pool_slot(4);
  int vrfs[$];
  int owned_block = -1;
  int read_ptr;
  int write_ptr;
  scrub_visit_t visits[$];
  directed_bring_up(DeadPoolPages);
  watchdog_cycles = 2_000_000;
  wide_leaf_bytes(bytes);
  for (int n = 0; n < 5; n++) directed_leaf(pool_slot(n), n, bytes, 1, 0, list);
  u_cpu.bulk_load(list, 64, "leaves");
  start_update_traffic(0);

  // Level 1 blocks: eight freed into the recycle FIFO, two kept
  for (int n = 0; n < 4; n++) begin
    logic family = 1'(pool_slot(n) >> VrfWidth);
    freed.push_back(byte_route(family, n % 2 == 0 ? 60 : 188, 7, 20'(32'h120 + n)));
    freed_slot.push_back(pool_slot(n));
    update_done(OpAdd, pool_slot(n), freed[n], 2, 0, "level 1 blocks to free", seq);
  end
  update_done(OpAdd, kept_slot, kept_route, 2, 0, "level 1 blocks kept", seq);
  foreach (freed[n]) update_done(OpDelete, freed_slot[n], freed[n], 0, 2, "free", seq);
  update_lookups(2000, 0, 90);
  foreach (ledger.live[block]) owned_block = block;
  check(ledger.live_count() == 2 && owned_block >= 0, $sformatf("%0d blocks live, expected 2",
                                                                ledger.live_count()));
  repeat (500) @(posedge clk);

  // Every lookup has left, so the counts of the idle VRFs stay in copy 0
  idle_vrfs(vrfs);
  check(vrfs.size() == 2, "no two idle VRFs for the statistics words");
  read_ptr = int'(u_dut.u_spare_alloc.gen_fifo[0].u_fifo.read_ptr_q);
  write_ptr = int'(u_dut.u_spare_alloc.gen_fifo[0].u_fifo.write_ptr_q);
  progress($sformatf("level 1 ring from %0d to %0d, idle VRFs %0d and %0d, owned block %0d",
                     read_ptr, write_ptr, vrfs[0], vrfs[1], owned_block));
  check(((write_ptr - read_ptr) & 8191) > 0, $sformatf(
        "level 1 ring holds no entry in RAM (positions %0d to %0d)", read_ptr, write_ptr));

  clear_ecc_counters();
  clear_error_log();
  dead_words.delete();
  plant_dead_word(stats_copy_table(1), vrfs[0], 0, "statistics copy that counts do not read");
  plant_dead_word(alloc_fifo_table(3), 100, 0, "level 3 ring position with no entry");
  plant_dead_word(alloc_fifo_table(1), (write_ptr + 40) % 8192, 0,
                  "level 1 ring position outside the entries");
  plant_dead_word(AllocStateTable, DeadPoolPages * BlocksPerPage + 9, 0,
                  "state of a block in a software page");
  plant_dead_word(AllocStateTable, 30 * BlocksPerPage + 4, 0,
                  "state of a block in a page no level holds");
  plant_dead_word(stats_copy_table(0), vrfs[1], 1, "statistics copy that counts read");
  plant_dead_word(alloc_fifo_table(1), read_ptr, 1, "level 1 ring entry");
  plant_dead_word(AllocStateTable, owned_block, 1, "state of an owned block");
  // Self-check: a live word taken for a dead one
  if ($test$plusargs("PLANT_LIVE_AS_DEAD")) dead_words[$].live = 0;

  dead_word_visits(visits);
  for (int pass = 0; pass < 3; pass++) begin
    scrub_allocator_pass(visits, $sformatf("pass %0d", pass));
    check_dead_pass(pass);
  end

  // Repair the live words; the kept blocks then free with their tags
  foreach (dead_words[n]) begin
    if (dead_words[n].live) begin
      logic [1023:0] row = dead_words[n].clean;
      bit found;
      alloc_stats_access(dead_words[n].table_id, dead_words[n].addr, 1, row, found);
    end
  end
  start_update_traffic(0);
  update_done(OpDelete, kept_slot, kept_route, 0, 2, "delete over the repaired state word", seq);
  check(ledger.live_count() == 0, "blocks live at the end");
  update_lookups(2000, 0, 90);
  expect_register(EccUncorrectableReg, '1, 0, "ECC_UNCORRECTABLE after the repair");
endtask

initial begin
  #1;
  if (test_name == "scrub_dead_words") begin
    test_known = 1;
    test_scrub_dead_words();
    finish_test();
  end
end

// A release burst while every slot scrubs the block state RAM (design review row 23)
localparam int BurstLeaves = 48;
localparam int BurstWords = 1200;
localparam int BurstRingWords = 160;
// Words read past the planted range before a walk jumps to the end of the order
localparam int BurstMargin = 16;

longint unsigned burst_list_addr = 0;
int unsigned burst_list_reads = 0;

always @(posedge clk) begin
  if (rst_n && burst_list_addr != 0 && m_axi_arvalid && m_axi_arready &&
      m_axi_araddr == burst_list_addr)
    burst_list_reads++;
end

task automatic test_scrub_alloc_burst();
  /*verilator no_inline_task*/
  list_entry_t list[$];
  logic [7:0] bytes[$];
  int unsigned seq;
  int unsigned first;
  int unsigned last;
  block_entry_t releases[$];
  block_entry_t kept[$];
  longint unsigned release_addr;
  longint unsigned kept_addr;
  int first_word;
  logic [1023:0] clean_rows[$];
  logic [31:0] value;
  longint unsigned waited;
  int unsigned bad_rows = 0;
  scrub_visit_t visits[$];
  directed_bring_up();
  watchdog_cycles = 2_000_000;
  wide_leaf_bytes(bytes);
  for (int n = 0; n < BurstLeaves; n++) directed_leaf(pool_slot(n), n, bytes, 1, 0, list);
  u_cpu.bulk_load(list, 512, "burst leaves");
  start_update_traffic(0);

  // Four level 1 blocks under every leaf
  first = u_cpu.cmd_prod;
  for (int n = 0; n < BurstLeaves; n++) begin
    logic family = 1'(pool_slot(n) >> VrfWidth);
    send_update(OpAdd, pool_slot(n), byte_route(family, 60, 7, 20'(32'h140 + n)), 1, seq);
    send_update(OpAdd, pool_slot(n), byte_route(family, 188, 7, 20'(32'h180 + n)), 1, seq);
  end
  last = u_cpu.cmd_prod;
  wait_all_complete(400_000);
  check_statuses(first, last, CplDone, "block fill");
  check(ledger.live_count() == 4 * BurstLeaves, $sformatf("%0d blocks live, expected %0d",
                                                          ledger.live_count(), 4 * BurstLeaves));
  progress($sformatf("%0d blocks owned", ledger.live_count()));

  // Each leaf is committed back without its spare pointers
  first = u_cpu.cmd_prod;
  for (int n = 0; n < BurstLeaves; n++) begin
    list_entry_t targets[$];
    block_entry_t none[$];
    int slot = pool_slot(n);
    logic family = slot[VrfWidth];
    int delta_slot[$] = '{slot, slot};
    logic [7:0] delta_op[$] = '{OpDelete, OpDelete};
    route_t delta_route[$] = '{byte_route(family, 60, 7, 20'(32'h140 + n)),
                               byte_route(family, 188, 7, 20'(32'h180 + n))};
    targets.push_back(table_entry(8'h60, leaf_address(n), node_word(bytes, 1, 0,
                                                                      leaf_action_base(n))));
    commit_with_releases(targets, none, delta_slot, delta_op, delta_route, seq);
  end
  last = u_cpu.cmd_prod;
  wait_all_complete(400_000);
  check_statuses(first, last, CplDone, "leaf commits");
  drain();
  progress("every leaf detached");

  // Correctable errors in the state words above the owned blocks. The last block of page 0 is
  // kept, so that page 0 goes back to the pool only in the ring walk below.
  foreach (ledger.live[block]) begin
    if (block < PageBlocks) begin
      if (kept.size() != 0) releases.push_back(kept.pop_front());
      kept.push_back(ledger.live[block]);
    end else begin
      releases.push_back(ledger.live[block]);
    end
    if (block + 1 > first_word) first_word = block + 1;
  end
  check(kept.size() == 1, "no level 1 block in page 0");
  clear_ecc_counters();
  clear_error_log();
  for (int n = 0; n < BurstWords; n++) begin
    logic [1023:0] clean;
    logic [1023:0] bad;
    bit found;
    plant_scrub_error(AllocStateTable, first_word + n, 1, clean, bad, found);
    clean_rows.push_back(clean);
  end
  // Self-check: one corrupted word that the count does not expect
  if ($test$plusargs("PLANT_UNCOUNTED_WORD")) begin
    logic [1023:0] clean;
    logic [1023:0] bad;
    bit found;
    plant_scrub_error(AllocStateTable, first_word + BurstWords + 2, 1, clean, bad, found);
  end

  // Every slot a scrub slot; the walk starts at the range when the list is read for the releases
  write_release_list(releases, release_addr);
  burst_list_addr = release_addr;
  burst_list_reads = 0;
  u_mem.ready_percent = 100;
  u_cpu.reg_write(ScrubPositionReg, {8'h70, 24'd0});
  u_cpu.reg_write(RegScrubInterval, ScrubIdle);
  value = 0;
  u_cpu.reg_read(ScrubPassesReg, value);
  u_cpu.submit(command_release(0, 0, release_addr, releases.size()), 0, seq);
  u_cpu.records[seq].releases = releases;
  waited = cycle;
  while (burst_list_reads < 2 && cycle - waited < 20000) @(posedge clk);
  check(burst_list_reads >= 2, "the release list was not read twice");
  u_cpu.reg_write(ScrubPositionReg, {8'h90, 24'(first_word)});
  progress($sformatf("walk moved to block %0d as the release list is read again", first_word));
  u_cpu.expect_completion(seq, CplDone, "release burst");
  u_mem.ready_percent = 70;
  check(ledger.live_count() == 1, $sformatf("%0d blocks live after the release burst, expected 1",
                                            ledger.live_count()));

  // Once the walk has left the planted words, the pass ends at the last statistics words
  begin
    logic [31:0] position;
    bit pass_done;
    scrub_wait_past({8'h90, 24'(first_word + BurstWords + BurstMargin)}, value,
                    "walk over the burst", pass_done, position);
    scrub_end_pass(value, pass_done, "walk over the burst");
    u_cpu.reg_write(RegScrubInterval, 32'd0);
  end
  repeat (20) @(posedge clk);
  u_cpu.reg_read(EccCorrectedReg, value);
  progress($sformatf("%0d corrected events for %0d planted words", value, BurstWords));
  check(int'(value) == BurstWords, $sformatf(
        "ECC_CORRECTED %0d after the walk, expected one event per planted word (%0d)", value,
        BurstWords));
  expect_register(EccUncorrectableReg, '1, 0, "ECC_UNCORRECTABLE after the walk");
  foreach (clean_rows[n]) begin
    logic [1023:0] row;
    bit found;
    alloc_stats_access(AllocStateTable, first_word + n, 0, row, found);
    if (row != clean_rows[n]) begin
      bad_rows++;
      if (bad_rows <= 5) report_error($sformatf("state word of block %0d not written back clean",
                                                first_word + n));
    end
  end
  check(bad_rows == 0, $sformatf("%0d of %0d state words still hold their error", bad_rows,
                                 BurstWords));

  // A second pass over the same words finds nothing
  clear_ecc_counters();
  visits = '{'{{8'h90, 24'(first_word)}, {8'h90, 24'(first_word + BurstWords + BurstMargin)}}};
  scrub_allocator_pass(visits, "second pass");
  expect_register(EccCorrectedReg, '1, 0, "ECC_CORRECTED in the second pass");
  expect_register(EccUncorrectableReg, '1, 0, "ECC_UNCORRECTABLE in the second pass");

  // The entries of page 0 lead the level 1 ring. The release of its kept block returns it to the
  // pool, and the purge pops the ring one entry per cycle while every slot scrubs the same ring
  // positions.
  begin
    int read_ptr = int'(u_dut.u_spare_alloc.gen_fifo[0].u_fifo.read_ptr_q);
    int write_ptr = int'(u_dut.u_spare_alloc.gen_fifo[0].u_fifo.write_ptr_q);
    logic [31:0] corrected;
    logic [31:0] position;
    bit pass_done;
    scrub_visit_t ring;
    clean_rows.delete();
    progress($sformatf("level 1 ring from %0d to %0d before the purge", read_ptr, write_ptr));
    check(((write_ptr - read_ptr) & 8191) >= BurstRingWords, $sformatf(
          "level 1 ring holds %0d entries in RAM, expected at least %0d",
          (write_ptr - read_ptr) & 8191, BurstRingWords));
    for (int n = 0; n < BurstRingWords; n++) begin
      logic [1023:0] clean;
      logic [1023:0] bad;
      bit found;
      plant_scrub_error(alloc_fifo_table(1), (read_ptr + n) % 8192, 1, clean, bad, found);
      clean_rows.push_back(clean);
    end
    clear_ecc_counters();
    read_scrub_pass(value);

    // The planted ring words, from the start of the table when they wrap
    ring.first = {8'(alloc_fifo_table(1)), 24'(read_ptr)};
    ring.stop = ring.first + BurstRingWords + BurstMargin;
    if (read_ptr + BurstRingWords > 8192) begin
      ring.first = {8'(alloc_fifo_table(1)), 24'd0};
      ring.stop = {8'(alloc_fifo_table(1)), 24'd8192};
    end
    u_cpu.reg_write(ScrubPositionReg, ring.first);
    u_cpu.reg_write(RegScrubInterval, ScrubIdle);
    write_release_list(kept, kept_addr);
    u_cpu.submit(command_release(0, 0, kept_addr, kept.size()), 0, seq);
    u_cpu.records[seq].releases = kept;
    u_cpu.expect_completion(seq, CplDone, "release of page 0's last block");
    check(ledger.live_count() == 0, $sformatf("%0d blocks live after the last release",
                                              ledger.live_count()));
    scrub_wait_past(ring.stop, value, "ring walk", pass_done, position);
    check(u_dut.u_spare_alloc.page_waiting_q[0] == '0 && u_dut.u_spare_alloc.purge_q == '0,
          "page 0 still has entries waiting after the ring walk");
    scrub_end_pass(value, pass_done, "ring walk");
    u_cpu.reg_write(RegScrubInterval, 32'd0);
    repeat (20) @(posedge clk);

    // Each word gives one scrub event, and a pop of a word that still held its error one more
    u_cpu.reg_read(EccCorrectedReg, corrected);
    progress($sformatf("%0d corrected events for %0d planted ring words", corrected,
                       BurstRingWords));
    check(int'(corrected) >= BurstRingWords && int'(corrected) <= 2 * BurstRingWords, $sformatf(
          "ECC_CORRECTED %0d after the ring walk, expected %0d to %0d", corrected,
          BurstRingWords, 2 * BurstRingWords));
    bad_rows = 0;
    foreach (clean_rows[n]) begin
      logic [1023:0] row;
      bit found;
      alloc_stats_access(alloc_fifo_table(1), (read_ptr + n) % 8192, 0, row, found);
      if (row != clean_rows[n]) begin
        bad_rows++;
        if (bad_rows <= 5) report_error($sformatf(
              "level 1 ring position %0d not written back clean", (read_ptr + n) % 8192));
      end
    end
    check(bad_rows == 0, $sformatf("%0d of %0d ring words still hold their error", bad_rows,
                                   BurstRingWords));
    clear_ecc_counters();
    visits = '{ring};
    scrub_allocator_pass(visits, "second ring pass");
    expect_register(EccCorrectedReg, '1, 0, "ECC_CORRECTED in the second ring pass");
  end
  update_lookups(2000, 0, 90);
endtask

initial begin
  #1;
  if (test_name == "scrub_alloc_burst") begin
    test_known = 1;
    test_scrub_alloc_burst();
    finish_test();
  end
end
