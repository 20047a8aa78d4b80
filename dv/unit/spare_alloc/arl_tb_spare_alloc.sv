// Spare allocator unit test
bind arl_spare_alloc arl_spare_alloc_checker u_checker (.*);

module arl_tb_spare_alloc;

  import arl_pkg::*;
  import arl_walk_pkg::*;

  localparam int Blocks = 8192;
  localparam int PageBlocks = 128;
  localparam int Pages = 64;
  localparam int Levels = 3;
  localparam int ListEntries = 6;
  // Pool returns after which a page with an entry still waiting stays parked in the pool
  localparam int ReturnsLimit = 255;

  // Cycles the allocator may take to finish its list work after a settle, cancel, grace end or
  // release. The model applies those at once, so requests wait this long after them.
  localparam int QuietCycles = 24;

  typedef enum int {
    Unused,
    Queued,
    Tentative,
    Owned,
    Grace
  } block_state_e;

  typedef struct {
    int block;
    int generation;
  } entry_t;

  typedef struct {
    int block;
    int level;
    owner_tag_t tag;
  } listed_t;

  typedef struct {
    int cycle;
    int port;
    alloc_answer_e answer;
    int block;
  } expected_response_t;

  typedef struct {
    int cycle;
    bit accepted;
  } expected_result_t;

  logic clk;
  logic rst_n;
  alloc_request_t [SpareLevels-1:0] walk_alloc_request;
  alloc_response_t [SpareLevels-1:0] alloc_walk_response;
  alloc_free_t [SpareLevels-1:0] walk_alloc_free;
  logic walker_alloc_settle;
  logic walker_alloc_cancel;
  logic walker_alloc_grace_end;
  logic alloc_walker_retry_ready;
  alloc_release_t cp_alloc_release;
  alloc_release_result_t alloc_cp_release_result;
  alloc_report_t alloc_cp_report;
  owner_write_t alloc_mem_owner_write;
  alloc_stats_t alloc_regs_stats;
  logic init_done;
  ecc_event_t ecc_event;
  scrub_target_t tap_alloc_target;
  access_slot_t hold_alloc_access;
  logic alloc_hold_taken;
  ecc_event_t scrub_event;
  logic [SparePageWidth:0] regs_pool_size;

  // Pages 0 to pool_size - 1 are the allocator's, the others software's
  int pool_size;

  arl_spare_alloc u_alloc (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .walk_alloc_request      (walk_alloc_request),
      .alloc_walk_response     (alloc_walk_response),
      .walk_alloc_free         (walk_alloc_free),
      .walker_alloc_settle     (walker_alloc_settle),
      .walker_alloc_cancel     (walker_alloc_cancel),
      .walker_alloc_grace_end  (walker_alloc_grace_end),
      .alloc_walker_retry_ready(alloc_walker_retry_ready),
      .regs_pool_size          (regs_pool_size),
      .cp_alloc_release        (cp_alloc_release),
      .alloc_cp_release_result (alloc_cp_release_result),
      .alloc_cp_report         (alloc_cp_report),
      .alloc_mem_owner_write   (alloc_mem_owner_write),
      .alloc_regs_stats        (alloc_regs_stats),
      .hold_alloc_access       (hold_alloc_access),
      .alloc_hold_taken        (alloc_hold_taken),
      .init_done               (init_done),
      .ecc_event               (ecc_event),
      .scrub_event             (scrub_event)
  );

  // Reference model of the allocation rules
  block_state_e state[Blocks];
  owner_tag_t owner_tag[Blocks];
  int block_level[Blocks];
  int page_owner[Pages];
  int page_live[Pages];
  int page_generation[Pages];
  int page_last_owner[Pages];
  int page_entries[Pages];
  int page_parked_returns[Pages];
  bit page_return_due[Pages];
  int current_page[Levels];
  int current_next[Levels];
  entry_t fifo[Levels][$];
  entry_t landings[$];
  listed_t pass_grants[$];
  listed_t pass_frees[$];
  int grace_blocks[$];
  int grace_group_sizes[$];
  int level_live[Levels];
  int level_high_water[Levels];
  int total_live;
  int total_high_water;

  // Expected outputs
  expected_response_t expected_responses[$];
  expected_result_t expected_results[$];
  alloc_report_t expected_reports[$];
  int expected_owner_writes[$];

  // Blocks handed out by the allocator and not yet back in a FIFO, seen at the ports only
  bit held[Blocks];

  // Blocks whose FIFO entry read back uncorrectable, lost until their page goes back to the pool
  bit lost[Blocks];
  int lost_count;

  int cycle;
  int last_busy_cycle;
  int errors;
  string first_error;
  int unsigned command_seq;
  int answers[4];
  int accepted_releases;
  int refused_releases;
  int page_returns;
  int page_takes;
  int cross_level_takes;
  int settles;
  int cancels;
  int overlaps;
  int reports_seen;
  int parked_stale;
  int purge_moves;
  int purge_drops;
  int worst_stale;

  function automatic void fail(string why);
    if (errors == 0) first_error = why;
    if (errors < 10) $display("error at cycle %0d: %s", cycle, why);
    errors++;
  endfunction

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Model helpers
  function automatic int page_of(int block);
    return block / PageBlocks;
  endfunction

  function automatic int owner_code(int page, int level);
    return page * 4 + level;
  endfunction

  function automatic int grace_count();
    return grace_blocks.size();
  endfunction

  function automatic void model_reset();
    for (int block = 0; block < Blocks; block++) begin
      state[block] = Unused;
      owner_tag[block] = '0;
      block_level[block] = 0;
      held[block] = 1'b0;
      lost[block] = 1'b0;
    end
    lost_count = 0;
    for (int page = 0; page < Pages; page++) begin
      page_owner[page] = 0;
      page_live[page] = 0;
      page_generation[page] = 0;
      page_last_owner[page] = 0;
      page_entries[page] = 0;
      page_parked_returns[page] = 0;
      page_return_due[page] = 1'b0;
    end
    for (int level = 0; level < Levels; level++) begin
      current_page[level] = -1;
      current_next[level] = 0;
      fifo[level].delete();
      level_live[level] = 0;
      level_high_water[level] = 0;
    end
    landings.delete();
    pass_grants.delete();
    pass_frees.delete();
    grace_blocks.delete();
    grace_group_sizes.delete();
    total_live = 0;
    total_high_water = 0;
  endfunction

  function automatic void return_page(int page);
    for (int block = page * PageBlocks; block < (page + 1) * PageBlocks; block++) begin
      if (lost[block]) begin
        lost[block] = 1'b0;
        lost_count--;
      end
    end
    page_owner[page] = 0;
    page_generation[page]++;
    page_return_due[page] = 1'b1;
    if (page_entries[page] != 0) page_parked_returns[page]++;
    expected_owner_writes.push_back(owner_code(page, 0));
    page_returns++;
  endfunction

  // A block stops being live and is on its way into the recycle FIFO of its level. The FIFO takes
  // it when the allocator pushes it (see the FIFO monitor), because a purge may move entries to
  // the tail in between.
  function automatic void land(int block);
    int level = block_level[block];
    int page = page_of(block);
    if (page_owner[page] != level + 1) begin
      fail($sformatf(
           "model: block %0d lands in level %0d, page owned by %0d",
           block,
           level + 1,
           page_owner[page]
           ));
    end
    state[block] = Queued;
    held[block]  = 1'b0;
    page_live[page]--;
    level_live[level]--;
    total_live--;
    landings.push_back('{block: block, generation: page_generation[page]});
    page_entries[page]++;
    if (page_live[page] == 0 && current_page[level] != page) return_page(page);
  endfunction

  // The returns of a page count only while some FIFO holds an entry of it
  function automatic entry_t pop_entry(int level);
    entry_t head = fifo[level].pop_front();
    int page = page_of(head.block);
    page_entries[page]--;
    if (page_entries[page] == 0) page_parked_returns[page] = 0;
    return head;
  endfunction

  function automatic bit entry_current(entry_t entry);
    return entry.generation == page_generation[page_of(entry.block)];
  endfunction

  function automatic bit page_parked(int page);
    return page_owner[page] == 0 && page_parked_returns[page] >= ReturnsLimit;
  endfunction

  function automatic bit return_due();
    foreach (page_return_due[page]) if (page_return_due[page]) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit stale_held();
    for (int level = 0; level < Levels; level++) begin
      foreach (fifo[level][index]) if (!entry_current(fifo[level][index])) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void count_grant(int block, int level, owner_tag_t tag);
    state[block] = Tentative;
    block_level[block] = level;
    page_live[page_of(block)]++;
    level_live[level]++;
    total_live++;
    if (level_live[level] > level_high_water[level]) level_high_water[level] = level_live[level];
    if (total_live > total_high_water) total_high_water = total_live;
    pass_grants.push_back('{block: block, level: level, tag: tag});
  endfunction

  // Order: current FIFO head, next unused block of the current page, lowest free pool page. A
  // stale head is answered stale, and the FIFO monitor sees the drain or purge drop it.
  function automatic void model_request(int level, owner_tag_t tag, output alloc_answer_e answer,
                                        output int block);
    int pool = -1;
    block = 0;
    if (fifo[level].size() != 0) begin
      entry_t head = fifo[level][0];
      if (entry_current(head)) begin
        void'(pop_entry(level));
        answer = AllocGranted;
        block  = head.block;
        count_grant(block, level, tag);
      end else begin
        answer = AllocStale;
      end
      return;
    end
    if (current_page[level] >= 0 && current_next[level] < PageBlocks) begin
      answer = AllocGranted;
      block  = current_page[level] * PageBlocks + current_next[level];
      current_next[level]++;
      count_grant(block, level, tag);
      return;
    end
    for (int page = pool_size - 1; page >= 0; page--) begin
      if (page_owner[page] == 0 && !page_parked(page)) pool = page;
    end
    if (pool >= 0) begin
      int old_page = current_page[level];
      answer = AllocGranted;
      block  = pool * PageBlocks;
      if (page_last_owner[pool] != 0 && page_last_owner[pool] != level + 1) cross_level_takes++;
      page_owner[pool] = level + 1;
      page_last_owner[pool] = level + 1;
      expected_owner_writes.push_back(owner_code(pool, level + 1));
      page_takes++;
      current_page[level] = pool;
      current_next[level] = 1;
      count_grant(block, level, tag);
      if (old_page >= 0 && page_live[old_page] == 0) return_page(old_page);
      return;
    end
    // Only parked pages left. Their entries are stale and a purge removes them, so the retry
    // takes the page.
    for (int page = pool_size - 1; page >= 0; page--) begin
      if (page_parked(page)) pool = page;
    end
    if (pool >= 0) begin
      answer = AllocStale;
      parked_stale++;
      if (page_entries[pool] == 0) fail($sformatf("model: page %0d parked with no entry waiting", pool));
      return;
    end
    answer = (grace_count() != 0) ? AllocWait : AllocEmpty;
  endfunction

  function automatic void model_settle();
    int group = 0;
    foreach (pass_grants[index]) begin
      int block = pass_grants[index].block;
      state[block] = Owned;
      owner_tag[block] = pass_grants[index].tag;
      expected_reports.push_back('{valid: 1'b1, kind: ReportGrant,
                                 block: SpareBlockWidth'(block), tag: owner_tag[block]});
    end
    foreach (pass_frees[index]) begin
      int block = pass_frees[index].block;
      owner_tag_t tag = pass_frees[index].tag;
      if (state[block] == Owned && owner_tag[block].level == tag.level
          && owner_tag[block].parent == tag.parent && owner_tag[block].position == tag.position)
      begin
        state[block] = Grace;
        grace_blocks.push_back(block);
        group++;
        expected_reports.push_back('{valid: 1'b1, kind: ReportFree,
                                   block: SpareBlockWidth'(block), tag: owner_tag[block]});
      end
    end
    grace_group_sizes.push_back(group);
    pass_grants.delete();
    pass_frees.delete();
  endfunction

  function automatic void model_cancel();
    foreach (pass_grants[index]) land(pass_grants[index].block);
    pass_grants.delete();
    pass_frees.delete();
  endfunction

  function automatic void model_grace_end();
    int group;
    if (grace_group_sizes.size() == 0) begin
      fail("test: grace end without a settled pass");
      return;
    end
    group = grace_group_sizes.pop_front();
    repeat (group) land(grace_blocks.pop_front());
  endfunction

  function automatic bit model_release(int block, owner_tag_t tag);
    if (state[block] == Owned && owner_tag[block] == tag) begin
      land(block);
      return 1'b1;
    end
    expected_reports.push_back('{valid: 1'b1, kind: ReportRefused,
                               block: SpareBlockWidth'(block), tag: tag});
    return 1'b0;
  endfunction

  // FIFO monitor. The allocator's pushes, moves and stale drops are applied to the model FIFOs at
  // the clock edge, in the allocator's order. A pushed block must be the next one that the model
  // freed, a moved entry must be current and a dropped one stale. The model returns a page a few
  // cycles before the allocator does, so an entry of a page whose return is still due counts as
  // current until the allocator's owner write of that return.
  always @(posedge clk) begin
    entry_t head;
    entry_t item;
    int page;
    if (rst_n === 1'b1) begin
      for (int level = 0; level < Levels; level++) begin
        if (u_alloc.fifo_recirculate[level] === 1'b1) begin
          if (fifo[level].size() == 0) begin
            fail($sformatf("monitor: level %0d FIFO moved an entry that the model lacks", level + 1));
          end else begin
            head = fifo[level].pop_front();
            page = page_of(head.block);
            if (int'(u_alloc.fifo_head[level].block) != head.block) begin
              fail($sformatf("monitor: level %0d FIFO moved block %0d, model head %0d", level + 1,
                             u_alloc.fifo_head[level].block, head.block));
            end
            if (!entry_current(head) && !(page_return_due[page]
                                          && head.generation == page_generation[page] - 1)) begin
              fail($sformatf("monitor: level %0d FIFO moved stale block %0d", level + 1,
                             head.block));
            end
            fifo[level].push_back(head);
            purge_moves++;
          end
        end else if (u_alloc.fifo_pop[level] === 1'b1 && u_alloc.fifo_head_valid[level] === 1'b1
                     && u_alloc.fifo_head_stale[level] === 1'b1) begin
          if (fifo[level].size() == 0) begin
            fail($sformatf("monitor: level %0d FIFO dropped an entry that the model lacks",
                           level + 1));
          end else begin
            head = pop_entry(level);
            if (entry_current(head)) begin
              fail($sformatf("monitor: level %0d FIFO dropped current block %0d", level + 1,
                             head.block));
            end
            purge_drops++;
          end
        end
      end
      if (u_alloc.blocks_fifo_push.valid === 1'b1) begin
        if (landings.size() == 0) begin
          fail($sformatf("monitor: block %0d pushed, none due", u_alloc.blocks_fifo_push.block));
        end else begin
          item = landings.pop_front();
          if (int'(u_alloc.blocks_fifo_push.block) != item.block) begin
            fail($sformatf("monitor: block %0d pushed, block %0d due",
                           u_alloc.blocks_fifo_push.block, item.block));
          end
          fifo[block_level[item.block]].push_back(item);
        end
      end
      if (alloc_mem_owner_write.valid === 1'b1 && alloc_mem_owner_write.owner.valid === 1'b0) begin
        page_return_due[alloc_mem_owner_write.page] = 1'b0;
      end
    end
  end

  // Output checks, once per cycle
  task automatic check_outputs();
    /*verilator no_inline_task*/
    bit [SpareLevels-1:0] expected_port;
    expected_response_t expected[SpareLevels];
    expected_port = '0;
    while (expected_responses.size() != 0 && expected_responses[0].cycle == cycle) begin
      expected_response_t item = expected_responses.pop_front();
      expected_port[item.port] = 1'b1;
      expected[item.port] = item;
    end
    for (int port = 0; port < SpareLevels; port++) begin
      alloc_response_t response = alloc_walk_response[port];
      if (response.valid !== expected_port[port]) begin
        fail($sformatf(
             "port %0d response valid %b, expected %b", port, response.valid, expected_port[port]));
      end else if (expected_port[port]) begin
        if (response.answer !== expected[port].answer) begin
          fail($sformatf(
               "port %0d answer %s, expected %s",
               port,
               response.answer.name(),
               expected[port].answer.name()
               ));
        end else if (response.answer == AllocGranted
                     && int'(response.block) != expected[port].block) begin
          fail(
              $sformatf(
              "port %0d granted block %0d, expected %0d", port, response.block, expected[port].block
              ));
        end
      end
      if (response.valid === 1'b1 && response.answer == AllocGranted) begin
        if (page_of(int'(response.block)) >= pool_size) begin
          fail($sformatf("block %0d granted in software page %0d", response.block, page_of(
               int'(response.block))));
        end
        if (held[response.block]) begin
          fail($sformatf("block %0d handed out twice", response.block));
        end
        held[response.block] = 1'b1;
        answers[AllocGranted]++;
      end else if (response.valid === 1'b1) begin
        answers[response.answer]++;
      end
    end

    if (expected_results.size() != 0 && expected_results[0].cycle == cycle) begin
      expected_result_t item = expected_results.pop_front();
      if (alloc_cp_release_result.valid !== 1'b1
          || alloc_cp_release_result.accepted !== item.accepted) begin
        fail($sformatf(
             "release result %b/%b, expected accepted %b",
             alloc_cp_release_result.valid,
             alloc_cp_release_result.accepted,
             item.accepted
             ));
      end
    end else if (alloc_cp_release_result.valid !== 1'b0) begin
      fail("release result without a release");
    end

    if (alloc_cp_report.valid === 1'b1) begin
      reports_seen++;
      if (expected_reports.size() == 0) begin
        fail($sformatf(
             "unexpected report kind %0d block %0d", alloc_cp_report.kind, alloc_cp_report.block));
      end else begin
        alloc_report_t want = expected_reports.pop_front();
        if (alloc_cp_report !== want) begin
          fail($sformatf(
               "report kind %0d block %0d seq %0d, expected kind %0d block %0d seq %0d",
               alloc_cp_report.kind,
               alloc_cp_report.block,
               alloc_cp_report.tag.seq,
               want.kind,
               want.block,
               want.tag.seq
               ));
        end
      end
    end

    if (alloc_mem_owner_write.valid === 1'b1) begin
      if (int'(alloc_mem_owner_write.page) >= pool_size) begin
        fail($sformatf("owner write to software page %0d", alloc_mem_owner_write.page));
      end
    end
    if (alloc_mem_owner_write.valid === 1'b1) begin
      int code = owner_code(
          int'(alloc_mem_owner_write.page),
          alloc_mem_owner_write.owner.valid ? int'(alloc_mem_owner_write.owner.level) : 0
      );
      int found[$] = expected_owner_writes.find_first_index(item) with (item == code);
      if (found.size() == 0) begin
        fail($sformatf(
             "unexpected owner write page %0d owner %0d", alloc_mem_owner_write.page, code % 4));
      end else begin
        expected_owner_writes.delete(found[0]);
      end
    end
  endtask

  // Quiet-point checks: occupancy, pending outputs and the retry handshake
  task automatic check_quiet(string where);
    /*verilator no_inline_task*/
    for (int waited = 0; u_alloc.purge_q != '0 || u_alloc.draining_q != '0 || landings.size() != 0
         || return_due(); waited++) begin
      if (waited == 100_000) begin
        fail($sformatf("%s: purges %b still running", where, u_alloc.purge_q));
        break;
      end
      tick();
    end
    $display("cycle %0d: %s, %0d blocks live, %0d errors", cycle, where, total_live, errors);
    if (landings.size() != 0) begin
      fail($sformatf("%s: %0d freed blocks not pushed", where, landings.size()));
    end
    if (stale_held()) fail($sformatf("%s: stale entries left after the purges", where));
    for (int level = 0; level < Levels; level++) begin
      if (int'(alloc_regs_stats.level_blocks[level]) != level_live[level]) begin
        fail($sformatf(
             "%s: level %0d occupancy %0d, expected %0d",
             where,
             level + 1,
             alloc_regs_stats.level_blocks[level],
             level_live[level]
             ));
      end
      if (int'(alloc_regs_stats.level_high_water[level]) != level_high_water[level]) begin
        fail($sformatf(
             "%s: level %0d high-water %0d, expected %0d",
             where,
             level + 1,
             alloc_regs_stats.level_high_water[level],
             level_high_water[level]
             ));
      end
    end
    if (int'(alloc_regs_stats.total_blocks) != total_live) begin
      fail($sformatf(
           "%s: total occupancy %0d, expected %0d", where, alloc_regs_stats.total_blocks, total_live
           ));
    end
    if (int'(alloc_regs_stats.total_high_water) != total_high_water) begin
      fail($sformatf(
           "%s: total high-water %0d, expected %0d",
           where,
           alloc_regs_stats.total_high_water,
           total_high_water
           ));
    end
    begin
      int pool = 0;
      for (int page = 0; page < pool_size; page++) if (page_owner[page] == 0) pool++;
      if (int'(alloc_regs_stats.free_pages) != pool) begin
        fail($sformatf("%s: free pages %0d, expected %0d", where, alloc_regs_stats.free_pages, pool
             ));
      end
    end
    if (expected_reports.size() != 0) begin
      fail($sformatf("%s: %0d block reports missing", where, expected_reports.size()));
      expected_reports.delete();
    end
    if (expected_owner_writes.size() != 0) begin
      fail($sformatf(
           "%s: %0d owner writes missing (first page %0d)",
           where,
           expected_owner_writes.size(),
           expected_owner_writes[0] / 4
           ));
      expected_owner_writes.delete();
    end
    // A page waits in a FIFO while an entry of it, current or stale, is still in that FIFO
    for (int page = 0; page < Pages; page++) begin
      for (int level = 0; level < Levels; level++) begin
        bit waiting = 1'b0;
        foreach (fifo[level][index]) if (page_of(fifo[level][index].block) == page) waiting = 1'b1;
        if (u_alloc.page_waiting_q[page][level] !== waiting) begin
          fail($sformatf("%s: page %0d waiting flag %b in FIFO %0d, expected %b", where, page,
                         u_alloc.page_waiting_q[page][level], level + 1, waiting));
        end
      end
    end
    if (scrub_events.size() != 0) begin
      fail($sformatf("%s: %0d scrub events on clean RAMs", where, scrub_events.size()));
      scrub_events.delete();
    end
    if (alloc_walker_retry_ready !== (grace_count() == 0)) begin
      fail($sformatf(
           "%s: retry ready %b with %0d blocks in grace",
           where,
           alloc_walker_retry_ready,
           grace_count()
           ));
    end
  endtask

  // One clock: check this cycle's outputs, then drive idle inputs
  task automatic tick();
    /*verilator no_inline_task*/
    @(negedge clk);
    cycle++;
    check_outputs();
    walk_alloc_request = '0;
    walk_alloc_free = '0;
    walker_alloc_settle = 1'b0;
    walker_alloc_cancel = 1'b0;
    walker_alloc_grace_end = 1'b0;
    cp_alloc_release = '0;
    tap_alloc_target = '{table_id: table_id_t'(ScrubTableNone), addr: '0};
    if (background_scrub && $urandom_range(1) == 0) tap_alloc_target = background_target();
  endtask

  task automatic idle(int cycles);
    /*verilator no_inline_task*/
    repeat (cycles) tick();
  endtask

  // Wait until the list work of the last event is over
  task automatic quiet();
    /*verilator no_inline_task*/
    while (cycle - last_busy_cycle < QuietCycles) tick();
  endtask

  // Stimulus
  function automatic owner_tag_t random_tag(int level);
    owner_tag_t tag;
    tag.level = SpareLevelWidth'(level + 1);
    tag.parent = NodeAddrWidth'($urandom());
    tag.position = LeafPointerWidth'($urandom());
    tag.seq = command_seq;
    return tag;
  endfunction

  // Request from the walk stage of a level; returns the answer
  task automatic request(int level, output alloc_answer_e answer);
    /*verilator no_inline_task*/
    request_tagged(level, random_tag(level), answer);
  endtask

  task automatic request_tagged(int level, owner_tag_t tag, output alloc_answer_e answer);
    /*verilator no_inline_task*/
    int block;
    tick();
    walk_alloc_request[level] = '{valid: 1'b1, tag: tag};
    // The decision sees this cycle's pushes, moves and drops, which the monitor applies at the edge
    @(posedge clk);
    #1;
    model_request(level, tag, answer, block);
    expected_responses.push_back('{cycle: cycle + 2, port: level, answer: answer, block: block
                                 });
  endtask

  task automatic settle();
    /*verilator no_inline_task*/
    tick();
    walker_alloc_settle = 1'b1;
    model_settle();
    last_busy_cycle = cycle;
    settles++;
  endtask

  task automatic cancel();
    /*verilator no_inline_task*/
    tick();
    walker_alloc_cancel = 1'b1;
    model_cancel();
    last_busy_cycle = cycle;
    cancels++;
  endtask

  task automatic grace_end();
    /*verilator no_inline_task*/
    tick();
    walker_alloc_grace_end = 1'b1;
    model_grace_end();
    last_busy_cycle = cycle;
  endtask

  task automatic release_block(int block, owner_tag_t tag);
    /*verilator no_inline_task*/
    bit accepted;
    tick();
    cp_alloc_release = '{valid: 1'b1, block: SpareBlockWidth'(block), tag: tag};
    accepted = model_release(block, tag);
    expected_results.push_back('{cycle: cycle + 2, accepted: accepted});
    if (accepted) accepted_releases++;
    else refused_releases++;
    last_busy_cycle = cycle;
  endtask

  // Wait for the retry handshake after a wait or stale answer
  task automatic wait_retry_ready();
    /*verilator no_inline_task*/
    int waited = 0;
    while (grace_group_sizes.size() != 0) begin
      quiet();
      grace_end();
    end
    quiet();
    while (alloc_walker_retry_ready !== 1'b1) begin
      tick();
      if (++waited > 100_000) begin
        fail("retry ready never rose");
        break;
      end
    end
  endtask

  // Owned blocks of the model, for frees and releases
  function automatic int pick_owned();
    for (int attempt = 0; attempt < 64; attempt++) begin
      int block = $urandom_range(Blocks - 1);
      if (state[block] == Owned) return block;
    end
    for (int block = 0; block < Blocks; block++) begin
      if (state[block] == Owned) return block;
    end
    return -1;
  endfunction

  // A pass: requests or frees from the walk stages, then settle or cancel. A pass that sees any
  // answer other than granted is cancelled, as the walker head does.
  task automatic pass(int requests, int frees, bit want_settle, output bit failed);
    /*verilator no_inline_task*/
    alloc_answer_e answer;
    int pending_frees;
    failed = 1'b0;
    command_seq++;
    quiet();
    for (int index = 0; index < requests && !failed; index++) begin
      request($urandom_range(Levels - 1), answer);
      if (answer != AllocGranted) failed = 1'b1;
      idle($urandom_range(3));
    end
    // The answers are out before the verdict, as with the walker's VerdictDelay
    idle(2);
    pending_frees = frees;
    for (int attempt = 0; attempt < 4 * ListEntries && pending_frees > 0; attempt++) begin
      tick();
      for (int port = 0; port < SpareLevels && pending_frees > 0; port++) begin
        if ($urandom_range(2) != 0) begin
          int block = pick_owned();
          owner_tag_t tag;
          if (block < 0) begin
            pending_frees = 0;
            break;
          end
          // Distinct blocks per pass; an occasional free names a wrong pointer
          if (pass_frees.find_first_index(item) with (item.block == block).size() != 0) continue;
          tag = owner_tag[block];
          tag.seq = $urandom();
          if ($urandom_range(15) == 0) tag.parent = tag.parent ^ NodeAddrWidth'(1);
          walk_alloc_free[port] = '{valid: 1'b1, block: SpareBlockWidth'(block), tag: tag};
          pass_frees.push_back('{block: block, level: owner_tag[block].level - 1, tag: tag});
          pending_frees--;
        end
      end
    end
    // The verdict may follow the last free at once
    idle($urandom_range(8));
    if (want_settle && !failed) settle();
    else cancel();
  endtask

  // Directed: release with matching and stale tags, then re-grant of the released block
  task automatic directed_release();
    /*verilator no_inline_task*/
    alloc_answer_e answer;
    bit failed;
    int block;
    owner_tag_t tag;
    pass(1, 0, 1'b1, failed);
    quiet();
    grace_end();
    quiet();
    block = pick_owned();
    tag = owner_tag[block];
    tag.seq = tag.seq - 1;
    release_block(block, tag);
    tag.seq = tag.seq + 1;
    release_block(block, tag);
    release_block(block, tag);
    quiet();
    command_seq++;
    request(block_level[block], answer);
    idle(4);
    cancel();
    quiet();
  endtask

  // Directed: a block is freed and granted again to the same pointer by a later command, and a
  // release that still names the first grant is refused
  task automatic directed_regrant();
    /*verilator no_inline_task*/
    alloc_answer_e answer;
    owner_tag_t first_tag;
    owner_tag_t second_tag;
    int block;
    command_seq++;
    quiet();
    first_tag = random_tag(2);
    request_tagged(2, first_tag, answer);
    idle(4);
    settle();
    quiet();
    grace_end();
    quiet();
    block = pass_free_target(first_tag);
    command_seq++;
    tick();
    walk_alloc_free[1] = '{valid: 1'b1, block: SpareBlockWidth'(block), tag: first_tag};
    pass_frees.push_back('{block: block, level: 2, tag: first_tag});
    idle(8);
    settle();
    quiet();
    grace_end();
    quiet();
    command_seq++;
    second_tag = first_tag;
    second_tag.seq = command_seq;
    request_tagged(2, second_tag, answer);
    idle(4);
    settle();
    quiet();
    grace_end();
    quiet();
    if (state[block] != Owned || owner_tag[block] != second_tag) begin
      fail($sformatf("regrant: block %0d did not go back to the same pointer", block));
    end
    release_block(block, first_tag);
    release_block(block, second_tag);
    quiet();
  endtask

  // The block that the model granted for a tag
  function automatic int pass_free_target(owner_tag_t tag);
    for (int block = 0; block < Blocks; block++) begin
      if (state[block] == Owned && owner_tag[block] == tag) return block;
    end
    fail("regrant: the granted block is not owned");
    return 0;
  endfunction

  // Fill one level until its pool runs out, then check wait and empty
  task automatic fill(int max_passes, bit mixed_levels, int fill_level);
    /*verilator no_inline_task*/
    bit failed;
    alloc_answer_e answer;
    for (int count = 0; count < max_passes; count++) begin
      command_seq++;
      quiet();
      failed = 1'b0;
      for (int index = 0; index < ListEntries && !failed; index++) begin
        request(mixed_levels ? $urandom_range(Levels - 1) : fill_level, answer);
        if (answer != AllocGranted) failed = 1'b1;
      end
      idle(6);
      if (failed) begin
        cancel();
        wait_retry_ready();
        if (answer == AllocEmpty) break;
      end else begin
        settle();
        quiet();
        grace_end();
      end
    end
  endtask

  // Take every block a level can get: six requests per pass, then single requests once the
  // pool runs out, until a pass with no grant is answered empty
  task automatic fill_level(int level);
    /*verilator no_inline_task*/
    alloc_answer_e answer;
    int per_pass = ListEntries;
    for (int count = 0; count < 4 * Blocks; count++) begin
      int granted = 0;
      bit failed = 1'b0;
      command_seq++;
      quiet();
      for (int index = 0; index < per_pass && !failed; index++) begin
        request(level, answer);
        if (answer == AllocGranted) granted++;
        else failed = 1'b1;
      end
      idle(6);
      if (!failed) begin
        settle();
        quiet();
        grace_end();
      end else begin
        cancel();
        wait_retry_ready();
        if (answer == AllocEmpty) begin
          if (granted == 0) break;
          per_pass = 1;
        end
      end
    end
  endtask

  task automatic fill_all();
    /*verilator no_inline_task*/
    for (int level = 0; level < Levels; level++) fill_level(level);
    quiet();
    if (total_live + lost_count != pool_size * PageBlocks) begin
      fail($sformatf("%0d blocks granted with %0d pool pages, expected %0d, %0d lost",
                     total_live, pool_size, pool_size * PageBlocks, lost_count));
    end
  endtask

  // Release every owned block of the model, in random order
  task automatic release_all(int fraction);
    /*verilator no_inline_task*/
    int order[$];
    for (int block = 0; block < Blocks; block++) begin
      if (state[block] == Owned && $urandom_range(99) < fraction) order.push_back(block);
    end
    order.shuffle();
    quiet();
    foreach (order[index]) begin
      release_block(order[index], owner_tag[order[index]]);
      if ($urandom_range(3) == 0) idle($urandom_range(2));
    end
    quiet();
  endtask

  // Random traffic: passes of requests and frees, settles and cancels, grace ends that overlap
  // the next pass, and release bursts
  task automatic random_traffic(int passes);
    /*verilator no_inline_task*/
    bit failed;
    bit deferred_grace;
    deferred_grace = 1'b0;
    for (int count = 0; count < passes; count++) begin
      int kind = $urandom_range(9);
      int requests = (kind < 5) ? $urandom_range(1, ListEntries) : 0;
      int frees = (kind >= 4) ? $urandom_range(0, ListEntries) : 0;
      bit want_settle = $urandom_range(3) != 0;
      // At most two groups in grace: the one deferred and the one this pass may settle
      pass(requests, frees, want_settle, failed);
      if (deferred_grace) begin
        quiet();
        grace_end();
        deferred_grace = 1'b0;
        overlaps++;
      end
      if (failed) begin
        wait_retry_ready();
      end else if (want_settle) begin
        if ($urandom_range(2) == 0) begin
          deferred_grace = 1'b1;
        end else begin
          quiet();
          grace_end();
        end
      end
      if ($urandom_range(19) == 0) begin
        int block = pick_owned();
        if (block >= 0) begin
          owner_tag_t tag = owner_tag[block];
          case ($urandom_range(
              2
          ))
            0: tag.seq = tag.seq + 1;
            1: tag.position = tag.position + 1;
            default: ;
          endcase
          quiet();
          release_block(block, tag);
        end
      end
      if ($urandom_range(49) == 0) release_all($urandom_range(20, 90));
    end
    if (deferred_grace) begin
      quiet();
      grace_end();
    end
    quiet();
  endtask

  // Directed: a page changes hands and leaves stale entries in the old level's FIFO
  task automatic directed_stale();
    /*verilator no_inline_task*/
    bit failed;
    alloc_answer_e answer;
    int first_page;
    // Level 1 takes a page and a second one, then gives back every block of the first
    fill(1, 1'b0, 0);
    first_page = current_page[0];
    for (int count = 0; count < 64 && current_page[0] == first_page; count++) begin
      fill(1, 1'b0, 0);
    end
    quiet();
    for (int block = 0; block < Blocks; block++) begin
      if (state[block] == Owned && page_of(block) == first_page) begin
        release_block(block, owner_tag[block]);
      end
    end
    quiet();
    if (page_owner[first_page] != 0) fail("stale: the emptied page did not go back to the pool");
    // Release the first blocks of the current page too, so level 1 has current entries
    // behind the stale ones
    for (int block = 0; block < Blocks; block++) begin
      if (state[block] == Owned && block_level[block] == 0 && page_of(
              block
          ) != first_page && $urandom_range(
              3
          ) == 0) begin
        release_block(block, owner_tag[block]);
      end
    end
    quiet();
    // Level 2 takes the returned page
    pass(1, 0, 1'b1, failed);
    if (failed) begin
      wait_retry_ready();
    end else begin
      quiet();
      grace_end();
    end
    command_seq++;
    request(1, answer);
    idle(4);
    settle();
    quiet();
    grace_end();
    quiet();
    // Level 1 meets the stale head
    command_seq++;
    request(0, answer);
    idle(4);
    if (answer != AllocGranted) begin
      cancel();
      wait_retry_ready();
      command_seq++;
      request(0, answer);
      idle(4);
    end
    settle();
    quiet();
    grace_end();
    quiet();
  endtask

  // Directed: the pool runs out, a delete frees blocks, and requests wait for the grace end
  task automatic directed_wait();
    /*verilator no_inline_task*/
    bit failed;
    alloc_answer_e answer;
    int block;
    release_all(100);
    fill_all();
    // Every block is owned now. Free two in a settled pass and ask before the grace end.
    pass(0, 2, 1'b1, failed);
    command_seq++;
    quiet();
    request(0, answer);
    idle(4);
    cancel();
    quiet();
    grace_end();
    wait_retry_ready();
    command_seq++;
    request(0, answer);
    idle(4);
    settle();
    quiet();
    grace_end();
    quiet();
  endtask

  // Directed: with no pool page left, level 2 asks in the cycle after the push of the last live
  // block of a level 1 page, before the allocator has returned that page. The answer must be
  // wait, not empty, and the retry takes the page.
  task automatic directed_returning_page();
    /*verilator no_inline_task*/
    alloc_answer_e answer;
    int page;
    int blocks[$];
    fill_level(0);
    quiet();
    page = -1;
    for (int candidate = 0; candidate < pool_size && page < 0; candidate++) begin
      if (page_owner[candidate] == 1 && current_page[0] != candidate) page = candidate;
    end
    if (page < 0 || current_page[1] >= 0 || fifo[1].size() != 0) begin
      fail("returning page: no level 1 page to give back beside an idle level 2");
      return;
    end
    for (int block = page * PageBlocks; block < (page + 1) * PageBlocks; block++) begin
      if (state[block] == Owned) blocks.push_back(block);
    end
    if (blocks.size() != PageBlocks) begin
      fail($sformatf("returning page: page %0d holds %0d owned blocks", page, blocks.size()));
      return;
    end

    // Every block but the last goes back, then the last one with the request behind it
    for (int index = 0; index < PageBlocks - 1; index++) begin
      release_block(blocks[index], owner_tag[blocks[index]]);
    end
    quiet();
    command_seq++;
    release_block(blocks[PageBlocks-1], owner_tag[blocks[PageBlocks-1]]);
    tick();
    tick();
    if (u_alloc.blocks_fifo_push.valid !== 1'b1
        || int'(u_alloc.blocks_fifo_push.block) != blocks[PageBlocks-1]) begin
      fail("returning page: the last block is not pushed two cycles after its release");
    end
    walk_alloc_request[1] = '{valid: 1'b1, tag: random_tag(1)};
    expected_responses.push_back('{cycle: cycle + 2, port: 1, answer: AllocWait, block: 0});
    idle(4);
    cancel();
    wait_retry_ready();

    command_seq++;
    request(1, answer);
    if (answer != AllocGranted || current_page[1] != page) begin
      fail($sformatf("returning page: the retry did not take page %0d", page));
    end
    idle(4);
    settle();
    quiet();
    grace_end();
    quiet();
  endtask

  // Directed: page 0 of level 1 holds waiting entries and 254 returns, no page is left in the
  // pool, and level 3 asks in the cycle after the push of page 0's last live block. The return
  // that is due will park the page. The answer must be wait, and the retry, which waits for the
  // purge, must take page 0 without a stale answer.
  task automatic directed_parking_return();
    /*verilator no_inline_task*/
    alloc_answer_e answer;
    owner_tag_t tag;
    own_blocks(0, PageBlocks + 1);
    own_blocks(1, 1);
    quiet();
    if (page_owner[0] != 1 || page_owner[1] != 1 || page_owner[2] != 2
        || current_page[0] != 1) begin
      fail($sformatf("parking return: pages owned by %0d, %0d and %0d, level 1 current %0d",
                     page_owner[0], page_owner[1], page_owner[2], current_page[0]));
      return;
    end
    for (int block = 1; block < PageBlocks; block++) release_block(block, owner_tag[block]);
    quiet();
    u_alloc.page_returns_q[0] <= arl_alloc_pkg::GenerationWidth'(ReturnsLimit - 1);
    page_parked_returns[0] = ReturnsLimit - 1;

    command_seq++;
    tag = random_tag(2);
    release_block(0, owner_tag[0]);
    tick();
    tick();
    if (u_alloc.blocks_fifo_push.valid !== 1'b1 || u_alloc.blocks_fifo_push.block !== '0) begin
      fail("parking return: the last block is not pushed two cycles after its release");
    end
    walk_alloc_request[2] = '{valid: 1'b1, tag: tag};
    expected_responses.push_back('{cycle: cycle + 2, port: 2, answer: AllocWait, block: 0});
    idle(3);
    if (u_alloc.page_parked[0] !== 1'b1) fail("parking return: page 0 did not park");
    idle(1);
    cancel();
    wait_retry_ready();
    request_tagged(2, tag, answer);
    idle(4);
    if (answer != AllocGranted || current_page[2] != 0 || u_alloc.current_page_q[2] !== '0) begin
      fail($sformatf("parking return: the retry was answered %s, level 3 current page %0d",
                     answer.name(), current_page[2]));
    end
    settle();
    quiet();
    grace_end();
    quiet();
  endtask

  // Scrub stimulus, the ports' events and the words they touch
  localparam int StateCodeWidth = ecc_code_width($bits(arl_alloc_pkg::block_word_t));
  localparam int EntryCodeWidth = ecc_code_width($bits(arl_alloc_pkg::recycle_entry_t));

  bit background_scrub;
  ecc_event_t scrub_events[$];
  ecc_event_t owner_events[$];
  bit state_written_back[Blocks];
  bit ring_written_back[Levels][Blocks];
  int scrub_reads;

  always @(posedge clk) begin
    if (rst_n && (scrub_event.corrected || scrub_event.uncorrectable)) begin
      scrub_events.push_back(scrub_event);
    end
    if (rst_n && (ecc_event.corrected || ecc_event.uncorrectable)) owner_events.push_back(ecc_event);
    if (rst_n && u_alloc.u_blocks.u_state.u_scrub_port.port_mem_write) begin
      state_written_back[u_alloc.u_blocks.u_state.u_scrub_port.port_mem_addr] = 1'b1;
    end
    if (rst_n && u_alloc.gen_fifo[0].u_fifo.u_ring.u_scrub_port.port_mem_write) begin
      ring_written_back[0][u_alloc.gen_fifo[0].u_fifo.u_ring.u_scrub_port.port_mem_addr] = 1'b1;
    end
    if (rst_n && u_alloc.gen_fifo[1].u_fifo.u_ring.u_scrub_port.port_mem_write) begin
      ring_written_back[1][u_alloc.gen_fifo[1].u_fifo.u_ring.u_scrub_port.port_mem_addr] = 1'b1;
    end
    if (rst_n && u_alloc.gen_fifo[2].u_fifo.u_ring.u_scrub_port.port_mem_write) begin
      ring_written_back[2][u_alloc.gen_fifo[2].u_fifo.u_ring.u_scrub_port.port_mem_addr] = 1'b1;
    end
    if (rst_n && (u_alloc.u_blocks.u_state.u_scrub_port.port_mem_read
        || u_alloc.gen_fifo[0].u_fifo.u_ring.u_scrub_port.port_mem_read
        || u_alloc.gen_fifo[1].u_fifo.u_ring.u_scrub_port.port_mem_read
        || u_alloc.gen_fifo[2].u_fifo.u_ring.u_scrub_port.port_mem_read)) begin
      scrub_reads++;
    end
  end

  // Expected codes from the design's encoder, whose own unit test checks it
  arl_alloc_pkg::block_word_t encoder_state;
  logic [StateCodeWidth-1:0] encoder_state_code;
  arl_alloc_pkg::recycle_entry_t encoder_entry;
  logic [EntryCodeWidth-1:0] encoder_entry_code;

  arl_secded_enc #(
      .DataWidth($bits(arl_alloc_pkg::block_word_t))
  ) u_state_encoder (
      .data(encoder_state),
      .code(encoder_state_code)
  );

  arl_secded_enc #(
      .DataWidth($bits(arl_alloc_pkg::recycle_entry_t))
  ) u_entry_encoder (
      .data(encoder_entry),
      .code(encoder_entry_code)
  );

  function automatic logic [StateCodeWidth-1:0] state_word(int block);
    return u_alloc.u_blocks.u_state.u_sram.gen_behavioral.mem[block];
  endfunction

  task automatic set_state_word(int block, logic [StateCodeWidth-1:0] word);
    /*verilator no_inline_task*/
    u_alloc.u_blocks.u_state.u_sram.gen_behavioral.mem[block] = word;
  endtask

  function automatic logic [EntryCodeWidth-1:0] ring_word(int level, int addr);
    case (level)
      0: return u_alloc.gen_fifo[0].u_fifo.u_ring.u_sram.gen_behavioral.mem[addr];
      1: return u_alloc.gen_fifo[1].u_fifo.u_ring.u_sram.gen_behavioral.mem[addr];
      default: return u_alloc.gen_fifo[2].u_fifo.u_ring.u_sram.gen_behavioral.mem[addr];
    endcase
  endfunction

  task automatic set_ring_word(int level, int addr, logic [EntryCodeWidth-1:0] word);
    /*verilator no_inline_task*/
    case (level)
      0: u_alloc.gen_fifo[0].u_fifo.u_ring.u_sram.gen_behavioral.mem[addr] = word;
      1: u_alloc.gen_fifo[1].u_fifo.u_ring.u_sram.gen_behavioral.mem[addr] = word;
      default: u_alloc.gen_fifo[2].u_fifo.u_ring.u_sram.gen_behavioral.mem[addr] = word;
    endcase
  endtask

  // Scrub slot naming one word, at the tap for one cycle
  task automatic scrub_once(logic [7:0] table_id, int addr);
    /*verilator no_inline_task*/
    while (u_hold.count_q != 0) tick();
    tick();
    tap_alloc_target = '{table_id: table_id_t'(table_id), addr: TableWriteAddrWidth'(addr)};
  endtask

  function automatic bit event_is(ecc_event_t item, ecc_source_e source, logic [7:0] table_id,
                                  int addr, bit twice);
    return item.source == source && item.table_id == table_id_t'(table_id)
        && int'(item.addr) == addr && item.corrected == !twice && item.uncorrectable == twice;
  endfunction

  // The scrub events of the last scrub_once: exactly one, of this word and kind
  task automatic expect_scrub_event(string what, logic [7:0] table_id, int addr, bit twice);
    /*verilator no_inline_task*/
    idle(8);
    if (scrub_events.size() != 1 || !event_is(scrub_events[0], EccSourceScrub, table_id, addr,
                                               twice)) begin
      fail($sformatf("%s: %0d scrub events, expected one %s event for table %h word %0d", what,
                     scrub_events.size(), twice ? "uncorrectable" : "corrected", table_id, addr));
    end
    scrub_events.delete();
  endtask

  function automatic int pick_owned_level(int level);
    for (int block = 0; block < Blocks; block++) begin
      if (state[block] == Owned && block_level[block] == level) return block;
    end
    return -1;
  endfunction

  // Grants of one level in settled passes until the level owns at least count blocks
  task automatic own_blocks(int level, int count);
    /*verilator no_inline_task*/
    alloc_answer_e answer;
    for (int attempt = 0; attempt < 40; attempt++) begin
      int owned = 0;
      bit failed = 1'b0;
      for (int block = 0; block < Blocks; block++) begin
        if (state[block] == Owned && block_level[block] == level) owned++;
      end
      if (owned >= count) return;
      command_seq++;
      quiet();
      for (int index = 0; index < ListEntries && !failed; index++) begin
        request(level, answer);
        if (answer != AllocGranted) failed = 1'b1;
      end
      idle(6);
      if (failed) begin
        cancel();
        wait_retry_ready();
      end else begin
        settle();
        quiet();
        grace_end();
        quiet();
      end
    end
    fail($sformatf("could not own %0d blocks of level %0d", count, level + 1));
  endtask

  // Planted errors in the state RAM and in level 1's recycle FIFO, each scrubbed once
  task automatic directed_scrub();
    /*verilator no_inline_task*/
    int block;
    int addr;
    int index;
    int head;
    owner_tag_t tag;
    logic [StateCodeWidth-1:0] state_clean;
    logic [StateCodeWidth-1:0] state_planted;
    logic [EntryCodeWidth-1:0] ring_clean;
    logic [EntryCodeWidth-1:0] ring_planted;
    alloc_answer_e answer;

    // Level 1 owns a dozen blocks and has six more entries waiting, three of them in the RAM
    own_blocks(0, 18);
    quiet();
    for (int count = 0; count < 6; count++) begin
      block = pick_owned_level(0);
      release_block(block, owner_tag[block]);
    end
    quiet();
    scrub_events.delete();
    owner_events.delete();
    if (u_alloc.gen_fifo[0].u_fifo.ram_count_q < 3) fail("scrub: level 1 FIFO has no RAM entries");

    // State word, one bit: written back clean
    block = pick_owned_level(0);
    state_clean = state_word(block);
    state_planted = state_clean;
    state_planted[3] ^= 1'b1;
    set_state_word(block, state_planted);
    scrub_once({UnitAlloc, MemAllocState}, block);
    expect_scrub_event("state word", {UnitAlloc, MemAllocState}, block, 1'b0);
    if (state_word(block) !== state_clean) fail("scrub: corrected state word not written back");

    // State word, two bits: logged and left
    state_planted = state_clean;
    state_planted[5] ^= 1'b1;
    state_planted[6] ^= 1'b1;
    set_state_word(block, state_planted);
    scrub_once({UnitAlloc, MemAllocState}, block);
    expect_scrub_event("state word, two bits", {UnitAlloc, MemAllocState}, block, 1'b1);
    if (state_word(block) !== state_planted) fail("scrub: uncorrectable state word was rewritten");
    set_state_word(block, state_clean);

    // State word, one bit, and a release that writes the word after the scrub read
    tag = owner_tag[block];
    state_planted = state_clean;
    state_planted[7] ^= 1'b1;
    set_state_word(block, state_planted);
    state_written_back[block] = 1'b0;
    scrub_once({UnitAlloc, MemAllocState}, block);
    tick();
    release_block(block, tag);
    expect_scrub_event("state word before a release", {UnitAlloc, MemAllocState}, block, 1'b0);
    quiet();
    encoder_state = '{owned: 1'b0, tag: tag};
    #1;
    if (state_written_back[block]) fail("scrub: state write-back after the release wrote the word");
    if (state_word(block) !== encoder_state_code) fail("scrub: released state word overwritten");
    scrub_events.delete();

    // FIFO entry in the RAM, one bit: written back clean
    head = u_alloc.gen_fifo[0].u_fifo.head_count_q;
    addr = u_alloc.gen_fifo[0].u_fifo.read_ptr_q;
    encoder_entry = '{
        block: SpareBlockWidth'(fifo[0][head].block),
        generation: arl_alloc_pkg::GenerationWidth'(fifo[0][head].generation)
    };
    #1;
    ring_clean = ring_word(0, addr);
    if (ring_clean !== encoder_entry_code) fail("scrub: FIFO RAM does not hold the model's entry");
    ring_planted = ring_clean;
    ring_planted[2] ^= 1'b1;
    set_ring_word(0, addr, ring_planted);
    scrub_once({UnitAlloc, MemAllocFifoFirst}, addr);
    expect_scrub_event("FIFO entry", {UnitAlloc, MemAllocFifoFirst}, addr, 1'b0);
    if (ring_word(0, addr) !== ring_clean) fail("scrub: corrected FIFO entry not written back");

    // Free word at the write pointer, one bit, and a push into it after the scrub read
    addr = u_alloc.gen_fifo[0].u_fifo.write_ptr_q;
    ring_planted = ring_word(0, addr);
    ring_planted[4] ^= 1'b1;
    set_ring_word(0, addr, ring_planted);
    ring_written_back[0][addr] = 1'b0;
    block = pick_owned_level(0);
    scrub_once({UnitAlloc, MemAllocFifoFirst}, addr);
    release_block(block, owner_tag[block]);
    expect_scrub_event("FIFO word before a push", {UnitAlloc, MemAllocFifoFirst}, addr, 1'b0);
    quiet();
    encoder_entry = '{
        block: SpareBlockWidth'(block),
        generation: arl_alloc_pkg::GenerationWidth'(page_generation[page_of(block)])
    };
    #1;
    if (ring_written_back[0][addr]) fail("scrub: FIFO write-back after the push wrote the word");
    if (ring_word(0, addr) !== encoder_entry_code) fail("scrub: pushed FIFO entry overwritten");

    // Newest FIFO entry, two bits in its page number: logged and left, then dropped at the head
    // with only its own block lost, and its page no longer waits
    addr = (u_alloc.gen_fifo[0].u_fifo.write_ptr_q + Blocks - 1) % Blocks;
    index = fifo[0].size() - 1;
    ring_clean = ring_word(0, addr);
    encoder_entry = '{
        block: SpareBlockWidth'(fifo[0][index].block),
        generation: arl_alloc_pkg::GenerationWidth'(fifo[0][index].generation)
    };
    #1;
    if (ring_clean !== encoder_entry_code) fail("scrub: newest FIFO entry is not the model's");
    ring_planted = ring_clean;
    ring_planted[15] ^= 1'b1;
    ring_planted[16] ^= 1'b1;
    set_ring_word(0, addr, ring_planted);
    scrub_once({UnitAlloc, MemAllocFifoFirst}, addr);
    expect_scrub_event("FIFO entry, two bits", {UnitAlloc, MemAllocFifoFirst}, addr, 1'b1);
    if (ring_word(0, addr) !== ring_planted) fail("scrub: uncorrectable FIFO entry was rewritten");
    block = fifo[0][index].block;
    fifo[0][index].generation = -1;
    lost[block] = 1'b1;
    lost_count++;
    owner_events.delete();
    // One request per pass, so the pass that meets the dropped entry has no grant to give back,
    // and no entry of its page is pushed again
    $display("scrub: %0d level 1 FIFO entries ahead of the dropped one", index);
    for (int attempt = 0; attempt <= index + 8; attempt++) begin
      bit failed = 1'b0;
      bit present = 1'b0;
      foreach (fifo[0][item]) if (fifo[0][item].generation < 0) present = 1'b1;
      if (!present) break;
      if (attempt == index + 8) fail("scrub: the dropped entry never left");
      command_seq++;
      quiet();
      request(0, answer);
      if (answer != AllocGranted) failed = 1'b1;
      idle(6);
      if (failed) begin
        cancel();
        wait_retry_ready();
      end else begin
        settle();
        quiet();
        grace_end();
        quiet();
      end
    end
    if (owner_events.size() != 1 || !event_is(owner_events[0], EccSourceUpdate,
                                              {UnitAlloc, MemAllocFifoFirst}, addr, 1'b1)) begin
      fail($sformatf("scrub: %0d allocator events for the dropped FIFO entry", owner_events.size()));
    end
    owner_events.delete();
    scrub_events.delete();
    check_quiet("scrub, entry dropped");
    $display("scrub: block %0d lost with its FIFO entry, %0d scrub reads so far", block,
             scrub_reads);
  endtask

  // Owned blocks of one level, lowest first, each at most once
  function automatic void owned_of_level(int level, int count, ref int picked[$]);
    picked.delete();
    for (int block = 0; block < Blocks && picked.size() < count; block++) begin
      if (state[block] == Owned && block_level[block] == level) picked.push_back(block);
    end
  endfunction

  // A walker free of an owned block with its committed pointer, placed in the current cycle
  task automatic free_now(int block);
    /*verilator no_inline_task*/
    owner_tag_t tag = owner_tag[block];
    tag.seq = command_seq;
    walk_alloc_free[tag.level-1] = '{valid: 1'b1, block: SpareBlockWidth'(block), tag: tag};
    pass_frees.push_back('{block: block, level: tag.level - 1, tag: tag});
  endtask

  // Directed: releases and frees of one block in neighbouring cycles. Each later operation has
  // to see the state word that the earlier one leaves, whether that word is still on its way to
  // the RAM, written in the same cycle or already there.
  task automatic directed_back_to_back();
    /*verilator no_inline_task*/
    int picked[$];
    int block;
    owner_tag_t tag;
    logic [StateCodeWidth-1:0] state_clean;
    logic [StateCodeWidth-1:0] state_planted;
    own_blocks(0, 24);
    quiet();
    owned_of_level(0, 24, picked);
    if (picked.size() < 24) begin
      fail("back to back: too few owned blocks");
      return;
    end

    // Same block twice in a row: the first release wins
    release_block(picked[0], owner_tag[picked[0]]);
    release_block(picked[0], owner_tag[picked[0]]);
    quiet();

    // A refused release leaves the word alone for the next one
    tag = owner_tag[picked[1]];
    tag.seq = tag.seq + 1;
    release_block(picked[1], tag);
    release_block(picked[1], owner_tag[picked[1]]);
    quiet();

    // One release between two of the same block, and three in a row with the middle refused
    release_block(picked[2], owner_tag[picked[2]]);
    release_block(picked[3], owner_tag[picked[3]]);
    release_block(picked[2], owner_tag[picked[2]]);
    release_block(picked[4], owner_tag[picked[4]]);
    release_block(picked[4], owner_tag[picked[4]]);
    release_block(picked[4], owner_tag[picked[4]]);
    release_block(picked[5], owner_tag[picked[5]]);
    quiet();

    // A free that reads the word one cycle before the release writes it, in the write cycle or
    // after. The free must find the block released.
    for (int offset = -1; offset <= 2; offset++) begin
      block = picked[6+offset+1];
      command_seq++;
      quiet();
      if (offset < 0) begin
        tick();
        free_now(block);
        release_block(block, owner_tag[block]);
      end else begin
        release_block(block, owner_tag[block]);
        if (offset > 0) idle(offset);
        free_now(block);
      end
      idle(8);
      settle();
      quiet();
      grace_end();
      quiet();
    end

    // A free and a release of two blocks in a row, then a free and a release of one block in
    // the same cycle behind them
    command_seq++;
    quiet();
    tick();
    free_now(picked[11]);
    release_block(picked[12], owner_tag[picked[12]]);
    free_now(picked[13]);
    release_block(picked[13], owner_tag[picked[13]]);
    idle(8);
    settle();
    quiet();
    grace_end();
    quiet();

    // A correctable state word released twice: the second read returns the word from before
    // the first release's write, and only the first read may log it
    block = picked[14];
    state_clean = state_word(block);
    state_planted = state_clean;
    state_planted[9] ^= 1'b1;
    set_state_word(block, state_planted);
    owner_events.delete();
    release_block(block, owner_tag[block]);
    release_block(block, owner_tag[block]);
    idle(8);
    if (owner_events.size() != 1 || !event_is(owner_events[0], EccSourceUpdate,
                                              {UnitAlloc, MemAllocState}, block, 1'b0)) begin
      fail($sformatf("back to back: %0d owner events for a word released twice",
                     owner_events.size()));
    end
    owner_events.delete();
    quiet();

    // A scrub read of a correctable word a few cycles before or after its release. Whichever
    // comes first, the released word stays in the RAM and the scrub writes nothing back over it.
    for (int offset = -3; offset <= 2; offset++) begin
      block = picked[18+offset+3];
      tag = owner_tag[block];
      state_clean = state_word(block);
      state_planted = state_clean;
      state_planted[11] ^= 1'b1;
      set_state_word(block, state_planted);
      state_written_back[block] = 1'b0;
      scrub_events.delete();
      quiet();
      while (u_hold.count_q != 0) tick();
      if (offset < 0) begin
        tick();
        tap_alloc_target = '{table_id: table_id_t'({UnitAlloc, MemAllocState}),
                             addr: TableWriteAddrWidth'(block)};
        if (offset < -1) idle(-offset - 1);
        release_block(block, tag);
      end else begin
        release_block(block, tag);
        if (offset > 0) idle(offset);
        tap_alloc_target = '{table_id: table_id_t'({UnitAlloc, MemAllocState}),
                             addr: TableWriteAddrWidth'(block)};
      end
      idle(12);
      quiet();
      encoder_state = '{owned: 1'b0, tag: tag};
      #1;
      if (state_written_back[block]) begin
        fail($sformatf("back to back: scrub write-back over released block %0d (offset %0d)",
                       block, offset));
      end
      if (state_word(block) !== encoder_state_code) begin
        fail($sformatf("back to back: released word of block %0d lost (offset %0d)", block,
                       offset));
      end
      if (scrub_events.size() > 1) begin
        fail($sformatf("back to back: %0d scrub events for one read", scrub_events.size()));
      end
    end
    scrub_events.delete();
    owner_events.delete();
  endtask

  // Reset with a new pool size. The size moves to its value during init, as a register write
  // during init would move it.
  task automatic start_pool(int size);
    /*verilator no_inline_task*/
    @(negedge clk);
    rst_n = 1'b0;
    walk_alloc_request = '0;
    walk_alloc_free = '0;
    walker_alloc_settle = 1'b0;
    walker_alloc_cancel = 1'b0;
    walker_alloc_grace_end = 1'b0;
    cp_alloc_release = '0;
    tap_alloc_target = '{table_id: table_id_t'(ScrubTableNone), addr: '0};
    background_scrub = 1'b0;
    scrub_reads = 0;
    regs_pool_size = (SparePageWidth + 1)'(Pages);
    pool_size = size;
    model_reset();
    expected_responses.delete();
    expected_results.delete();
    expected_reports.delete();
    expected_owner_writes.delete();
    repeat (3) @(negedge clk);
    #1 rst_n = 1'b1;
    idle(10);
    regs_pool_size = (SparePageWidth + 1)'(size);
    while (init_done !== 1'b1) tick();
    idle(4);
    last_busy_cycle = cycle;
    check_quiet($sformatf("after init with %0d pool pages", size));
  endtask

  // Directed: frees and releases of blocks in software pages change nothing. A free is ignored
  // without a report, and a release is refused and reported.
  task automatic directed_software_blocks();
    /*verilator no_inline_task*/
    bit failed;
    pass(2, 0, 1'b1, failed);
    if (failed) begin
      wait_retry_ready();
    end else begin
      quiet();
      grace_end();
    end
    quiet();
    for (int count = 0; count < 8; count++) begin
      int block = pool_size * PageBlocks + $urandom_range(Blocks - pool_size * PageBlocks - 1);
      owner_tag_t tag = random_tag($urandom_range(Levels - 1));
      command_seq++;
      quiet();
      tick();
      walk_alloc_free[tag.level-1] = '{valid: 1'b1, block: SpareBlockWidth'(block), tag: tag};
      pass_frees.push_back('{block: block, level: tag.level - 1, tag: tag});
      idle(6);
      settle();
      quiet();
      grace_end();
      quiet();
      release_block(block, tag);
      quiet();
      if (state[block] != Unused) fail($sformatf("software block %0d changed state", block));
    end
  endtask

  // Directed: page 0 goes back to the pool while level 1 FIFO entries of it wait behind a current
  // entry. The purge moves the current entry to the tail and drops the others, so page 0 does not
  // wait in the pool. Then the parking guard: level 2 holds page 0 with entries of it waiting, and
  // the next return parks the page. With the purge, no stimulus of ours returns a page 254 times
  // while entries of it wait, so we load page 0's return count with 254 in the allocator and in
  // the model. A level 3 request that finds only the parked page is answered stale, and the retry
  // of the same command takes page 0 once the purge has ended.
  task automatic directed_parked();
    /*verilator no_inline_task*/
    alloc_answer_e answer;
    owner_tag_t tag;
    int ahead = -1;
    int waited = 0;
    own_blocks(0, PageBlocks + 1);
    quiet();
    for (int block = PageBlocks; block < 2 * PageBlocks && ahead < 0; block++) begin
      if (state[block] == Owned) ahead = block;
    end
    release_block(ahead, owner_tag[ahead]);
    for (int block = 0; block < PageBlocks; block++) release_block(block, owner_tag[block]);
    quiet();
    check_quiet("parked, page 0 purged from the level 1 FIFO");
    if (fifo[0].size() != 1 || fifo[0][0].block != ahead || page_owner[0] != 0) begin
      fail($sformatf("parked: level 1 FIFO holds %0d entries after the purge of page 0",
                     fifo[0].size()));
    end
    if (u_alloc.page_waiting_q[0] !== '0 || u_alloc.page_returns_q[0] !== '0) begin
      fail("parked: page 0 still waits, or its return count did not restart");
    end

    // Level 2 takes page 0 and moves on to page 2, level 1 keeps page 1, so no page is left in
    // the pool. Level 2 gives back its page 2 blocks and all but one of page 0.
    own_blocks(1, PageBlocks + 100);
    quiet();
    if (page_owner[0] != 2 || page_owner[2] != 2 || current_page[1] != 2) begin
      fail($sformatf("parked: level 2 holds pages %0d and %0d, current %0d", page_owner[0],
                     page_owner[2], current_page[1]));
      return;
    end
    for (int block = 2 * PageBlocks; block < 3 * PageBlocks; block++) begin
      if (state[block] == Owned) release_block(block, owner_tag[block]);
    end
    for (int block = 1; block < PageBlocks; block++) release_block(block, owner_tag[block]);
    quiet();
    u_alloc.page_returns_q[0] <= arl_alloc_pkg::GenerationWidth'(ReturnsLimit - 1);
    page_parked_returns[0] = ReturnsLimit - 1;
    release_block(0, owner_tag[0]);
    while (return_due() && waited++ < 100) tick();
    if (!page_parked(0) || u_alloc.page_parked[0] !== 1'b1) begin
      fail($sformatf("parked: page 0 not parked (model %0d returns, RTL %b)",
                     page_parked_returns[0], u_alloc.page_parked[0]));
      return;
    end

    // Level 3 meets only the parked page, and its retry takes the page
    command_seq++;
    tag = random_tag(2);
    request_tagged(2, tag, answer);
    idle(4);
    if (answer != AllocStale) begin
      fail($sformatf("parked: level 3 answered %s with page 0 parked", answer.name()));
      cancel();
      wait_retry_ready();
      return;
    end
    cancel();
    wait_retry_ready();
    request_tagged(2, tag, answer);
    idle(4);
    if (answer != AllocGranted || current_page[2] != 0) begin
      fail($sformatf("parked: level 3 answered %s, current page %0d", answer.name(),
                     current_page[2]));
    end
    if (u_alloc.page_parked[0] !== 1'b0 || u_alloc.current_page_q[2] !== '0) begin
      fail("parked: the RTL did not hand page 0 to level 3");
    end
    settle();
    quiet();
    grace_end();
    quiet();
  endtask

  // Directed, in each level: the worst order for a stale answer, where stale and current entries
  // alternate in the FIFO. Pages A, B and C belong to the level. C gives back one block through a
  // pass whose grace ends only after the next pass is answered stale, and every other block into
  // the FIFO, interleaved with all of A and with B but one. A goes back to the pool last, and a
  // pass of six requests follows at once. It must be answered stale exactly once: the retry of
  // the same command waits for the grace end, for the return of C that it causes and for the
  // purges of A and C.
  task automatic directed_worst_order(int level);
    /*verilator no_inline_task*/
    alloc_answer_e answer;
    owner_tag_t tag;
    int full[$];
    int page_a;
    int page_b;
    int page_c;
    int stale_answers = 0;
    int waited = 0;
    own_blocks(level, 200);
    own_blocks(level, 400);
    quiet();
    for (int page = 0; page < pool_size && full.size() < 3; page++) begin
      int owned = 0;
      for (int block = page * PageBlocks; block < (page + 1) * PageBlocks; block++) begin
        if (state[block] == Owned && block_level[block] == level) owned++;
      end
      if (owned == PageBlocks && current_page[level] != page) full.push_back(page);
    end
    if (full.size() < 3) begin
      fail($sformatf("worst order: level %0d owns %0d whole pages", level + 1, full.size()));
      return;
    end
    page_a = full[0];
    page_c = full[1];
    page_b = full[2];

    // C's first block is freed in a settled pass whose grace end waits
    command_seq++;
    quiet();
    tick();
    free_now(page_c * PageBlocks);
    idle(8);
    settle();
    quiet();

    for (int index = 0; index < PageBlocks; index++) begin
      int block_a = page_a * PageBlocks + index;
      int block_b = page_b * PageBlocks + index;
      int block_c = page_c * PageBlocks + index;
      release_block(block_a, owner_tag[block_a]);
      if (index != 0) release_block(block_c, owner_tag[block_c]);
      if (index != PageBlocks - 1) release_block(block_b, owner_tag[block_b]);
    end
    while (return_due() && waited++ < 100) tick();

    // Same command until it settles
    command_seq++;
    tag = random_tag(level);
    for (int attempt = 0; attempt < 3; attempt++) begin
      bit failed = 1'b0;
      for (int index = 0; index < ListEntries && !failed; index++) begin
        request_tagged(level, tag, answer);
        if (answer == AllocStale) stale_answers++;
        if (answer != AllocGranted) failed = 1'b1;
      end
      idle(6);
      if (!failed) begin
        settle();
        break;
      end
      cancel();
      wait_retry_ready();
    end
    quiet();
    grace_end();
    quiet();
    if (stale_answers != 1) begin
      fail($sformatf("worst order: level %0d command answered stale %0d times", level + 1,
                     stale_answers));
    end
    if (page_owner[page_a] == level + 1 || page_owner[page_c] == level + 1) begin
      fail($sformatf("worst order: pages %0d and %0d did not go back to the pool", page_a, page_c));
    end
    worst_stale += stale_answers;
    check_quiet($sformatf("worst order, level %0d", level + 1));
  endtask

  // Directed: a pool block granted at spare level 2 under software node 63,500 (page 62) is
  // released with its whole tag, as after a bulk load that rewrote the node, and granted again
  task automatic directed_software_parent();
    /*verilator no_inline_task*/
    alloc_answer_e answer;
    owner_tag_t tag;
    int block;
    command_seq++;
    quiet();
    tag = random_tag(1);
    tag.parent = NodeAddrWidth'(63_500);
    tag.position = '0;
    if (63_500 / 1024 < pool_size) fail("software parent: node 63,500 is in a pool page");
    request_tagged(1, tag, answer);
    idle(4);
    if (answer != AllocGranted) begin
      fail($sformatf("software parent: first request answered %s", answer.name()));
      cancel();
      wait_retry_ready();
      return;
    end
    settle();
    quiet();
    grace_end();
    quiet();
    block = pass_free_target(tag);
    release_block(block, tag);
    quiet();
    if (state[block] != Queued) fail($sformatf("software parent: block %0d not released", block));
    command_seq++;
    request(1, answer);
    idle(4);
    if (answer != AllocGranted || state[block] != Tentative) begin
      fail($sformatf("software parent: block %0d not granted again", block));
    end
    settle();
    quiet();
    grace_end();
    quiet();
  endtask

  // Grants in the cycle that a block of the same page goes into a recycle FIFO
  int grant_push_meets = 0;

  always @(posedge clk) begin
    if (rst_n && u_alloc.grant_valid && u_alloc.blocks_fifo_push.valid) begin
      if (page_of(int'(u_alloc.grant_block)) == page_of(int'(u_alloc.blocks_fifo_push.block))) begin
        grant_push_meets++;
      end
    end
  end

  // Directed: a pass requests blocks of level 1 while the grace bank of the pass before it ends
  // and pushes two freed blocks of the same page, which the allocator's rules allow because a
  // pass may settle one cycle before the previous grace end
  task automatic directed_grant_meets_push();
    /*verilator no_inline_task*/
    alloc_answer_e answer;
    owner_tag_t tags[2];
    int blocks[2];
    bit failed;
    int meets_before = grant_push_meets;
    command_seq++;
    quiet();
    foreach (tags[n]) begin
      tags[n] = random_tag(0);
      request_tagged(0, tags[n], answer);
      if (answer != AllocGranted) fail("grant meets push: first pass not granted");
    end
    idle(4);
    settle();
    quiet();
    grace_end();
    quiet();
    foreach (tags[n]) blocks[n] = pass_free_target(tags[n]);

    // Both blocks freed and settled into a grace bank
    command_seq++;
    foreach (blocks[n]) begin
      tick();
      free_now(blocks[n]);
    end
    idle(8);
    settle();
    quiet();

    // The grace end, and requests in every cycle while its blocks are pushed
    command_seq++;
    grace_end();
    failed = 1'b0;
    for (int n = 0; n < 4 && !failed; n++) begin
      request(0, answer);
      if (answer != AllocGranted) failed = 1'b1;
    end
    idle(16);
    if (failed) begin
      cancel();
      wait_retry_ready();
    end else begin
      settle();
      quiet();
      grace_end();
    end
    quiet();
    if (grant_push_meets == meets_before) fail("no grant met a push of a block of its page");
  endtask

  // Full pool, then a pool below 64 pages, then none
  task automatic run_full_pool();
    /*verilator no_inline_task*/
    directed_stale();
    check_quiet("stale");
    directed_regrant();
    check_quiet("regrant");
    directed_release();
    check_quiet("release");
    directed_back_to_back();
    check_quiet("back to back");
    background_scrub = 1'b1;
    random_traffic(400);
    check_quiet("random, first round");
    random_traffic(600);
    check_quiet("random, second round");
    directed_wait();
    check_quiet("wait");
    random_traffic(300);
    check_quiet("random on a full pool");
    release_all(70);
    random_traffic(600);
    check_quiet("random, third round");
    background_scrub = 1'b0;
    if (scrub_reads < 10000) fail($sformatf("only %0d scrub reads under traffic", scrub_reads));
    directed_scrub();
    check_quiet("scrub");
    directed_dead_ring();
    check_quiet("scrub, dead ring word");

    // Conservation: give everything back and check that every block can be granted again
    release_all(100);
    check_quiet("all released");
    if (total_live != 0) fail($sformatf("model still holds %0d blocks", total_live));
    fill_all();
    check_quiet("refilled");
    directed_scrub_bursts();
    check_quiet("scrub under bursts");
  endtask

  task automatic run_small_pool();
    /*verilator no_inline_task*/
    directed_software_parent();
    check_quiet("small pool, software parent");
    directed_stale();
    check_quiet("small pool, stale");
    directed_software_blocks();
    check_quiet("small pool, software blocks");
    directed_dead_state();
    check_quiet("small pool, dead state words");
    random_traffic(300);
    check_quiet("small pool, random");
    directed_wait();
    check_quiet("small pool, wait");
    random_traffic(200);
    check_quiet("small pool, random on a full pool");
    release_all(100);
    if (total_live != 0) fail($sformatf("model still holds %0d blocks", total_live));
    fill_all();
    check_quiet("small pool, refilled");
  endtask

  task automatic run_parked_pool();
    /*verilator no_inline_task*/
    directed_parked();
    check_quiet("parked");
    release_all(100);
    if (total_live != 0) fail($sformatf("model still holds %0d blocks", total_live));
    fill_all();
    check_quiet("three pages, refilled");
  endtask

  task automatic run_worst_order();
    /*verilator no_inline_task*/
    for (int level = 0; level < Levels; level++) directed_worst_order(level);
    release_all(100);
    if (total_live != 0) fail($sformatf("model still holds %0d blocks", total_live));
    fill_all();
    check_quiet("worst order, refilled");
  endtask

  task automatic run_empty_pool();
    /*verilator no_inline_task*/
    alloc_answer_e answer;
    for (int level = 0; level < Levels; level++) begin
      command_seq++;
      quiet();
      request(level, answer);
      idle(4);
      cancel();
      wait_retry_ready();
      if (answer != AllocEmpty) fail($sformatf("level %0d answer with no pool pages", level + 1));
    end
    directed_software_blocks();
    random_traffic(60);
    fill_all();
    check_quiet("no pool pages");
  endtask

  initial begin
    errors = 0;
    parked_stale = 0;
    purge_moves = 0;
    purge_drops = 0;
    worst_stale = 0;
    cycle = 0;
    last_busy_cycle = 0;
    command_seq = 100;
    rst_n = 1'b0;
    start_pool(Pages);
    run_full_pool();
    start_pool(5);
    run_small_pool();
    start_pool(3);
    run_parked_pool();
    start_pool(Pages);
    run_worst_order();
    start_pool(Pages);
    run_purge_cases();
    start_pool(Pages);
    run_purge_full();
    start_pool(2);
    directed_returning_page();
    check_quiet("returning page");
    start_pool(Pages);
    run_purge_longest();
    start_pool(3);
    directed_parking_return();
    check_quiet("parking return");
    start_pool(Pages);
    directed_reset_in_purge();
    start_pool(Pages);
    directed_grant_meets_push();
    check_quiet("grant meets push");
    start_pool(0);
    run_empty_pool();

    // Coverage of the cases this test is meant to reach
    if (answers[AllocStale] == 0) fail("no stale answer seen");
    if (answers[AllocWait] == 0) fail("no wait answer seen");
    if (answers[AllocEmpty] == 0) fail("no empty answer seen");
    if (page_returns < 4) fail($sformatf("only %0d page returns", page_returns));
    if (parked_stale == 0) fail("no request met a parked page");
    if (purge_moves == 0 || purge_drops == 0) begin
      fail($sformatf("purges moved %0d entries and dropped %0d", purge_moves, purge_drops));
    end
    if (worst_stale != Levels) fail($sformatf("worst order: %0d stale answers", worst_stale));
    check_purge_coverage();
    check_flag_coverage();
    if (cross_level_takes == 0) fail("no page was taken by another level after its return");
    if (accepted_releases < 100 || refused_releases < 10) begin
      fail($sformatf("releases: %0d accepted, %0d refused", accepted_releases, refused_releases));
    end
    if (early_settles < 5)
      fail($sformatf("only %0d settles before a free was read", early_settles));
    if (overlaps < 20) fail($sformatf("only %0d passes overlapped a grace period", overlaps));
    $display("granted %0d, stale %0d, wait %0d, empty %0d", answers[AllocGranted],
             answers[AllocStale], answers[AllocWait], answers[AllocEmpty]);
    $display("page takes %0d, %0d of them after another level, returns %0d, parked stale %0d",
             page_takes, cross_level_takes, page_returns, parked_stale);
    $display("purges moved %0d entries, drains and purges dropped %0d", purge_moves, purge_drops);
    $display("releases %0d accepted, %0d refused, settles %0d, cancels %0d, reports %0d",
             accepted_releases, refused_releases, settles, cancels, reports_seen);
    if (errors == 0) begin
      $display("TEST PASSED spare_alloc");
      $finish;
    end else begin
      $display("TEST FAILED spare_alloc: %s (%0d errors)", first_error, errors);
      $fatal(1);
    end
  end

  // Coverage: settles that arrive while the state read of a free is still out
  int early_settles = 0;

  always @(posedge clk) begin
    if (walker_alloc_settle && (|walk_alloc_free[0].valid || |walk_alloc_free[1].valid
        || |walk_alloc_free[2].valid
        || |(u_alloc.u_blocks.free_valid_q & ~u_alloc.u_blocks.free_done_q))) begin
      early_settles++;
    end
  end

  `include "arl_tb_spare_alloc_scrub.svh"
  `include "arl_tb_spare_alloc_purge.svh"
  `include "arl_tb_spare_alloc_flags.svh"

  // Watchdog
  initial begin
    repeat (3_000_000) @(posedge clk);
    $display("TEST FAILED spare_alloc: watchdog");
    $fatal(1);
  end

endmodule
