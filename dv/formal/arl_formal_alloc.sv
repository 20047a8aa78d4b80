// Proof harness of arl_spare_alloc at the formal size (four pages of two blocks).
// Every input is free within the walker, command processor and init rules. The harness follows
// each of the eight blocks through its phases, from the grants, the pass controls, the releases
// and the FIFO pushes, and checks the allocator against them.
module arl_formal_alloc
  import arl_pkg::*;
  import arl_walk_pkg::*;
  import arl_alloc_pkg::*;
(
    input logic                                     clk,
    input alloc_request_t        [ SpareLevels-1:0] walk_alloc_request,
    input alloc_free_t           [ SpareLevels-1:0] walk_alloc_free,
    input logic                                     walker_alloc_settle,
    input logic                                     walker_alloc_cancel,
    input logic                                     walker_alloc_grace_end,
    input logic                  [SparePageWidth:0] regs_pool_size,
    input alloc_release_t                           cp_alloc_release,
    input access_slot_t                             hold_alloc_access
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
    if (!rst_n) begin
      pool_size_q <= regs_pool_size;
      request_flight_q <= '0;
      pass_open_q <= 1'b0;
      pass_requests_q <= '0;
      pass_frees_q <= '0;
      grace_groups_q <= '0;
      release_d1_q <= '0;
      release_d2_q <= '0;
    end else begin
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
      release_d1_q <= cp_alloc_release;
      release_d2_q <= release_d1_q;
    end
  end

  // Interface rules
  logic [SpareLevels-1:0] request_level_ok;
  logic [SpareLevels-1:0] free_once;
  logic [SpareLevels-1:0] free_owned;

  // Owner tags name one of four parents, which is enough to tell owners apart
  localparam int unsigned ParentWidth = 2;

  logic tags_small;

  always_comb begin
    tags_small = cp_alloc_release.tag.parent[NodeAddrWidth-1:ParentWidth] == '0;
    for (int port = 0; port < SpareLevels; port++) begin
      tags_small = tags_small
          && walk_alloc_request[port].tag.parent[NodeAddrWidth-1:ParentWidth] == '0
          && walk_alloc_free[port].tag.parent[NodeAddrWidth-1:ParentWidth] == '0;
    end
  end

  always_comb assume (tags_small);
  always_comb assume (!rst_n || regs_pool_size == pool_size_q);
  always_comb assume (!rst_n || pool_size_q <= (SparePageWidth + 1)'(SparePages));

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
  // state reads of the settled frees and the drain of an ended grace bank. The harness states those two conditions directly instead of
  // the distance, so passes may follow each other closely.
  logic copy_pending;
  logic fill_bank_busy;

  assign copy_pending = u_alloc.u_blocks.free_settle_q || |u_alloc.u_blocks.grant_settle_q;
  assign fill_bank_busy = |(u_alloc.u_blocks.grace_valid_q
      >> (int'(u_alloc.u_blocks.settle_bank_q) * ListEntries)
      & {{(GraceBanks - 1) * ListEntries{1'b0}}, {ListEntries{1'b1}}});

  always_comb assume (!(walker_alloc_settle && walker_alloc_cancel));
  always_comb begin
    assume (!rst_n || !pass_end
        || (!request_any && !free_any && request_flight_q == '0));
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
          || (SparePageWidth + 1)'(block_page(walk_alloc_free[port].block)) >= pool_size_q;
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
        pass_freed_q <= '0;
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

  always_comb handed_twice_a : assert (!rst_n || !handed_twice);
  always_comb entered_early_a : assert (!rst_n || !entered_early);
  always_comb freed_while_owned_a : assert (!rst_n || !freed_while_owned);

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
        if (blocks_fifo_push.valid
            && block_page(blocks_fifo_push.block) == SparePageWidth'(page)) begin
          entries = entries + PageQueuedWidth'(1);
        end
        for (int level = 0; level < SpareLevels; level++) begin
          if (fifo_recirculate[level]
              && block_page(fifo_head[level].block) == SparePageWidth'(page)) begin
            entries = entries + PageQueuedWidth'(1);
          end
          if (fifo_pop[level] && !fifo_head_stale[level]
              && block_page(fifo_head[level].block) == SparePageWidth'(page)) begin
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
        current[level] = current_valid_q[level]
            && current_page_q[level] == SparePageWidth'(page);
        if (current[level]) begin
          unused = (PageLiveWidth + 1)'(PageBlocks) - (PageLiveWidth + 1)'(current_next_q[level]);
        end
      end
      accounted = (PageQueuedWidth + 2)'(live) + (PageQueuedWidth + 2)'(entry_count_q[page])
          + (PageQueuedWidth + 2)'(unused);
    end

    always_comb live_count_a : assert (!rst_n || (PageLiveWidth + 1)'(page_live_q[page]) == live);
    always_comb current_once_a : assert (!rst_n || (current & (current - SpareLevels'(1))) == '0);
    always_comb begin
      block_lost_a : assert (!rst_n || !page_owned_q[page]
          || accounted == (PageQueuedWidth + 2)'(PageBlocks));
    end
    always_comb pool_page_a : assert (!rst_n || page_owned_q[page] || (live == '0 && current == '0));
  end

endmodule
