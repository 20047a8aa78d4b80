// Proof harness of arl_update_walker: the pass controls that the allocator relies on.
// The executor gives one command at a time and the front end, the walk stages and the allocator
// answer freely. The walker must end each pass at its verdict point, settle and cancel apart,
// follow every settle with one grace end, wait for the allocator after every cancel, and keep the
// next pass away from the allocator's settle copy and grace drain.
module arl_formal_walker
  import arl_pkg::*;
  import arl_walk_pkg::*;
(
    input logic                         clk,
    input logic                         cp_walker_valid,
    input walk_command_t                cp_walker_command,
    input logic                         fe_walker_token_grant,
    input logic                         fe_walker_write_grant,
    input slot_kind_e                   spare_walker_slot_kind,
    input logic                         spare_walker_slot_error,
    input logic                         spare_walker_action_error,
    input walk_status_t  [WalkStages:0] stage_walker_status,
    input logic                         alloc_walker_retry_ready
);

  // Cycles from a settle to the next start, and from a grace end to the next settle
  localparam int unsigned SettleGap = 64;
  localparam int unsigned GraceGap = 13;
  localparam int unsigned GapWidth = 7;
  localparam logic [GapWidth-1:0] GapMax = '1;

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

  // History. The wait for the allocator opens in the cycle after any cancel, a retry's or a failed
  // pass's, and closes after a cycle with ready.
  logic pass_end;
  logic high_seen;
  logic [VerdictDelay:0] high_seen_q;
  logic [1:0] grace_groups_q;
  logic retry_wait_q;
  logic [GapWidth-1:0] since_settle_q;
  logic [GapWidth-1:0] since_grace_end_q;
  logic token_granted_q;
  logic [1:0] since_end_q;

  assign pass_end  = walker_alloc_settle || walker_alloc_cancel;
  assign high_seen = spare_walker_slot_kind == SlotTokenHigh;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      high_seen_q <= '0;
      grace_groups_q <= '0;
      retry_wait_q <= 1'b0;
      since_settle_q <= GapMax;
      since_grace_end_q <= GapMax;
      token_granted_q <= 1'b0;
      since_end_q <= 2'd2;
    end else begin
      if (pass_end) begin
        since_end_q <= 2'd1;
      end else if (since_end_q != 2'd2) begin
        since_end_q <= since_end_q + 1'b1;
      end
      if (walker_walk_control.start) begin
        token_granted_q <= 1'b0;
      end else if (fe_walker_token_grant) begin
        token_granted_q <= 1'b1;
      end
      high_seen_q <= {high_seen_q[VerdictDelay-1:0], high_seen};
      grace_groups_q <= grace_groups_q + 2'(walker_alloc_settle) - 2'(walker_alloc_grace_end);
      if (walker_alloc_cancel) begin
        retry_wait_q <= 1'b1;
      end else if (alloc_walker_retry_ready) begin
        retry_wait_q <= 1'b0;
      end
      if (walker_alloc_settle) begin
        since_settle_q <= GapWidth'(1);
      end else if (since_settle_q != GapMax) begin
        since_settle_q <= since_settle_q + 1'b1;
      end
      if (walker_alloc_grace_end) begin
        since_grace_end_q <= GapWidth'(1);
      end else if (since_grace_end_q != GapMax) begin
        since_grace_end_q <= since_grace_end_q + 1'b1;
      end
    end
  end

  // Pass controls towards the allocator
  always_comb end_gap_a : assert (!rst_n || !walker_walk_control.start || since_end_q == 2'd2);
  always_comb one_token_a : assert (!rst_n || !walker_fe_token_valid || !token_granted_q);
  always_comb settle_cancel_a : assert (!rst_n || !(walker_alloc_settle && walker_alloc_cancel));
  always_comb verdict_point_a : assert (!rst_n || !pass_end || high_seen_q[VerdictDelay]);
  always_comb grace_open_a : assert (!rst_n || !walker_alloc_grace_end || grace_groups_q != '0);
  always_comb grace_room_a : assert (!rst_n || !walker_alloc_settle || grace_groups_q < 2'd2);
  always_comb begin
    retry_wait_a : assert (!rst_n || !retry_wait_q || !(walker_walk_control.start || pass_end));
  end
  always_comb begin
    settle_gap_a :
    assert (!rst_n || !walker_walk_control.start || since_settle_q >= GapWidth'(SettleGap));
  end
  always_comb begin
    grace_gap_a :
    assert (!rst_n || !walker_alloc_settle || since_grace_end_q >= GapWidth'(GraceGap));
  end

  // Walker state behind the gaps, to make the proof inductive. The codes are those of walker_e.
  logic [3:0] state;
  logic [GapWidth-1:0] delay;

  assign state = u_env.u_walker.state_q;
  assign delay = GapWidth'(u_env.u_walker.delay_q);

  always_comb begin
    groups_state_a :
    assert (!rst_n || grace_groups_q == 2'(state == 4'd7 || state == 4'd8 || u_env.u_walker.grace_end_q));
    settled_a : assert (!rst_n || state != 4'd7 || since_settle_q >= GapWidth'(1));
    grace_count_a :
    assert (!rst_n || state != 4'd8
        || ((GapWidth + 1)'(since_settle_q) + (GapWidth + 1)'(delay)
        >= (GapWidth + 1)'(LookupLatency + 1) && delay < GapWidth'(LookupLatency)));
    grace_end_gap_a :
    assert (!rst_n || !u_env.u_walker.grace_end_q || since_settle_q >= GapWidth'(LookupLatency + 2));
    idle_gap_a :
    assert (!rst_n || state == 4'd7 || state == 4'd8 || u_env.u_walker.grace_end_q
        || since_settle_q >= GapWidth'(SettleGap - 1));
    bounds_gap_a : assert (!rst_n || state != 4'd1 || since_grace_end_q >= GapWidth'(1));
    start_gap_a : assert (!rst_n || state != 4'd2 || since_grace_end_q >= GapWidth'(2));
    token_gap_a : assert (!rst_n || state != 4'd3 || since_grace_end_q >= GapWidth'(3));
    read_gap_a : assert (!rst_n || state != 4'd4 || since_grace_end_q >= GapWidth'(4));
    judge_gap_a :
    assert (!rst_n || state != 4'd5
        || ((GapWidth + 1)'(since_grace_end_q) + (GapWidth + 1)'(delay)
        >= (GapWidth + 1)'(GraceGap - 1) && delay < GapWidth'(VerdictDelay)));
    judge_high_a :
    assert (!rst_n || state != 4'd5 || high_seen_q[(VerdictDelay-1)-int'(u_env.u_walker.delay_q)]);
    token_state_a :
    assert (!rst_n || (state != 4'd3 || !token_granted_q)
        && (state < 4'd4 || state > 4'd9 || token_granted_q));
    start_state_a : assert (!rst_n || walker_walk_control.start == (state == 4'd2));
    retry_state_a :
    assert (!rst_n || retry_wait_q == (u_env.u_walker.cancel_wait_q && !u_env.u_walker.cancel_q));
    wait_state_a :
    assert (!rst_n || !u_env.u_walker.cancel_wait_q
        || ((state == 4'd0 || state == 4'd1 || state == 4'd9) && !u_env.u_walker.grace_end_q
        && token_granted_q && since_grace_end_q >= GapWidth'(GraceGap)));
    wait_open_a : assert (!rst_n || state != 4'd9 || u_env.u_walker.cancel_wait_q);
    late_gap_a :
    assert (!rst_n || !(state == 4'd6 || state == 4'd9)
        || since_grace_end_q >= GapWidth'(GraceGap));
  end

endmodule
