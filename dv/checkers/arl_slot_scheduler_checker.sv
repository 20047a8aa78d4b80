// Assertions for arl_slot_scheduler
module arl_slot_scheduler_checker
  import arl_pkg::*;
#(
    parameter int unsigned Credits = ResultFifoDepth
) (
    input logic       clk,
    input logic       rst_n,
    input logic       init_ok,
    input logic       req_valid,
    input logic       req_ready,
    input logic       fe_walker_token_grant,
    input logic       fe_walker_write_grant,
    input logic       fe_cp_tw_grant,
    input logic       fifo_fe_credit_return,
    input slot_kind_e scheduler_fe_kind
);

  // Lookups in flight, counted from the ports alone
  int unsigned outstanding_q;
  logic lookup_launch;

  assign lookup_launch = req_valid && req_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= 0;
    end else begin
      outstanding_q <= outstanding_q + int'(lookup_launch) - int'(fifo_fe_credit_return);
    end
  end

  // Credits
  no_lookup_without_credit_a :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_launch |-> outstanding_q < Credits)
  else $error("lookup launched without a credit");

  credit_return_matches_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      fifo_fe_credit_return |-> outstanding_q > 0 || lookup_launch)
  else $error("credit returned for no lookup");

  // Init gating
  no_launch_before_init_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      !init_ok |-> scheduler_fe_kind == SlotIdle && !req_ready
      && !fe_walker_token_grant && !fe_walker_write_grant && !fe_cp_tw_grant)
  else $error("slot launched before init is done");

  // One grant per cycle, each matching the launched kind
  one_grant_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {req_ready, fe_walker_token_grant, fe_walker_write_grant, fe_cp_tw_grant}
  ));

  launch_kind_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (lookup_launch == (scheduler_fe_kind == SlotLookup))
      && (fe_walker_token_grant == (scheduler_fe_kind == SlotTokenLow))
      && (fe_walker_write_grant == (scheduler_fe_kind == SlotWriteA))
      && (fe_cp_tw_grant == (scheduler_fe_kind == SlotTableWrite)));

  // Pairs go out in consecutive cycles
  token_pair_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      scheduler_fe_kind == SlotTokenLow |=> scheduler_fe_kind == SlotTokenHigh);

  write_pair_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      scheduler_fe_kind == SlotWriteA |=> scheduler_fe_kind == SlotWriteB);

  token_high_after_low_a :
  assert property (@(posedge clk) disable iff (!rst_n) scheduler_fe_kind == SlotTokenHigh |-> $past(
      scheduler_fe_kind
  ) == SlotTokenLow);

  write_b_after_a_a :
  assert property (@(posedge clk) disable iff (!rst_n) scheduler_fe_kind == SlotWriteB |-> $past(
      scheduler_fe_kind
  ) == SlotWriteA);

  // Test plan cover point: a lookup waits because every result credit is out
  plan_backpressure_zero_credits :
  cover property (@(posedge clk) disable iff (!rst_n) req_valid && (outstanding_q == Credits));

endmodule
