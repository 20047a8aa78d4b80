// Command executor: takes ring entries in order, checks them and turns them into table writes.
// A bulk load posts one list entry per table-write slot and a commit posts its 1..3 checked target
// words under one seq. An add or delete goes to the update walker, and we wait for its verdict.
// A commit with a release list reads the list twice: once to check every entry before anything is
// written, and again after its slot has left the pipeline to hand each entry to the allocator. We
// post a write only while fewer than TW_BUDGET slots are granted and not done, and hold the slot
// request until the grant, so a command's first slot always follows the previous command's last.
// The ring entry stays at the head of the prefetch queue until its command has finished.

module arl_cmd_exec
  import arl_pkg::*;
  import arl_walk_pkg::*;
  import arl_ctrl_pkg::*;
#(
    parameter int unsigned ListDepth = 6
) (
    input logic clk,
    input logic rst_n,

    // Configuration
    input ctrl_config_t regs_cp_config,
    input logic         regs_cp_resume,
    input logic         regs_cp_resume_idle,
    input logic         all_init_done,

    // Spare pool size in effect
    input logic [SparePageWidth:0] regs_pool_size,

    // Command ring prefetch
    output logic                      ring_run,
    output logic                      ring_restart,
    output logic [ HostAddrWidth-1:0] ring_base,
    output logic [RingIndexWidth-1:0] ring_index,
    output logic [RingIndexWidth-1:0] ring_mask,
    input  logic                      ring_entry_valid,
    input  logic [  CommandWidth-1:0] ring_entry_data,
    input  logic                      ring_entry_error,
    input  logic [               1:0] ring_entry_resp,
    input  logic [ HostAddrWidth-1:0] ring_entry_error_addr,
    output logic                      ring_entry_pop,

    // Table-write list prefetch
    output logic                                              list_restart,
    output logic [      HostAddrWidth-1:0]                    list_base,
    output logic [     RingIndexWidth-1:0]                    list_limit,
    input  logic                                              list_entry_valid,
    input  logic [     ListEntryWidth-1:0]                    list_entry_data,
    input  logic                                              list_entry_error,
    input  logic [                    1:0]                    list_entry_resp,
    input  logic [      HostAddrWidth-1:0]                    list_entry_error_addr,
    output logic                                              list_entry_pop,
    input  logic [$clog2(ListDepth+1)-1:0]                    list_entry_count,
    input  logic [   MaxCommitTargets-1:0][HostDataWidth-1:0] list_peek_header,
    input  logic [   MaxCommitTargets-1:0]                    list_peek_error,
    input  logic [   MaxCommitTargets-1:0][              1:0] list_peek_resp,
    input  logic [   MaxCommitTargets-1:0][HostAddrWidth-1:0] list_peek_error_addr,

    // Release list prefetch
    output logic                      release_restart,
    output logic [ HostAddrWidth-1:0] release_base,
    output logic [RingIndexWidth-1:0] release_limit,
    input  logic                      release_entry_valid,
    input  logic [ HostDataWidth-1:0] release_entry_data,
    input  logic                      release_entry_error,
    input  logic [               1:0] release_entry_resp,
    input  logic [ HostAddrWidth-1:0] release_entry_error_addr,
    output logic                      release_entry_pop,

    // Update walker and allocator
    output logic                        cp_walker_valid,
    output walk_command_t               cp_walker_command,
    input  logic                        walker_cp_done,
    input  logic                  [7:0] walker_cp_status,
    output alloc_release_t              cp_alloc_release,
    input  alloc_release_result_t       alloc_cp_release_result,

    // Table writes and slots
    output table_write_t                          cp_table_write,
    output logic                                  cp_fe_tw_valid,
    output logic         [TableWriteSeqWidth-1:0] cp_fe_tw_seq,
    input  logic                                  fe_cp_tw_grant,
    input  logic                                  resolver_cp_tw_done_valid,
    input  logic         [TableWriteSeqWidth-1:0] resolver_cp_tw_done_seq,

    // Completion queue
    output logic                             exec_complete_push,
    output completion_t                      exec_complete_entry,
    output logic        [SlotCountWidth-1:0] exec_complete_target,
    input  logic                             complete_exec_space,
    output logic        [SlotCountWidth-1:0] exec_complete_done_count,
    input  logic                             complete_exec_failed,

    // Status
    output logic                             exec_halted,
    output logic                             exec_skipping,
    output logic                             exec_idle,
    output logic        [RingIndexWidth-1:0] exec_cmd_cons,
    output ctrl_error_t                      exec_error
);

  typedef enum logic [3:0] {
    StateIdle,
    StateBulk,
    StateCommitFetch,
    StateCommitPost,
    StateRequest,
    StateUpdate,
    StateReleaseCheck,
    StateReleaseWait,
    StateRelease,
    StateReleaseDrain
  } state_e;



  // Ring entry, list entry and commit target decode
  logic        [                    7:0] cmd_opcode;
  logic        [      HostAddrWidth-1:0] cmd_list_addr;
  logic        [                   31:0] cmd_count;
  logic        [      HostAddrWidth-1:0] cmd_release_addr;
  logic        [                   15:0] cmd_release_count;
  logic                                  cmd_update;
  logic                                  cmd_skips_on_failure;
  logic                                  cmd_bad;
  logic                                  cmd_release_only;
  table_id_t                             list_table_id;
  logic        [TableWriteAddrWidth-1:0] list_addr;
  logic                                  list_entry_ok;
  logic                                  targets_arrived;
  logic                                  targets_error;
  logic                                  targets_ok;
  logic        [                    1:0] targets_resp;
  logic        [      HostAddrWidth-1:0] targets_error_addr;

  // Registers
  state_e                                state_q;
  logic                                  halted_q;
  logic                                  skipping_q;
  logic        [     RingIndexWidth-1:0] cons_q;
  logic        [     RingIndexWidth-1:0] list_limit_q;
  logic        [     RingIndexWidth-1:0] posted_q;
  logic        [     SlotCountWidth-1:0] grant_count_q;
  logic        [     SlotCountWidth-1:0] done_count_q;
  logic        [                    1:0] target_index_q;
  logic        [                    1:0] target_count_q;
  logic                                  request_last_q;
  logic                                  tw_valid_q;
  logic                                  table_write_valid_q;
  logic        [ TableWriteSeqWidth-1:0] table_write_seq_q;
  table_id_t                             table_write_table_id_q;
  logic        [TableWriteAddrWidth-1:0] table_write_addr_q;
  logic        [TableWriteDataWidth-1:0] table_write_data_q;
  ctrl_error_t                           error_q;

  // Slot budget
  logic        [        BudgetWidth-1:0] budget;
  logic        [     SlotCountWidth-1:0] outstanding;
  logic                                  budget_free;

  always_comb begin
    budget = regs_cp_config.tw_budget;
    if (budget == '0) budget = BudgetWidth'(1);
    if (budget > BudgetMax) budget = BudgetMax;
  end

  assign outstanding = grant_count_q - done_count_q;
  assign budget_free = (outstanding < SlotCountWidth'(budget));

  arl_cmd_decode #(
      .ListDepth(ListDepth)
  ) u_decode (
      .ring_entry_data     (ring_entry_data),
      .cons_q              (cons_q),
      .cmd_opcode          (cmd_opcode),
      .cmd_list_addr       (cmd_list_addr),
      .cmd_count           (cmd_count),
      .cmd_release_addr    (cmd_release_addr),
      .cmd_release_count   (cmd_release_count),
      .cmd_update          (cmd_update),
      .cmd_skips_on_failure(cmd_skips_on_failure),
      .cmd_bad             (cmd_bad),
      .cmd_release_only    (cmd_release_only),
      .cp_walker_command   (cp_walker_command),
      .list_entry_data     (list_entry_data),
      .regs_pool_size      (regs_pool_size),
      .list_table_id       (list_table_id),
      .list_addr           (list_addr),
      .list_entry_ok       (list_entry_ok),
      .target_count_q      (target_count_q),
      .list_entry_count    (list_entry_count),
      .list_peek_header    (list_peek_header),
      .list_peek_error     (list_peek_error),
      .list_peek_resp      (list_peek_resp),
      .list_peek_error_addr(list_peek_error_addr),
      .targets_arrived     (targets_arrived),
      .targets_error       (targets_error),
      .targets_ok          (targets_ok),
      .targets_resp        (targets_resp),
      .targets_error_addr  (targets_error_addr)
  );

  // Release list state
  logic         release_malformed;
  logic         release_last;
  logic         release_quiet;
  logic         release_failed;

  // Next-state decisions
  logic         start;
  logic         finish;
  logic   [7:0] finish_status;
  logic         halt_ring;
  logic         halt_list;
  logic         post;
  logic         list_stop;
  logic         list_start;
  logic         grant;
  logic         set_skipping;
  logic         release_start;
  logic         release_stop;
  logic         release_send;
  logic         halt_release;
  state_e       state_d;

  assign grant = tw_valid_q && fe_cp_tw_grant;

  always_comb begin
    state_d           = state_q;
    start             = 1'b0;
    finish            = 1'b0;
    finish_status     = CplDone;
    halt_ring         = 1'b0;
    halt_list         = 1'b0;
    post              = 1'b0;
    list_stop         = 1'b0;
    list_start        = 1'b0;
    set_skipping      = 1'b0;
    list_entry_pop    = 1'b0;

    release_start     = 1'b0;
    release_stop      = 1'b0;
    release_send      = 1'b0;
    halt_release      = 1'b0;
    release_entry_pop = 1'b0;
    cp_walker_valid   = 1'b0;

    case (state_q)
      StateIdle: begin
        if (ring_run && ring_entry_valid && complete_exec_space) begin
          start = 1'b1;
          if (ring_entry_error) begin
            halt_ring = 1'b1;
          end else if (skipping_q) begin
            finish = 1'b1;
            finish_status = CplSkipped;
          end else if (cmd_bad) begin
            finish = 1'b1;
            finish_status = CplBadCommand;
            set_skipping = cmd_skips_on_failure;
          end else if (cmd_update) begin
            cp_walker_valid = 1'b1;
            state_d = StateUpdate;
          end else if ((cmd_opcode == OpFence)
                       || (cmd_release_only && (cmd_release_count == '0))) begin
            finish = 1'b1;
          end else if (cmd_opcode == OpBulkLoad) begin
            list_start = 1'b1;
            state_d = StateBulk;
          end else if (cmd_release_only) begin
            release_start = 1'b1;
            state_d = StateReleaseCheck;
          end else begin
            list_start = 1'b1;
            release_start = cmd_release_count != '0;
            state_d = StateCommitFetch;
          end
        end
      end

      StateBulk: begin
        if (list_entry_valid) begin
          if (list_entry_error) begin
            halt_list = 1'b1;
            list_stop = 1'b1;
            state_d   = StateIdle;
          end else if (!list_entry_ok) begin
            list_stop = 1'b1;
            finish = 1'b1;
            finish_status = CplBadCommand;
            set_skipping = 1'b1;
            state_d = StateIdle;
          end else if (budget_free) begin
            post = 1'b1;
            list_entry_pop = 1'b1;
            state_d = StateRequest;
          end
        end
      end

      StateCommitFetch: begin
        if (targets_error) begin
          halt_list = 1'b1;
          list_stop = 1'b1;
          release_stop = 1'b1;
          state_d = StateIdle;
        end else if (targets_arrived) begin
          if (targets_ok) begin
            state_d = (cmd_release_count != '0) ? StateReleaseCheck : StateCommitPost;
          end else begin
            list_stop = 1'b1;
            release_stop = 1'b1;
            finish = 1'b1;
            finish_status = CplBadCommand;
            set_skipping = 1'b1;
            state_d = StateIdle;
          end
        end
      end

      // First read of the release list: every entry is checked before the target is written
      StateReleaseCheck: begin
        if (release_entry_valid) begin
          if (release_entry_error) begin
            halt_release = 1'b1;
            list_stop = 1'b1;
            release_stop = 1'b1;
            state_d = StateIdle;
          end else if (release_malformed) begin
            list_stop = 1'b1;
            release_stop = 1'b1;
            finish = 1'b1;
            finish_status = CplBadCommand;
            set_skipping = 1'b1;
            state_d = StateIdle;
          end else begin
            release_entry_pop = 1'b1;
            if (release_last) begin
              release_start = 1'b1;
              state_d = (cmd_count != '0) ? StateCommitPost : StateReleaseWait;
            end
          end
        end
      end

      // Released blocks go straight to the recycle FIFOs, so no slot may still be in flight
      StateReleaseWait: begin
        if (grant_count_q == done_count_q) state_d = StateRelease;
      end

      StateRelease: begin
        if (release_entry_valid) begin
          if (release_entry_error) begin
            halt_release = 1'b1;
            state_d = StateReleaseDrain;
          end else begin
            release_send = 1'b1;
            release_entry_pop = 1'b1;
            if (release_last) state_d = StateReleaseDrain;
          end
        end
      end

      StateReleaseDrain: begin
        if (release_quiet) begin
          release_stop = 1'b1;
          finish = !release_failed;
          state_d = StateIdle;
        end
      end

      StateUpdate: begin
        if (walker_cp_done) begin
          finish = 1'b1;
          finish_status = walker_cp_status;
          set_skipping = walker_cp_status != CplDone;
          state_d = StateIdle;
        end
      end

      // Every target word is already in the queue, so the posts run back to back
      StateCommitPost: begin
        if (budget_free || (target_index_q != '0)) begin
          post = 1'b1;
          list_entry_pop = 1'b1;
          if (target_index_q == target_count_q - 1'b1) state_d = StateRequest;
        end
      end

      StateRequest: begin
        if (grant && request_last_q && (cmd_opcode == OpCommit) && (cmd_release_count != '0)) begin
          list_stop = 1'b1;
          state_d   = StateReleaseWait;
        end else if (grant && request_last_q) begin
          list_stop = 1'b1;
          finish = 1'b1;
          state_d = StateIdle;
        end else if (grant) begin
          state_d = StateBulk;
        end
      end

      default: state_d = StateIdle;
    endcase
  end

  assign ring_entry_pop = finish;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q        <= StateIdle;
      halted_q       <= 1'b0;
      skipping_q     <= 1'b0;
      cons_q         <= '0;
      list_limit_q   <= '0;
      posted_q       <= '0;
      grant_count_q  <= '0;
      done_count_q   <= '0;
      target_index_q <= '0;
      target_count_q <= '0;
      request_last_q <= 1'b0;
      tw_valid_q     <= 1'b0;
      error_q        <= '0;
    end else begin
      state_q <= state_d;

      // Halt and resume
      if (halt_ring || halt_list || halt_release || complete_exec_failed) begin
        halted_q <= 1'b1;
      end else if (regs_cp_resume) begin
        halted_q <= 1'b0;
      end
      // A resume written while commands are still queued keeps skipping, so the commands
      // behind a failed update still complete skipped. Software resumes again once idle.
      if (set_skipping) begin
        skipping_q <= 1'b1;
      end else if (regs_cp_resume_idle) begin
        skipping_q <= 1'b0;
      end

      // Error report for the register log
      error_q <= '0;
      if (halt_ring) begin
        error_q <= '{
            valid: 1'b1,
            source: ErrSources'(1 << ErrRingFetch),
            resp: ring_entry_resp,
            addr: ring_entry_error_addr
        };
      end else if (halt_list) begin
        error_q <= '{
            valid: 1'b1,
            source: ErrSources'(1 << ErrListFetch),
            resp: (state_q == StateCommitFetch) ? targets_resp : list_entry_resp,
            addr: (state_q == StateCommitFetch) ? targets_error_addr : list_entry_error_addr
        };
      end else if (halt_release) begin
        error_q <= '{
            valid: 1'b1,
            source: ErrSources'(1 << ErrListFetch),
            resp: release_entry_resp,
            addr: release_entry_error_addr
        };
      end

      if (finish) cons_q <= cons_q + 1'b1;

      // List window of the running command
      if (list_start) begin
        list_limit_q   <= (cmd_opcode == OpBulkLoad) ? cmd_count : {30'd0, cmd_count[1:0]};
        target_count_q <= cmd_count[1:0];
        posted_q       <= '0;
      end else if (list_stop) begin
        list_limit_q <= '0;
      end

      // Posting and slot request
      if (post) begin
        target_index_q <= target_index_q + 1'b1;
        posted_q <= posted_q + 1'b1;
      end
      if (start) target_index_q <= '0;

      if (state_q == StateBulk && post) begin
        tw_valid_q <= 1'b1;
        request_last_q <= (posted_q + 1'b1 == list_limit_q);
      end else if (state_q == StateCommitPost && state_d == StateRequest) begin
        tw_valid_q <= 1'b1;
        request_last_q <= 1'b1;
      end else if (grant) begin
        tw_valid_q <= 1'b0;
      end

      if (grant) grant_count_q <= grant_count_q + 1'b1;
      if (resolver_cp_tw_done_valid) done_count_q <= done_count_q + 1'b1;
    end
  end

  // Release list reads and releases
  arl_cmd_release u_release (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .exec_release_start     (release_start),
      .exec_release_stop      (release_stop),
      .exec_release_send      (release_send),
      .exec_release_fail      (halt_release),
      .exec_idle              (state_q == StateIdle),
      .cmd_release_count      (cmd_release_count),
      .cmd_release_addr       (cmd_release_addr),
      .release_entry_pop      (release_entry_pop),
      .release_entry_data     (release_entry_data),
      .release_malformed      (release_malformed),
      .release_last           (release_last),
      .release_quiet          (release_quiet),
      .release_failed         (release_failed),
      .release_restart        (release_restart),
      .release_base           (release_base),
      .release_limit          (release_limit),
      .cp_alloc_release       (cp_alloc_release),
      .alloc_cp_release_result(alloc_cp_release_result)
  );

  // Table-write bus, valid for one cycle per posted word
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_write_valid_q <= 1'b0;
    end else begin
      table_write_valid_q <= post;
    end
  end

  always_ff @(posedge clk) begin
    if (post) begin
      table_write_seq_q      <= grant_count_q[TableWriteSeqWidth-1:0];
      table_write_table_id_q <= list_table_id;
      table_write_addr_q     <= list_addr;
      table_write_data_q     <= list_entry_data[ListEntryWidth-1:HostDataWidth];
    end
  end

  always_comb begin
    cp_table_write.valid    = table_write_valid_q;
    cp_table_write.seq      = table_write_seq_q;
    cp_table_write.table_id = table_write_table_id_q;
    cp_table_write.addr     = table_write_addr_q;
    cp_table_write.data     = table_write_data_q;
  end
  assign cp_fe_tw_valid = tw_valid_q;
  assign cp_fe_tw_seq = grant_count_q[TableWriteSeqWidth-1:0];

  // Completion of the command at the ring head waits for every slot granted so far
  assign exec_complete_push = finish;
  assign exec_complete_entry = '{seq: cons_q, status: finish_status, opcode: cmd_opcode};
  assign exec_complete_target = grant_count_q + (grant ? SlotCountWidth'(1) : '0);
  assign exec_complete_done_count = done_count_q;

  // Ring prefetch runs only while enabled with supported ring sizes, initialized and not halted.
  // It restarts at the consumer index between commands so that a halt or a ring change re-reads
  // from there.
  //
  // The fetch loads its base and mask only at a restart, that is while ring_run is low. We also
  // take the size check a cycle late, so the restart in the cycle in which a supported size
  // arrives loads that size before the fetch runs.
  logic ring_sizes_ok_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_sizes_ok_q <= 1'b0;
    end else begin
      ring_sizes_ok_q <= regs_cp_config.cmd_size_ok && regs_cp_config.cpl_size_ok;
    end
  end

  assign ring_run = regs_cp_config.enable && regs_cp_config.cmd_size_ok
      && regs_cp_config.cpl_size_ok && ring_sizes_ok_q && all_init_done && !halted_q;
  assign ring_restart = !ring_run && (state_q == StateIdle);
  assign ring_base = {regs_cp_config.cmd_base[HostAddrWidth-1:6], 6'd0};
  assign ring_index = cons_q;
  assign ring_mask = regs_cp_config.cmd_size - 1'b1;

  assign list_restart = list_start || list_stop;
  assign list_base = cmd_list_addr;
  assign list_limit   = list_start ? ((cmd_opcode == OpBulkLoad) ? cmd_count :
                                      {30'd0, cmd_count[1:0]}) : (list_stop ? '0 : list_limit_q);

  assign exec_halted = halted_q;
  assign exec_skipping = skipping_q;
  assign exec_idle = (state_q == StateIdle) && (grant_count_q == done_count_q);
  assign exec_cmd_cons = cons_q;
  assign exec_error = error_q;

  // Configuration fields that other units use
  logic unused_ok;
  assign unused_ok = ^{
    regs_cp_config.cmd_base[5:0],
    regs_cp_config.cmd_prod,
    regs_cp_config.cpl_base,
    regs_cp_config.cpl_size,
    regs_cp_config.cpl_cons,
    resolver_cp_tw_done_seq
  };

endmodule
