// Slot handshake, budget, table-write bus, update and release checks on the command processor

// The checker binds whole structs and looks at a few of their fields
/* verilator lint_off UNUSEDSIGNAL */
module arl_cmd_proc_checker
  import arl_pkg::*;
  import arl_walk_pkg::*;
  import arl_ctrl_pkg::*;
#(
    parameter int unsigned RingDepth    = 4,
    parameter int unsigned ListDepth    = 6,
    parameter int unsigned ReleaseDepth = 8
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input ctrl_config_t                          regs_cp_config,
    input table_write_t                          cp_table_write,
    input logic                                  cp_fe_tw_valid,
    input logic         [TableWriteSeqWidth-1:0] cp_fe_tw_seq,
    input logic                                  fe_cp_tw_grant,
    input logic                                  resolver_cp_tw_done_valid,
    input logic         [TableWriteSeqWidth-1:0] resolver_cp_tw_done_seq,
    input ctrl_status_t                          cp_regs_status,
    input logic                                  regs_cp_resume,

    // Prefetch and completion queues
    input logic                           ring_entry_valid,
    input logic                           ring_entry_pop,
    input logic [$clog2(RingDepth+1)-1:0] ring_entry_count,
    input logic                           list_entry_valid,
    input logic                           list_entry_pop,
    input logic [$clog2(ListDepth+1)-1:0] list_entry_count,
    input logic                           exec_complete_push,
    input logic                           complete_exec_space,

    // Prefetch windows
    input logic                      ring_run,
    input logic                      ring_restart,
    input logic                      list_restart,
    input logic [RingIndexWidth-1:0] list_limit,
    input logic                      release_restart,
    input logic [RingIndexWidth-1:0] release_limit,
    input logic                      list_restart_q,
    input logic [RingIndexWidth-1:0] list_limit_q,
    input logic                      release_restart_q,
    input logic [RingIndexWidth-1:0] release_limit_q,

    // Walker, release list and allocator
    input logic                                               cp_walker_valid,
    input logic                                               walker_cp_done,
    input logic                                               release_entry_valid,
    input logic                                               release_entry_pop,
    input logic                  [$clog2(ReleaseDepth+1)-1:0] release_entry_count,
    input alloc_release_t                                     cp_alloc_release,
    input alloc_release_result_t                              alloc_cp_release_result,

    // AXI4 handshakes, for STATUS.quiet
    input logic m_axi_awvalid,
    input logic m_axi_awready,
    input logic m_axi_wvalid,
    input logic m_axi_wready,
    input logic m_axi_wlast,
    input logic m_axi_bvalid,
    input logic m_axi_bready,
    input logic m_axi_arvalid,
    input logic m_axi_arready,
    input logic m_axi_rvalid,
    input logic m_axi_rready,
    input logic m_axi_rlast
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic [TableWriteSeqWidth-1:0] grants_q;
  logic [TableWriteSeqWidth-1:0] dones_q;
  int unsigned outstanding_q;
  int unsigned budget;
  logic posted_q;
  logic [TableWriteSeqWidth-1:0] posted_seq_q;
  int unsigned budget_q;
  int unsigned slot_budget_q;
  int unsigned slot_budget;
  logic slot_first_post;

  always_comb begin
    budget = int'(regs_cp_config.tw_budget);
    if (budget == 0) budget = 1;
    if (budget > int'(BudgetMax)) budget = int'(BudgetMax);
  end

  // Budget in use when the waiting slot was posted. The executor decides a post one cycle before
  // its first word shows on the bus, so that cycle's budget is the one it checked.
  assign slot_first_post = cp_table_write.valid
      && !(posted_q && (posted_seq_q == cp_table_write.seq));
  assign slot_budget = slot_first_post ? budget_q : slot_budget_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grants_q <= '0;
      dones_q <= '0;
      outstanding_q <= 0;
      posted_q <= 1'b0;
      posted_seq_q <= '0;
      budget_q <= int'(BudgetMax);
      slot_budget_q <= int'(BudgetMax);
    end else begin
      budget_q <= budget;
      if (slot_first_post) slot_budget_q <= budget_q;
      if (cp_fe_tw_valid && fe_cp_tw_grant) grants_q <= grants_q + 1'b1;
      if (resolver_cp_tw_done_valid) dones_q <= dones_q + 1'b1;
      outstanding_q <= outstanding_q + ((cp_fe_tw_valid && fe_cp_tw_grant) ? 1 : 0)
          - (resolver_cp_tw_done_valid ? 1 : 0);
      if (cp_table_write.valid) begin
        posted_q <= 1'b1;
        posted_seq_q <= cp_table_write.seq;
      end else if (cp_fe_tw_valid && fe_cp_tw_grant) begin
        posted_q <= 1'b0;
      end
    end
  end

  // Slot request holds its seq until granted, and each seq follows the previous grant
  tw_hold :
  assert property (cp_fe_tw_valid && !fe_cp_tw_grant |=> cp_fe_tw_valid && $stable(cp_fe_tw_seq));
  tw_seq_order :
  assert property (cp_fe_tw_valid |-> cp_fe_tw_seq == grants_q);
  grant_when_asked :
  assert property (fe_cp_tw_grant |-> cp_fe_tw_valid);

  // Words are posted under the seq of the next slot and before its request
  post_seq :
  assert property (cp_table_write.valid |-> cp_table_write.seq == grants_q);
  request_after_post :
  assert property (cp_fe_tw_valid |-> posted_q || cp_table_write.valid);
  request_seq_posted :
  assert property (cp_fe_tw_valid && !cp_table_write.valid |-> posted_seq_q == cp_fe_tw_seq);

  // Budget: a slot is posted and granted only while fewer slots are granted and not done than the
  // budget in use when it was posted. A lower TW_BUDGET written after a slot is posted applies
  // from the next slot, so the count may stay above the new value until those slots are done.
  post_in_budget :
  assert property (slot_first_post |-> $past(outstanding_q) < budget_q);
  grant_in_budget :
  assert property (cp_fe_tw_valid && fe_cp_tw_grant |-> outstanding_q < slot_budget);
  budget_kept :
  assert property (outstanding_q <= int'(BudgetMax) && (outstanding_q <= budget
                   || outstanding_q <= $past(outstanding_q) || outstanding_q <= $past(slot_budget)));

  // Done reports come back in grant order
  done_in_order :
  assert property (resolver_cp_tw_done_valid |-> resolver_cp_tw_done_seq == dones_q
                   && outstanding_q != 0);

  // Queues never overflow or pop empty
  ring_bound :
  assert property (int'(ring_entry_count) <= RingDepth);
  list_bound :
  assert property (int'(list_entry_count) <= ListDepth);
  ring_pop_valid :
  assert property (ring_entry_pop |-> ring_entry_valid);
  list_pop_valid :
  assert property (list_entry_pop |-> list_entry_valid);
  release_bound :
  assert property (int'(release_entry_count) <= ReleaseDepth);
  release_pop_valid :
  assert property (release_entry_pop |-> release_entry_valid);

  // A prefetch queue sees a restart after reset before it may fetch, because its address
  // register is loaded only by a restart
  logic ring_opened_q;
  logic list_opened_q;
  logic release_opened_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_opened_q    <= 1'b0;
      list_opened_q    <= 1'b0;
      release_opened_q <= 1'b0;
    end else begin
      if (ring_restart) ring_opened_q <= 1'b1;
      if (list_restart) list_opened_q <= 1'b1;
      if (release_restart) release_opened_q <= 1'b1;
    end
  end

  ring_opens_with_restart :
  assert property (ring_opened_q || ring_restart || !ring_run || (regs_cp_config.cmd_prod == '0));
  list_opens_with_restart :
  assert property (list_opened_q || list_restart || (list_limit == '0));
  release_opens_with_restart :
  assert property (release_opened_q || release_restart || (release_limit == '0));

  // The same at the list and release queues, which see the executor's windows a cycle later
  logic list_queue_opened_q;
  logic release_queue_opened_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_queue_opened_q    <= 1'b0;
      release_queue_opened_q <= 1'b0;
    end else begin
      if (list_restart_q) list_queue_opened_q <= 1'b1;
      if (release_restart_q) release_queue_opened_q <= 1'b1;
    end
  end

  list_queue_opens_with_restart :
  assert property (list_queue_opened_q || list_restart_q || (list_limit_q == '0));
  release_queue_opens_with_restart :
  assert property (release_queue_opened_q || release_restart_q || (release_limit_q == '0));

  // A window that opens in the stage belongs to a running command, so STATUS.idle and
  // STATUS.quiet are clear while its first fetch is still to come
  window_opening_busy :
  assert property ((list_restart_q && (list_limit_q != '0))
                   || (release_restart_q && (release_limit_q != '0))
                   |-> !cp_regs_status.idle && !cp_regs_status.quiet);

  // An update starts with room for its completion and its reports, and owns the slots until its
  // verdict
  logic walker_open_q;
  int unsigned releases_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walker_open_q   <= 1'b0;
      releases_open_q <= 0;
    end else begin
      if (cp_walker_valid) walker_open_q <= 1'b1;
      else if (walker_cp_done) walker_open_q <= 1'b0;
      releases_open_q <= releases_open_q + int'(cp_alloc_release.valid)
          - int'(alloc_cp_release_result.valid);
    end
  end

  completion_room :
  assert property (cp_walker_valid |-> complete_exec_space && !walker_open_q);
  update_owns_slots :
  assert property (walker_open_q && !walker_cp_done |-> !cp_fe_tw_valid && !cp_table_write.valid
                   && !cp_alloc_release.valid && !exec_complete_push);

  // Releases only once every granted slot has left, each answered two cycles later
  release_after_slots :
  assert property (cp_alloc_release.valid |-> outstanding_q == 0);
  release_answered :
  assert property (cp_alloc_release.valid |-> ##2 alloc_cp_release_result.valid);

  // A release stays apart from walker commands until its answer, as proved in cmd_exec.sby
  release_without_walker :
  assert property (cp_alloc_release.valid |-> !walker_open_q);
  walker_after_release_answer :
  assert property (cp_walker_valid |-> !$past(
      cp_alloc_release.valid
  ) && !$past(
      cp_alloc_release.valid, 2
  ));
  answer_for_release :
  assert property (alloc_cp_release_result.valid |-> releases_open_q != 0);

  // Error reports name exactly one source
  error_source :
  assert property (cp_regs_status.error.valid |-> $onehot(cp_regs_status.error.source));

  // Quiet: bursts whose address was accepted and whose last R beat or B response has not come
  // back, and write bursts whose last W beat has not been sent
  int unsigned reads_open_q;
  int unsigned writes_open_q;
  int unsigned write_data_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_open_q      <= 0;
      writes_open_q     <= 0;
      write_data_open_q <= 0;
    end else begin
      reads_open_q <= reads_open_q + int'(m_axi_arvalid && m_axi_arready)
          - int'(m_axi_rvalid && m_axi_rready && m_axi_rlast);
      writes_open_q <= writes_open_q + int'(m_axi_awvalid && m_axi_awready)
          - int'(m_axi_bvalid && m_axi_bready);
      write_data_open_q <= write_data_open_q + int'(m_axi_awvalid && m_axi_awready)
          - int'(m_axi_wvalid && m_axi_wready && m_axi_wlast);
    end
  end

  quiet_no_transfer :
  assert property (cp_regs_status.quiet |-> reads_open_q == 0 && writes_open_q == 0
                   && write_data_open_q == 0 && !m_axi_arvalid && !m_axi_awvalid
                   && !m_axi_wvalid);
  quiet_stays_silent :
  assert property (cp_regs_status.quiet |=> !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid);
  quiet_disabled :
  assert property (cp_regs_status.quiet |-> !regs_cp_config.enable);
  quiet_no_command :
  assert property (cp_regs_status.quiet |-> outstanding_q == 0 && !walker_open_q
                   && releases_open_q == 0 && !cp_fe_tw_valid && !cp_alloc_release.valid);

  // Ring sizes: the flags follow the size registers, and neither ring is accessed with a size
  // that its index mask cannot address
  function automatic logic size_supported(input logic [RingIndexWidth-1:0] size);
    return size >= 2 && size <= 65536 && $countones(size) == 1;
  endfunction

  cmd_size_ok_follows :
  assert property (regs_cp_config.cmd_size_ok == size_supported(regs_cp_config.cmd_size));
  cpl_size_ok_follows :
  assert property (regs_cp_config.cpl_size_ok == size_supported(regs_cp_config.cpl_size));
  ring_run_sizes_ok :
  assert property (ring_run |-> regs_cp_config.cmd_size_ok && regs_cp_config.cpl_size_ok
                   && $past(regs_cp_config.cmd_size_ok && regs_cp_config.cpl_size_ok));
  // A request is checked as it is loaded, because one already offered stays offered across a
  // restart that loads an unsupported mask, and its address was formed with the old one
  ring_fetch_mask_supported :
  assert property (u_ring_fetch.request_load |-> size_supported(u_ring_fetch.mask_q + 1'b1));
  completion_burst_size_ok :
  assert property (u_cmd_complete.batch_start |-> size_supported(regs_cp_config.cpl_size));

  // Skipping ends only at a resume that takes effect while the block is idle
  skipping_ends_at_idle :
  assert property ($fell(cp_regs_status.skipping) |-> $past(regs_cp_resume && cp_regs_status.idle));

endmodule
/* verilator lint_on UNUSEDSIGNAL */
