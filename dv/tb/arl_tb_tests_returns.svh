// Top-level test of the update rate while spare pages go back to the pool

localparam int ReturnPagesDefault = 16;
localparam int ReturnPageLeaves = PageBlocks / 4;
localparam int ReturnPeriod = 533;

// Allocator ports over the measured window
longint unsigned returns_from = 0;
longint unsigned returns_to = 0;
int unsigned returns_stale = 0;
int unsigned returns_stale_passes = 0;
int unsigned returns_cancels = 0;
int unsigned returns_lost_slots = 0;
int returns_pages[$];
longint unsigned returns_page_cycle[int];
int returns_taken_pages[$];
int returns_taken_levels[$];

// Answers and passes answered stale, by the sequence number that the requests carry
int unsigned returns_answers_by_seq[longint unsigned];
int unsigned returns_stale_by_seq[longint unsigned];
longint unsigned returns_request_seq_d1 = 0;
longint unsigned returns_request_seq_d2 = 0;
bit returns_pass_stale = 0;

always @(posedge clk) begin
  if (rst_n && cycle >= returns_from && cycle < returns_to) begin
    if (u_dut.u_spare_alloc.alloc_mem_owner_write.valid) begin
      if (u_dut.u_spare_alloc.alloc_mem_owner_write.owner.valid &&
          u_dut.u_spare_alloc.alloc_mem_owner_write.owner.level != 0) begin
        returns_taken_pages.push_back(int'(u_dut.u_spare_alloc.alloc_mem_owner_write.page));
        returns_taken_levels.push_back(int'(u_dut.u_spare_alloc.alloc_mem_owner_write.owner.level));
        $display("[%0d] page %0d taken by level %0d", cycle,
                 u_dut.u_spare_alloc.alloc_mem_owner_write.page,
                 u_dut.u_spare_alloc.alloc_mem_owner_write.owner.level);
      end else begin
        returns_pages.push_back(int'(u_dut.u_spare_alloc.alloc_mem_owner_write.page));
        returns_page_cycle[int'(u_dut.u_spare_alloc.alloc_mem_owner_write.page)] = cycle;
        $display("[%0d] page %0d returned to the pool", cycle,
                 u_dut.u_spare_alloc.alloc_mem_owner_write.page);
      end
    end
    for (int port = 0; port < SpareLevels; port++) begin
      if (u_dut.u_spare_alloc.alloc_walk_response[port].valid) begin
        if (returns_answers_by_seq.exists(returns_request_seq_d2))
          returns_answers_by_seq[returns_request_seq_d2]++;
        else returns_answers_by_seq[returns_request_seq_d2] = 1;
      end
      if (u_dut.u_spare_alloc.alloc_walk_response[port].valid &&
          u_dut.u_spare_alloc.alloc_walk_response[port].answer == arl_walk_pkg::AllocStale) begin
        returns_stale++;
        $display("[%0d] stale answer on port %0d to command %0d", cycle, port,
                 returns_request_seq_d2);
        if (!returns_pass_stale) begin
          returns_stale_passes++;
          if (returns_stale_by_seq.exists(returns_request_seq_d2))
            returns_stale_by_seq[returns_request_seq_d2]++;
          else returns_stale_by_seq[returns_request_seq_d2] = 1;
        end
        returns_pass_stale = 1;
      end
    end
    if (u_dut.u_spare_alloc.walker_alloc_cancel) begin
      returns_cancels++;
      $display("[%0d] pass cancelled", cycle);
    end
    if (!req_ready) returns_lost_slots++;
  end

  // A response answers the request of two cycles before, and a pass ends with a settle or a cancel
  if (rst_n) begin
    if (u_dut.u_spare_alloc.walker_alloc_settle || u_dut.u_spare_alloc.walker_alloc_cancel)
      returns_pass_stale = 0;
    returns_request_seq_d2 = returns_request_seq_d1;
    for (int port = 0; port < SpareLevels; port++) begin
      if (u_dut.u_spare_alloc.walk_alloc_request[port].valid)
        returns_request_seq_d1 = longint'(u_dut.u_spare_alloc.walk_alloc_request[port].tag.seq);
    end
  end
end

// Leaves of page p fill it with two /7 routes each, one over pointer groups 0 and 1 and one
// over groups 2 and 3, so every route holds two level 1 blocks
function automatic int returns_leaf(int page, int leaf);
  return page * ReturnPageLeaves + leaf;
endfunction

function automatic int returns_slot(int index);
  return directed_slot(index, 1'(index % 2));
endfunction

function automatic route_t returns_route(int index, int half, logic [ActionWidth-1:0] action);
  return byte_route(1'(index % 2), half == 0 ? 60 : 188, 7, action);
endfunction

function automatic logic [ActionWidth-1:0] returns_action(int index, int half, int round);
  return ActionWidth'(1 + (2 * index + half + 7 * round) % 250);
endfunction

// Every block that one command reports lies in the expected page
task automatic returns_expect_page(int unsigned seq, int page, string what);
  /*verilator no_inline_task*/
  foreach (u_cpu.records[seq].reports[r]) begin
    int seen = int'(u_cpu.records[seq].reports[r].block) / PageBlocks;
    check(seen == page, $sformatf(
          "%s: command %0d reports %s in page %0d, expected page %0d",
          what,
          seq,
          show_block(
              u_cpu.records[seq].reports[r]
          ),
          seen,
          page
          ));
  end
endtask

// Pages 0 to P - 1 each keep one route of level 1 and have their other 126 blocks in the level 1
// recycle FIFO, with two entries of the keeper page P behind each page's run. Page P + 1 is level
// 1's current page. In the window the delete of page i's route returns page i, and its purge
// moves current entries to the tail while the add behind it runs, so that add can be granted
// blocks of any page still held by level 1. The add's route is deleted again before the next
// page's delete, which leaves every later page with its one route whatever the add was granted.
// The first two returned pages are taken by spare levels 2 and 3.
task automatic test_update_measure_returns();
  /*verilator no_inline_task*/
  int pages = ReturnPagesDefault;
  int keeper;
  int leaves;
  int chain_slot;
  list_entry_t list[$];
  logic [7:0] bytes[$];
  int unsigned seq;
  int unsigned first;
  int unsigned window_seq[$];
  string window_kind[$];
  int window_page[$];
  route_t chain_one = make_route(1'b1, 128'h4000 << 112, 2, 20'h000D0);
  route_t chain_two = make_route(1'b1, 128'h5000 << 112, 4, 20'h000D1);
  route_t chain_three = make_route(1'b1, 128'h5400 << 112, 6, 20'h000D2);
  bit free_blocks[int];
  int waiting_total;
  int updates;
  longint unsigned start;
  int expected_lost;
  int stale_commands;
  real rate;

  void'($value$plusargs("RETURN_PAGES=%d", pages));
  if (pages < 2 || pages > 32) begin
    report_error($sformatf("+RETURN_PAGES=%0d, 2 to 32 pages are supported", pages));
    finish_test();
  end
  keeper = pages;
  leaves = (pages + 1) * ReturnPageLeaves;
  chain_slot = directed_slot(leaves, 1'b1);
  updates = 3 * pages + 2;
  watchdog_cycles = 1_000_000 + longint'(pages) * 40_000;
  pool_bring_up(pages + 2);

  // Wide leaves for pages 0 to P, and an empty IPv6 leaf for a chain down to spare level 3
  wide_leaf_bytes(bytes);
  for (int index = 0; index < leaves; index++) begin
    directed_leaf(returns_slot(index), index, bytes, 1, index % 4 == 0 ? 20'(200 + index % 50) : 0,
                  list);
  end
  directed_leaf(chain_slot, leaves, '{}, 1, 20'h000CF, list);
  load_list(list, 64, "page return leaves");
  traffic_sets = {routes_cpu};
  start_traffic(0, 30);

  // Level 1 takes pages 0 to P + 1 in order
  for (int page = 0; page <= keeper; page++) begin
    first = u_cpu.cmd_prod;
    for (int leaf = 0; leaf < ReturnPageLeaves; leaf++) begin
      int index = returns_leaf(page, leaf);
      for (int half = 0; half < 2; half++) begin
        send_update(OpAdd, returns_slot(index), returns_route(
                    index, half, returns_action(index, half, 0)), 1, seq);
      end
    end
    wait_all_complete(400000);
    check_statuses(first, u_cpu.cmd_prod, CplDone, $sformatf("page %0d fill", page));
    for (int unsigned s = first; s < u_cpu.cmd_prod; s++) begin
      expect_blocks(s, 2, 0, $sformatf("page %0d fill", page));
      returns_expect_page(s, page, $sformatf("page %0d fill", page));
    end
  end
  update_done(OpAdd, chain_slot, chain_one, 1, 0, "chain level 1 node", seq);
  returns_expect_page(seq, keeper + 1, "chain level 1 node");
  check_spare_registers(0, "every pool page taken");

  // Each page keeps its first route. Its run of 126 entries is followed by two keeper entries.
  for (int page = 0; page < pages; page++) begin
    int keeper_index = returns_leaf(keeper, page / 2);
    first = u_cpu.cmd_prod;
    for (int leaf = 0; leaf < ReturnPageLeaves; leaf++) begin
      int index = returns_leaf(page, leaf);
      for (int half = 0; half < 2; half++) begin
        if (leaf != 0 || half != 0)
          send_update(OpDelete, returns_slot(index), returns_route(index, half, 0), 1, seq);
      end
    end
    send_update(OpDelete, returns_slot(keeper_index), returns_route(keeper_index, page % 2, 0), 1,
                seq);
    wait_all_complete(400000);
    check_statuses(first, u_cpu.cmd_prod, CplDone, $sformatf("page %0d emptied", page));
    for (int unsigned s = first; s < u_cpu.cmd_prod; s++) begin
      expect_blocks(s, 0, 2, $sformatf("page %0d emptied", page));
    end
  end
  check(ledger.count_level(1) == 2 * pages + 2 * (2 * ReturnPageLeaves - pages) + 1, $sformatf(
        "%0d level 1 blocks live after the setup", ledger.count_level(1)));
  check_spare_registers(0, "setup done");

  // Level 1 blocks waiting in the recycle FIFO, from the ledger
  foreach (ledger.gone[block]) begin
    if (int'(ledger.gone[block].level) == 1 && !ledger.live.exists(block)) free_blocks[block] = 1;
  end
  check(
      free_blocks.num() == pages * PageBlocks, $sformatf(
      "%0d level 1 blocks free after the setup, expected %0d", free_blocks.num(), pages * PageBlocks
      ));

  // One update every 533 cycles with a lookup offered in every cycle
  drain();
  clear_statistics();
  traffic_sets = {routes_cpu};
  start_traffic(1, 100);
  check(latency_exact, "latency is not checked exactly");
  repeat (300) @(posedge clk);
  start = cycle;
  measure_results = 0;
  measure_from = start + ExpectedLatency;
  measure_to = measure_from + ReturnPeriod * updates;
  returns_from = start;
  returns_to = start + ReturnPeriod * updates;
  returns_stale = 0;
  returns_stale_passes = 0;
  returns_cancels = 0;
  returns_lost_slots = 0;
  returns_pages.delete();
  returns_page_cycle.delete();
  returns_taken_pages.delete();
  returns_taken_levels.delete();
  returns_answers_by_seq.delete();
  returns_stale_by_seq.delete();
  $display("[%0d] window of %0d updates, one every %0d cycles", cycle, updates, ReturnPeriod);
  for (int page = 0; page < pages; page++) begin
    int index = returns_leaf(page, 0);
    int keeper_index = returns_leaf(keeper, page / 2);
    while (cycle < start + ReturnPeriod * window_seq.size()) @(posedge clk);
    send_update(OpDelete, returns_slot(index), returns_route(index, 0, 0), 1, seq);
    window_seq.push_back(seq);
    window_kind.push_back("return");
    window_page.push_back(page);
    if (page < 2) begin
      while (cycle < start + ReturnPeriod * window_seq.size()) @(posedge clk);
      send_update(OpAdd, chain_slot, page == 0 ? chain_two : chain_three, 1, seq);
      window_seq.push_back(seq);
      window_kind.push_back(page == 0 ? "level 2" : "level 3");
      window_page.push_back(page);
    end
    while (cycle < start + ReturnPeriod * window_seq.size()) @(posedge clk);
    send_update(OpAdd, returns_slot(keeper_index), returns_route(
                keeper_index, page % 2, returns_action(keeper_index, page % 2, 1)), 1, seq);
    window_seq.push_back(seq);
    window_kind.push_back("add");
    window_page.push_back(page);
    while (cycle < start + ReturnPeriod * window_seq.size()) @(posedge clk);
    send_update(OpDelete, returns_slot(keeper_index), returns_route(keeper_index, page % 2, 0), 1,
                seq);
    window_seq.push_back(seq);
    window_kind.push_back("delete");
    window_page.push_back(page);
  end
  while (cycle < measure_to + 10) @(posedge clk);
  wait_all_complete(100000);

  // Completions and block reports in command order, with the free level 1 blocks replayed from
  // them. A return leaves its page's free blocks behind as stale entries.
  waiting_total = 0;
  foreach (window_seq[n]) begin
    int unsigned s = window_seq[n];
    arl_tb_command_record record = u_cpu.records[s];
    string what = $sformatf("window update %0d (%s, page %0d)", n, window_kind[n], window_page[n]);
    u_cpu.expect_completion(s, CplDone, what);
    if (window_kind[n] != "return" && window_kind[n] != "delete") begin
      check(returns_answers_by_seq.exists(longint'(s)), $sformatf(
            "%s: no allocator answer carried command %0d", what, s));
    end
    $display("%s: command %0d written at %0d, completed at %0d, first block %0d, stale passes %0d",
             what, s, record.submit_cycle, record.complete_cycle,
             record.reports.size() > 0 ? int'(record.reports[0].block) : -1,
             returns_stale_by_seq.exists(longint'(s)) ? returns_stale_by_seq[longint'(s)] : 0);
    if (window_kind[n] == "return") begin
      int waiting = 2;
      expect_blocks(s, 0, 2, what);
      returns_expect_page(s, window_page[n], what);
      for (
          int block = window_page[n] * PageBlocks;
          block < (window_page[n] + 1) * PageBlocks;
          block++
      ) begin
        if (free_blocks.exists(block)) begin
          waiting++;
          free_blocks.delete(block);
        end
      end
      check(waiting == PageBlocks, $sformatf(
            "%s: the ledger has %0d blocks of the page waiting at its return, expected %0d",
            what,
            waiting,
            PageBlocks
            ));
      waiting_total += waiting;
    end else if (window_kind[n] == "add") begin
      // A page that holds the add's blocks goes back to the pool only after the delete that
      // frees them is written, and a later page only after its own delete
      longint unsigned freed_written = u_cpu.records[window_seq[n+1]].submit_cycle;
      expect_blocks(s, 2, 0, what);
      foreach (record.reports[r]) begin
        int block = int'(record.reports[r].block);
        int page = block / PageBlocks;
        bit held = page == keeper || (page > window_page[n] && page < keeper);
        if (returns_page_cycle.exists(page)) held |= returns_page_cycle[page] > freed_written;
        check(free_blocks.exists(block), $sformatf(
              "%s: granted %s, which was not waiting in the level 1 FIFO",
              what,
              show_block(
                  record.reports[r]
              )
              ));
        check(held, $sformatf(
              "%s: granted %s in page %0d, which level 1 no longer holds",
              what,
              show_block(
                  record.reports[r]
              ),
              page
              ));
        free_blocks.delete(block);
      end
    end else if (window_kind[n] == "delete") begin
      arl_tb_command_record added = u_cpu.records[window_seq[n-1]];
      expect_blocks(s, 0, 2, what);
      foreach (record.reports[r]) begin
        bit match = 0;
        foreach (added.reports[g]) match |= added.reports[g].block == record.reports[r].block;
        check(match, $sformatf(
              "%s: freed %s, which the add did not get", what, show_block(record.reports[r])));
        free_blocks[int'(record.reports[r].block)] = 1;
      end
    end else begin
      expect_blocks(s, 1, 0, {"chain add at ", window_kind[n]});
      returns_expect_page(s, window_kind[n] == "level 2" ? 0 : 1, {"chain add at ", window_kind[n]
                          });
    end
  end

  // Pool returns, pages taken and the bound of one stale answer per command
  check(returns_pages.size() == pages, $sformatf(
        "%0d pool returns in the window, expected %0d", returns_pages.size(), pages));
  foreach (returns_pages[n]) begin
    if (n < pages)
      check(returns_pages[n] == n, $sformatf(
            "pool return %0d was page %0d, expected page %0d", n, returns_pages[n], n));
  end
  check(
      returns_taken_pages.size() == 2 && returns_taken_pages[0] == 0 &&
        returns_taken_levels[0] == 2 && returns_taken_pages[1] == 1 &&
        returns_taken_levels[1] == 3,
      $sformatf(
      "%0d pages taken in the window, expected page 0 by level 2 and page 1 by level 3",
      returns_taken_pages.size()
      ));
  stale_commands = 0;
  foreach (returns_stale_by_seq[s]) begin
    stale_commands++;
    check(
        returns_stale_by_seq[s] <= 1, $sformatf(
        "command %0d answered stale in %0d passes, the rules allow one", s, returns_stale_by_seq[s]
        ));
  end
  check(waiting_total > 0, "the window's pool returns left no entry waiting in the FIFO");
  check_spare_registers(pages - 2, "after the window");

  // Rate at the result port, and the retried passes seen at the allocator and at req_ready
  rate = real'(measure_results) / real'(ReturnPeriod * updates);
  expected_lost = 4 * updates + 2 * int'(returns_cancels);
  $display(
      "MEASURE returns_results_per_cycle=%0.5f returns_mlookups_per_s=%0.1f target_per_cycle=%0.5f updates=%0d window_cycles=%0d",
      rate, rate * 533.0, 528.0 / 533.0, updates, ReturnPeriod * updates);
  $display(
      "MEASURE returns_pool_returns=%0d returns_entries_left_stale=%0d returns_stale_answers=%0d returns_stale_passes=%0d returns_stale_commands=%0d returns_retried_passes=%0d returns_lost_slots=%0d latency_min=%0d latency_max=%0d",
      returns_pages.size(), waiting_total, returns_stale, returns_stale_passes, stale_commands,
      returns_cancels, returns_lost_slots, latency_min, latency_max);
  check(rate >= 528.0 / 533.0, $sformatf(
        "%0.5f results per cycle (%0.1f M/s at 533 MHz) with pages returning, below 528 M/s",
        rate,
        rate * 533.0
        ));
  check(returns_lost_slots == expected_lost, $sformatf(
        "%0d slots taken from lookups, expected %0d for %0d updates and %0d retried passes",
        returns_lost_slots,
        expected_lost,
        updates,
        returns_cancels
        ));
  check(latency_min == ExpectedLatency && latency_max == ExpectedLatency, $sformatf(
        "latency from %0d to %0d with pages returning", latency_min, latency_max));
  drain();
  update_lookups(2000, 0, 90);
endtask

initial begin
  #1;
  if (test_name == "update_measure_returns") begin
    test_known  = 1;
    load_direct = 1;
    test_update_measure_returns();
    finish_test();
  end
end
