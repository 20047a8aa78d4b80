// Proof harness of the update walk in one spare level: when its block requests, frees and
// amendments may come, counted from the cycle in which the pass's token high slot entered the level.
// The slot stream, the memory answers and the allocator answers are free. The walker head gives
// one token high slot per pass and starts the next pass only after the verdict of this one, and the
// level below raises an amendment only at its own point, one slot time later than this level's,
// and clears it after a start.
module arl_formal_spare_walk
  import arl_pkg::*;
  import arl_spare_pkg::*;
  import arl_walk_pkg::*;
#(
    parameter int unsigned SpareLevel = 1
) (
    input logic                     clk,
    input slot_t                    prev_slot,
    input action_result_t           prev_action,
    input spare_node_resp_t         mem_level_node_resp,
    input spare_action_resp_t       mem_level_action_resp,
    input walk_token_t              walker_walk_token,
    input walk_control_t            walker_walk_control,
    input walk_bound_t        [1:0] prev_walk_bound,
    input alloc_response_t          alloc_walk_response,
    input walk_amend_t              next_walk_amend
);

  // Cycles from the token high slot on prev_slot to the first request, the amendment to the level
  // above and the first free
  localparam int unsigned RequestDelay = 7;
  localparam int unsigned AmendDelay = 11;
  localparam int unsigned FreeDelay = AmendDelay + SpareLevelLatency + 1;

  // The walker ends a pass VerdictDelay + 1 cycles after the token high slot leaves spare level 3
  // and starts the next one two or more cycles later (walker.sby)
  localparam int unsigned StartGap = SpareLevelLatency * (SpareLevels + 1 - SpareLevel)
      + VerdictDelay + 3;
  localparam int unsigned History = (StartGap > FreeDelay + 2) ? StartGap : FreeDelay + 2;
  localparam bit HasChildLevel = SpareLevel < SpareLevels;

  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  alloc_request_t walk_alloc_request;
  alloc_free_t walk_alloc_free;
  walk_amend_t prev_walk_amend;

  /* verilator lint_off PINCONNECTEMPTY */
  arl_spare_level #(
      .SpareLevel(SpareLevel)
  ) u_level (
      .clk                  (clk),
      .rst_n                (rst_n),
      .prev_slot            (prev_slot),
      .prev_action          (prev_action),
      .next_slot            (),
      .next_action          (),
      .level_mem_node_req   (),
      .mem_level_node_resp  (mem_level_node_resp),
      .level_mem_action_req (),
      .mem_level_action_resp(mem_level_action_resp),
      .pe_walk_info         (),
      .walker_walk_token    (walker_walk_token),
      .walker_walk_control  (walker_walk_control),
      .prev_walk_bound      (prev_walk_bound),
      .next_walk_bound      (),
      .walk_status          (),
      .walk_alloc_request   (walk_alloc_request),
      .alloc_walk_response  (alloc_walk_response),
      .walk_alloc_free      (walk_alloc_free),
      .next_walk_amend      (next_walk_amend),
      .prev_walk_amend      (prev_walk_amend),
      .level_mem_pending    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Pass history
  logic high;
  logic high_seen_q;
  logic start_q;
  logic [History-1:0] high_q;
  walk_amend_t amend_q;
  walk_amend_t prev_amend_q;
  logic [2:0] requests_q;
  logic [2:0] frees_q;

  assign high = prev_slot.kind == SlotTokenHigh;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      high_seen_q <= 1'b1;
      start_q <= 1'b0;
      high_q <= '0;
      amend_q <= '0;
      prev_amend_q <= '0;
      requests_q <= '0;
      frees_q <= '0;
    end else begin
      if (walker_walk_control.start) begin
        high_seen_q <= 1'b0;
      end else if (high) begin
        high_seen_q <= 1'b1;
      end
      start_q <= walker_walk_control.start;
      high_q <= {high_q[History-2:0], high};
      amend_q <= next_walk_amend;
      prev_amend_q <= prev_walk_amend;
      if (walker_walk_control.start) begin
        requests_q <= '0;
        frees_q <= '0;
      end else begin
        requests_q <= requests_q + 3'(walk_alloc_request.valid);
        frees_q <= frees_q + 3'(walk_alloc_free.valid);
      end
    end
  end

  // Walker head and level below
  always_comb assume (!(walker_walk_control.start && walker_walk_control.drop));
  always_comb assume (!rst_n || !high || (!high_seen_q && !walker_walk_control.start));
  always_comb begin
    assume (!rst_n || !walker_walk_control.start
        || (high_seen_q && high_q[StartGap-2:0] == '0 && !high));
  end
  always_comb begin
    assume (!rst_n || !(next_walk_amend.low && !amend_q.low || next_walk_amend.high && !amend_q.high)
        || (high_q[FreeDelay-2] && !walker_walk_control.start));
  end
  always_comb assume (!rst_n || !start_q || next_walk_amend == '0);

  // Requests, frees and amendments at their points
  logic request_point;
  logic free_point;
  logic amend_rise;

  assign request_point = high_q[RequestDelay-1] || high_q[RequestDelay];
  assign free_point = high_q[FreeDelay-1] || high_q[FreeDelay];
  assign amend_rise = prev_walk_amend.low && !prev_amend_q.low
      || prev_walk_amend.high && !prev_amend_q.high;

  always_comb begin
    request_point_a :
    assert (!rst_n || !walk_alloc_request.valid
        || (HasChildLevel && request_point
        && walk_alloc_request.tag.level == SpareLevelWidth'(SpareLevel + 1)));
    free_point_a :
    assert (!rst_n || !walk_alloc_free.valid
        || (HasChildLevel && free_point
        && walk_alloc_free.tag.level == SpareLevelWidth'(SpareLevel + 1)));
    amend_point_a : assert (!rst_n || !amend_rise || high_q[AmendDelay-1]);
    amend_clear_a : assert (!rst_n || !start_q || prev_walk_amend == '0);
  end

  // Token high slots of two passes are StartGap or more cycles apart
  logic crowded;

  always_comb begin
    crowded = 1'b0;
    for (int newer = 0; newer < History; newer++) begin
      for (int older = newer + 1; older < History; older++) begin
        if (older - newer < StartGap && high_q[newer] && high_q[older]) crowded = 1'b1;
      end
    end
  end

  always_comb begin
    spaced_a : assert (!rst_n || !crowded);
    waiting_a : assert (!rst_n || high_seen_q || high_q[StartGap-1:0] == '0);
  end

  // The judge follows this pass's token high slot by six cycles, and an amendment from below is
  // taken once, after the judge, so a held one adds nothing
  always_comb begin
    armed_a : assert (!rst_n || !u_level.u_walk.armed_q || !high_seen_q || high_q[4:0] != '0);
    judge_a : assert (!rst_n || !u_level.u_walk.judge_j0 || high_q[5]);
    stage1_a : assert (!rst_n || !u_level.u_walk.stage_q[1] || high_q[6]);
    stage2_a : assert (!rst_n || !u_level.u_walk.stage_q[2] || high_q[7]);
    stage3_a : assert (!rst_n || !u_level.u_walk.stage_q[3] || high_q[8]);
    stage4_a : assert (!rst_n || !u_level.u_walk.stage_q[4] || high_q[9]);
    amend_after_judge_a :
    assert (!rst_n || next_walk_amend == '0
        || (!u_level.u_walk.armed_q && !u_level.u_walk.judge_j0 && u_level.u_walk.stage_q == '0));
    amend_low_taken_a :
    assert (!rst_n || !(next_walk_amend.low && amend_q.low && !start_q)
        || u_level.u_walk.amend_seen_q.low || !u_level.u_walk.active_q[0]);
    amend_high_taken_a :
    assert (!rst_n || !(next_walk_amend.high && amend_q.high && !start_q)
        || u_level.u_walk.amend_seen_q.high || !u_level.u_walk.active_q[1]);
  end

endmodule
