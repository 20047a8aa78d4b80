// Spare block allocator.
// A block request is answered two cycles after it arrives: from the head of the level's recycle
// FIFO when that entry is current, else from the next unused block of the level's current page,
// else from the first page of the shared pool, which then becomes the level's current page. Every
// page counts its live blocks, and a page other than its level's current page goes back to the
// pool with a new generation once that count is zero, which makes its FIFO entries stale. The pool
// holds pages 0 to regs_pool_size - 1 only, and we never grant in or write the owner of the others.
// A return also starts a background purge of the page's entries from every FIFO that holds some,
// in the next cycle.
module arl_spare_alloc
  import arl_pkg::*;
  import arl_walk_pkg::*;
  import arl_alloc_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  alloc_request_t        [ SpareLevels-1:0] walk_alloc_request,
    output alloc_response_t       [ SpareLevels-1:0] alloc_walk_response,
    input  alloc_free_t           [ SpareLevels-1:0] walk_alloc_free,
    input  logic                                     walker_alloc_settle,
    input  logic                                     walker_alloc_cancel,
    input  logic                                     walker_alloc_grace_end,
    output logic                                     alloc_walker_retry_ready,
    input  logic                  [SparePageWidth:0] regs_pool_size,
    input  alloc_release_t                           cp_alloc_release,
    output alloc_release_result_t                    alloc_cp_release_result,
    output alloc_report_t                            alloc_cp_report,
    output owner_write_t                             alloc_mem_owner_write,
    output alloc_stats_t                             alloc_regs_stats,
    input  access_slot_t                             hold_alloc_access,
    output logic                                     alloc_hold_taken,
    output logic                                     init_done,
    output ecc_event_t                               ecc_event,
    output ecc_event_t                               scrub_event
);

  localparam int unsigned LevelIndexWidth = 2;
  localparam logic [PageLiveWidth-1:0] PageFull = PageLiveWidth'(PageBlocks);

  // Request stage
  logic request_valid_q;
  logic [LevelIndexWidth-1:0] request_index_q;
  owner_tag_t request_tag_q;
  logic request_valid;
  logic [LevelIndexWidth-1:0] request_index;

  always_comb begin
    request_valid = 1'b0;
    request_index = '0;
    for (int level = SpareLevels - 1; level >= 0; level--) begin
      if (walk_alloc_request[level].valid) begin
        request_valid = 1'b1;
        request_index = LevelIndexWidth'(level);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_valid_q <= 1'b0;
      request_index_q <= '0;
    end else begin
      request_valid_q <= request_valid;
      request_index_q <= request_index;
    end
  end

  always_ff @(posedge clk) begin
    if (request_valid) begin
      request_tag_q <= walk_alloc_request[request_index].tag;
    end
  end

  // Page table
  logic [SparePages-1:0] page_owned_q;
  logic [SparePages-1:0][PageLiveWidth-1:0] page_live_q;
  logic [SparePages-1:0][GenerationWidth-1:0] page_generation_q;
  logic [SparePages-1:0][GenerationWidth-1:0] page_returns_q;
  logic [SparePages-1:0][SpareLevels-1:0] page_waiting_q;

  // Page return
  logic return_found;
  logic [SparePageWidth-1:0] return_page;
  logic page_return;

  // Current page of every level
  logic [SpareLevels-1:0] current_valid_q;
  logic [SpareLevels-1:0][SparePageWidth-1:0] current_page_q;
  logic [SpareLevels-1:0][PageLiveWidth-1:0] current_next_q;

  // Purge of the entries of returned pages
  logic [SpareLevels-1:0] purge_q;
  logic [SpareLevels-1:0][FifoCountWidth-1:0] purge_last_q;
  logic return_q;
  logic [SparePageWidth-1:0] return_page_q;
  logic [SpareLevels-1:0] move_q;
  recycle_entry_t move_entry_q;

  // Scrub reads, one of the four RAMs takes each
  access_slot_t scrub_access;
  logic [SpareLevels:0] scrub_taken;

  assign scrub_access = hold_alloc_access;
  assign alloc_hold_taken = |scrub_taken;

  // Recycle FIFOs
  block_push_t blocks_fifo_push;
  logic blocks_waiting;
  recycle_entry_t push_entry;
  logic [SpareBlockWidth-1:0] push_block;
  logic [SpareLevels-1:0] level_push;
  logic [SpareLevels-1:0] fifo_recirculate;
  logic [SpareLevels-1:0] fifo_push;
  logic [SpareLevels-1:0] fifo_pop;
  logic [SpareLevels-1:0] fifo_push_stale;
  logic [SpareLevels-1:0] fifo_head_valid;
  recycle_entry_t [SpareLevels-1:0] fifo_head;
  // The head's error flag is folded into its stale flag, and only the checker reads it alone
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SpareLevels-1:0] fifo_head_error;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SpareLevels-1:0] fifo_head_marked;
  logic [SpareLevels-1:0] fifo_next_valid;
  recycle_entry_t [SpareLevels-1:0] fifo_next;
  logic [SpareLevels-1:0] fifo_next_marked;
  logic [SpareLevels-1:0] fifo_head_stale;
  logic [SpareLevels-1:0] fifo_empty;
  logic [SpareLevels-1:0][FifoCountWidth-1:0] fifo_count;
  ecc_event_t [SpareLevels-1:0] fifo_ecc_event;
  ecc_event_t [SpareLevels-1:0] fifo_scrub_event;
  logic [SpareLevels-1:0] fifo_init_done;
  ecc_event_t blocks_ecc_event;
  ecc_event_t blocks_scrub_event;
  logic blocks_init_done;

  // A moved entry keeps its own generation, which is stale if its page went back to the pool
  // in the cycle of the pick
  assign push_block = (|fifo_recirculate) ? move_entry_q.block : blocks_fifo_push.block;

  assign push_entry = (|fifo_recirculate) ? move_entry_q : '{
          block: blocks_fifo_push.block,
          generation: page_generation_q[block_page(blocks_fifo_push.block)]
      };

  for (genvar level = 0; level < SpareLevels; level++) begin : gen_fifo
    assign level_push[level] = blocks_fifo_push.valid
        && (blocks_fifo_push.level == SpareLevelWidth'(level + 1));
    assign fifo_push[level] = level_push[level] || fifo_recirculate[level];

    // A moved entry takes the verdict of the head that it leaves
    assign fifo_push_stale[level] = fifo_recirculate[level] && fifo_head_stale[level];

    arl_spare_alloc_fifo #(
        .TableId({UnitAlloc, 4'(MemAllocFifoFirst + 4'(level))})
    ) u_fifo (
        .clk            (clk),
        .rst_n          (rst_n),
        .push           (fifo_push[level]),
        .push_entry     (push_entry),
        .push_stale     (fifo_push_stale[level]),
        .pop            (fifo_pop[level]),
        .page_generation(page_generation_q),
        .page_return    (page_return),
        .return_page    (return_page),
        .head_valid     (fifo_head_valid[level]),
        .head_entry     (fifo_head[level]),
        .head_error     (fifo_head_error[level]),
        .head_stale     (fifo_head_marked[level]),
        .next_valid     (fifo_next_valid[level]),
        .next_entry     (fifo_next[level]),
        .next_stale     (fifo_next_marked[level]),
        .empty          (fifo_empty[level]),
        .count          (fifo_count[level]),
        .scrub_access   (scrub_access),
        .init_done      (fifo_init_done[level]),
        .ecc_event      (fifo_ecc_event[level]),
        .scrub_event    (fifo_scrub_event[level]),
        .scrub_taken    (scrub_taken[level+1])
    );

    // An entry whose page went back to the pool since it was pushed is stale. An entry that
    // read back uncorrectable is treated the same way and dropped. The FIFO keeps both in a
    // flop beside the entry, so the pop and the decision see no generation compare.
    assign fifo_head_stale[level] = fifo_head_valid[level] && fifo_head_marked[level];
  end

  // Pages at and above the pool size belong to software. The size changes only during init, so
  // the mask is registered off the decision path.
  logic [SparePages-1:0] page_pool_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      page_pool_q <= '0;
    end else begin
      for (int page = 0; page < SparePages; page++) begin
        page_pool_q[page] <= (SparePageWidth + 1)'(page) < regs_pool_size;
      end
    end
  end

  // Pool pick. A page whose generation could alias a waiting FIFO entry stays in the pool.
  logic [SparePages-1:0] page_takeable;
  logic pool_found;
  logic [SparePageWidth-1:0] pool_page;

  always_comb begin
    for (int page = 0; page < SparePages; page++) begin
      page_takeable[page] = !page_owned_q[page] && (page_returns_q[page] != ReturnsLimit);
    end
    pool_found = 1'b0;
    pool_page  = '0;
    for (int page = SparePages - 1; page >= 0; page--) begin
      if (page_takeable[page] && page_pool_q[page]) begin
        pool_found = 1'b1;
        pool_page  = SparePageWidth'(page);
      end
    end
  end

  // Parked pool pages. Every entry of a pool page is stale, so a purge is removing them already.
  logic [SparePages-1:0] page_parked;
  logic parked_found;

  always_comb begin
    for (int page = 0; page < SparePages; page++) begin
      page_parked[page] = !page_owned_q[page] && page_pool_q[page]
          && (page_returns_q[page] == ReturnsLimit);
    end
    parked_found = |page_parked;
  end

  // Decision
  logic [LevelIndexWidth-1:0] level;
  logic current_open;
  alloc_answer_e answer;
  logic grant_valid;
  logic [SpareBlockWidth-1:0] grant_block;
  logic grant_from_current;
  logic take_page;

  assign level = request_index_q;
  assign current_open = current_valid_q[level] && (current_next_q[level] != PageFull);

  always_comb begin
    answer = AllocEmpty;
    grant_valid = 1'b0;
    grant_block = '0;
    grant_from_current = 1'b0;
    take_page = 1'b0;
    if (request_valid_q) begin
      if (!fifo_empty[level]) begin
        // A head that is still being refilled counts as a drain in progress
        if (fifo_head_valid[level] && !fifo_head_stale[level]) begin
          answer = AllocGranted;
          grant_valid = 1'b1;
          grant_block = fifo_head[level].block;
        end else begin
          answer = AllocStale;
        end
      end else if (current_open) begin
        answer = AllocGranted;
        grant_valid = 1'b1;
        grant_block = {current_page_q[level], current_next_q[level][PageBlockWidth-1:0]};
        grant_from_current = 1'b1;
      end else if (pool_found) begin
        answer = AllocGranted;
        grant_valid = 1'b1;
        grant_block = {pool_page, PageBlockWidth'(0)};
        take_page = 1'b1;
      end else if (parked_found) begin
        answer = AllocStale;
      end else if (blocks_waiting || return_found) begin
        // A page that is due back counts like a block on its way. Its return waits for a cycle
        // without a decision, and the retry waits for the return.
        answer = AllocWait;
      end
    end
  end

  // Stale drain. A stale answer starts it, and it pops one stale head per cycle until the head
  // is current or the FIFO is empty.
  logic [SpareLevels-1:0] fifo_blocked;
  logic [SpareLevels-1:0] draining_q;

  for (genvar index = 0; index < SpareLevels; index++) begin : gen_drain
    assign fifo_blocked[index] = fifo_head_stale[index]
        || (!fifo_empty[index] && !fifo_head_valid[index]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        draining_q[index] <= 1'b0;
      end else if (request_valid_q && answer == AllocStale && level == LevelIndexWidth'(index))
      begin
        draining_q[index] <= 1'b1;
      end else if (!fifo_blocked[index]) begin
        draining_q[index] <= 1'b0;
      end
    end

    assign fifo_pop[index] = fifo_recirculate[index] || (fifo_head_valid[index]
        && (fifo_head_stale[index] ? (draining_q[index] || purge_q[index])
        : (request_valid_q && (level == LevelIndexWidth'(index)))));
  end

  // Page return, in cycles without a decision so that a take and a return never meet
  logic [SparePages-1:0] page_current;
  logic [SparePages-1:0] page_returnable;

  always_comb begin
    for (int page = 0; page < SparePages; page++) begin
      page_current[page] = 1'b0;
      for (int index = 0; index < SpareLevels; index++) begin
        if (current_valid_q[index] && current_page_q[index] == SparePageWidth'(page)) begin
          page_current[page] = 1'b1;
        end
      end
      page_returnable[page] = page_owned_q[page] && (page_live_q[page] == '0)
          && !page_current[page];
    end
    return_found = 1'b0;
    return_page  = '0;
    for (int page = SparePages - 1; page >= 0; page--) begin
      if (page_returnable[page]) begin
        return_found = 1'b1;
        return_page  = SparePageWidth'(page);
      end
    end
  end

  assign page_return = return_found && !request_valid_q;

  // Waiting FIFO entries of every page. Each FIFO numbers its pushes and pops, and a page keeps
  // the number of its newest entry in each FIFO until the pop with that number. A dropped entry
  // therefore clears its page without its data, which may be the part that read back wrong.
  // The pop number is the push number less the FIFO's count, so it needs no register.
  logic [SpareLevels-1:0][FifoCountWidth-1:0] push_number_q;
  logic [SpareLevels-1:0][FifoCountWidth-1:0] pop_number;
  logic [SparePages-1:0][SpareLevels-1:0][FifoCountWidth-1:0] page_newest_q;
  logic [SparePages-1:0][SpareLevels-1:0] page_waiting_d;
  logic [SparePages-1:0][SpareLevels-1:0] page_newest_load;
  logic [SpareLevels-1:0] fifo_pop_accept;

  always_comb begin
    for (int index = 0; index < SpareLevels; index++) begin
      fifo_pop_accept[index] = fifo_pop[index] && fifo_head_valid[index];
      pop_number[index] = push_number_q[index] - fifo_count[index];
    end
    for (int page = 0; page < SparePages; page++) begin
      for (int index = 0; index < SpareLevels; index++) begin
        page_newest_load[page][index] = fifo_push[index]
            && (block_page(push_block) == SparePageWidth'(page));
        page_waiting_d[page][index] = page_waiting_q[page][index];
        if (fifo_pop_accept[index] && page_newest_q[page][index] == pop_number[index]) begin
          page_waiting_d[page][index] = 1'b0;
        end
        if (page_newest_load[page][index]) begin
          page_waiting_d[page][index] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_number_q  <= '0;
      page_waiting_q <= '0;
    end else begin
      page_waiting_q <= page_waiting_d;
      for (int index = 0; index < SpareLevels; index++) begin
        if (fifo_push[index]) begin
          push_number_q[index] <= push_number_q[index] + FifoCountWidth'(1);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int page = 0; page < SparePages; page++) begin
      for (int index = 0; index < SpareLevels; index++) begin
        if (page_newest_load[page][index]) begin
          page_newest_q[page][index] <= push_number_q[index];
        end
      end
    end
  end

  // Purge. A page that goes back to the pool makes each of its waiting entries stale. For every
  // FIFO that still holds one, the purge pops heads up to the page's newest entry there, drops
  // the stale ones and moves the current ones to the tail, as a stale drain cannot pass a current
  // head. The newest number is taken at the start, because a current entry of the page pushed
  // later, or moved to the tail, would otherwise keep the purge going. A later return moves the
  // end of a running purge out to its own newest entry when that one lies further back.
  // The purge starts one cycle after the return, from the registered page number, so that the
  // return's priority pick drives only the page table.
  logic [SpareLevels-1:0] purge_start;
  logic [SpareLevels-1:0] purge_end;
  logic [SpareLevels-1:0] purge_waiting;
  logic [SpareLevels-1:0] purge_newest_load;
  logic [SpareLevels-1:0][FifoCountWidth-1:0] purge_newest;
  logic [SpareLevels-1:0][FifoCountWidth-1:0] purge_kept_newest;
  logic [SpareLevels-1:0] purge_extend;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      return_q <= 1'b0;
    end else begin
      return_q <= page_return;
    end
  end

  always_ff @(posedge clk) begin
    if (page_return) begin
      return_page_q <= return_page;
    end
  end

  // A move of one of the page's entries in the start cycle gives the newest number. The newest
  // entry can also leave in that cycle, and then there is nothing to purge.
  always_comb begin
    for (int index = 0; index < SpareLevels; index++) begin
      purge_newest_load[index] = page_newest_load[return_page_q][index];
      purge_kept_newest[index] = page_newest_q[return_page_q][index];
      purge_newest[index] = purge_newest_load[index] ? push_number_q[index]
          : purge_kept_newest[index];
      purge_waiting[index] = return_q && page_waiting_q[return_page_q][index];
      purge_start[index] = purge_waiting[index] && (purge_newest_load[index]
          || !(fifo_pop_accept[index] && pop_number[index] == purge_kept_newest[index]));
      purge_end[index] = purge_q[index] && fifo_pop_accept[index]
          && (pop_number[index] == purge_last_q[index]);
      purge_extend[index] = !purge_q[index] || (pop_number[index] == purge_last_q[index])
          || ((purge_newest[index] - pop_number[index])
              > (purge_last_q[index] - pop_number[index]));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      purge_q <= '0;
    end else begin
      for (int index = 0; index < SpareLevels; index++) begin
        if (purge_start[index]) begin
          purge_q[index] <= 1'b1;
        end else if (purge_end[index]) begin
          purge_q[index] <= 1'b0;
        end
      end
    end
  end

  // The end number is read only while its purge runs. It is loaded without looking at this
  // cycle's pop, which only decides whether a purge starts. A start that a pop cancels leaves
  // the number of that pop, or the number of an idle FIFO.
  always_ff @(posedge clk) begin
    for (int index = 0; index < SpareLevels; index++) begin
      if (purge_waiting[index] && purge_extend[index]) begin
        purge_last_q[index] <= purge_newest[index];
      end
    end
  end

  // Purge moves. A current entry under purge is picked in one cycle and moved in the next: popped
  // from the head and pushed at the tail from the move register, in a cycle without a block push
  // and without a decision. When the pick's FIFO moves its head in the same cycle, the pick looks
  // at the entry behind it. A move that meets a push or a decision is dropped and picked again.
  recycle_entry_t [SpareLevels-1:0] move_candidate;
  logic [SpareLevels-1:0] move_candidate_current;
  logic [SpareLevels-1:0] purge_movable;
  logic [SpareLevels-1:0] move_pick;
  recycle_entry_t move_pick_entry;

  for (genvar index = 0; index < SpareLevels; index++) begin : gen_move
    logic next_current;

    assign fifo_recirculate[index] = move_q[index] && !blocks_fifo_push.valid && !request_valid_q;

    assign next_current = fifo_next_valid[index] && !fifo_next_marked[index];

    assign move_candidate[index] = fifo_recirculate[index] ? fifo_next[index] : fifo_head[index];
    assign move_candidate_current[index] = fifo_recirculate[index] ? next_current
        : (fifo_head_valid[index] && !fifo_head_stale[index]);
    assign purge_movable[index] = purge_q[index] && !purge_end[index]
        && move_candidate_current[index] && !request_valid_q;
  end

  always_comb begin
    move_pick = '0;
    move_pick_entry = move_candidate[0];
    for (int index = SpareLevels - 1; index >= 0; index--) begin
      if (purge_movable[index]) begin
        move_pick = '0;
        move_pick[index] = 1'b1;
        move_pick_entry = move_candidate[index];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      move_q <= '0;
    end else begin
      move_q <= move_pick;
    end
  end

  always_ff @(posedge clk) begin
    if (|move_pick) begin
      move_entry_q <= move_pick_entry;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      page_owned_q <= '0;
      page_live_q <= '0;
      page_generation_q <= '0;
      page_returns_q <= '0;
    end else begin
      for (int page = 0; page < SparePages; page++) begin
        if (grant_valid && block_page(grant_block) == SparePageWidth'(page)) begin
          if (!(blocks_fifo_push.valid && block_page(
                  blocks_fifo_push.block
              ) == SparePageWidth'(page))) begin
            page_live_q[page] <= page_live_q[page] + PageLiveWidth'(1);
          end
        end else if (blocks_fifo_push.valid && block_page(
                blocks_fifo_push.block
            ) == SparePageWidth'(page)) begin
          page_live_q[page] <= page_live_q[page] - PageLiveWidth'(1);
        end
        if (!(|page_waiting_d[page])) begin
          page_returns_q[page] <= '0;
        end else if (page_return && return_page == SparePageWidth'(page)) begin
          page_returns_q[page] <= page_returns_q[page] + GenerationWidth'(1);
        end
      end
      if (take_page) begin
        page_owned_q[pool_page] <= 1'b1;
      end
      if (page_return) begin
        page_owned_q[return_page] <= 1'b0;
        page_generation_q[return_page] <= page_generation_q[return_page] + GenerationWidth'(1);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      current_valid_q <= '0;
      current_page_q  <= '0;
      current_next_q  <= '0;
    end else if (take_page) begin
      current_valid_q[level] <= 1'b1;
      current_page_q[level]  <= pool_page;
      current_next_q[level]  <= PageLiveWidth'(1);
    end else if (grant_from_current) begin
      current_next_q[level] <= current_next_q[level] + PageLiveWidth'(1);
    end
  end

  // Answer and owner change, both registered
  alloc_response_t response_q;
  logic [LevelIndexWidth-1:0] response_index_q;
  owner_write_t owner_write_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      response_q <= '0;
      response_index_q <= '0;
      owner_write_q <= '0;
    end else begin
      response_q <= '{valid: request_valid_q, answer: answer, block: grant_block};
      response_index_q <= level;
      if (take_page) begin
        owner_write_q <= '{
            valid: 1'b1,
            page: pool_page,
            owner: '{valid: 1'b1, level: SpareLevelWidth'(level) + SpareLevelWidth'(1)}
        };
      end else if (page_return) begin
        owner_write_q <= '{valid: 1'b1, page: return_page, owner: '0};
      end else begin
        owner_write_q <= '0;
      end
    end
  end

  always_comb begin
    for (int index = 0; index < SpareLevels; index++) begin
      alloc_walk_response[index] = (response_index_q == LevelIndexWidth'(index)) ? response_q : '0;
    end
  end

  assign alloc_mem_owner_write = owner_write_q;

  // A block's state word is dead to the scrubber while no level holds its page, software pages
  // included. Its owned flag is clear then, and only a settle, which is a write, sets it again.
  logic [SparePageWidth-1:0] scrub_page;
  logic state_scrub_dead;

  assign scrub_page = block_page(SpareBlockWidth'(scrub_access.target.addr));
  assign state_scrub_dead = !page_pool_q[scrub_page] || !page_owned_q[scrub_page];

  // Block state and pass lists
  arl_spare_alloc_blocks u_blocks (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .grant_valid            (grant_valid),
      .grant_block            (grant_block),
      .grant_level            (SpareLevelWidth'(level) + SpareLevelWidth'(1)),
      .grant_tag              (request_tag_q),
      .walk_alloc_free        (walk_alloc_free),
      .walker_alloc_settle    (walker_alloc_settle),
      .walker_alloc_cancel    (walker_alloc_cancel),
      .walker_alloc_grace_end (walker_alloc_grace_end),
      .cp_alloc_release       (cp_alloc_release),
      .alloc_cp_release_result(alloc_cp_release_result),
      .alloc_cp_report        (alloc_cp_report),
      .blocks_fifo_push       (blocks_fifo_push),
      .blocks_waiting         (blocks_waiting),
      .scrub_access           (scrub_access),
      .scrub_dead             (state_scrub_dead),
      .init_done              (blocks_init_done),
      .ecc_event              (blocks_ecc_event),
      .scrub_event            (blocks_scrub_event),
      .scrub_taken            (scrub_taken[0])
  );

  assign init_done = blocks_init_done && (&fifo_init_done);

  // Retry once nothing is in grace or on its way to a FIFO, no page is due back in the pool or
  // about to start its purge, and no drain or purge runs. A retry then meets no stale entry
  // that reads back correctly.
  assign alloc_walker_retry_ready = !blocks_waiting && !return_found && !return_q
      && !(|draining_q) && !(|purge_q);

  // Occupancy
  logic [SpareLevels-1:0][LevelBlocksWidth-1:0] level_blocks_q;
  logic [SpareLevels-1:0][LevelBlocksWidth-1:0] level_high_water_q;
  logic [LevelBlocksWidth-1:0] total_blocks_q;
  logic [LevelBlocksWidth-1:0] total_high_water_q;
  logic [SparePageWidth:0] free_pages_q;
  logic [SpareLevels-1:0][LevelBlocksWidth-1:0] level_blocks_d;
  logic [LevelBlocksWidth-1:0] total_blocks_d;

  always_comb begin
    for (int index = 0; index < SpareLevels; index++) begin
      level_blocks_d[index] = level_blocks_q[index];
      if (grant_valid && level == LevelIndexWidth'(index)) begin
        level_blocks_d[index] = level_blocks_d[index] + LevelBlocksWidth'(1);
      end
      if (level_push[index]) begin
        level_blocks_d[index] = level_blocks_d[index] - LevelBlocksWidth'(1);
      end
    end
    total_blocks_d = total_blocks_q + LevelBlocksWidth'(grant_valid)
        - LevelBlocksWidth'(blocks_fifo_push.valid);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_blocks_q <= '0;
      level_high_water_q <= '0;
      total_blocks_q <= '0;
      total_high_water_q <= '0;
      free_pages_q <= '0;
    end else begin
      level_blocks_q <= level_blocks_d;
      total_blocks_q <= total_blocks_d;
      for (int index = 0; index < SpareLevels; index++) begin
        if (level_blocks_d[index] > level_high_water_q[index]) begin
          level_high_water_q[index] <= level_blocks_d[index];
        end
      end
      if (total_blocks_d > total_high_water_q) begin
        total_high_water_q <= total_blocks_d;
      end
      free_pages_q <= (SparePageWidth + 1)'($countones(page_pool_q & ~page_owned_q));
    end
  end

  assign alloc_regs_stats = '{
          level_blocks: level_blocks_q,
          level_high_water: level_high_water_q,
          total_blocks: total_blocks_q,
          total_high_water: total_high_water_q,
          free_pages: free_pages_q
      };

  // One event per cycle leaves, with the location of the uncorrectable one if any. The owner
  // reads' event is registered here, because the state RAM decoder and the FIFO refill decoders
  // leave no room for the merge and the error log in the same cycle.
  ecc_event_t ecc_event_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecc_event_q <= '0;
    end else begin
      ecc_event_q <= ecc_event_merge(
          ecc_event_merge(blocks_ecc_event, fifo_ecc_event[0]),
          ecc_event_merge(fifo_ecc_event[1], fifo_ecc_event[2])
      );
    end
  end

  assign ecc_event = ecc_event_q;

  assign scrub_event = ecc_event_merge(
      ecc_event_merge(blocks_scrub_event, fifo_scrub_event[0]),
      ecc_event_merge(fifo_scrub_event[1], fifo_scrub_event[2])
  );

endmodule
