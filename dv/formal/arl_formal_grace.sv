// Proof harness of the grace rule: no spare block is reused while a lookup holds a pointer to it.
// The real walker head runs against an abstract pipeline, allocator and executor. We watch one
// block. A delete frees it at a settle and unlinks it at the pass's write slot B, a commit unlinks
// it at one of its table-write slots and releases it. A lookup that was launched before the
// unlinking slot may take a pointer to it at any spare level and holds it until it leaves spare
// level 3. The block may be granted again, or its page handed over, only once it is free to the
// allocator, and by then no lookup may still hold it.
module arl_formal_grace
  import arl_pkg::*;
  import arl_walk_pkg::*;
(
    input logic                         clk,
    input logic                         cp_walker_valid,
    input walk_command_t                cp_walker_command,
    input logic                         fe_walker_token_grant,
    input logic                         fe_walker_write_grant,
    input logic                         fe_cp_tw_grant,
    input slot_kind_e                   spare_walker_slot_kind,
    input logic                         spare_walker_slot_error,
    input logic                         spare_walker_action_error,
    input walk_status_t  [WalkStages:0] stage_walker_status,
    input logic                         alloc_walker_retry_ready,
    input logic                         settle_frees,
    input logic                         write_unlinks,
    input logic                         block_release,
    input logic                         reuse,
    input logic                         lookup_take,
    input logic          [         3:0] lookup_age
);

  // Slot timing from the stage proofs: a slot granted in cycle T is first at spare level 1 in
  // cycle T + SpareEntry, has left spare level 3 in cycle T + SpareExit, and a table-write slot's
  // done reaches the executor in cycle T + TableWriteDone
  localparam int unsigned SpareEntry = FrontEndLatency + 4 * FixedLevelLatency
      + 2 * DeepLevelLatency;
  localparam int unsigned SpareCycles = SpareLevels * SpareLevelLatency;
  localparam int unsigned SpareExit = SpareEntry + SpareCycles;
  localparam int unsigned TableWriteDone = SpareExit + FinalActionLatency + ResolverLatency;
  localparam int unsigned SinceWidth = 7;
  localparam logic [SinceWidth-1:0] SinceMax = '1;

  typedef enum logic [1:0] {
    BlockLive,
    BlockGrace,
    BlockUnlinked,
    BlockFree
  } block_e;

  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  logic walker_cp_done;
  logic walker_fe_token_valid;
  walk_control_t walker_walk_control;
  logic walker_alloc_settle;
  logic walker_alloc_cancel;
  logic walker_alloc_grace_end;
  logic command_open_q;

  arl_formal_walker_env u_env (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .cp_walker_valid          (cp_walker_valid),
      .cp_walker_command        (cp_walker_command),
      .fe_walker_token_grant    (fe_walker_token_grant),
      .fe_walker_write_grant    (fe_walker_write_grant),
      .spare_walker_slot_kind   (spare_walker_slot_kind),
      .spare_walker_slot_error  (spare_walker_slot_error),
      .spare_walker_action_error(spare_walker_action_error),
      .stage_walker_status      (stage_walker_status),
      .alloc_walker_retry_ready (alloc_walker_retry_ready),
      .walker_cp_done           (walker_cp_done),
      .walker_fe_token_valid    (walker_fe_token_valid),
      .walker_walk_control      (walker_walk_control),
      .walker_alloc_settle      (walker_alloc_settle),
      .walker_alloc_cancel      (walker_alloc_cancel),
      .walker_alloc_grace_end   (walker_alloc_grace_end),
      .command_open_q           (command_open_q)
  );

  // Executor: table-write slots only outside a walker command, and a release only once every
  // granted table-write slot is done (proved in cmd_exec.sby)
  logic [TableWriteDone-1:0] table_writes_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table_writes_q <= '0;
    end else begin
      table_writes_q <= {table_writes_q[TableWriteDone-2:0], fe_cp_tw_grant};
    end
  end
  always_comb assume (!fe_cp_tw_grant || !command_open_q);
  always_comb
    assume (!block_release || (table_writes_q == '0 && !fe_cp_tw_grant && !command_open_q));

  // Watched block
  block_e phase_q;
  logic group_q;
  logic settle_group_q;
  logic end_group_q;
  logic unlinked_q;
  logic [SinceWidth-1:0] since_unlink_q;
  logic [3:0] hold_q;

  // The allocator hands out only a free block (alloc.sby)
  always_comb assume (!reuse || phase_q == BlockFree);
  always_comb assume (!block_release || phase_q == BlockUnlinked);
  always_comb assume (lookup_age < 4'(SpareCycles));

  // A lookup launched before the unlinking slot still finds the pointer
  logic reachable;
  logic take;
  logic [3:0] remaining;

  assign reachable = phase_q == BlockLive || !unlinked_q
      || (SinceWidth + 1)'(since_unlink_q) < (SinceWidth + 1)'(SpareEntry) + (SinceWidth + 1)'(lookup_age);
  assign take = lookup_take && reachable;
  assign remaining = 4'(SpareCycles) - lookup_age;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_q <= BlockLive;
      group_q <= 1'b0;
      settle_group_q <= 1'b0;
      end_group_q <= 1'b0;
      unlinked_q <= 1'b0;
      since_unlink_q <= '0;
      hold_q <= '0;
    end else begin
      if (walker_alloc_settle) settle_group_q <= !settle_group_q;
      if (walker_alloc_grace_end) end_group_q <= !end_group_q;

      if (unlinked_q && since_unlink_q != SinceMax) since_unlink_q <= since_unlink_q + 1'b1;

      // Delete: freed at the settle, unlinked at write slot B, free at its grace end
      if (phase_q == BlockLive && walker_alloc_settle && settle_frees) begin
        phase_q <= BlockGrace;
        group_q <= settle_group_q;
      end
      if (phase_q == BlockGrace && !unlinked_q && fe_walker_write_grant) begin
        unlinked_q <= 1'b1;
        since_unlink_q <= '0;
      end
      if (phase_q == BlockGrace && walker_alloc_grace_end && group_q == end_group_q) begin
        phase_q <= BlockFree;
      end

      // Commit: unlinked by one of its table-write slots, free at the release
      if (phase_q == BlockLive && fe_cp_tw_grant && write_unlinks) begin
        phase_q <= BlockUnlinked;
        unlinked_q <= 1'b1;
        since_unlink_q <= SinceWidth'(1);
      end
      if (block_release) phase_q <= BlockFree;

      if (reuse) begin
        phase_q <= BlockLive;
        unlinked_q <= 1'b0;
      end

      if (take && remaining - 1'b1 > hold_q - 4'(hold_q != '0)) begin
        hold_q <= remaining - 1'b1;
      end else if (hold_q != '0) begin
        hold_q <= hold_q - 1'b1;
      end
    end
  end

  always_comb reuse_unheld_a : assert (!rst_n || !reuse || (hold_q == '0 && !take));

  // Harness state behind the rule, to make the proof inductive. The walker codes are those of
  // walker_e.
  logic [3:0] state;
  logic [SinceWidth:0] since_wide;
  logic [SinceWidth:0] delay_wide;

  assign state = u_env.u_walker.state_q;
  assign since_wide = (SinceWidth + 1)'(since_unlink_q);
  assign delay_wide = (SinceWidth + 1)'(u_env.u_walker.delay_q);

  always_comb begin
    hold_bound_a :
    assert (!rst_n || !unlinked_q || hold_q == '0
        || since_wide + (SinceWidth + 1)'(hold_q) <= (SinceWidth + 1)'(SpareExit - 1));
    live_linked_a : assert (!rst_n || phase_q != BlockLive || !unlinked_q);
    free_late_a :
    assert (!rst_n || phase_q != BlockFree
        || (unlinked_q && since_wide >= (SinceWidth + 1)'(TableWriteDone + 1)));
    grace_write_a : assert (!rst_n || phase_q != BlockGrace || unlinked_q || state == 4'd7);
    grace_count_a :
    assert (!rst_n || phase_q != BlockGrace || !unlinked_q
        || (state == 4'd8 && since_wide + delay_wide == (SinceWidth + 1)'(LookupLatency - 1))
        || (u_env.u_walker.grace_end_q && since_wide == (SinceWidth + 1)'(LookupLatency)));
    grace_group_a : assert (!rst_n || phase_q != BlockGrace || group_q == end_group_q);
    groups_a :
    assert (!rst_n || (settle_group_q ^ end_group_q)
        == (state == 4'd7 || state == 4'd8 || u_env.u_walker.grace_end_q));
    unlinked_flight_a :
    assert (!rst_n || phase_q != BlockUnlinked
        || (unlinked_q && since_unlink_q != '0 && (since_wide > (SinceWidth + 1)'(TableWriteDone)
        || table_writes_q[since_unlink_q-1'b1])));
  end

endmodule
