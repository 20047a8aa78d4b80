// Assertions for arl_spare_alloc
module arl_spare_alloc_checker
  import arl_pkg::*;
  import arl_walk_pkg::*;
  import arl_alloc_pkg::*;
#(
    parameter int unsigned WatchBlock = 5
) (
    input logic                                                             clk,
    input logic                                                             rst_n,
    input alloc_request_t        [    SpareLevels-1:0]                      walk_alloc_request,
    input alloc_response_t       [    SpareLevels-1:0]                      alloc_walk_response,
    input alloc_free_t           [    SpareLevels-1:0]                      walk_alloc_free,
    input logic                                                             walker_alloc_settle,
    input logic                                                             walker_alloc_cancel,
    input logic                                                             walker_alloc_grace_end,
    input alloc_release_t                                                   cp_alloc_release,
    input alloc_release_result_t                                            alloc_cp_release_result,
    input logic                                                             grant_valid,
    input logic                  [SpareBlockWidth-1:0]                      grant_block,
    input owner_tag_t                                                       request_tag_q,
    input block_push_t                                                      blocks_fifo_push,
    input logic                  [    SpareLevels-1:0]                      fifo_push,
    input logic                  [    SpareLevels-1:0]                      fifo_pop,
    input logic                  [    SpareLevels-1:0]                      fifo_head_valid,
    input logic                  [    SpareLevels-1:0]                      fifo_empty,
    input logic                  [    SpareLevels-1:0]                      draining_q,
    input logic                  [    SpareLevels-1:0]                      fifo_head_stale,
    input recycle_entry_t        [    SpareLevels-1:0]                      fifo_head,
    input logic                  [    SpareLevels-1:0]                      fifo_head_error,
    input logic                  [    SpareLevels-1:0]                      fifo_next_valid,
    input recycle_entry_t        [    SpareLevels-1:0]                      fifo_next,
    input logic                  [    SpareLevels-1:0]                      fifo_next_marked,
    input recycle_entry_t                                                   push_entry,
    input logic                  [    SpareLevels-1:0][ FifoCountWidth-1:0] fifo_count,
    input logic                  [     SparePages-1:0]                      page_owned_q,
    input logic                  [     SparePages-1:0][  PageLiveWidth-1:0] page_live_q,
    input logic                  [    SpareLevels-1:0]                      current_valid_q,
    input logic                  [    SpareLevels-1:0][ SparePageWidth-1:0] current_page_q,
    input logic                  [    SpareLevels-1:0][  PageLiveWidth-1:0] current_next_q,
    input logic                                                             page_return,
    input logic                  [ SparePageWidth-1:0]                      return_page,
    input logic                  [   SparePageWidth:0]                      regs_pool_size,
    input logic                  [     SparePages-1:0]                      page_pool_q,
    input owner_write_t                                                     alloc_mem_owner_write,
    input logic                                                             request_valid_q,
    input alloc_answer_e                                                    answer,
    input logic                  [     SparePages-1:0]                      page_parked,
    input logic                  [     SparePages-1:0][    SpareLevels-1:0] page_waiting_q,
    input logic                  [    SpareLevels-1:0]                      fifo_recirculate,
    input logic                  [    SpareLevels-1:0]                      purge_q,
    input logic                  [    SpareLevels-1:0]                      purge_waiting,
    input logic                  [    SpareLevels-1:0]                      purge_movable,
    input logic                                                             return_q,
    input logic                  [ SparePageWidth-1:0]                      return_page_q,
    input logic                  [    SpareLevels-1:0]                      move_q,
    input recycle_entry_t                                                   move_entry_q,
    input logic                  [     SparePages-1:0][GenerationWidth-1:0] page_generation_q,
    input logic                                                             alloc_walker_retry_ready
);

  typedef enum logic [2:0] {
    PhaseFree,
    PhaseTentative,
    PhaseOwned,
    PhaseGrace,
    PhaseLeaving
  } phase_e;

  logic [SpareLevels-1:0] free_valid;
  logic release_accepted;
  alloc_release_t release_d1_q;
  alloc_release_t release_d2_q;

  for (genvar port = 0; port < SpareLevels; port++) begin : gen_free_valid
    assign free_valid[port] = walk_alloc_free[port].valid;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_d1_q <= '0;
      release_d2_q <= '0;
    end else begin
      release_d1_q <= cp_alloc_release;
      release_d2_q <= release_d1_q;
    end
  end

  assign release_accepted = alloc_cp_release_result.valid && alloc_cp_release_result.accepted;

  // Ports
  one_request_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {walk_alloc_request[2].valid, walk_alloc_request[1].valid, walk_alloc_request[0].valid}
  ))
  else $error("more than one block request in a cycle");

  request_level_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(walk_alloc_request[0].valid && walk_alloc_request[0].tag.level != 2'd1)
      && !(walk_alloc_request[1].valid && walk_alloc_request[1].tag.level != 2'd2)
      && !(walk_alloc_request[2].valid && walk_alloc_request[2].tag.level != 2'd3))
  else $error("request tag names another level than its port");

  for (genvar port = 0; port < SpareLevels; port++) begin : gen_response
    response_timing_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        walk_alloc_request[port].valid |-> ##2 alloc_walk_response[port].valid)
    else $error("no response two cycles after a request on port %0d", port);

    response_unasked_a :
    assert property (@(posedge clk) disable iff (!rst_n) alloc_walk_response[port].valid |-> $past(
        walk_alloc_request[port].valid, 2
    ))
    else $error("response on port %0d without a request", port);
  end

  release_timing_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      cp_alloc_release.valid |-> ##2 alloc_cp_release_result.valid)
  else $error("release result not two cycles after the release");

  // A read beside an accepted release check of its block never meets a write of that block as
  // well, so the state forward register has one word to take
  release_forward_once_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(u_blocks.release_read_hit && u_blocks.release_accept && u_blocks.write_read_hit))
  else $error("block %0d forwarded from a release check and a write", u_blocks.ram_read_block);

  settle_cancel_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(walker_alloc_settle && walker_alloc_cancel));

  // List capacity: at most six grants and six frees per pass
  int unsigned pass_grants;
  int unsigned pass_frees;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_grants <= 0;
      pass_frees  <= 0;
    end else if (walker_alloc_settle || walker_alloc_cancel) begin
      pass_grants <= 0;
      pass_frees  <= 0;
    end else begin
      pass_grants <= pass_grants + 32'(grant_valid);
      pass_frees  <= pass_frees + 32'($countones(free_valid));
    end
  end

  list_capacity_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      pass_grants <= ListEntries && pass_frees <= ListEntries)
  else $error("more than six grants or frees in one pass");

  // Grace groups: every settle is ended by one grace end, at most two groups wait
  int unsigned grace_groups;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grace_groups <= 0;
    end else begin
      grace_groups <= grace_groups + 32'(walker_alloc_settle) - 32'(walker_alloc_grace_end);
    end
  end

  grace_order_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(walker_alloc_grace_end && grace_groups == 0 && !walker_alloc_settle))
  else $error("grace end without a settled pass");

  grace_groups_a :
  assert property (@(posedge clk) disable iff (!rst_n) grace_groups <= GraceBanks)
  else $error("more than two settled passes in grace");

  // FIFO bound: a FIFO holds each block at most once
  fifo_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      fifo_count[0] <= FifoCountWidth'(SpareBlocks) && fifo_count[1] <= FifoCountWidth'(SpareBlocks)
      && fifo_count[2] <= FifoCountWidth'(SpareBlocks))
  else $error("recycle FIFO beyond its depth");

  // Recycle FIFOs: the head is always shown, pops only with a head, and a drain ends
  for (genvar level = 0; level < SpareLevels; level++) begin : gen_fifo
    fifo_head_shown_a :
    assert property (@(posedge clk) disable iff (!rst_n) !fifo_empty[level] |-> fifo_head_valid[level])
    else $error("level %0d FIFO holds entries but shows no head", level + 1);

    fifo_pop_head_a :
    assert property (@(posedge clk) disable iff (!rst_n) fifo_pop[level] |-> fifo_head_valid[level])
    else $error("level %0d FIFO popped without a head", level + 1);

    fifo_count_step_a :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) |-> fifo_count[level] == $past(
        fifo_count[level]
    ) + $past(
        32'(fifo_push[level])
    ) - $past(
        32'(fifo_pop[level])
    ));

    // The stale flags kept in the head buffer agree with the generation compare that they replace
    head_verdict_a :
    assert property (@(posedge clk) disable iff (!rst_n) fifo_head_valid[level] |->
        fifo_head_stale[level] == (fifo_head_error[level]
        || fifo_head[level].generation != page_generation_q[block_page(
        fifo_head[level].block
    )]))
    else $error("level %0d FIFO head's stale flag differs from its generation", level + 1);

    next_verdict_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        fifo_next_valid[level] && !fifo_next_marked[level] |->
        fifo_next[level].generation == page_generation_q[block_page(
        fifo_next[level].block
    )])
    else $error("level %0d FIFO entry behind the head marked current but stale", level + 1);

    drain_pops_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        draining_q[level] && fifo_head_stale[level] |-> fifo_pop[level]);

    drain_ends_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        draining_q[level] |-> ##[0:SpareBlocks] !draining_q[level])
    else $error("level %0d stale drain did not end", level + 1);

    // A purge moves only the head that it picked in the cycle before, and only when no block is
    // pushed and no request is decided. The head is current unless its page went back to the
    // pool in the cycle of the pick.
    move_head_a :
    assert property (@(posedge clk) disable iff (!rst_n) move_q[level] |->
        purge_q[level] && fifo_head_valid[level] && !fifo_head_error[level]
        && fifo_head[level] == move_entry_q)
    else $error("level %0d FIFO head is not the entry picked for a move", level + 1);

    recirculate_current_a :
    assert property (@(posedge clk) disable iff (!rst_n) fifo_recirculate[level] |->
        move_q[level] && (!fifo_head_stale[level]
        || (return_q && block_page(
        fifo_head[level].block
    ) == return_page_q)) && !blocks_fifo_push.valid && !request_valid_q)
    else $error("level %0d FIFO moved a head that is stale, missing or beside a push", level + 1);

    // A purge drops every stale head it meets, picks a current entry in every cycle without a
    // decision that no lower FIFO takes, and moves a picked head in every cycle without a block
    // push and without a decision
    localparam logic [SpareLevels-1:0] Lower = SpareLevels'((1 << level) - 1);

    purge_pops_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        purge_q[level] && fifo_head_valid[level] && (fifo_head_stale[level]
        || (move_q[level] && !blocks_fifo_push.valid && !request_valid_q))
        |-> fifo_pop[level])
    else $error("level %0d purge passed a cycle without popping its head", level + 1);

    purge_picks_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        purge_movable[level] && (purge_movable & Lower) == '0 |=> move_q[level])
    else $error("level %0d purge passed a cycle without picking its current entry", level + 1);

    purge_ends_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        purge_q[level] |-> ##[0:8*SpareBlocks] !purge_q[level])
    else $error("level %0d purge did not end", level + 1);
  end

  // FIFO shape: the head buffer, the read in flight and the ring add up to the count
  localparam int unsigned FifoPtrWidth = $clog2(SpareBlocks);

  logic [SpareLevels-1:0][FifoCountWidth-1:0] shape_count;
  logic [SpareLevels-1:0][FifoCountWidth-1:0] shape_ram_count;
  logic [SpareLevels-1:0][1:0] shape_head_count;
  logic [SpareLevels-1:0] shape_read_pending;
  logic [SpareLevels-1:0][FifoPtrWidth-1:0] shape_write_ptr;
  logic [SpareLevels-1:0][FifoPtrWidth-1:0] shape_read_ptr;

  assign shape_count = {
    arl_spare_alloc.gen_fifo[2].u_fifo.count_q,
    arl_spare_alloc.gen_fifo[1].u_fifo.count_q,
    arl_spare_alloc.gen_fifo[0].u_fifo.count_q
  };
  assign shape_ram_count = {
    arl_spare_alloc.gen_fifo[2].u_fifo.ram_count_q,
    arl_spare_alloc.gen_fifo[1].u_fifo.ram_count_q,
    arl_spare_alloc.gen_fifo[0].u_fifo.ram_count_q
  };
  assign shape_head_count = {
    arl_spare_alloc.gen_fifo[2].u_fifo.head_count_q,
    arl_spare_alloc.gen_fifo[1].u_fifo.head_count_q,
    arl_spare_alloc.gen_fifo[0].u_fifo.head_count_q
  };
  assign shape_read_pending = {
    arl_spare_alloc.gen_fifo[2].u_fifo.read_pending_q,
    arl_spare_alloc.gen_fifo[1].u_fifo.read_pending_q,
    arl_spare_alloc.gen_fifo[0].u_fifo.read_pending_q
  };
  assign shape_write_ptr = {
    arl_spare_alloc.gen_fifo[2].u_fifo.write_ptr_q,
    arl_spare_alloc.gen_fifo[1].u_fifo.write_ptr_q,
    arl_spare_alloc.gen_fifo[0].u_fifo.write_ptr_q
  };
  assign shape_read_ptr = {
    arl_spare_alloc.gen_fifo[2].u_fifo.read_ptr_q,
    arl_spare_alloc.gen_fifo[1].u_fifo.read_ptr_q,
    arl_spare_alloc.gen_fifo[0].u_fifo.read_ptr_q
  };

  for (genvar level = 0; level < SpareLevels; level++) begin : gen_fifo_shape
    fifo_shape_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        32'(shape_count[level]) == 32'(shape_head_count[level]) + 32'(shape_read_pending[level])
        + 32'(shape_ram_count[level])
        && 32'(shape_head_count[level]) + 32'(shape_read_pending[level]) <= 3
        && FifoPtrWidth'(shape_write_ptr[level] - shape_read_ptr[level])
        == FifoPtrWidth'(shape_ram_count[level]))
    else $error("level %0d FIFO count does not match its head, read and ring", level + 1);
  end

  // Block state pipeline: a lookup in flight belongs to a listed, issued free, and an accepted
  // release writes and pushes its own block
  lookup_stage_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_blocks.lookup_pending_q |-> 32'(u_blocks.lookup_index_q) < ListEntries
      && u_blocks.free_valid_q[u_blocks.lookup_index_q]
      && u_blocks.free_issued_q[u_blocks.lookup_index_q]
      && !u_blocks.free_done_q[u_blocks.lookup_index_q]
      && u_blocks.read_block_q == u_blocks.free_block_q[u_blocks.lookup_index_q])
  else
    $error(
        "state lookup in flight for free entry %0d, which is not waiting for it",
        u_blocks.lookup_index_q
    );

  release_stage_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_blocks.release_write_q.valid |-> blocks_fifo_push.valid
      && blocks_fifo_push.block == u_blocks.release_write_q.block
      && alloc_cp_release_result.valid && alloc_cp_release_result.accepted
      && u_blocks.release_write_q.block == release_d2_q.block)
  else $error("release write of block %0d without its push", u_blocks.release_write_q.block);

  grace_banks_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(u_blocks.grace_groups_q) == grace_groups
      && u_blocks.settle_bank_q == (u_blocks.end_bank_q ^ u_blocks.grace_groups_q[0]))
  else $error("grace banks out of step with %0d settled passes", grace_groups);

  // Recycle FIFO contents. A model of every FIFO gives its count, its head and the pages with an
  // entry waiting, and no FIFO takes a block that it already holds. Entries that read back
  // uncorrectable are not compared.
