// Stale flag checks of the spare allocator unit test, included in arl_tb_spare_alloc

  // Return timing against the head buffers, summed over the FIFOs
  int flag_arrive_returns[Levels] = '{default: 0};
  int flag_in_flight_returns[Levels] = '{default: 0};
  int flag_held_returns[Levels] = '{default: 0};
  int flag_move_returns[Levels] = '{default: 0};
  int flag_pick_returns = 0;

  // Every held entry's flag must equal the generation compare and the read error, in every
  // cycle and in every slot. The checker bound to the allocator only sees the first two slots.
  for (genvar level = 0; level < Levels; level++) begin : gen_flag_watch
    always @(posedge clk) begin
      arl_alloc_pkg::recycle_entry_t entry;
      int page;
      bit expected;
      bit held_current;
      if (rst_n === 1'b1) begin
        held_current = 1'b0;
        for (int slot = 0; slot < int'(u_alloc.gen_fifo[level].u_fifo.head_count_q); slot++) begin
          entry = u_alloc.gen_fifo[level].u_fifo.head_q[slot].entry;
          page = int'(arl_alloc_pkg::block_page(entry.block));
          expected = u_alloc.gen_fifo[level].u_fifo.head_q[slot].error
              || entry.generation != u_alloc.page_generation_q[page];
          if (u_alloc.gen_fifo[level].u_fifo.head_q[slot].stale !== expected) begin
            fail($sformatf("flags: level %0d slot %0d holds block %0d with flag %0b, expected %0b",
                           level + 1, slot, entry.block,
                           u_alloc.gen_fifo[level].u_fifo.head_q[slot].stale, expected));
          end
          if (u_alloc.page_return === 1'b1 && page == int'(u_alloc.return_page) && !expected) begin
            held_current = 1'b1;
          end
        end
        if (held_current) flag_held_returns[level]++;

        // An entry that reads back correct and current in its page's return cycle
        entry = u_alloc.gen_fifo[level].u_fifo.read_entry;
        page  = int'(arl_alloc_pkg::block_page(entry.block));
        if (u_alloc.page_return === 1'b1 && u_alloc.gen_fifo[level].u_fifo.read_pending_q === 1'b1
            && u_alloc.gen_fifo[level].u_fifo.read_uncorrectable === 1'b0
            && page == int'(u_alloc.return_page)
            && entry.generation == u_alloc.page_generation_q[page]) begin
          flag_arrive_returns[level]++;
        end

        // An entry read in its page's return cycle, arriving one cycle later
        if (u_alloc.return_q === 1'b1 && u_alloc.gen_fifo[level].u_fifo.read_pending_q === 1'b1
            && u_alloc.gen_fifo[level].u_fifo.read_uncorrectable === 1'b0
            && page == int'(u_alloc.return_page_q)
            && entry.generation == u_alloc.page_generation_q[page] - 1'b1) begin
          flag_in_flight_returns[level]++;
        end

        // A purge move of an entry of the page that returns in the move's cycle
        if (u_alloc.page_return === 1'b1 && u_alloc.fifo_recirculate[level] === 1'b1
            && int'(arl_alloc_pkg::block_page(u_alloc.move_entry_q.block))
            == int'(u_alloc.return_page)) begin
          flag_move_returns[level]++;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n === 1'b1 && u_alloc.page_return === 1'b1 && u_alloc.move_pick != '0
        && int'(arl_alloc_pkg::block_page(u_alloc.move_pick_entry.block))
        == int'(u_alloc.return_page)) begin
      flag_pick_returns++;
    end
  end

  function automatic int level_sum(int counts[Levels]);
    int sum = 0;
    foreach (counts[level]) sum += counts[level];
    return sum;
  endfunction

  // The runs above must have met a return in each of these cycles
  task automatic check_flag_coverage();
    /*verilator no_inline_task*/
    $display("flags: returns met %0d arriving, %0d in flight, %0d held, %0d moved, %0d picked",
             level_sum(flag_arrive_returns), level_sum(flag_in_flight_returns),
             level_sum(flag_held_returns), level_sum(flag_move_returns), flag_pick_returns);
    if (level_sum(flag_arrive_returns) == 0) fail("flags: no entry arrived in its page's return");
    if (level_sum(flag_in_flight_returns) == 0) begin
      fail("flags: no entry was read in its page's return cycle");
    end
    if (level_sum(flag_held_returns) == 0) fail("flags: no held entry met its page's return");
    if (level_sum(flag_move_returns) == 0) fail("flags: no move met its page's return");
    if (flag_pick_returns == 0) fail("flags: no move pick met its page's return");
  endtask
