// Rules that the allocator's neighbours keep towards it, in the form of the allocator proof
// Each rule below is an assumption of the allocator harness at the formal size. Here the same
// expression is asserted on the allocator's ports in the whole block, where the walker head, the
// walk stages and the command processor drive them. The copy, bank and grace terms are allocator
// registers, because the walker keeps them by distance only.

// The checker binds whole structs and looks at a few of their fields
/* verilator lint_off UNUSEDSIGNAL */
module arl_alloc_neighbour_checker
  import arl_pkg::*;
  import arl_walk_pkg::*;
  import arl_alloc_pkg::*;
(
    input logic                                        clk,
    input logic                                        rst_n,
    input alloc_request_t        [    SpareLevels-1:0] walk_alloc_request,
    input alloc_free_t           [    SpareLevels-1:0] walk_alloc_free,
    input logic                                        walker_alloc_settle,
    input logic                                        walker_alloc_cancel,
    input logic                                        walker_alloc_grace_end,
    input logic                                        alloc_walker_retry_ready,
    input logic                                        walker_walk_start,
    input logic                                        walker_cp_done,
    input logic                  [   SparePageWidth:0] regs_pool_size,
    input alloc_release_t                              cp_alloc_release,
    input alloc_release_result_t                       alloc_cp_release_result,
    input access_slot_t                                hold_alloc_access,
    input logic                                        init_done,
    input logic                                        grant_valid,
    input logic                  [SpareBlockWidth-1:0] grant_block,
    input owner_tag_t                                  request_tag_q,
    input block_push_t                                 blocks_fifo_push,
    input logic                                        copy_pending,
    input logic                                        fill_bank_busy,
    input logic                                        grace_unsettled
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  typedef enum logic [2:0] {
    PhaseFree,
    PhaseTentative,
    PhaseOwned,
    PhaseGrace,
    PhaseLeaving
  } phase_e;

  // Port summary
  logic request_any;
  logic free_any;
  logic pass_end;
  logic walker_active;
  int unsigned request_count;
  int unsigned free_count;

  always_comb begin
    request_any = 1'b0;
    free_any = 1'b0;
    request_count = 0;
    free_count = 0;
    for (int port = 0; port < SpareLevels; port++) begin
      request_any = request_any || walk_alloc_request[port].valid;
      free_any = free_any || walk_alloc_free[port].valid;
      request_count += int'(walk_alloc_request[port].valid);
      free_count += int'(walk_alloc_free[port].valid);
    end
    pass_end = walker_alloc_settle || walker_alloc_cancel;
    walker_active = request_any || free_any || pass_end;
  end

  // Interface history
  logic [1:0] request_flight_q;
  logic pass_open_q;
  int unsigned pass_requests_q;
  int unsigned pass_frees_q;
  int unsigned grace_groups_q;
  alloc_release_t release_d1_q;
  alloc_release_t release_d2_q;
  logic retry_wait_q;
  logic started_q;
  logic walking_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_flight_q <= '0;
      pass_open_q <= 1'b0;
      pass_requests_q <= 0;
      pass_frees_q <= 0;
      grace_groups_q <= 0;
      release_d1_q <= '0;
      release_d2_q <= '0;
      retry_wait_q <= 1'b0;
      started_q <= 1'b0;
      walking_q <= 1'b0;
    end else begin
      request_flight_q <= {request_flight_q[0], request_any};
      if (pass_end) begin
        pass_open_q <= 1'b0;
        pass_requests_q <= 0;
        pass_frees_q <= 0;
      end else begin
        pass_open_q <= pass_open_q || request_any || free_any;
        pass_requests_q <= pass_requests_q + request_count;
        pass_frees_q <= pass_frees_q + free_count;
      end
      grace_groups_q <= grace_groups_q + int'(walker_alloc_settle) - int'(walker_alloc_grace_end);
      release_d1_q   <= cp_alloc_release;
      release_d2_q   <= release_d1_q;
      if (walker_alloc_cancel) begin
        retry_wait_q <= 1'b1;
      end else if (alloc_walker_retry_ready) begin
        retry_wait_q <= 1'b0;
      end
      if (walker_active || cp_alloc_release.valid) started_q <= 1'b1;
      if (walker_walk_start) walking_q <= 1'b1;
      else if (walker_cp_done) walking_q <= 1'b0;
    end
  end

  // Init and pool size
  nothing_before_init :
  assert property (!init_done |-> !walker_active && !walker_alloc_grace_end
                   && !cp_alloc_release.valid
                   && hold_alloc_access.target.table_id == ScrubTableNone);
  pool_size_fixed :
  assert property (started_q |-> $stable(regs_pool_size));
  pool_size_bound :
  assert property (regs_pool_size <= (SparePageWidth + 1)'(SparePages));

  // Requests and frees of one pass
  requests_one_per_cycle :
  assert property (request_count <= 1);
  request_on_its_port :
  assert property (!(walk_alloc_request[0].valid && walk_alloc_request[0].tag.level != 2'd1)
                   && !(walk_alloc_request[1].valid && walk_alloc_request[1].tag.level != 2'd2)
                   && !(walk_alloc_request[2].valid && walk_alloc_request[2].tag.level != 2'd3));
  requests_per_pass :
  assert property (pass_requests_q + request_count <= ListEntries);
  frees_per_pass :
  assert property (pass_frees_q + free_count <= ListEntries);

  // Pass end once the answers are back, after the copy of the previous settle
  settle_or_cancel :
  assert property (!(walker_alloc_settle && walker_alloc_cancel));
  end_after_answers :
  assert property (pass_end |-> !request_any && !free_any && request_flight_q == '0);
  free_after_copy :
  assert property (free_any |-> !copy_pending);
  end_after_copy :
  assert property (pass_end |-> !copy_pending);
  settle_bank_free :
  assert property (walker_alloc_settle |-> !fill_bank_busy);

  // Walker wait after a cancel. The walker starts no pass, a retry or the next command's, until
  // the allocator is ready again, and a pass's requests, frees and end all follow its start.
  quiet_until_retry :
  assert property (walker_active |-> !retry_wait_q);
  start_after_ready :
  assert property (walker_walk_start |-> !retry_wait_q);

  // Grace ends in settle order, at most two settled passes in grace
  grace_end_after_settle :
  assert property (walker_alloc_grace_end |-> grace_groups_q != 0);
  settle_below_two_groups :
  assert property (walker_alloc_settle |-> grace_groups_q < 2);

  // Releases only apart from a walker pass and its settle
  release_apart_from_pass :
  assert property (cp_alloc_release.valid |-> !pass_open_q && !walker_active);
  release_after_settle_copy :
  assert property (cp_alloc_release.valid |-> !copy_pending && !grace_unsettled);
  release_answer_apart :
  assert property (release_d1_q.valid || release_d2_q.valid |-> !walker_active);

  // Releases only between commands. A release between a cancelled pass and its retry could
  // return a page and start a purge, which the bound of one stale answer per command does not
  // allow. The command runs from its first walker start to its completion, retries included.
  release_between_commands :
  assert property (cp_alloc_release.valid |-> !walking_q && !walker_walk_start);

  // Block phases, to check that a pass frees a block once and only an owned or software block
  phase_e phase[SpareBlocks];
  owner_tag_t tag[SpareBlocks];
  logic pass_freed[SpareBlocks];
  int unsigned pass_grant_list[$];
  int unsigned pass_free_list[$];
  owner_tag_t pass_free_tag[$];
  int unsigned grace_list[$];
  int unsigned grace_count[$];
  logic release_accepted;
  logic free_repeated;
  logic free_unowned;

  assign release_accepted = alloc_cp_release_result.valid && alloc_cp_release_result.accepted;

  always_comb begin
    free_repeated = 1'b0;
    free_unowned  = 1'b0;
    for (int port = 0; port < SpareLevels; port++) begin
      if (walk_alloc_free[port].valid) begin
        if (pass_freed[walk_alloc_free[port].block]) free_repeated = 1'b1;
        for (int other = 0; other < port; other++) begin
          if (walk_alloc_free[other].valid
              && walk_alloc_free[other].block == walk_alloc_free[port].block) begin
            free_repeated = 1'b1;
          end
        end
        if (phase[walk_alloc_free[port].block] != PhaseOwned && (SparePageWidth + 1)'(block_page(
                walk_alloc_free[port].block
            )) < regs_pool_size) begin
          free_unowned = 1'b1;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int block = 0; block < SpareBlocks; block++) begin
        phase[block] <= PhaseFree;
        pass_freed[block] <= 1'b0;
      end
      pass_grant_list.delete();
      pass_free_list.delete();
      pass_free_tag.delete();
      grace_list.delete();
      grace_count.delete();
    end else begin
      if (release_accepted) phase[release_d2_q.block] <= PhaseLeaving;
      if (blocks_fifo_push.valid) phase[blocks_fifo_push.block] <= PhaseFree;
      if (grant_valid) begin
        phase[grant_block] <= PhaseTentative;
        tag[grant_block]   <= request_tag_q;
        pass_grant_list.push_back(int'(grant_block));
      end
      for (int port = 0; port < SpareLevels; port++) begin
        if (walk_alloc_free[port].valid) begin
          pass_freed[walk_alloc_free[port].block] <= 1'b1;
          pass_free_list.push_back(int'(walk_alloc_free[port].block));
          pass_free_tag.push_back(walk_alloc_free[port].tag);
        end
      end
      if (walker_alloc_settle) begin
        int unsigned settled;
        settled = 0;
        foreach (pass_grant_list[index]) phase[pass_grant_list[index]] <= PhaseOwned;
        foreach (pass_free_list[index]) begin
          int unsigned block;
          block = pass_free_list[index];
          if (phase[block] == PhaseOwned && tag[block].level == pass_free_tag[index].level
              && tag[block].parent == pass_free_tag[index].parent
              && tag[block].position == pass_free_tag[index].position) begin
            phase[block] <= PhaseGrace;
            grace_list.push_back(block);
            settled++;
          end
        end
        grace_count.push_back(settled);
      end
      if (walker_alloc_cancel) begin
        foreach (pass_grant_list[index]) phase[pass_grant_list[index]] <= PhaseLeaving;
      end
      if (walker_alloc_grace_end && grace_count.size() != 0) begin
        for (int index = 0; index < int'(grace_count[0]); index++) begin
          int unsigned block;
          block = grace_list.pop_front();
          phase[block] <= PhaseLeaving;
        end
        void'(grace_count.pop_front());
      end
      if (pass_end) begin
        foreach (pass_free_list[index]) pass_freed[pass_free_list[index]] <= 1'b0;
        pass_grant_list.delete();
        pass_free_list.delete();
        pass_free_tag.delete();
      end
    end
  end

  free_once_per_pass :
  assert property (!free_repeated);
  free_of_owned_block :
  assert property (!free_unowned);

endmodule
/* verilator lint_on UNUSEDSIGNAL */
