// Purge cases of the spare allocator unit test, included in arl_tb_spare_alloc

  // Purge coverage
  int purge_extends;
  int purge_keeps;
  int return_moves;
  int full_moves;
  int short_moves;
  int purge_retry_wait;

  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      for (int level = 0; level < Levels; level++) begin
        if (u_alloc.purge_start[level] === 1'b1 && u_alloc.purge_q[level] === 1'b1
            && u_alloc.purge_end[level] === 1'b0) begin
          if (u_alloc.purge_extend[level] === 1'b1) purge_extends++;
          else purge_keeps++;
        end
      end
      if (u_alloc.return_q === 1'b1 && u_alloc.purge_newest_load != '0) begin
        return_moves++;
      end
      for (int level = 0; level < Levels; level++) begin
        if (u_alloc.fifo_recirculate[level] === 1'b1) begin
          if (int'(u_alloc.fifo_count[level]) == Blocks) full_moves++;
          if (u_alloc.fifo_count[level] < 4) short_moves++;
        end
      end
    end
  end

  // Retry wait behind purges, as the update rules bound it: M + E + D + 3 cycles from the cancel
  // or from the cycle after the wait's last page return
  localparam int PurgeWaitMargin = 3;

  // E is the longest run of entries that a purge still passes over, up to and including its
  // end, and M the current entries in those runs, which the purges still have to move
  task automatic purge_ahead(output int longest, output int moves);
    /*verilator no_inline_task*/
    logic [arl_alloc_pkg::FifoCountWidth-1:0] distance;
    longest = 0;
    moves = 0;
    for (int level = 0; level < Levels; level++) begin
      if (u_alloc.purge_q[level] === 1'b1) begin
        distance = u_alloc.purge_last_q[level] - u_alloc.pop_number[level];
        if (int'(distance) + 1 > fifo[level].size()) begin
          fail($sformatf("purge wait: level %0d purge ends %0d entries on, the model holds %0d",
                         level + 1, int'(distance) + 1, fifo[level].size()));
        end
        if (int'(distance) + 1 > longest) longest = int'(distance) + 1;
        for (int index = 0; index <= int'(distance) && index < fifo[level].size(); index++) begin
          if (entry_current(fifo[level][index])) moves++;
        end
      end
    end
  endtask

  // Wait for the retry after a cancel and fail if it comes later than the bound. Every block
  // push in the wait (D) adds a cycle, and a page return starts the count again.
  task automatic timed_retry_wait(string where, output int waited, output int allowed,
                                  output int longest, output int moves);
    /*verilator no_inline_task*/
    int start = cycle;
    int deadline;
    int pushes = 0;
    int restart_longest;
    int restart_moves;
    bit returned = 1'b0;
    if (grace_group_sizes.size() != 0) begin
      fail($sformatf("%s: a grace period is open at the cancel", where));
    end
    purge_ahead(longest, moves);
    deadline = cycle + moves + longest + PurgeWaitMargin;
    while (alloc_walker_retry_ready !== 1'b1) begin
      tick();
      if (returned) begin
        purge_ahead(restart_longest, restart_moves);
        if (cycle - 1 + restart_moves + restart_longest + PurgeWaitMargin + pushes > deadline) begin
          deadline = cycle - 1 + restart_moves + restart_longest + PurgeWaitMargin + pushes;
        end
      end
      returned = u_alloc.return_q === 1'b1;
      if (u_alloc.blocks_fifo_push.valid === 1'b1) begin
        pushes++;
        deadline++;
      end
      if (cycle - start > 100_000) begin
        fail($sformatf("%s: retry ready never rose", where));
        break;
      end
    end
    waited  = cycle - start;
    allowed = deadline - start;
    if (waited > allowed) begin
      fail($sformatf("%s: retry waited %0d cycles, the bound allows %0d", where, waited, allowed));
    end
  endtask

  // Whole pages of a level that it owns and no longer fills
  function automatic void whole_pages(int level, ref int pages[$]);
    pages.delete();
    for (int page = 0; page < pool_size; page++) begin
      int owned = 0;
      for (int block = page * PageBlocks; block < (page + 1) * PageBlocks; block++) begin
        if (state[block] == Owned && block_level[block] == level) owned++;
      end
      if (owned == PageBlocks && current_page[level] != page) pages.push_back(page);
    end
  endfunction

  // Wait for the push of one block, then return the ring address it was written to
  task automatic pushed_address(int level, int block, output int addr);
    /*verilator no_inline_task*/
    int waited = 0;
    addr = -1;
    while (!(u_alloc.blocks_fifo_push.valid === 1'b1
             && int'(u_alloc.blocks_fifo_push.block) == block)) begin
      tick();
      if (++waited > 64) begin
        fail($sformatf("purge: block %0d never pushed", block));
        return;
      end
    end
    if (u_alloc.fifo_count[level] < 3) begin
      fail($sformatf("purge: level %0d FIFO too short for a ring entry", level + 1));
      return;
    end
    tick();
    case (level)
      0: addr = int'(u_alloc.gen_fifo[0].u_fifo.write_ptr_q);
      1: addr = int'(u_alloc.gen_fifo[1].u_fifo.write_ptr_q);
      default: addr = int'(u_alloc.gen_fifo[2].u_fifo.write_ptr_q);
    endcase
    addr = (addr + Blocks - 1) % Blocks;
  endtask

  // Directed: three pages of level 1 go back to the pool in consecutive returns, gap cycles
  // apart, while the purge of the first one runs. A holds the head of the FIFO, and C, B and D
  // (which keeps one block) follow interleaved. C goes back first, then B, then A, and page E
  // of level 2, alone in its FIFO, right behind them. A returns last in its FIFO, so with a gap
  // its return can meet the move of one of its own entries, and only that move's number covers
  // the moved entry. With gap 0 the ring word of A's newest entry, where the purge ends, is made
  // uncorrectable before the purge reaches it.
  task automatic directed_purge_overlap(int gap, ref int level1_pages[$], ref int level2_pages[$]);
    /*verilator no_inline_task*/
    int page_a;
    int page_b;
    int page_c;
    int page_d;
    int page_e;
    int addr = -1;
    logic [EntryCodeWidth-1:0] ring_planted;
    if (level1_pages.size() < 4 || level2_pages.size() < 1) begin
      fail("purge overlap: not enough whole pages");
      return;
    end
    page_a = level1_pages.pop_front();
    page_b = level1_pages.pop_front();
    page_c = level1_pages.pop_front();
    page_d = level1_pages.pop_front();
    page_e = level2_pages.pop_front();
    if (fifo[0].size() != 0 || fifo[1].size() != 0) begin
      fail($sformatf("purge overlap: FIFOs hold %0d and %0d entries at the start", fifo[0].size(),
                     fifo[1].size()));
    end
    quiet();

    for (int index = 0; index < PageBlocks - 1; index++) begin
      int block = page_a * PageBlocks + index;
      release_block(block, owner_tag[block]);
    end
    for (int index = 0; index < PageBlocks - 1; index++) begin
      int block_c = page_c * PageBlocks + index;
      int block_b = page_b * PageBlocks + index;
      int block_d = page_d * PageBlocks + index;
      int block_e = page_e * PageBlocks + index;
      release_block(block_c, owner_tag[block_c]);
      release_block(block_b, owner_tag[block_b]);
      release_block(block_d, owner_tag[block_d]);
      release_block(block_e, owner_tag[block_e]);
    end

    // The last blocks, one release per page
    begin
      int last_c = page_c * PageBlocks + PageBlocks - 1;
      int last_a = page_a * PageBlocks + PageBlocks - 1;
      int last_b = page_b * PageBlocks + PageBlocks - 1;
      int last_e = page_e * PageBlocks + PageBlocks - 1;
      release_block(last_c, owner_tag[last_c]);
      idle(gap);
      release_block(last_b, owner_tag[last_b]);
      idle(gap);
      release_block(last_a, owner_tag[last_a]);
      idle(gap);
      release_block(last_e, owner_tag[last_e]);
      if (gap == 0) begin
        pushed_address(0, last_a, addr);
        if (addr >= 0) begin
          encoder_entry = '{
              block: SpareBlockWidth'(last_a),
              generation: arl_alloc_pkg::GenerationWidth'(page_generation[page_a] - 1)
          };
          #1;
          if (ring_word(0, addr) !== encoder_entry_code) begin
            fail($sformatf("purge overlap: ring word %0d does not hold block %0d", addr, last_a));
          end
          ring_planted = ring_word(0, addr);
          ring_planted[15] ^= 1'b1;
          ring_planted[16] ^= 1'b1;
          set_ring_word(0, addr, ring_planted);
          foreach (fifo[0][index]) if (fifo[0][index].block == last_a) fifo[0][index].generation = -1;
          owner_events.delete();
          while (u_alloc.page_owned_q[page_a] !== 1'b0) tick();
          tick();
          if (u_alloc.purge_q[0] !== 1'b1
              || u_alloc.purge_last_q[0] !== u_alloc.page_newest_q[page_a][0]) begin
            fail("purge overlap: the level 1 purge does not end at A's newest entry");
          end
        end
      end
    end
    check_quiet($sformatf("purge overlap, gap %0d", gap));
    if (gap == 0 && addr >= 0) begin
      if (owner_events.size() != 1 || !event_is(owner_events[0], EccSourceUpdate,
                                                {UnitAlloc, MemAllocFifoFirst}, addr, 1'b1)) begin
        fail($sformatf("purge overlap: %0d allocator events for the planted entry",
                       owner_events.size()));
      end
      owner_events.delete();
    end
    foreach (fifo[0][index]) begin
      if (page_of(fifo[0][index].block) != page_d) begin
        fail($sformatf("purge overlap: level 1 FIFO keeps block %0d", fifo[0][index].block));
        break;
      end
    end
    if (fifo[0].size() != PageBlocks - 1 || fifo[1].size() != 0) begin
      fail($sformatf("purge overlap: FIFOs hold %0d and %0d entries after the purges",
                     fifo[0].size(), fifo[1].size()));
    end
    if (page_owner[page_a] != 0 || page_owner[page_b] != 0 || page_owner[page_c] != 0
        || page_owner[page_e] != 0) begin
      fail("purge overlap: a page did not go back to the pool");
    end
    foreach (page_parked_returns[page]) begin
      if (u_alloc.page_returns_q[page] !== arl_alloc_pkg::GenerationWidth'(
              page_parked_returns[page])) begin
        fail($sformatf("purge overlap: page %0d return count %0d, model %0d", page,
                       u_alloc.page_returns_q[page], page_parked_returns[page]));
      end
    end

    // Level 1 takes D's entries back, so that the next round starts with empty FIFOs
    own_blocks(0, level_live[0] + PageBlocks - 1);
    check_quiet($sformatf("purge overlap, gap %0d, D taken back", gap));
  endtask

  // Directed: level 1 holds all 8,192 blocks and gives them back, its current page first and
  // the others from the top down, R and then Z last (R the lowest page). The FIFO then holds
  // 8,192 entries when the purge first moves a current head. While that purge runs, level 2
  // takes R and gives it back, so R returns again with stale entries in level 1's FIFO and
  // current ones in level 2's. Last, a level 1 command meets a stale head, and its retry
  // must be granted after one stale answer.
  task automatic directed_purge_full();
    /*verilator no_inline_task*/
    alloc_answer_e answer;
    owner_tag_t tag;
    int order[$];
    int current;
    int page_r = -1;
    int page_z = -1;
    int stale_answers = 0;
    int waited;
    int allowed = 0;
    int longest = 0;
    int moves = 0;
    fill_level(0);
    quiet();
    if (level_live[0] != Blocks) begin
      fail($sformatf("purge full: level 1 owns %0d blocks", level_live[0]));
      return;
    end
    current = current_page[0];
    for (int page = 0; page < Pages && page_z < 0; page++) begin
      if (page == current) continue;
      if (page_r < 0) page_r = page;
      else page_z = page;
    end
    for (int block = current * PageBlocks; block < (current + 1) * PageBlocks; block++) begin
      order.push_back(block);
    end
    for (int page = Pages - 1; page >= 0; page--) begin
      if (page == current || page == page_r || page == page_z) continue;
      for (int block = page * PageBlocks; block < (page + 1) * PageBlocks; block++) begin
        order.push_back(block);
      end
    end
    for (int block = page_r * PageBlocks; block < (page_r + 1) * PageBlocks; block++) begin
      order.push_back(block);
    end
    for (int block = page_z * PageBlocks; block < (page_z + 1) * PageBlocks; block++) begin
      order.push_back(block);
    end
    full_moves = 0;
    foreach (order[index]) release_block(order[index], owner_tag[order[index]]);
    idle(8);
    if (full_moves == 0) fail("purge full: no move with 8,192 entries in the FIFO");
    if (u_alloc.purge_q[0] !== 1'b1) begin
      fail("purge full: the level 1 purge ended before level 2 took a page");
      return;
    end

    // Level 2 takes R, moves on to the next pool page, and gives R back
    own_blocks(1, PageBlocks + 1);
    quiet();
    if (page_owner[page_r] != 2 || current_page[1] == page_r) begin
      fail($sformatf("purge full: level 2 owns page %0d with current page %0d", page_r,
                     current_page[1]));
      return;
    end
    if (u_alloc.page_returns_q[page_r] !== 8'd1 || u_alloc.page_waiting_q[page_r] !== 3'b001) begin
      fail($sformatf("purge full: page %0d return count %0d, waiting %b before its second return",
                     page_r, u_alloc.page_returns_q[page_r], u_alloc.page_waiting_q[page_r]));
    end
    for (int block = page_r * PageBlocks; block < (page_r + 1) * PageBlocks; block++) begin
      if (state[block] == Owned) release_block(block, owner_tag[block]);
    end
    waited = 0;
    while (u_alloc.page_owned_q[page_r] !== 1'b0 && waited++ < 64) tick();
    tick();
    if (u_alloc.purge_q[0] !== 1'b1 || u_alloc.purge_q[1] !== 1'b1) begin
      fail($sformatf("purge full: purges %b after the second return of page %0d",
                     u_alloc.purge_q, page_r));
    end
    if (u_alloc.page_returns_q[page_r] !== 8'd2 || u_alloc.page_waiting_q[page_r] !== 3'b011) begin
      fail($sformatf("purge full: page %0d return count %0d, waiting %b after its second return",
                     page_r, u_alloc.page_returns_q[page_r], u_alloc.page_waiting_q[page_r]));
    end

    // A level 1 command while the purge drops stale heads
    command_seq++;
    tag = random_tag(0);
    if (!(u_alloc.fifo_head_stale[0] === 1'b1 && u_alloc.purge_q[0] === 1'b1)) begin
      fail("purge full: the level 1 head is not stale when the command starts");
    end
    for (int attempt = 0; attempt < 3; attempt++) begin
      bit failed = 1'b0;
      for (int index = 0; index < ListEntries && !failed; index++) begin
        request_tagged(0, tag, answer);
        if (answer == AllocStale) stale_answers++;
        if (answer != AllocGranted) failed = 1'b1;
      end
      idle(6);
      if (!failed) begin
        settle();
        break;
      end
      cancel();
      timed_retry_wait("purge full", purge_retry_wait, allowed, longest, moves);
    end
    quiet();
    grace_end();
    check_quiet("purge full");
    if (stale_answers != 1) begin
      fail($sformatf("purge full: level 1 command answered stale %0d times", stale_answers));
    end
    if (u_alloc.page_returns_q[page_r] !== '0 || u_alloc.page_waiting_q[page_r] !== '0) begin
      fail($sformatf("purge full: page %0d still counts %0d returns", page_r,
                     u_alloc.page_returns_q[page_r]));
    end
    $display("purge full: retry waited %0d cycles, %0d entries and %0d moves ahead, bound %0d",
             purge_retry_wait, longest, moves, allowed);
  endtask

  // Directed: the longest purge of one FIFO. Level 1 holds every block and gives back 32 whole
  // pages, its current page and all but one block of each other page, a block of a returning
  // page and one of a kept page in turn, so stale and current entries alternate over the whole
  // FIFO. The releases push in every cycle, which holds off every move, so the purge still has
  // almost the whole FIFO ahead when they end. A level 1 command then meets a stale head, and
  // its retry must come within the bound.
  task automatic directed_purge_longest();
    /*verilator no_inline_task*/
    alloc_answer_e answer;
    owner_tag_t tag;
    int stale_blocks[$];
    int current_blocks[$];
    int returned_pages = 0;
    int current;
    int waited;
    int allowed;
    int longest;
    int moves;
    fill_level(0);
    quiet();
    if (level_live[0] != Blocks) begin
      fail($sformatf("purge longest: level 1 owns %0d blocks", level_live[0]));
      return;
    end
    current = current_page[0];
    for (int page = 0; page < Pages; page++) begin
      if (page != current && returned_pages < Pages / 2) begin
        returned_pages++;
        for (int block = page * PageBlocks; block < (page + 1) * PageBlocks; block++) begin
          stale_blocks.push_back(block);
        end
      end else begin
        for (int block = page * PageBlocks; block < (page + 1) * PageBlocks; block++) begin
          if (page == current || block != (page + 1) * PageBlocks - 1) begin
            current_blocks.push_back(block);
          end
        end
      end
    end
    foreach (stale_blocks[index]) begin
      release_block(stale_blocks[index], owner_tag[stale_blocks[index]]);
      if (index < current_blocks.size()) begin
        release_block(current_blocks[index], owner_tag[current_blocks[index]]);
      end
    end

    // Request when a current head is picked with a stale entry behind it, so that the decision
    // two cycles on meets the stale entry at the head
    waited = 0;
    while (!(landings.size() == 0 && u_alloc.blocks_fifo_push.valid === 1'b0
             && u_alloc.move_pick[0] === 1'b1 && u_alloc.fifo_recirculate[0] === 1'b0
             && fifo[0].size() > 1 && !entry_current(fifo[0][1]))) begin
      tick();
      if (++waited > 64) begin
        fail("purge longest: no pick of a current head after the releases");
        return;
      end
    end
    command_seq++;
    tag = random_tag(0);
    request_tagged(0, tag, answer);
    if (answer != AllocStale) begin
      fail($sformatf("purge longest: the command was answered %s", answer.name()));
    end
    idle(6);
    cancel();
    timed_retry_wait("purge longest", waited, allowed, longest, moves);

    // The case must stay what it is meant to be, a full FIFO with every other entry current and a
    // wait close to the bound
    if (longest < Blocks - 2 * PageBlocks || moves < Blocks / 2 - 2 * PageBlocks
        || waited + PageBlocks < allowed) begin
      fail($sformatf("purge longest: %0d entries and %0d moves ahead, wait %0d of %0d cycles",
                     longest, moves, waited, allowed));
    end
    request_tagged(0, tag, answer);
    if (answer != AllocGranted) begin
      fail($sformatf("purge longest: the retry was answered %s", answer.name()));
    end
    idle(6);
    settle();
    quiet();
    grace_end();
    check_quiet("purge longest");
    $display("purge longest: retry waited %0d cycles, %0d entries and %0d moves ahead, bound %0d",
             waited, longest, moves, allowed);
  endtask

  // Directed: a move while the FIFO holds two entries. Level 1 gives back all of page C but
  // its last block, then one block of page D and then C's last block. The purge drops C's
  // entries up to D's, moves D's entry with one entry behind it, and ends at C's last entry.
  task automatic directed_purge_short(ref int level1_pages[$]);
    /*verilator no_inline_task*/
    int page_c;
    int block_d;
    if (level1_pages.size() < 2) begin
      fail("purge short: not enough whole pages");
      return;
    end
    page_c = level1_pages.pop_front();
    block_d = level1_pages.pop_front() * PageBlocks;
    if (fifo[0].size() != 0) fail($sformatf("purge short: level 1 FIFO holds %0d entries",
                                            fifo[0].size()));
    short_moves = 0;
    quiet();
    for (int block = page_c * PageBlocks; block < (page_c + 1) * PageBlocks - 1; block++) begin
      release_block(block, owner_tag[block]);
    end
    release_block(block_d, owner_tag[block_d]);
    release_block((page_c + 1) * PageBlocks - 1, owner_tag[(page_c + 1) * PageBlocks - 1]);
    check_quiet("purge short");
    if (short_moves == 0) fail("purge short: no move with fewer than four entries");
    if (fifo[0].size() != 1 || fifo[0][0].block != block_d || page_owner[page_c] != 0) begin
      fail($sformatf("purge short: level 1 FIFO holds %0d entries", fifo[0].size()));
    end
    own_blocks(0, level_live[0] + 1);
    check_quiet("purge short, D taken back");
  endtask

  // Directed: reset in the middle of a purge move. Level 1 gives back one block of page 1 and
  // then all of page 0, so the purge of page 0 moves page 1's entry. Reset falls in the move's
  // cycle, and a fill and release of level 1 after it must find nothing left of the purge.
  task automatic directed_reset_in_purge();
    /*verilator no_inline_task*/
    int waited = 0;
    own_blocks(0, 200);
    own_blocks(0, 2 * PageBlocks + 1);
    quiet();
    if (page_owner[0] != 1 || page_owner[1] != 1 || current_page[0] != 2) begin
      fail("reset in purge: level 1 does not own pages 0 and 1 beside its current page");
      return;
    end
    release_block(PageBlocks, owner_tag[PageBlocks]);
    for (int block = 0; block < PageBlocks; block++) release_block(block, owner_tag[block]);
    while (u_alloc.fifo_recirculate[0] !== 1'b1 && waited++ < 1000) tick();
    if (u_alloc.fifo_recirculate[0] !== 1'b1 || u_alloc.purge_q[0] !== 1'b1) begin
      fail("reset in purge: no move in the purge of page 0");
      return;
    end
    rst_n = 1'b0;
    start_pool(Pages);
    if (u_alloc.purge_q !== '0 || u_alloc.move_q !== '0 || u_alloc.fifo_count[0] !== '0) begin
      fail("reset in purge: purge state left after the reset");
    end
    own_blocks(0, 200);
    own_blocks(0, 2 * PageBlocks + 1);
    release_all(100);
    check_quiet("reset in purge, refilled and released");
    if (total_live != 0) begin
      fail($sformatf("reset in purge: model still holds %0d blocks", total_live));
    end
  endtask

  task automatic run_purge_cases();
    /*verilator no_inline_task*/
    int level1_pages[$];
    int level2_pages[$];
    purge_extends = 0;
    purge_keeps = 0;
    return_moves = 0;
    // own_blocks gives up after 40 passes, so the targets grow in steps
    for (int count = 200; count < 19 * PageBlocks; count += 200) own_blocks(0, count);
    own_blocks(0, 19 * PageBlocks);
    for (int count = 200; count < 5 * PageBlocks; count += 200) own_blocks(1, count);
    own_blocks(1, 5 * PageBlocks);
    quiet();
    whole_pages(0, level1_pages);
    whole_pages(1, level2_pages);
    for (int gap = 0; gap < 4; gap++) directed_purge_overlap(gap, level1_pages, level2_pages);
    directed_purge_short(level1_pages);
    release_all(100);
    if (total_live != 0) fail($sformatf("model still holds %0d blocks", total_live));
    fill_all();
    check_quiet("purge overlap, refilled");
    release_all(100);
    check_quiet("purge overlap, all released");
  endtask

  task automatic run_purge_full();
    /*verilator no_inline_task*/
    directed_purge_full();
    release_all(100);
    if (total_live != 0) fail($sformatf("model still holds %0d blocks", total_live));
    fill_all();
    check_quiet("purge full, refilled");
  endtask

  task automatic run_purge_longest();
    /*verilator no_inline_task*/
    directed_purge_longest();
    release_all(100);
    if (total_live != 0) fail($sformatf("model still holds %0d blocks", total_live));
  endtask

  // The purge cases above must have reached every branch of the end rule
  task automatic check_purge_coverage();
    /*verilator no_inline_task*/
    if (purge_extends == 0 || purge_keeps == 0 || return_moves == 0) begin
      fail($sformatf("purge ends moved out %0d times, kept %0d times, %0d returns beside a move",
                     purge_extends, purge_keeps, return_moves));
    end
    $display("purge ends moved out %0d, kept %0d, returns beside a move of their page %0d",
             purge_extends, purge_keeps, return_moves);
  endtask
