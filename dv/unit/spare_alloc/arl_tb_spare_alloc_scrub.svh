// Scrub hold in front of the allocator, the background scrub walk, and the scrub tests of
// held reads and dead words

  // Hold shared with the statistics in the block. No statistics unit is here, so nothing else
  // takes a read, and the scrubber's reports are not used.
  /* verilator lint_off UNUSEDSIGNAL */
  logic hold_scrubber_taken;
  logic hold_scrubber_pass;
  /* verilator lint_on UNUSEDSIGNAL */

  arl_scrub_hold u_hold (
      .clk                (clk),
      .rst_n              (rst_n),
      .tap_hold_target    (tap_alloc_target),
      .alloc_hold_taken   (alloc_hold_taken),
      .stats_hold_taken   (1'b0),
      .hold_unit_access   (hold_alloc_access),
      .hold_scrubber_taken(hold_scrubber_taken),
      .hold_scrubber_pass (hold_scrubber_pass)
  );

  // Background walk over the four allocator tables, as the scrubber names them: in order, with
  // at most ScrubHeldReads reads waiting, and from an empty hold after a jump
  int walk_table = 0;
  int walk_addr = 0;
  bit walk_restart = 1'b1;
  bit walk_window = 1'b0;
  int walk_last_table = 3;
  bit walk_done = 1'b0;

  function automatic scrub_target_t background_target();
    scrub_target_t target;
    target = '{table_id: table_id_t'(ScrubTableNone), addr: '0};
    if (walk_done || u_hold.count_q >= ScrubHeldReads || (walk_restart && u_hold.count_q != 0)) begin
      return target;
    end
    walk_restart = 1'b0;
    target = '{
        table_id: table_id_t'({UnitAlloc, 4'(MemAllocState + 4'(walk_table))}),
        addr: TableWriteAddrWidth'(walk_addr)
    };
    walk_addr++;
    if (walk_addr == Blocks) begin
      walk_addr = 0;
      if (walk_window && walk_table == walk_last_table) begin
        walk_done = 1'b1;
      end else if (walk_table == 3) begin
        // The hold's walk goes on to the statistics tables, which this walk skips
        walk_table = 0;
        walk_restart = 1'b1;
      end else begin
        walk_table++;
      end
    end
    return target;
  endfunction

  // Scrub reads of every word, and cycles in which a presented read waited
  int scrub_read_count[4][Blocks];
  int scrub_stalls[4];
  bit scrub_recording = 1'b0;

  always @(posedge clk) begin
    if (rst_n && scrub_recording) begin
      if (u_alloc.u_blocks.u_state.u_scrub_port.port_mem_read) begin
        scrub_read_count[0][u_alloc.u_blocks.u_state.u_scrub_port.port_mem_addr]++;
      end
      if (u_alloc.gen_fifo[0].u_fifo.u_ring.u_scrub_port.port_mem_read) begin
        scrub_read_count[1][u_alloc.gen_fifo[0].u_fifo.u_ring.u_scrub_port.port_mem_addr]++;
      end
      if (u_alloc.gen_fifo[1].u_fifo.u_ring.u_scrub_port.port_mem_read) begin
        scrub_read_count[2][u_alloc.gen_fifo[1].u_fifo.u_ring.u_scrub_port.port_mem_addr]++;
      end
      if (u_alloc.gen_fifo[2].u_fifo.u_ring.u_scrub_port.port_mem_read) begin
        scrub_read_count[3][u_alloc.gen_fifo[2].u_fifo.u_ring.u_scrub_port.port_mem_addr]++;
      end
      if (hold_alloc_access.target.table_id.unit == UnitAlloc && !alloc_hold_taken) begin
        scrub_stalls[int'(hold_alloc_access.target.table_id.mem)]++;
      end
    end
  end

  // No scrub event after a scrub of this word
  task automatic expect_clean_scrub(string what, logic [7:0] table_id, int addr);
    /*verilator no_inline_task*/
    scrub_once(table_id, addr);
    idle(8);
    if (scrub_events.size() != 0) begin
      fail($sformatf("%s: %0d scrub events on a later pass of table %h word %0d", what,
                     scrub_events.size(), table_id, addr));
    end
    scrub_events.delete();
  endtask

  // Ring position behind the read pointer: holds no entry, so an uncorrectable word there is
  // cleared after one event
  task automatic directed_dead_ring();
    /*verilator no_inline_task*/
    int addr;
    logic [EntryCodeWidth-1:0] planted;
    logic [EntryCodeWidth-1:0] cleared;
    quiet();
    scrub_events.delete();
    owner_events.delete();
    addr = (u_alloc.gen_fifo[0].u_fifo.read_ptr_q + Blocks - 1) % Blocks;
    if (u_alloc.gen_fifo[0].u_fifo.ram_count_q == Blocks) fail("dead ring: level 1 ring is full");
    encoder_entry = '0;
    #1;
    cleared = encoder_entry_code;
    planted = ring_word(0, addr);
    planted[1] ^= 1'b1;
    planted[9] ^= 1'b1;
    set_ring_word(0, addr, planted);
    scrub_once({UnitAlloc, MemAllocFifoFirst}, addr);
    expect_scrub_event("dead ring word", {UnitAlloc, MemAllocFifoFirst}, addr, 1'b1);
    if (ring_word(0, addr) !== cleared) fail("dead ring: uncorrectable word not cleared");
    expect_clean_scrub("dead ring word", {UnitAlloc, MemAllocFifoFirst}, addr);
    expect_clean_scrub("dead ring word", {UnitAlloc, MemAllocFifoFirst}, addr);
    if (owner_events.size() != 0) fail("dead ring: the allocator read the cleared word");
    $display("dead ring word: position %0d behind the read pointer cleared after one event", addr);
  endtask

  // State words in a software page and in a pool page that no level holds are cleared after
  // one event. A free block's word in a held page is live and stays.
  task automatic directed_dead_state();
    /*verilator no_inline_task*/
    int blocks[3];
    int free_page;
    logic [StateCodeWidth-1:0] planted;
    logic [StateCodeWidth-1:0] cleared;
    logic [StateCodeWidth-1:0] clean;
    quiet();
    scrub_events.delete();
    free_page = -1;
    for (int page = 0; page < pool_size; page++) begin
      if (page_owner[page] == 0) free_page = page;
    end
    blocks[0] = pool_size * PageBlocks + $urandom_range(Blocks - pool_size * PageBlocks - 1);
    blocks[1] = (free_page < 0) ? -1 : free_page * PageBlocks + $urandom_range(PageBlocks - 1);
    blocks[2] = -1;
    for (int block = 0; block < pool_size * PageBlocks; block++) begin
      if (page_owner[page_of(block)] != 0 && state[block] != Owned && state[block] != Tentative
          && state[block] != Grace) begin
        blocks[2] = block;
      end
    end
    if (blocks[1] < 0) fail("dead state: no pool page without a level");
    if (blocks[2] < 0) fail("dead state: no free block in a held page");
    encoder_state = '0;
    #1;
    cleared = encoder_state_code;
    for (int index = 0; index < 3; index++) begin
      string what = (index == 0) ? "software page" : (index == 1) ? "free pool page"
          : "free block of a held page";
      if (blocks[index] < 0) continue;
      clean = state_word(blocks[index]);
      planted = clean;
      planted[2] ^= 1'b1;
      planted[11] ^= 1'b1;
      set_state_word(blocks[index], planted);
      scrub_once({UnitAlloc, MemAllocState}, blocks[index]);
      expect_scrub_event(what, {UnitAlloc, MemAllocState}, blocks[index], 1'b1);
      if (index < 2) begin
        if (state_word(blocks[index]) !== cleared) begin
          fail($sformatf("dead state, %s: block %0d not cleared", what, blocks[index]));
        end
        expect_clean_scrub(what, {UnitAlloc, MemAllocState}, blocks[index]);
        expect_clean_scrub(what, {UnitAlloc, MemAllocState}, blocks[index]);
      end else begin
        if (state_word(blocks[index]) !== planted) begin
          fail($sformatf("dead state, %s: block %0d rewritten", what, blocks[index]));
        end
        set_state_word(blocks[index], clean);
      end
    end
    $display("dead state words: software block %0d and free pool block %0d cleared, block %0d kept",
             blocks[0], blocks[1], blocks[2]);
  endtask

  // Held reads under bursts: the walk covers the state RAM and level 1's ring once, while a
  // release comes in every cycle and a purge passes over a few thousand level 1 FIFO entries.
  // Every word must be read exactly once.
  task automatic directed_scrub_bursts();
    /*verilator no_inline_task*/
    int released;
    int queued[$];
    int kept[$];
    bit keep[Blocks];
    int waited;
    int misses;
    int drained;

    // Level 1 gives back every block, its current page last, but keeps the last block of each
    // other page, so no page goes back to the pool yet
    quiet();
    for (int page = 0; page < Pages; page++) begin
      int last = -1;
      for (int block = page * PageBlocks; block < (page + 1) * PageBlocks; block++) begin
        keep[block] = 1'b0;
        if (state[block] == Owned && block_level[block] == 0) last = block;
      end
      if (last >= 0 && page != current_page[0]) begin
        keep[last] = 1'b1;
        kept.push_back(last);
      end
    end
    for (int pass_index = 0; pass_index < 2; pass_index++) begin
      for (int block = 0; block < Blocks; block++) begin
        if (state[block] == Owned && block_level[block] == 0 && !keep[block]
            && ((page_of(block) == current_page[0]) == (pass_index == 1))) begin
          release_block(block, owner_tag[block]);
          queued.push_back(block);
        end
      end
    end
    quiet();
    if (u_alloc.gen_fifo[0].u_fifo.count_q < 1000) begin
      fail($sformatf("bursts: only %0d level 1 FIFO entries", u_alloc.gen_fifo[0].u_fifo.count_q));
    end

    // Walk the state RAM and level 1's ring from an empty hold
    background_scrub = 1'b0;
    while (u_hold.count_q != 0) tick();
    foreach (scrub_read_count[table_index, addr]) scrub_read_count[table_index][addr] = 0;
    scrub_stalls = '{default: 0};
    walk_table = 0;
    walk_addr = 0;
    walk_restart = 1'b1;
    walk_window = 1'b1;
    walk_last_table = 1;
    walk_done = 1'b0;
    scrub_recording = 1'b1;
    background_scrub = 1'b1;

    // A release in every cycle, accepted for the blocks of levels 2 and 3 and refused for the
    // blocks that level 1 gave back
    released = 0;
    for (int block = 0; block < Blocks && released < 3000; block++) begin
      if (state[block] == Owned && block_level[block] != 0) begin
        release_block(block, owner_tag[block]);
        released++;
      end
    end
    foreach (queued[index]) begin
      if (released >= 3000) break;
      release_block(queued[index], owner_tag[queued[index]]);
      released++;
    end
    quiet();

    // Once the walk is in level 1's ring, the kept blocks go back, so the old pages return and
    // the purge passes over the ring, with refused releases of the queued blocks in every cycle
    waited = 0;
    while (!(walk_table == 1 && walk_addr > 200) && !walk_done && waited < 200_000) begin
      tick();
      waited++;
    end
    drained = u_alloc.gen_fifo[0].u_fifo.count_q;
    quiet();
    foreach (kept[index]) release_block(kept[index], owner_tag[kept[index]]);
    foreach (queued[index]) begin
      if (index >= 2000) break;
      release_block(queued[index], owner_tag[queued[index]]);
    end
    wait_retry_ready();
    drained -= u_alloc.gen_fifo[0].u_fifo.count_q;

    // Finish the walk and let the hold empty
    waited = 0;
    while ((!walk_done || u_hold.count_q != 0) && waited < 400_000) begin
      tick();
      waited++;
    end
    background_scrub = 1'b0;
    idle(8);
    scrub_recording = 1'b0;
    if (!walk_done) fail("bursts: the scrub walk did not finish");

    misses = 0;
    for (int table_index = 0; table_index < 4; table_index++) begin
      for (int addr = 0; addr < Blocks; addr++) begin
        int expected = (table_index <= 1) ? 1 : 0;
        if (scrub_read_count[table_index][addr] != expected) begin
          if (misses < 8) begin
            fail($sformatf("bursts: table %0d word %0d read %0d times", table_index, addr,
                           scrub_read_count[table_index][addr]));
          end
          misses++;
        end
      end
    end
    if (scrub_stalls[0] < 1000 || scrub_stalls[1] < 1000) begin
      fail($sformatf("bursts: held reads waited only %0d cycles on the state RAM and %0d on the ring",
                     scrub_stalls[0], scrub_stalls[1]));
    end
    if (drained < 1000) fail($sformatf("bursts: only %0d entries drained", drained));
    $display("scrub bursts: %0d releases, %0d entries drained, reads waited %0d cycles on the state RAM and %0d on the ring, %0d words read other than once",
             released, drained, scrub_stalls[0], scrub_stalls[1], misses);

    // Back to the whole walk
    walk_window = 1'b0;
    walk_done = 1'b0;
    walk_table = 0;
    walk_addr = 0;
    walk_restart = 1'b1;
  endtask