`ifndef FORMAL
  recycle_entry_t fifo_model[SpareLevels][$];
  int unsigned fifo_page_entries[SpareLevels][SparePages];
  int unsigned fifo_block_entries[SpareLevels][SpareBlocks];
  logic fifo_twice_q;
  logic fifo_model_wrong;
  logic [SpareLevels-1:0] fifo_stale_held;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_twice_q <= 1'b0;
      for (int level = 0; level < SpareLevels; level++) begin
        fifo_model[level].delete();
        for (int page = 0; page < SparePages; page++) fifo_page_entries[level][page] = 0;
        for (int block = 0; block < SpareBlocks; block++) fifo_block_entries[level][block] = 0;
      end
    end else begin
      for (int level = 0; level < SpareLevels; level++) begin
        if (fifo_pop[level] && fifo_head_valid[level] && fifo_model[level].size() != 0) begin
          recycle_entry_t gone;
          gone = fifo_model[level].pop_front();
          fifo_page_entries[level][block_page(gone.block)]--;
          fifo_block_entries[level][gone.block]--;
        end
        if (fifo_push[level]) begin
          if (fifo_block_entries[level][push_entry.block] != 0) fifo_twice_q <= 1'b1;
          fifo_model[level].push_back(push_entry);
          fifo_page_entries[level][block_page(push_entry.block)]++;
          fifo_block_entries[level][push_entry.block]++;
        end
      end
    end
  end

  always_comb begin
    fifo_model_wrong = 1'b0;
    for (int level = 0; level < SpareLevels; level++) begin
      fifo_stale_held[level] = 1'b0;
      foreach (fifo_model[level][index]) begin
        if (fifo_model[level][index].generation != page_generation_q[block_page(
                fifo_model[level][index].block
            )]) begin
          fifo_stale_held[level] = 1'b1;
        end
      end
      if (32'(fifo_count[level]) != fifo_model[level].size()) fifo_model_wrong = 1'b1;
      if (fifo_head_valid[level] && !fifo_head_error[level]
          && (fifo_model[level].size() == 0 || fifo_head[level] != fifo_model[level][0])) begin
        fifo_model_wrong = 1'b1;
      end
      for (int page = 0; page < SparePages; page++) begin
        if (page_waiting_q[page][level] != (fifo_page_entries[level][page] != 0)) begin
          fifo_model_wrong = 1'b1;
        end
      end
    end
  end

  fifo_model_a :
  assert property (@(posedge clk) disable iff (!rst_n) !fifo_model_wrong)
  else $error("a recycle FIFO's count, head or waiting pages differ from its entries");

  fifo_once_a :
  assert property (@(posedge clk) disable iff (!rst_n) !fifo_twice_q)
  else $error("a recycle FIFO took a block that it already held");

  // A FIFO holds a stale entry exactly while its purge runs or, in the cycle after a return,
  // starts. A retry after the purges therefore finds no stale entry, apart from entries that read
  // back uncorrectable.
  purge_while_stale_a :
  assert property (@(posedge clk) disable iff (!rst_n) (purge_q | purge_waiting) == fifo_stale_held)
  else
    $error(
        "purges %b, starting %b, with stale entries held in FIFOs %b",
        purge_q,
        purge_waiting,
        fifo_stale_held
    );
`endif

  // Parked pages: a parked page has an entry waiting and a purge running in that FIFO, and no
  // request is answered empty while one is in the pool
  parked_empty_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      request_valid_q && answer == AllocEmpty |-> page_parked == '0)
  else $error("request answered empty while pages %h are parked", page_parked);

  for (genvar page = 0; page < SparePages; page++) begin : gen_parked
    parked_waiting_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        page_parked[page] |-> page_waiting_q[page] != '0
        && (page_waiting_q[page] & ~purge_q & ~(
        (return_q && return_page_q == SparePageWidth'(page)) ? purge_waiting : '0)) == '0)
    else $error("page %0d parked with no entry waiting or no purge", page);
  end

  // Stale retry bound. A pass with a stale answer is cancelled, and the walker runs the same
  // command (same sequence number) again after alloc_walker_retry_ready. No request of that
  // command may then be answered stale again, unless an entry that read back uncorrectable left
  // a FIFO in between. The bound ends with a settle or with a request of another command.
  logic [CommandSeqWidth-1:0] request_seq_d1_q;
  logic [CommandSeqWidth-1:0] request_seq_d2_q;
  logic pass_stale_q;
  logic [CommandSeqWidth-1:0] pass_stale_seq_q;
  logic retry_armed_q;
  logic [CommandSeqWidth-1:0] retry_seq_q;
  logic [CommandSeqWidth-1:0] request_seq;
  logic request_any;
  logic stale_now;
  logic error_dropped;

  always_comb begin
    request_any = 1'b0;
    request_seq = '0;
    for (int port = 0; port < SpareLevels; port++) begin
      if (walk_alloc_request[port].valid) begin
        request_any = 1'b1;
        request_seq = walk_alloc_request[port].tag.seq;
      end
    end
    stale_now = 1'b0;
    for (int port = 0; port < SpareLevels; port++) begin
      if (alloc_walk_response[port].valid && alloc_walk_response[port].answer == AllocStale) begin
        stale_now = 1'b1;
      end
    end
    error_dropped = |(fifo_pop & fifo_head_valid & fifo_head_error);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_seq_d1_q <= '0;
      request_seq_d2_q <= '0;
      pass_stale_q <= 1'b0;
      pass_stale_seq_q <= '0;
      retry_armed_q <= 1'b0;
      retry_seq_q <= '0;
    end else begin
      request_seq_d1_q <= request_seq;
      request_seq_d2_q <= request_seq_d1_q;
      if (walker_alloc_settle || walker_alloc_cancel) begin
        pass_stale_q <= 1'b0;
      end else if (stale_now) begin
        pass_stale_q <= 1'b1;
        pass_stale_seq_q <= request_seq_d2_q;
      end
      if (walker_alloc_settle || error_dropped || (request_any && request_seq != retry_seq_q)) begin
        retry_armed_q <= 1'b0;
      end else if (walker_alloc_cancel && pass_stale_q) begin
        retry_armed_q <= 1'b1;
        retry_seq_q   <= pass_stale_seq_q;
      end
    end
  end

  stale_once_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(stale_now && retry_armed_q && request_seq_d2_q == retry_seq_q))
  else $error("command %0d answered stale again after its retry", retry_seq_q);

  // While a retry waits, the allocator holds ready low until the purges have ended
  retry_after_purge_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_walker_retry_ready |-> purge_q == '0 && draining_q == '0 && !page_return && !return_q)
  else $error("retry ready with a purge, drain or page return running");

  // Software pages: nothing at or above the pool size is granted, taken, returned or given an
  // owner, and the size moves only while the allocator owns no page
  for (genvar page = 0; page < SparePages; page++) begin : gen_pool_mask
    pool_mask_a :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) |-> page_pool_q[page] == ($past(
        regs_pool_size
    ) > (SparePageWidth + 1)'(page)))
    else $error("page %0d pool mask does not follow the pool size", page);
  end

  grant_in_pool_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_valid |-> (SparePageWidth + 1)'(block_page(
      grant_block
  )) < regs_pool_size)
  else $error("block %0d granted in a software page", grant_block);

  owned_in_pool_a :
  assert property (@(posedge clk) disable iff (!rst_n) (page_owned_q & ~page_pool_q) == '0)
  else $error("the allocator holds a software page");

  owner_in_pool_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_mem_owner_write.valid |-> (SparePageWidth + 1)'(alloc_mem_owner_write.page)
      < regs_pool_size)
  else $error("owner write to software page %0d", alloc_mem_owner_write.page);

  pool_size_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      regs_pool_size
  ) |-> page_owned_q == '0)
  else $error("pool size changed while the allocator held pages");

  pool_size_limit_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_pool_size <= (SparePageWidth + 1)'(SparePages))
  else $error("pool size %0d above the page count", regs_pool_size);

  // Block phases, tracked from the grants, the walker's pass controls, the releases and the FIFO
  // pushes. In simulation every block is tracked. The watched block below is the same tracking
  // for one block in flops, for a proof with WatchBlock left free.
