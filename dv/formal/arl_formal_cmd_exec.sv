// Proof harness of arl_cmd_exec: releases stay apart from walker commands and table-write slots.
// Every input is free within the rules of the walker, the allocator, the front end and the
// resolver. A release must come only with no walker command open, no granted slot still in flight
// and no walker command within the two cycles of its answer.
module arl_formal_cmd_exec
  import arl_pkg::*;
  import arl_walk_pkg::*;
  import arl_ctrl_pkg::*;
#(
    parameter int unsigned ListDepth = 6
) (
    input logic clk,
    input ctrl_config_t regs_cp_config,
    input logic regs_cp_resume,
    input logic regs_cp_resume_idle,
    input logic all_init_done,
    input logic [SparePageWidth:0] regs_pool_size,
    input logic ring_entry_valid,
    input logic [CommandWidth-1:0] ring_entry_data,
    input logic ring_entry_error,
    input logic [1:0] ring_entry_resp,
    input logic [HostAddrWidth-1:0] ring_entry_error_addr,
    input logic list_entry_valid,
    input logic [ListEntryWidth-1:0] list_entry_data,
    input logic list_entry_error,
    input logic [1:0] list_entry_resp,
    input logic [HostAddrWidth-1:0] list_entry_error_addr,
    input logic [$clog2(ListDepth+1)-1:0] list_entry_count,
    input logic [MaxCommitTargets-1:0][HostDataWidth-1:0] list_peek_header,
    input logic [MaxCommitTargets-1:0] list_peek_error,
    input logic [MaxCommitTargets-1:0][1:0] list_peek_resp,
    input logic [MaxCommitTargets-1:0][HostAddrWidth-1:0] list_peek_error_addr,
    input logic release_entry_valid,
    input logic [HostDataWidth-1:0] release_entry_data,
    input logic release_entry_error,
    input logic [1:0] release_entry_resp,
    input logic [HostAddrWidth-1:0] release_entry_error_addr,
    input logic walker_cp_done,
    input logic [7:0] walker_cp_status,
    input alloc_release_result_t alloc_cp_release_result,
    input logic fe_cp_tw_grant,
    input logic resolver_cp_tw_done_valid,
    input logic [TableWriteSeqWidth-1:0] resolver_cp_tw_done_seq,
    input logic complete_exec_space,
    input logic complete_exec_failed
);

  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  logic                                    ring_run;
  logic                                    ring_restart;
  logic           [     HostAddrWidth-1:0] ring_base;
  logic           [    RingIndexWidth-1:0] ring_index;
  logic           [    RingIndexWidth-1:0] ring_mask;
  logic                                    ring_entry_pop;
  logic                                    list_restart;
  logic           [     HostAddrWidth-1:0] list_base;
  logic           [    RingIndexWidth-1:0] list_limit;
  logic                                    list_entry_pop;
  logic                                    release_restart;
  logic           [     HostAddrWidth-1:0] release_base;
  logic           [    RingIndexWidth-1:0] release_limit;
  logic                                    release_entry_pop;
  logic                                    cp_walker_valid;
  walk_command_t                           cp_walker_command;
  alloc_release_t                          cp_alloc_release;
  table_write_t                            cp_table_write;
  logic                                    cp_fe_tw_valid;
  logic           [TableWriteSeqWidth-1:0] cp_fe_tw_seq;
  logic                                    exec_complete_push;
  completion_t                             exec_complete_entry;
  logic           [    SlotCountWidth-1:0] exec_complete_target;
  logic           [    SlotCountWidth-1:0] exec_complete_done_count;
  logic                                    exec_halted;
  logic                                    exec_skipping;
  logic                                    exec_idle;
  logic           [    RingIndexWidth-1:0] exec_cmd_cons;
  ctrl_error_t                             exec_error;

  arl_cmd_exec #(
      .ListDepth(ListDepth)
  ) u_exec (
      .clk(clk),
      .rst_n(rst_n),
      .regs_cp_config(regs_cp_config),
      .regs_cp_resume(regs_cp_resume),
      .regs_cp_resume_idle(regs_cp_resume_idle),
      .all_init_done(all_init_done),
      .regs_pool_size(regs_pool_size),
      .ring_entry_valid(ring_entry_valid),
      .ring_entry_data(ring_entry_data),
      .ring_entry_error(ring_entry_error),
      .ring_entry_resp(ring_entry_resp),
      .ring_entry_error_addr(ring_entry_error_addr),
      .list_entry_valid(list_entry_valid),
      .list_entry_data(list_entry_data),
      .list_entry_error(list_entry_error),
      .list_entry_resp(list_entry_resp),
      .list_entry_error_addr(list_entry_error_addr),
      .list_entry_count(list_entry_count),
      .list_peek_header(list_peek_header),
      .list_peek_error(list_peek_error),
      .list_peek_resp(list_peek_resp),
      .list_peek_error_addr(list_peek_error_addr),
      .release_entry_valid(release_entry_valid),
      .release_entry_data(release_entry_data),
      .release_entry_error(release_entry_error),
      .release_entry_resp(release_entry_resp),
      .release_entry_error_addr(release_entry_error_addr),
      .walker_cp_done(walker_cp_done),
      .walker_cp_status(walker_cp_status),
      .alloc_cp_release_result(alloc_cp_release_result),
      .fe_cp_tw_grant(fe_cp_tw_grant),
      .resolver_cp_tw_done_valid(resolver_cp_tw_done_valid),
      .resolver_cp_tw_done_seq(resolver_cp_tw_done_seq),
      .complete_exec_space(complete_exec_space),
      .complete_exec_failed(complete_exec_failed),
      .ring_run(ring_run),
      .ring_restart(ring_restart),
      .ring_base(ring_base),
      .ring_index(ring_index),
      .ring_mask(ring_mask),
      .ring_entry_pop(ring_entry_pop),
      .list_restart(list_restart),
      .list_base(list_base),
      .list_limit(list_limit),
      .list_entry_pop(list_entry_pop),
      .release_restart(release_restart),
      .release_base(release_base),
      .release_limit(release_limit),
      .release_entry_pop(release_entry_pop),
      .cp_walker_valid(cp_walker_valid),
      .cp_walker_command(cp_walker_command),
      .cp_alloc_release(cp_alloc_release),
      .cp_table_write(cp_table_write),
      .cp_fe_tw_valid(cp_fe_tw_valid),
      .cp_fe_tw_seq(cp_fe_tw_seq),
      .exec_complete_push(exec_complete_push),
      .exec_complete_entry(exec_complete_entry),
      .exec_complete_target(exec_complete_target),
      .exec_complete_done_count(exec_complete_done_count),
      .exec_halted(exec_halted),
      .exec_skipping(exec_skipping),
      .exec_idle(exec_idle),
      .exec_cmd_cons(exec_cmd_cons),
      .exec_error(exec_error)
  );

  // Walker, allocator and resolver rules
  logic walker_open_q;
  logic [SlotCountWidth-1:0] outstanding_q;
  logic [1:0] release_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walker_open_q <= 1'b0;
      outstanding_q <= '0;
      release_q <= '0;
    end else begin
      if (cp_walker_valid) walker_open_q <= 1'b1;
      else if (walker_cp_done) walker_open_q <= 1'b0;
      outstanding_q <= outstanding_q + SlotCountWidth'(cp_fe_tw_valid && fe_cp_tw_grant)
          - SlotCountWidth'(resolver_cp_tw_done_valid);
      release_q <= {release_q[0], cp_alloc_release.valid};
    end
  end

  always_comb assume (!walker_cp_done || walker_open_q);
  always_comb assume (!fe_cp_tw_grant || cp_fe_tw_valid);
  always_comb assume (!resolver_cp_tw_done_valid || outstanding_q != '0);
  always_comb assume (alloc_cp_release_result.valid == release_q[1]);

  // Releases apart from walker commands and slots in flight
  always_comb begin
    release_alone_a :
    assert (!rst_n || !cp_alloc_release.valid || (!walker_open_q && outstanding_q == '0));
  end
  always_comb release_answer_a : assert (!rst_n || !cp_walker_valid || release_q == '0);

  // Executor state behind the counts. The codes are those of state_e.
  logic [3:0] state;
  logic releasing;

  assign state = u_exec.state_q;
  assign releasing = state == 4'd8 || state == 4'd9;

  always_comb begin
    outstanding_a : assert (!rst_n || outstanding_q == u_exec.grant_count_q - u_exec.done_count_q);
    walker_state_a : assert (!rst_n || walker_open_q == (state == 4'd5));
    release_state_a :
    assert (!rst_n || releasing
        || (!cp_alloc_release.valid && release_q == '0 && u_exec.u_release.open_q == '0));
    release_open_a :
    assert (!rst_n || 32'(u_exec.u_release.open_q)
        == 32'(cp_alloc_release.valid) + 32'(release_q[0]) + 32'(release_q[1]));
    request_state_a : assert (!rst_n || !cp_fe_tw_valid || state == 4'd4);
    release_slots_a : assert (!rst_n || !releasing || (outstanding_q == '0 && !cp_fe_tw_valid));
  end

endmodule
