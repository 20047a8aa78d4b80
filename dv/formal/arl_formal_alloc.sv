// Proof harness of arl_spare_alloc at the formal size (four pages of two blocks).
// Every input is free within the walker, command processor and init rules. The harness follows
// each of the eight blocks through its phases, from the grants, the pass controls, the releases
// and the FIFO pushes, and checks the allocator against them. The invariants at the end say where
// each block is held in every phase, which makes the properties provable by induction. Every
// assertion names the task of alloc.sby that proves it in its proof_part attribute.
module arl_formal_alloc
  import arl_pkg::*;
  import arl_walk_pkg::*;
  import arl_alloc_pkg::*;
(
    input logic                              clk,
    input alloc_request_t [ SpareLevels-1:0] walk_alloc_request,
    input alloc_free_t    [ SpareLevels-1:0] walk_alloc_free,
    input logic                              walker_alloc_settle,
    input logic                              walker_alloc_cancel,
    input logic                              walker_alloc_grace_end,
    input logic           [SparePageWidth:0] regs_pool_size,
    input alloc_release_t                    cp_alloc_release,
    input access_slot_t                      hold_alloc_access
);

  typedef enum logic [2:0] {
    PhaseFree,
    PhaseTentative,
    PhaseOwned,
    PhaseGrace,
    PhaseLeaving
  } phase_e;

  // Reset in the first cycle only
  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  alloc_response_t [SpareLevels-1:0] alloc_walk_response;
  logic alloc_walker_retry_ready;
  alloc_release_result_t alloc_cp_release_result;
  alloc_report_t alloc_cp_report;
  owner_write_t alloc_mem_owner_write;
  alloc_stats_t alloc_regs_stats;
  logic init_done;
  ecc_event_t ecc_event;
  ecc_event_t scrub_event;
  // Every presented scrub read is free here, whether taken or not
  /* verilator lint_off UNUSEDSIGNAL */
  logic alloc_hold_taken;
  /* verilator lint_on UNUSEDSIGNAL */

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

  // Allocator internals
  logic grant_valid;
  logic [SpareBlockWidth-1:0] grant_block;
  owner_tag_t request_tag_q;
  block_push_t blocks_fifo_push;
  logic [SpareLevels-1:0] fifo_pop;
  logic [SpareLevels-1:0] fifo_recirculate;
  logic [SpareLevels-1:0] fifo_head_stale;
  recycle_entry_t [SpareLevels-1:0] fifo_head;
  logic [SparePages-1:0] page_owned_q;
  logic [SparePages-1:0][PageLiveWidth-1:0] page_live_q;
  logic [SpareLevels-1:0] current_valid_q;
  logic [SpareLevels-1:0][SparePageWidth-1:0] current_page_q;
  logic [SpareLevels-1:0][PageLiveWidth-1:0] current_next_q;
  logic page_return;
  logic [SparePageWidth-1:0] return_page;

  assign grant_valid = u_alloc.grant_valid;
  assign grant_block = u_alloc.grant_block;
  assign request_tag_q = u_alloc.request_tag_q;
  assign blocks_fifo_push = u_alloc.blocks_fifo_push;
  assign fifo_pop = u_alloc.fifo_pop;
  assign fifo_recirculate = u_alloc.fifo_recirculate;
  assign fifo_head_stale = u_alloc.fifo_head_stale;
  assign fifo_head = u_alloc.fifo_head;
  assign page_owned_q = u_alloc.page_owned_q;
  assign page_live_q = u_alloc.page_live_q;
  assign current_valid_q = u_alloc.current_valid_q;
  assign current_page_q = u_alloc.current_page_q;
  assign current_next_q = u_alloc.current_next_q;
  assign page_return = u_alloc.page_return;
  assign return_page = u_alloc.return_page;

  // Interface history
  logic [SparePageWidth:0] pool_size_q;
  logic started_q;
  logic [1:0] request_flight_q;
  logic pass_open_q;
  logic [ListIndexWidth:0] pass_requests_q;
  logic [ListIndexWidth:0] pass_frees_q;
  logic [1:0] grace_groups_q;
  alloc_release_t release_d1_q;
  alloc_release_t release_d2_q;
  logic [SpareLevels-1:0] free_valid;
  logic request_any;
  logic free_any;
  logic pass_end;
  logic walker_active;
  logic [ListIndexWidth:0] request_count;
  logic [ListIndexWidth:0] free_count;

  always_comb begin
    request_any = 1'b0;
    request_count = '0;
    free_count = '0;
    for (int port = 0; port < SpareLevels; port++) begin
      free_valid[port] = walk_alloc_free[port].valid;
      request_any = request_any || walk_alloc_request[port].valid;
      request_count = request_count + (ListIndexWidth + 1)'(walk_alloc_request[port].valid);
      free_count = free_count + (ListIndexWidth + 1)'(walk_alloc_free[port].valid);
    end
    free_any = |free_valid;
    pass_end = walker_alloc_settle || walker_alloc_cancel;
    walker_active = request_any || free_any || pass_end;
  end

  always_ff @(posedge clk) begin
    pool_size_q <= regs_pool_size;
    if (!rst_n) begin
      started_q <= 1'b0;
      request_flight_q <= '0;
      pass_open_q <= 1'b0;
      pass_requests_q <= '0;
      pass_frees_q <= '0;
      grace_groups_q <= '0;
      release_d1_q <= '0;
      release_d2_q <= '0;
    end else begin
      started_q <= started_q || walker_active || cp_alloc_release.valid;
      request_flight_q <= {request_flight_q[0], request_any};
      if (pass_end) begin
        pass_open_q <= 1'b0;
        pass_requests_q <= '0;
        pass_frees_q <= '0;
      end else begin
        pass_open_q <= pass_open_q || request_any || free_any;
        pass_requests_q <= pass_requests_q + request_count;
        pass_frees_q <= pass_frees_q + free_count;
      end
      grace_groups_q <= grace_groups_q + 2'(walker_alloc_settle) - 2'(walker_alloc_grace_end);
      release_d1_q   <= cp_alloc_release;
      release_d2_q   <= release_d1_q;
    end
  end

  // Interface rules
  logic [SpareLevels-1:0] request_level_ok;
  logic [SpareLevels-1:0] free_once;
  logic [SpareLevels-1:0] free_owned;

  // The pool size may change until the first request, free, pass end or release
  always_comb assume (!rst_n || !started_q || regs_pool_size == pool_size_q);
  always_comb assume (!rst_n || regs_pool_size <= (SparePageWidth + 1)'(SparePages));

  // Nothing before init is done, scrub slots included
  always_comb begin
    assume (!rst_n || init_done
        || (!walker_active && !walker_alloc_grace_end && !cp_alloc_release.valid
        && hold_alloc_access.target.table_id == ScrubTableNone));
  end

  // Requests: one per cycle, on the port of their level, at most six per pass
  always_comb assume (!rst_n || request_count <= (ListIndexWidth + 1)'(1));
  always_comb assume (!rst_n || &request_level_ok);
  always_comb begin
    assume (!rst_n || pass_requests_q + request_count <= (ListIndexWidth + 1)'(ListEntries));
  end
  always_comb assume (!rst_n || pass_frees_q + free_count <= (ListIndexWidth + 1)'(ListEntries));

  // A pass ends with settle or cancel once its answers are back. The walker's next pass frees and
  // ends only more than 60 cycles later, which covers the state writes of the settled grants, the
  // state reads of the settled frees and the drain of an ended grace bank. The harness states those
  // two conditions directly instead of the distance, so passes may follow each other closely.
  logic copy_pending;
  logic fill_bank_busy;

  assign copy_pending = u_alloc.u_blocks.free_settle_q || |u_alloc.u_blocks.grant_settle_q;
  assign fill_bank_busy = |(u_alloc.u_blocks.grace_valid_q
      >> (int'(u_alloc.u_blocks.settle_bank_q) * ListEntries)
      & {{(GraceBanks - 1) * ListEntries{1'b0}}, {ListEntries{1'b1}}});

  always_comb assume (!(walker_alloc_settle && walker_alloc_cancel));
  always_comb begin
    assume (!rst_n || !pass_end || (!request_any && !free_any && request_flight_q == '0));
  end
  always_comb assume (!rst_n || !free_any || !copy_pending);
  always_comb assume (!rst_n || !pass_end || !copy_pending);

  // After a cancel the walker runs the command again once the allocator is ready for a retry
  logic retry_wait_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      retry_wait_q <= 1'b0;
    end else if (walker_alloc_cancel) begin
      retry_wait_q <= 1'b1;
    end else if (alloc_walker_retry_ready) begin
      retry_wait_q <= 1'b0;
    end
  end

  always_comb assume (!rst_n || !walker_active || !retry_wait_q);
  always_comb assume (!rst_n || !walker_alloc_settle || !fill_bank_busy);

  // Every settle gets one grace end, in order, and at most two passes are in grace
  always_comb assume (!rst_n || !walker_alloc_grace_end || grace_groups_q != '0);
  always_comb assume (!rst_n || !walker_alloc_settle || grace_groups_q < 2'd2);

  // Releases come from a commit, which never runs beside a walker pass and starts after the
  // completion of the command before it, when the state writes of its settle are long done
  always_comb assume (!rst_n || !cp_alloc_release.valid || (!pass_open_q && !walker_active));
  always_comb begin
    assume (!rst_n || !cp_alloc_release.valid
        || (!copy_pending && !(|u_alloc.u_blocks.grace_unsettled_q)));
  end
  always_comb assume (!rst_n || !(release_d1_q.valid || release_d2_q.valid) || !walker_active);

  // A pass frees a block at most once, and only a block that a committed pointer names, which
  // is an owned block or one in a software page
  always_comb assume (!rst_n || &free_once);
  always_comb assume (!rst_n || &free_owned);

  // Block phases
  phase_e [SpareBlocks-1:0] phase_q;
  owner_tag_t [SpareBlocks-1:0] tag_q;
  logic [SpareBlocks-1:0] group_q;
  logic [SpareBlocks-1:0] pass_granted_q;
  logic [SpareBlocks-1:0] pass_freed_q;
  logic [SpareBlocks-1:0] pass_match_q;
  logic [SpareBlocks-1:0] group_left_q;
  logic settle_group_q;
  logic end_group_q;
  logic release_accepted;

  assign release_accepted = alloc_cp_release_result.valid && alloc_cp_release_result.accepted;

  always_comb begin
    for (int port = 0; port < SpareLevels; port++) begin
      request_level_ok[port] = !walk_alloc_request[port].valid
          || walk_alloc_request[port].tag.level == SpareLevelWidth'(port + 1);
      free_once[port] = !walk_alloc_free[port].valid || !pass_freed_q[walk_alloc_free[port].block];
      for (int other = 0; other < port; other++) begin
        if (walk_alloc_free[other].valid
            && walk_alloc_free[other].block == walk_alloc_free[port].block) begin
          free_once[port] = !walk_alloc_free[port].valid;
        end
      end
      free_owned[port] = !walk_alloc_free[port].valid
          || phase_q[walk_alloc_free[port].block] == PhaseOwned
          || (SparePageWidth + 1)'(block_page(walk_alloc_free[port].block)) >= regs_pool_size;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_q <= {SpareBlocks{PhaseFree}};
      tag_q <= '0;
      group_q <= '0;
      group_left_q <= '0;
      pass_granted_q <= '0;
      pass_freed_q <= '0;
      pass_match_q <= '0;
      settle_group_q <= 1'b0;
      end_group_q <= 1'b0;
    end else begin
      for (int block = 0; block < SpareBlocks; block++) begin
        if (release_accepted && release_d2_q.block == SpareBlockWidth'(block)) begin
          phase_q[block] <= PhaseLeaving;
        end
        if (blocks_fifo_push.valid && blocks_fifo_push.block == SpareBlockWidth'(block)) begin
          phase_q[block] <= PhaseFree;
        end
        if (grant_valid && grant_block == SpareBlockWidth'(block)) begin
          phase_q[block] <= PhaseTentative;
          tag_q[block] <= request_tag_q;
          pass_granted_q[block] <= 1'b1;
        end
        for (int port = 0; port < SpareLevels; port++) begin
          if (walk_alloc_free[port].valid && walk_alloc_free[port].block == SpareBlockWidth'(block))
          begin
            pass_freed_q[block] <= 1'b1;
            pass_match_q[block] <= phase_q[block] == PhaseOwned
                && tag_q[block].level == walk_alloc_free[port].tag.level
                && tag_q[block].parent == walk_alloc_free[port].tag.parent
                && tag_q[block].position == walk_alloc_free[port].tag.position;
          end
        end
        if (walker_alloc_settle) begin
          if (pass_granted_q[block]) begin
            phase_q[block] <= PhaseOwned;
          end else if (pass_freed_q[block] && pass_match_q[block] && phase_q[block] == PhaseOwned)
          begin
            phase_q[block] <= PhaseGrace;
            group_q[block] <= settle_group_q;
          end
        end
        if (walker_alloc_cancel && pass_granted_q[block]) begin
          phase_q[block] <= PhaseLeaving;
        end
        if (walker_alloc_grace_end && phase_q[block] == PhaseGrace
            && group_q[block] == end_group_q) begin
          phase_q[block] <= PhaseLeaving;
          group_left_q[block] <= 1'b1;
        end
        if (blocks_fifo_push.valid && blocks_fifo_push.block == SpareBlockWidth'(block)) begin
          group_left_q[block] <= 1'b0;
        end
      end
      if (pass_end) begin
        pass_granted_q <= '0;
        pass_freed_q   <= '0;
      end
      if (walker_alloc_settle) begin
        settle_group_q <= !settle_group_q;
      end
      if (walker_alloc_grace_end) begin
        end_group_q <= !end_group_q;
      end
    end
  end

  // None granted twice, none granted or pushed while tentative, owned or in grace
  logic handed_twice;
  logic entered_early;
  logic freed_while_owned;

  assign handed_twice = grant_valid && phase_q[grant_block] != PhaseFree;
  assign entered_early = blocks_fifo_push.valid && phase_q[blocks_fifo_push.block] != PhaseLeaving
      && !(release_accepted && release_d2_q.block == blocks_fifo_push.block);

  // A release is accepted only for an owned block with its whole tag
  assign freed_while_owned = release_accepted && !(phase_q[release_d2_q.block] == PhaseOwned
      && tag_q[release_d2_q.block] == release_d2_q.tag);

  always_comb begin
    handed_twice_a : (* proof_part = "blocks" *) assert (!rst_n || !handed_twice);
  end
  always_comb begin
    entered_early_a : (* proof_part = "blocks" *) assert (!rst_n || !entered_early);
  end
  always_comb begin
    freed_while_owned_a : (* proof_part = "blocks" *) assert (!rst_n || !freed_while_owned);
  end

  // Reach
  logic grace_push;

  always_comb begin
    grace_push = 1'b0;
    for (int block = 0; block < SpareBlocks; block++) begin
      grace_push = grace_push || (blocks_fifo_push.valid
          && blocks_fifo_push.block == SpareBlockWidth'(block) && group_left_q[block]);
    end
  end

  always_comb grant_c : cover (rst_n && grant_valid);
  always_comb release_c : cover (rst_n && release_accepted);
  always_comb grace_push_c : cover (rst_n && grace_push);

  // A purge moves a current head to the tail
  always_comb purge_move_c : cover (rst_n && |u_alloc.fifo_recirculate);

  // At most one move is picked at a time
  always_comb begin
    move_once_a :
    (* proof_part = "fifos" *)
    assert (!rst_n || (u_alloc.move_q & (u_alloc.move_q - SpareLevels'(1))) == '0);
  end

  // Stale retry bound. A pass with a stale answer is cancelled, and the walker runs the same
  // command (same sequence number) again once the allocator is ready. No request of that command
  // is answered stale again. The bound ends with a settle, with a request of another command, or
  // with a release, because a commit is another command.
  logic [CommandSeqWidth-1:0] request_seq;
  logic stale_decided;
  logic pass_stale_q;
  logic [CommandSeqWidth-1:0] pass_stale_seq_q;
  logic retry_armed_q;
  logic [CommandSeqWidth-1:0] retry_seq_q;

  always_comb begin
    request_seq = '0;
    for (int port = 0; port < SpareLevels; port++) begin
      if (walk_alloc_request[port].valid) begin
        request_seq = walk_alloc_request[port].tag.seq;
      end
    end
  end

  assign stale_decided = u_alloc.request_valid_q && u_alloc.answer == AllocStale;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass_stale_q <= 1'b0;
      pass_stale_seq_q <= '0;
      retry_armed_q <= 1'b0;
      retry_seq_q <= '0;
    end else begin
      if (pass_end) begin
        pass_stale_q <= 1'b0;
      end else if (stale_decided) begin
        pass_stale_q <= 1'b1;
        pass_stale_seq_q <= request_tag_q.seq;
      end
      if (walker_alloc_settle || cp_alloc_release.valid
          || (request_any && request_seq != retry_seq_q)) begin
        retry_armed_q <= 1'b0;
      end else if (walker_alloc_cancel && pass_stale_q) begin
        retry_armed_q <= 1'b1;
        retry_seq_q   <= pass_stale_seq_q;
      end
    end
  end

  always_comb begin
    stale_once_a :
    (* proof_part = "retry" *)
    assert (!rst_n || !(stale_decided && retry_armed_q && request_tag_q.seq == retry_seq_q));
  end

  // From the retry until the pass ends, the allocator stays ready: nothing is waiting, due back
  // or purged, and no drain runs
  always_comb begin
    retry_ready_a :
    (* proof_part = "retry" *)
    assert (!rst_n || !retry_armed_q || retry_wait_q || (!u_alloc.u_blocks.blocks_waiting
        && !u_alloc.return_found && !u_alloc.return_q && u_alloc.draining_q == '0
        && u_alloc.purge_q == '0));
  end

  // A cancel closed the pass that the walker waits to retry, and no release is in flight while a
  // retry is armed
  always_comb begin
    retry_wait_a :
    (* proof_part = "retry" *)
    assert (!rst_n || ((!retry_wait_q || (!pass_open_q && request_flight_q == '0))
        && (!retry_armed_q || !(release_d1_q.valid || release_d2_q.valid))));
  end

  // A retried command granted after its stale answer
  always_comb begin
    retry_grant_c :
    cover (rst_n && grant_valid && retry_armed_q && request_tag_q.seq == retry_seq_q);
  end

  // None lost. A page that a level owns holds each of its blocks exactly once: live (tentative,
  // owned, in grace or on its way to a FIFO), as a current FIFO entry, or unused in its level's
  // current page. A pool page holds no live block and is no level's current page.
  logic [SparePages-1:0][PageQueuedWidth-1:0] entry_count_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_count_q <= '0;
    end else begin
      for (int page = 0; page < SparePages; page++) begin
        logic [PageQueuedWidth-1:0] entries;
        entries = entry_count_q[page];
        if (blocks_fifo_push.valid && block_page(
                blocks_fifo_push.block
            ) == SparePageWidth'(page)) begin
          entries = entries + PageQueuedWidth'(1);
        end
        for (int level = 0; level < SpareLevels; level++) begin
          if (fifo_recirculate[level] && !fifo_head_stale[level] && block_page(
                  fifo_head[level].block
              ) == SparePageWidth'(page)) begin
            entries = entries + PageQueuedWidth'(1);
          end
          if (fifo_pop[level] && !fifo_head_stale[level] && block_page(
                  fifo_head[level].block
              ) == SparePageWidth'(page)) begin
            entries = entries - PageQueuedWidth'(1);
          end
        end
        if (page_return && return_page == SparePageWidth'(page)) begin
          entries = '0;
        end
        entry_count_q[page] <= entries;
      end
    end
  end

  for (genvar page = 0; page < SparePages; page++) begin : gen_page
    logic [PageLiveWidth:0] live;
    logic [PageLiveWidth:0] unused;
    logic [SpareLevels-1:0] current;
    logic [PageQueuedWidth+1:0] accounted;

    always_comb begin
      live = '0;
      for (int block = 0; block < PageBlocks; block++) begin
        live = live + (PageLiveWidth + 1)'(phase_q[page*PageBlocks+block] != PhaseFree);
      end
      unused = '0;
      for (int level = 0; level < SpareLevels; level++) begin
        current[level] = current_valid_q[level] && current_page_q[level] == SparePageWidth'(page);
        if (current[level]) begin
          unused = (PageLiveWidth + 1)'(PageBlocks) - (PageLiveWidth + 1)'(current_next_q[level]);
        end
      end
      accounted = (PageQueuedWidth + 2)'(live) + (PageQueuedWidth + 2)'(entry_count_q[page])
          + (PageQueuedWidth + 2)'(unused);
    end

    always_comb begin
      live_count_a :
      (* proof_part = "blocks" *)
      assert (!rst_n || (PageLiveWidth + 1)'(page_live_q[page]) == live);
    end
    always_comb begin
      current_once_a :
      (* proof_part = "blocks" *) assert (!rst_n || (current & (current - SpareLevels'(1))) == '0);
    end
    always_comb begin
      block_lost_a :
      (* proof_part = "blocks" *)
      assert (!rst_n || !page_owned_q[page] || accounted == (PageQueuedWidth + 2)'(PageBlocks));
    end
    always_comb begin
      pool_page_a :
      (* proof_part = "blocks" *)
      assert (!rst_n || page_owned_q[page] || (live == '0 && current == '0));
    end
  end

  // Invariants for the induction. They tie the RAM words, the FIFO contents and the pass lists to
  // the block phases above.

  // Owner level of every page, as the tag level (1 to 3)
  logic [SparePages-1:0][SpareLevelWidth-1:0] page_level_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      page_level_q <= '0;
    end else if (u_alloc.take_page) begin
      page_level_q[u_alloc.pool_page] <= SpareLevelWidth'(u_alloc.level) + SpareLevelWidth'(1);
    end
  end

  // Clear sequencers of the four RAMs run together
  logic clear_done;
  logic [4:0] ram_clear;
  logic [SpareLevels-1:0][4:0] fifo_clear;

  assign ram_clear = {
    u_alloc.u_blocks.u_state.u_sram.clear_busy_q,
    u_alloc.u_blocks.u_state.u_sram.clear_row_q,
    u_alloc.u_blocks.u_state.u_sram.clear_done_q
  };

  for (genvar index = 0; index < SpareLevels; index++) begin : gen_clear
    assign fifo_clear[index] = {
      u_alloc.gen_fifo[index].u_fifo.u_ring.u_sram.clear_busy_q,
      u_alloc.gen_fifo[index].u_fifo.u_ring.u_sram.clear_row_q,
      u_alloc.gen_fifo[index].u_fifo.u_ring.u_sram.clear_done_q
    };
  end

  assign clear_done = u_alloc.u_blocks.u_state.u_sram.clear_done_q;

  always_comb begin
    clear_together_a :
    (* proof_part = "fifos" *)
    assert (!rst_n
        || (u_alloc.u_blocks.clear_started_q == u_alloc.gen_fifo[0].u_fifo.clear_started_q
        && u_alloc.u_blocks.clear_started_q == u_alloc.gen_fifo[1].u_fifo.clear_started_q
        && u_alloc.u_blocks.clear_started_q == u_alloc.gen_fifo[2].u_fifo.clear_started_q
        && ram_clear == fifo_clear[0] && ram_clear == fifo_clear[1]
        && ram_clear == fifo_clear[2]));
  end

  // State RAM words
  localparam int unsigned StateWidth = $bits(block_word_t);
  localparam int unsigned StateCodeWidth = ecc_code_width(StateWidth);
  localparam int unsigned EntryWidth = $bits(recycle_entry_t);
  localparam int unsigned EntryCodeWidth = ecc_code_width(EntryWidth);

  block_word_t [SpareBlocks-1:0] state_word;
  block_word_t [SpareBlocks-1:0] state_now;
  logic state_rdata_ok;
  logic state_scrub_ok;

  arl_formal_ram_words #(
      .Width(StateWidth),
      .Depth(SpareBlocks)
  ) u_state_words (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear_start(!u_alloc.u_blocks.clear_started_q),
      .clear_busy (u_alloc.u_blocks.u_state.u_sram.clear_busy_q),
      .clear_row  (u_alloc.u_blocks.u_state.u_sram.clear_row_q),
      .clear_done (u_alloc.u_blocks.u_state.u_sram.clear_done_q),
      .words      (u_alloc.u_blocks.u_state.u_sram.gen_behavioral.mem),
      .rdata      (u_alloc.u_blocks.u_state.u_sram.gen_behavioral.rdata_q),
      .rdata_used (u_alloc.u_blocks.release_q.valid || u_alloc.u_blocks.lookup_pending_q),
      .scrub_read (u_alloc.u_blocks.u_state.u_scrub_port.read_s1_q),
      .scrub_code (u_alloc.u_blocks.u_state.u_scrub_port.code_s2_q),
      .scrub_coded(u_alloc.u_blocks.u_state.u_scrub_port.read_s2_q),
      .scrub_fix  (u_alloc.u_blocks.u_state.u_scrub_port.fix_s3_q),
      .scrub_held (u_alloc.u_blocks.u_state.u_scrub_port.held_valid)
  );

  // A release write in flight is already seen by the reads through the forward register
  always_comb begin
    for (int block = 0; block < SpareBlocks; block++) begin
      state_word[block] = block_word_t'(
          u_alloc.u_blocks.u_state.u_sram.gen_behavioral.mem[block][StateWidth-1:0]);
      state_now[block] = state_word[block];
      if (u_alloc.u_blocks.release_write_q.valid
          && u_alloc.u_blocks.release_write_q.block == SpareBlockWidth'(block)) begin
        state_now[block] = '{owned: 1'b0, tag: u_alloc.u_blocks.release_write_q.tag};
      end
    end
  end

  // The owner's read returns the word as it is now
  always_comb begin
    read_current_a :
    (* proof_part = "words" *)
    assert (!rst_n || !(u_alloc.u_blocks.release_q.valid || u_alloc.u_blocks.lookup_pending_q)
        || (!u_alloc.u_blocks.read_uncorrectable
        && u_alloc.u_blocks.read_word == state_now[u_alloc.u_blocks.read_block_q]));
  end
  always_comb begin
    forward_only_a :
    (* proof_part = "words" *)
    assert (!rst_n || !u_alloc.u_blocks.forward_valid_q
        || u_alloc.u_blocks.release_q.valid || u_alloc.u_blocks.lookup_pending_q);
  end

  // Recycle FIFO contents, oldest first
  localparam int unsigned FifoDepth = SpareBlocks;
  localparam int unsigned FifoPtrWidth = $clog2(FifoDepth);

  recycle_entry_t [SpareLevels-1:0][FifoDepth-1:0] queue;
  logic [SpareLevels-1:0][FifoDepth-1:0] queue_live;

  for (genvar index = 0; index < SpareLevels; index++) begin : gen_queue
    logic [FifoDepth-1:0][EntryCodeWidth-1:0] ring;
    logic [1:0] head_count;
    logic read_pending;
    logic [FifoCountWidth-1:0] ram_count;
    logic [FifoCountWidth-1:0] count;
    logic [FifoPtrWidth-1:0] read_ptr;
    logic [FifoPtrWidth-1:0] write_ptr;
    logic [EntryCodeWidth-1:0] rdata;

    assign ring = u_alloc.gen_fifo[index].u_fifo.u_ring.u_sram.gen_behavioral.mem;
    assign rdata = u_alloc.gen_fifo[index].u_fifo.u_ring.u_sram.gen_behavioral.rdata_q;
    assign head_count = u_alloc.gen_fifo[index].u_fifo.head_count_q;
    assign read_pending = u_alloc.gen_fifo[index].u_fifo.read_pending_q;
    assign ram_count = u_alloc.gen_fifo[index].u_fifo.ram_count_q;
    assign count = u_alloc.gen_fifo[index].u_fifo.count_q;
    assign read_ptr = u_alloc.gen_fifo[index].u_fifo.read_ptr_q;
    assign write_ptr = u_alloc.gen_fifo[index].u_fifo.write_ptr_q;

    arl_formal_ram_words #(
        .Width(EntryWidth),
        .Depth(FifoDepth)
    ) u_words (
        .clk        (clk),
        .rst_n      (rst_n),
        .clear_start(!u_alloc.gen_fifo[index].u_fifo.clear_started_q),
        .clear_busy (u_alloc.gen_fifo[index].u_fifo.u_ring.u_sram.clear_busy_q),
        .clear_row  (u_alloc.gen_fifo[index].u_fifo.u_ring.u_sram.clear_row_q),
        .clear_done (u_alloc.gen_fifo[index].u_fifo.u_ring.u_sram.clear_done_q),
        .words      (ring),
        .rdata      (rdata),
        .rdata_used (read_pending),
        .scrub_read (u_alloc.gen_fifo[index].u_fifo.u_ring.u_scrub_port.read_s1_q),
        .scrub_code (u_alloc.gen_fifo[index].u_fifo.u_ring.u_scrub_port.code_s2_q),
        .scrub_coded(u_alloc.gen_fifo[index].u_fifo.u_ring.u_scrub_port.read_s2_q),
        .scrub_fix  (u_alloc.gen_fifo[index].u_fifo.u_ring.u_scrub_port.fix_s3_q),
        .scrub_held (u_alloc.gen_fifo[index].u_fifo.u_ring.u_scrub_port.held_valid)
    );

    always_comb begin
      for (int position = 0; position < FifoDepth; position++) begin
        logic [FifoPtrWidth-1:0] address;
        address = read_ptr + FifoPtrWidth'(position - int'(head_count) - int'(read_pending));
        queue_live[index][position] = FifoCountWidth'(position) < count;
        if (position < int'(head_count)) begin
          queue[index][position] = u_alloc.gen_fifo[index].u_fifo.head_q[position].entry;
        end else if (read_pending && position == int'(head_count)) begin
          queue[index][position] = recycle_entry_t'(rdata[EntryWidth-1:0]);
        end else begin
          queue[index][position] = recycle_entry_t'(ring[address][EntryWidth-1:0]);
        end
      end
    end

    always_comb begin
      fifo_shape_a :
      (* proof_part = "fifos" *)
      assert (!rst_n || (32'(count) == 32'(head_count) + 32'(read_pending) + 32'(ram_count)
          && count <= FifoCountWidth'(FifoDepth)
          && 32'(head_count) + 32'(read_pending) <= 3
          && FifoPtrWidth'(write_ptr - read_ptr) == FifoPtrWidth'(ram_count)));
    end

    logic head_error;

    always_comb begin
      head_error = 1'b0;
      for (int slot = 0; slot < 3; slot++) begin
        head_error = head_error || (slot < int'(head_count)
            && u_alloc.gen_fifo[index].u_fifo.head_q[slot].error);
      end
    end

    always_comb begin
      fifo_no_error_a : (* proof_part = "fifos" *) assert (!rst_n || !head_error);
    end

    // Every held entry's stale flag is the generation compare
    logic head_marks_right;

    always_comb begin
      head_marks_right = 1'b1;
      for (int slot = 0; slot < 3; slot++) begin
        if (slot < int'(head_count) && u_alloc.gen_fifo[index].u_fifo.head_q[slot].stale
            != (u_alloc.gen_fifo[index].u_fifo.head_q[slot].entry.generation
            != u_alloc.page_generation_q[block_page(
                u_alloc.gen_fifo[index].u_fifo.head_q[slot].entry.block
            )])) begin
          head_marks_right = 1'b0;
        end
      end
    end

    always_comb begin
      fifo_marks_a : (* proof_part = "fifos" *) assert (!rst_n || head_marks_right);
    end
    always_comb begin
      fifo_idle_a : (* proof_part = "fifos" *) assert (!rst_n || started_q || count == '0);
    end

    // Each block once per FIFO, and the entry numbers of every page
    logic distinct;

    always_comb begin
      distinct = 1'b1;
      for (int first = 0; first < FifoDepth; first++) begin
        for (int second = first + 1; second < FifoDepth; second++) begin
          if (queue_live[index][second] && queue[index][first].block == queue[index][second].block)
          begin
            distinct = 1'b0;
          end
        end
      end
    end

    always_comb begin
      fifo_distinct_a : (* proof_part = "fifos" *) assert (!rst_n || distinct);
    end

    // A FIFO holds a stale entry exactly while its purge runs, apart from the entries that the
    // return in the cycle before has just made stale (one generation behind), whose purge starts
    // now. The returned page is no longer owned. The purge's last entry is still waiting and
    // stale, and no other stale entry lies beyond it.
    logic [FifoCountWidth-1:0] purge_offset;
    recycle_entry_t purge_entry;
    logic stale_other;
    logic stale_beyond;

    assign purge_offset = u_alloc.purge_last_q[index] - u_alloc.pop_number[index];
    assign purge_entry  = queue[index][purge_offset[FifoPtrWidth-1:0]];

    always_comb begin
      stale_other  = 1'b0;
      stale_beyond = 1'b0;
      for (int position = 0; position < FifoDepth; position++) begin
        if (queue_live[index][position] && queue[index][position].generation
            != u_alloc.page_generation_q[block_page(
                queue[index][position].block
            )] && !(u_alloc.return_q && block_page(
                queue[index][position].block
            ) == u_alloc.return_page_q && queue[index][position].generation ==
                u_alloc.page_generation_q[u_alloc.return_page_q] - GenerationWidth'(1))) begin
          stale_other = 1'b1;
          if (FifoCountWidth'(position) > purge_offset) begin
            stale_beyond = 1'b1;
          end
        end
      end
    end

    always_comb begin
      purge_a :
      (* proof_part = "fifos" *)
      assert (!rst_n || (u_alloc.purge_q[index] == stale_other
          && (!u_alloc.return_q || !page_owned_q[u_alloc.return_page_q])
          && (!u_alloc.purge_q[index]
          || (purge_offset < count && !stale_beyond
          && purge_entry.generation != u_alloc.page_generation_q[block_page(
          purge_entry.block
      )]))));
    end

    // A picked move waits at the head, under purge and read back correctly, and it is current
    // unless its page went back to the pool in the cycle of the pick
    logic [SparePageWidth-1:0] move_page;

    assign move_page = block_page(u_alloc.move_entry_q.block);

    always_comb begin
      move_a :
      (* proof_part = "fifos" *)
      assert (!rst_n || !u_alloc.move_q[index] || (u_alloc.purge_q[index] && head_count != '0
          && u_alloc.gen_fifo[index].u_fifo.head_q[0].entry == u_alloc.move_entry_q
          && !u_alloc.gen_fifo[index].u_fifo.head_q[0].error
          && (u_alloc.move_entry_q.generation == u_alloc.page_generation_q[move_page]
          || (u_alloc.return_q && move_page == u_alloc.return_page_q))));
    end

    for (genvar page = 0; page < SparePages; page++) begin : gen_waiting
      logic [FifoCountWidth-1:0] newest;
      logic [FifoCountWidth-1:0] offset;
      logic present;
      logic later;

      assign newest = u_alloc.page_newest_q[page][index];
      assign offset = newest - u_alloc.pop_number[index];

      always_comb begin
        present = 1'b0;
        later   = 1'b0;
        for (int position = 0; position < FifoDepth; position++) begin
          if (queue_live[index][position] && block_page(
                  queue[index][position].block
              ) == SparePageWidth'(page)) begin
            present = 1'b1;
            if (FifoCountWidth'(position) > offset) begin
              later = 1'b1;
            end
          end
        end
      end

      always_comb begin
        waiting_a :
        (* proof_part = "fifos" *)
        assert (!rst_n || (u_alloc.page_waiting_q[page][index] == present
            && (!present || (offset < count && !later
            && block_page(
            queue[index][offset[FifoPtrWidth-1:0]].block
        ) == SparePageWidth'(page)))));
      end
    end

    // Current entries belong to a page of this level, stale ones to a page it does not hold
    for (genvar position = 0; position < FifoDepth; position++) begin : gen_entry
      recycle_entry_t entry;
      logic [SparePageWidth-1:0] page;
      logic [GenerationWidth-1:0] age;
      logic mine;

      assign entry = queue[index][position];
      assign page  = block_page(entry.block);
      assign age   = u_alloc.page_generation_q[page] - entry.generation;
      assign mine  = page_owned_q[page] && page_level_q[page] == SpareLevelWidth'(index + 1);

      always_comb begin
        entry_age_a :
        (* proof_part = "fifos" *)
        assert (!rst_n || !queue_live[index][position]
            || (age <= u_alloc.page_returns_q[page] && ((age == '0) == mine)
            && (age != '0 || phase_q[entry.block] == PhaseFree)));
      end
    end
  end

  // Pages
  always_comb begin
    for (int page = 0; page < SparePages; page++) begin
      (* proof_part = "fifos" *)
      assert (!rst_n || ((!page_owned_q[page] || (u_alloc.page_pool_q[page]
          && u_alloc.page_returns_q[page] != ReturnsLimit
          && page_level_q[page] != '0))
          && (!u_alloc.u_blocks.clear_started_q
          || u_alloc.page_pool_q[page] == ((SparePageWidth + 1)'(page) < pool_size_q))
          && (u_alloc.page_returns_q[page] == '0 || u_alloc.page_waiting_q[page] != '0)));
    end
  end

  for (genvar level = 0; level < SpareLevels; level++) begin : gen_current
    always_comb begin
      current_page_a :
      (* proof_part = "fifos" *)
      assert (!rst_n || !current_valid_q[level]
          || (page_owned_q[current_page_q[level]]
          && page_level_q[current_page_q[level]] == SpareLevelWidth'(level + 1)
          && current_next_q[level] != '0 && current_next_q[level] <= PageLiveWidth'(PageBlocks)));
    end
  end

  // Pass lists of the block state
  localparam int unsigned GraceEntries = GraceBanks * ListEntries;

  logic [ListEntries-1:0] grant_listed;
  logic [ListEntries-1:0] grant_settling;
  logic [ListEntries-1:0] grant_returning;
  logic [SpareBlockWidth-1:0] grant_list_block[ListEntries];
  logic [ListEntries-1:0] free_listed;
  logic [ListEntries-1:0] free_ok;
  logic [SpareBlockWidth-1:0] free_list_block[ListEntries];
  logic [GraceEntries-1:0] grace_listed;
  logic [GraceEntries-1:0] grace_ended;
  logic [SpareBlockWidth-1:0] grace_list_block[GraceEntries];
  logic free_pending;
  logic free_bank;
  logic [GraceBanks-1:0] bank_waiting;

  assign free_pending = u_alloc.u_blocks.free_settle_q;
  assign free_bank = u_alloc.u_blocks.free_settle_bank_q;

  always_comb begin
    for (int entry = 0; entry < ListEntries; entry++) begin
      grant_list_block[entry] = u_alloc.u_blocks.grant_block_q[entry];
      grant_listed[entry] = u_alloc.u_blocks.grant_valid_q[entry];
      grant_settling[entry] = u_alloc.u_blocks.grant_settle_q[entry];
      grant_returning[entry] = u_alloc.u_blocks.grant_return_q[entry];
      free_list_block[entry] = u_alloc.u_blocks.free_block_q[entry];
      free_listed[entry] = u_alloc.u_blocks.free_valid_q[entry];
      if (u_alloc.u_blocks.free_done_q[entry]) begin
        free_ok[entry] = u_alloc.u_blocks.free_ok_q[entry];
      end else begin
        free_ok[entry] = state_now[free_list_block[entry]].owned
            && state_now[free_list_block[entry]].tag.level
            == u_alloc.u_blocks.free_tag_q[entry].level
            && state_now[free_list_block[entry]].tag.parent
            == u_alloc.u_blocks.free_tag_q[entry].parent
            && state_now[free_list_block[entry]].tag.position
            == u_alloc.u_blocks.free_tag_q[entry].position;
      end
    end
    for (int entry = 0; entry < GraceEntries; entry++) begin
      grace_list_block[entry] = u_alloc.u_blocks.grace_block_q[entry];
      grace_listed[entry] = u_alloc.u_blocks.grace_valid_q[entry];
      grace_ended[entry] = u_alloc.u_blocks.grace_ended_q[entry/ListEntries];
    end
    for (int bank = 0; bank < GraceBanks; bank++) begin
      bank_waiting[bank] = grace_groups_q == 2'd2
          || (grace_groups_q == 2'd1 && end_group_q == 1'(bank));
    end
  end

  // Grace groups and banks
  always_comb begin
    groups_a :
    (* proof_part = "lists" *)
    assert (!rst_n || (settle_group_q == u_alloc.u_blocks.settle_bank_q
        && end_group_q == u_alloc.u_blocks.end_bank_q
        && grace_groups_q == u_alloc.u_blocks.grace_groups_q && grace_groups_q <= 2'd2
        && settle_group_q == (end_group_q ^ grace_groups_q[0])));
  end
  always_comb begin
    for (int bank = 0; bank < GraceBanks; bank++) begin
      (* proof_part = "lists" *)
      assert (!rst_n || !bank_waiting[bank] || !u_alloc.u_blocks.grace_ended_q[bank]);
    end
  end
  always_comb begin
    free_bank_a :
    (* proof_part = "lists" *)
    assert (!rst_n || !free_pending
        || (bank_waiting[free_bank] || u_alloc.u_blocks.grace_ended_q[free_bank]));
  end

  // Lists hold what they should: every entry of a pass belongs to it, lookups are in order
  logic [SpareBlocks-1:0] pass_free_listed;

  always_comb begin
    pass_free_listed = '0;
    for (int entry = 0; entry < ListEntries; entry++) begin
      if (free_listed[entry]) begin
        pass_free_listed[free_list_block[entry]] = 1'b1;
      end
    end
  end

  always_comb begin
    free_list_a :
    (* proof_part = "lists" *)
    assert (!rst_n || (free_pending ? (pass_freed_q == '0 && pass_frees_q == '0)
        : (pass_freed_q == pass_free_listed
        && $countones(
        free_listed
    ) == int'(pass_frees_q))));
  end
  always_comb begin
    free_list_open_a :
    (* proof_part = "lists" *) assert (!rst_n || free_listed == '0 || free_pending || pass_open_q);
  end
  always_comb begin
    lookup_stage_a :
    (* proof_part = "lists" *)
    assert (!rst_n || !u_alloc.u_blocks.lookup_pending_q
        || (32'(u_alloc.u_blocks.lookup_index_q) < ListEntries
        && free_listed[u_alloc.u_blocks.lookup_index_q]
        && u_alloc.u_blocks.free_issued_q[u_alloc.u_blocks.lookup_index_q]
        && !u_alloc.u_blocks.free_done_q[u_alloc.u_blocks.lookup_index_q]
        && u_alloc.u_blocks.read_block_q == free_list_block[u_alloc.u_blocks.lookup_index_q]));
  end
  always_comb begin
    for (int entry = 0; entry < ListEntries; entry++) begin
      logic [SpareBlockWidth-1:0] block;
      logic lookup_ok;
      logic kind_ok;
      logic settled_ok;
      logic open_ok;
      block = free_list_block[entry];
      lookup_ok = (!u_alloc.u_blocks.free_done_q[entry] || u_alloc.u_blocks.free_issued_q[entry])
          && (!u_alloc.u_blocks.free_issued_q[entry] || u_alloc.u_blocks.free_done_q[entry]
          || (u_alloc.u_blocks.lookup_pending_q
          && u_alloc.u_blocks.lookup_index_q == ListIndexWidth'(entry)
          && u_alloc.u_blocks.read_block_q == block));
      settled_ok = !free_ok[entry]
          || (phase_q[block] == (u_alloc.u_blocks.grace_ended_q[free_bank] ? PhaseLeaving
          : PhaseGrace) && group_q[block] == free_bank && state_now[block].owned
          && state_now[block].tag == tag_q[block] && (!u_alloc.u_blocks.free_done_q[entry]
          || u_alloc.u_blocks.free_tag_q[entry] == tag_q[block]));
      open_ok = free_ok[entry] == pass_match_q[block] && (!pass_match_q[block]
          || (phase_q[block] == PhaseOwned && state_now[block].owned
          && state_now[block].tag == tag_q[block] && (!u_alloc.u_blocks.free_done_q[entry]
          || u_alloc.u_blocks.free_tag_q[entry] == tag_q[block])));
      kind_ok = (phase_q[block] == PhaseOwned && state_now[block].owned
          && state_now[block].tag == tag_q[block])
          || (phase_q[block] == PhaseFree && !u_alloc.page_pool_q[block_page(block)]) ||
          (free_pending && free_ok[entry]);
      (* proof_part = "lists" *)
      assert (!rst_n || !free_listed[entry]
          || (lookup_ok && kind_ok && (free_pending ? settled_ok : open_ok)));
      for (int other = entry + 1; other < ListEntries; other++) begin
        (* proof_part = "lists" *)
        assert (!rst_n || !(free_listed[entry] && free_listed[other]
            && free_list_block[entry] == free_list_block[other]));
      end
    end
  end

  // Grant list
  always_comb begin
    grant_count_a :
    (* proof_part = "lists" *) assert (!rst_n || (($countones(
        grant_settling
    ) + int'(pass_requests_q) <= ListEntries) && ($countones(
        grant_listed & ~grant_settling & ~grant_returning
    ) + int'(u_alloc.request_valid_q) <= int'(pass_requests_q)) &&
        (grant_returning == '0 || (retry_wait_q && !pass_open_q))));
  end
  always_comb begin
    request_stage_a :
    (* proof_part = "lists" *)
    assert (!rst_n || (request_flight_q[0] == u_alloc.request_valid_q
        && (!u_alloc.request_valid_q
        || request_tag_q.level == SpareLevelWidth'(u_alloc.request_index_q) + SpareLevelWidth'(1))
        && (!u_alloc.request_valid_q || pass_open_q)
        && 32'(u_alloc.request_index_q) < SpareLevels));
  end
  always_comb begin
    for (int entry = 0; entry < ListEntries; entry++) begin
      logic [SpareBlockWidth-1:0] block;
      block = grant_list_block[entry];
      (* proof_part = "lists" *)
      assert (!rst_n || (((!grant_settling[entry] && !grant_returning[entry])
          || grant_listed[entry]) && !(grant_settling[entry] && grant_returning[entry])
          && (!grant_listed[entry]
          || (!state_word[block].owned && tag_q[block] == u_alloc.u_blocks.grant_tag_q[entry]
          && u_alloc.u_blocks.grant_level_q[entry] == tag_q[block].level
          && (grant_settling[entry] ? (phase_q[block] == PhaseOwned && !state_now[block].owned)
          : grant_returning[entry] ? phase_q[block] == PhaseLeaving
          : phase_q[block] == PhaseTentative)))));
      for (int other = entry + 1; other < ListEntries; other++) begin
        (* proof_part = "lists" *)
        assert (!rst_n || !(grant_listed[entry] && grant_listed[other]
            && grant_list_block[entry] == grant_list_block[other]));
      end
    end
  end

  // Grace banks
  always_comb begin
    for (int entry = 0; entry < GraceEntries; entry++) begin
      logic [SpareBlockWidth-1:0] block;
      block = grace_list_block[entry];
      (* proof_part = "lists" *)
      assert (!rst_n || ((!u_alloc.u_blocks.grace_unsettled_q[entry] || grace_listed[entry])
          && (!grace_listed[entry]
          || (u_alloc.u_blocks.grace_tag_q[entry] == tag_q[block]
          && group_q[block] == 1'(entry / ListEntries)
          && phase_q[block] == (grace_ended[entry] ? PhaseLeaving : PhaseGrace)
          && (grace_ended[entry] || bank_waiting[entry/ListEntries])
          && state_word[block].owned == u_alloc.u_blocks.grace_unsettled_q[entry]
          && (!state_word[block].owned || state_word[block].tag == tag_q[block])))
          && !(free_pending && grace_listed[entry] && 1'(entry / ListEntries) == free_bank)));
    end
  end

  // Release pipeline and the push register
  always_comb begin
    release_stage_a :
    (* proof_part = "lists" *)
    assert (!rst_n || (u_alloc.u_blocks.release_q == release_d1_q
        && u_alloc.u_blocks.release_result_q.valid == release_d2_q.valid
        && (u_alloc.u_blocks.release_write_q.valid == (release_d2_q.valid
        && u_alloc.u_blocks.release_result_q.accepted))
        && (!u_alloc.u_blocks.release_write_q.valid
        || (u_alloc.u_blocks.release_write_q.block == release_d2_q.block
        && u_alloc.u_blocks.release_write_q.tag == release_d2_q.tag))));
  end
  always_comb begin
    release_quiet_a :
    (* proof_part = "lists" *)
    assert (!rst_n || !(release_d1_q.valid || release_d2_q.valid)
        || (grant_settling == '0 && !free_pending && u_alloc.u_blocks.grace_unsettled_q == '0
        && free_listed == '0 && !u_alloc.u_blocks.lookup_pending_q));
  end

  logic [SpareBlockWidth-1:0] push_block;

  assign push_block = blocks_fifo_push.block;

  always_comb begin
    push_a :
    (* proof_part = "lists" *)
    assert (!rst_n || (!u_alloc.u_blocks.release_write_q.valid || blocks_fifo_push.valid)
        && (!blocks_fifo_push.valid
        || (blocks_fifo_push.level == tag_q[push_block].level
        && (u_alloc.u_blocks.release_write_q.valid
        ? (u_alloc.u_blocks.release_write_q.block == push_block
        && phase_q[push_block] == PhaseOwned && state_word[push_block].owned
        && tag_q[push_block] == u_alloc.u_blocks.release_write_q.tag)
        : (phase_q[push_block] == PhaseLeaving && !state_word[push_block].owned)))));
  end

  // Every block is held exactly once: by its phase's list or register, by the state RAM, as a
  // current FIFO entry, or as unused in a current page
  for (genvar block = 0; block < SpareBlocks; block++) begin : gen_block
    localparam logic [SparePageWidth-1:0] Page = SparePageWidth'(block / PageBlocks);

    int   tentative;
    int   settling;
    int   leaving;
    int   grace;
    int   current;
    logic unused;

    always_comb begin
      tentative = 0;
      settling = 0;
      leaving = 0;
      grace = 0;
      current = 0;
      for (int entry = 0; entry < ListEntries; entry++) begin
        if (grant_listed[entry] && grant_list_block[entry] == SpareBlockWidth'(block)) begin
          if (grant_settling[entry]) begin
            settling++;
          end else if (grant_returning[entry]) begin
            leaving++;
          end else begin
            tentative++;
          end
        end
        if (free_pending && free_listed[entry] && free_ok[entry]
            && free_list_block[entry] == SpareBlockWidth'(block)) begin
          if (u_alloc.u_blocks.grace_ended_q[free_bank]) begin
            leaving++;
          end else begin
            grace++;
          end
        end
      end
      for (int entry = 0; entry < GraceEntries; entry++) begin
        if (grace_listed[entry] && grace_list_block[entry] == SpareBlockWidth'(block)) begin
          if (grace_ended[entry]) begin
            leaving++;
          end else begin
            grace++;
          end
        end
      end
      if (blocks_fifo_push.valid && !u_alloc.u_blocks.release_write_q.valid
          && push_block == SpareBlockWidth'(block)) begin
        leaving++;
      end
      for (int index = 0; index < SpareLevels; index++) begin
        for (int position = 0; position < FifoDepth; position++) begin
          if (queue_live[index][position]
              && queue[index][position].block == SpareBlockWidth'(block)
              && queue[index][position].generation == u_alloc.page_generation_q[Page]) begin
            current++;
          end
        end
      end
      unused = 1'b0;
      for (int level = 0; level < SpareLevels; level++) begin
        if (current_valid_q[level] && current_page_q[level] == Page
            && current_next_q[level] <= PageLiveWidth'(block % PageBlocks)) begin
          unused = 1'b1;
        end
      end
    end

    always_comb begin
      held_once_a :
      (* proof_part = "blocks" *)
      assert (!rst_n || (tentative == int'(phase_q[block] == PhaseTentative)
          && (settling + int'(state_word[block].owned && phase_q[block] == PhaseOwned))
          == int'(phase_q[block] == PhaseOwned)
          && grace == int'(phase_q[block] == PhaseGrace)
          && leaving == int'(phase_q[block] == PhaseLeaving)
          && (current + int'(unused)) == int'(phase_q[block] == PhaseFree && page_owned_q[Page])));
    end
    always_comb begin
      block_word_a :
      (* proof_part = "blocks" *)
      assert (!rst_n || !clear_done || (!state_word[block].owned
          || ((phase_q[block] == PhaseOwned || phase_q[block] == PhaseGrace
          || phase_q[block] == PhaseLeaving) && state_word[block].tag == tag_q[block])));
    end
    always_comb begin
      block_tag_a :
      (* proof_part = "blocks" *)
      assert (!rst_n || phase_q[block] == PhaseFree
          || (tag_q[block].level == page_level_q[Page] && page_owned_q[Page]));
    end
    always_comb begin
      pass_block_a :
      (* proof_part = "blocks" *)
      assert (!rst_n || ((pass_granted_q[block] == (phase_q[block] == PhaseTentative))
          && (!group_left_q[block] || phase_q[block] == PhaseLeaving)));
    end
  end

  // Page entry counts
  always_comb begin
    for (int page = 0; page < SparePages; page++) begin
      int entries;
      entries = 0;
      for (int index = 0; index < SpareLevels; index++) begin
        for (int position = 0; position < FifoDepth; position++) begin
          if (queue_live[index][position] && block_page(
                  queue[index][position].block
              ) == SparePageWidth'(page) &&
                  queue[index][position].generation == u_alloc.page_generation_q[page]) begin
            entries++;
          end
        end
      end
      (* proof_part = "blocks" *)
      assert (!rst_n || int'(entry_count_q[page]) == entries);
    end
  end

  // Nothing starts before init is done, and until it starts the pool size may still move
  always_comb begin
    init_idle_a :
    (* proof_part = "blocks" *)
    assert (!rst_n || (started_q ? clear_done : (phase_q == '0 && page_owned_q == '0
        && current_valid_q == '0 && !pass_open_q && pass_requests_q == '0
        && pass_frees_q == '0 && grace_groups_q == '0 && request_flight_q == '0
        && !release_d1_q.valid && !release_d2_q.valid && !retry_wait_q
        && u_alloc.purge_q == '0 && u_alloc.draining_q == '0 && !u_alloc.return_q
        && u_alloc.move_q == '0
        && u_alloc.page_waiting_q == '0 && u_alloc.page_returns_q == '0
        && grant_listed == '0 && free_listed == '0 && grace_listed == '0 && !free_pending
        && !blocks_fifo_push.valid && !u_alloc.u_blocks.lookup_pending_q
        && !u_alloc.u_blocks.release_write_q.valid && !u_alloc.request_valid_q)));
  end

endmodule