`ifndef FORMAL
  phase_e phase[SpareBlocks];
  owner_tag_t tag[SpareBlocks];
  logic [1:0] group[SpareBlocks];
  int unsigned pass_grant_list[$];
  int unsigned pass_free_list[$];
  owner_tag_t pass_free_tag[$];
  int unsigned grace_list[$];
  logic [1:0] settle_group;
  logic [1:0] end_group;
  // Kept as signals of their own so that the assertions sample three bits every cycle instead of
  // copies of the whole phase and tag arrays
  logic handed_twice  /*verilator public_flat_rd*/;
  logic entered_early  /*verilator public_flat_rd*/;
  logic freed_while_owned  /*verilator public_flat_rd*/;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int block = 0; block < SpareBlocks; block++) begin
        phase[block] <= PhaseFree;
      end
      pass_grant_list.delete();
      pass_free_list.delete();
      pass_free_tag.delete();
      grace_list.delete();
      settle_group <= '0;
      end_group <= '0;
    end else begin
      if (release_accepted) begin
        phase[release_d2_q.block] <= PhaseLeaving;
      end
      if (blocks_fifo_push.valid) begin
        phase[blocks_fifo_push.block] <= PhaseFree;
      end
      if (grant_valid) begin
        phase[grant_block] <= PhaseTentative;
        tag[grant_block]   <= request_tag_q;
        pass_grant_list.push_back(int'(grant_block));
      end
      for (int port = 0; port < SpareLevels; port++) begin
        if (walk_alloc_free[port].valid) begin
          pass_free_list.push_back(int'(walk_alloc_free[port].block));
          pass_free_tag.push_back(walk_alloc_free[port].tag);
        end
      end
      if (walker_alloc_settle) begin
        foreach (pass_grant_list[index]) phase[pass_grant_list[index]] <= PhaseOwned;
        foreach (pass_free_list[index]) begin
          int unsigned block;
          block = pass_free_list[index];
          if (phase[block] == PhaseOwned && tag[block].level == pass_free_tag[index].level
              && tag[block].parent == pass_free_tag[index].parent
              && tag[block].position == pass_free_tag[index].position) begin
            phase[block] <= PhaseGrace;
            group[block] <= settle_group;
            grace_list.push_back(block);
          end
        end
        settle_group <= settle_group + 2'd1;
      end
      if (walker_alloc_cancel) begin
        foreach (pass_grant_list[index]) phase[pass_grant_list[index]] <= PhaseLeaving;
      end
      if (walker_alloc_settle || walker_alloc_cancel) begin
        pass_grant_list.delete();
        pass_free_list.delete();
        pass_free_tag.delete();
      end
      if (walker_alloc_grace_end) begin
        int unsigned kept[$];
        kept.delete();
        foreach (grace_list[index]) begin
          if (group[grace_list[index]] == end_group) phase[grace_list[index]] <= PhaseLeaving;
          else kept.push_back(grace_list[index]);
        end
        grace_list = kept;
        end_group <= end_group + 2'd1;
      end
    end
  end

  assign handed_twice = grant_valid && phase[grant_block] != PhaseFree;
  assign entered_early = blocks_fifo_push.valid && phase[blocks_fifo_push.block] != PhaseLeaving
      && !(release_accepted && release_d2_q.block == blocks_fifo_push.block);
  assign freed_while_owned = release_accepted && !(phase[release_d2_q.block] == PhaseOwned
      && tag[release_d2_q.block] == release_d2_q.tag);

  handed_twice_a :
  assert property (@(posedge clk) disable iff (!rst_n) !handed_twice)
  else $error("block %0d handed out while not free", grant_block);

  entered_early_a :
  assert property (@(posedge clk) disable iff (!rst_n) !entered_early)
  else
    $error(
        "block %0d entered its FIFO before grace end, cancel or release", blocks_fifo_push.block
    );

  freed_while_owned_a :
  assert property (@(posedge clk) disable iff (!rst_n) !freed_while_owned)
  else $error("release of block %0d accepted while another owner holds it", release_d2_q.block);
`endif

  // Watched block, in flops
  localparam logic [SpareBlockWidth-1:0] Watch = SpareBlockWidth'(WatchBlock);

  phase_e watch_phase_q;
  owner_tag_t watch_tag_q;
  logic watch_free_listed_q;
  logic watch_free_match_q;
  logic [1:0] watch_group_q;
  logic [1:0] watch_settle_group_q;
  logic [1:0] watch_end_group_q;
  logic watch_free_now;
  logic watch_free_match_now;

  always_comb begin
    watch_free_now = 1'b0;
    watch_free_match_now = 1'b0;
    for (int port = 0; port < SpareLevels; port++) begin
      if (walk_alloc_free[port].valid && walk_alloc_free[port].block == Watch) begin
        watch_free_now = 1'b1;
        watch_free_match_now = watch_phase_q == PhaseOwned
            && watch_tag_q.level == walk_alloc_free[port].tag.level
            && watch_tag_q.parent == walk_alloc_free[port].tag.parent
            && watch_tag_q.position == walk_alloc_free[port].tag.position;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_phase_q <= PhaseFree;
      watch_tag_q <= '0;
      watch_free_listed_q <= 1'b0;
      watch_free_match_q <= 1'b0;
      watch_group_q <= '0;
      watch_settle_group_q <= '0;
      watch_end_group_q <= '0;
    end else begin
      if (release_accepted && release_d2_q.block == Watch) begin
        watch_phase_q <= PhaseLeaving;
      end
      if (blocks_fifo_push.valid && blocks_fifo_push.block == Watch) begin
        watch_phase_q <= PhaseFree;
      end
      if (grant_valid && grant_block == Watch) begin
        watch_phase_q <= PhaseTentative;
        watch_tag_q   <= request_tag_q;
      end
      if (watch_free_now) begin
        watch_free_listed_q <= 1'b1;
        watch_free_match_q  <= watch_free_match_now;
      end
      if (walker_alloc_settle) begin
        if (watch_phase_q == PhaseTentative) begin
          watch_phase_q <= PhaseOwned;
        end else if (watch_free_listed_q && watch_free_match_q && watch_phase_q == PhaseOwned) begin
          watch_phase_q <= PhaseGrace;
          watch_group_q <= watch_settle_group_q;
        end
        watch_settle_group_q <= watch_settle_group_q + 2'd1;
      end
      if (walker_alloc_cancel && watch_phase_q == PhaseTentative) begin
        watch_phase_q <= PhaseLeaving;
      end
      if (walker_alloc_settle || walker_alloc_cancel) begin
        watch_free_listed_q <= 1'b0;
      end
      if (walker_alloc_grace_end) begin
        if (watch_phase_q == PhaseGrace && watch_group_q == watch_end_group_q) begin
          watch_phase_q <= PhaseLeaving;
        end
        watch_end_group_q <= watch_end_group_q + 2'd1;
      end
    end
  end

  watch_handed_twice_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(grant_valid && grant_block == Watch && watch_phase_q != PhaseFree));

  watch_entered_early_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(blocks_fifo_push.valid && blocks_fifo_push.block == Watch
        && watch_phase_q != PhaseLeaving
        && !(release_accepted && release_d2_q.block == Watch)));

  watch_freed_while_owned_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(release_accepted && release_d2_q.block == Watch
        && !(watch_phase_q == PhaseOwned && watch_tag_q == release_d2_q.tag)));

  // No block lost: every page that a level owns accounts for all of its blocks as live, as a
  // current FIFO entry, or as not yet handed out from its level's current page. A pool page has
  // no live block. Live blocks and current entries are counted here from grants, pushes, pops
  // and page returns.
  logic [SparePages-1:0][  PageLiveWidth-1:0] live_count_q;
  logic [SparePages-1:0][PageQueuedWidth-1:0] entry_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_count_q  <= '0;
      entry_count_q <= '0;
    end else begin
      for (int page = 0; page < SparePages; page++) begin
        logic [  PageLiveWidth-1:0] live;
        logic [PageQueuedWidth-1:0] entries;
        live = live_count_q[page];
        entries = entry_count_q[page];
        if (grant_valid && block_page(grant_block) == SparePageWidth'(page)) begin
          live = live + PageLiveWidth'(1);
        end
        if (blocks_fifo_push.valid && block_page(
                blocks_fifo_push.block
            ) == SparePageWidth'(page)) begin
          live = live - PageLiveWidth'(1);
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
        live_count_q[page]  <= live;
        entry_count_q[page] <= entries;
      end
    end
  end

  for (genvar page = 0; page < SparePages; page++) begin : gen_page
    logic [PageLiveWidth:0] unused;
    logic [PageQueuedWidth+1:0] accounted;

    always_comb begin
      unused = '0;
      for (int level = 0; level < SpareLevels; level++) begin
        if (current_valid_q[level] && current_page_q[level] == SparePageWidth'(page)) begin
          unused = (PageLiveWidth + 1)'(PageBlocks) - (PageLiveWidth + 1)'(current_next_q[level]);
        end
      end
    end

    assign accounted = (PageQueuedWidth + 2)'(live_count_q[page])
        + (PageQueuedWidth + 2)'(entry_count_q[page]) + (PageQueuedWidth + 2)'(unused);

    block_lost_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        page_owned_q[page] ? accounted == (PageQueuedWidth + 2)'(PageBlocks)
                           : live_count_q[page] == '0)
    else
      $error(
          "page %0d: %0d live, %0d queued, %0d unused",
          page,
          live_count_q[page],
          entry_count_q[page],
          unused
      );

    logic [SpareLevels-1:0] current;

    for (genvar level = 0; level < SpareLevels; level++) begin : gen_current
      assign current[level] = current_valid_q[level]
          && current_page_q[level] == SparePageWidth'(page);
    end

    // A page is the current page of one level at most, and of none while in the pool
    current_once_a :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
        current
    ) && (page_owned_q[page] || current == '0))
    else $error("page %0d current in levels %b", page, current);

    live_count_a :
    assert property (@(posedge clk) disable iff (!rst_n) page_live_q[page] == live_count_q[page])
    else
      $error(
          "page %0d live count %0d, %0d by the checker", page, page_live_q[page], live_count_q[page]
      );
  end

  // Test plan cover points
  logic [SpareLevels-1:0] answer_empty;
  logic [SpareLevels-1:0] answer_stale;

  for (genvar port = 0; port < SpareLevels; port++) begin : gen_answer
    assign answer_empty[port] = alloc_walk_response[port].valid
        && (alloc_walk_response[port].answer == AllocEmpty);
    assign answer_stale[port] = alloc_walk_response[port].valid
        && (alloc_walk_response[port].answer == AllocStale);
  end

  // The pool runs dry after a bound of the pass got its block and before the other bound did
  plan_pool_empty_between_bounds :
  cover property (@(posedge clk) disable iff (!rst_n) (pass_grants != 0) && (|answer_empty));

  // A stale recycle FIFO head answers retry
  plan_stale_fifo_retry :
  cover property (@(posedge clk) disable iff (!rst_n) |answer_stale);

  // A purge moves a current head to the tail
  plan_purge_move :
  cover property (@(posedge clk) disable iff (!rst_n) |fifo_recirculate);

endmodule
