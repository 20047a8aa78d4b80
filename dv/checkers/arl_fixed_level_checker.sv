// Assertions of one fixed trie level, bound to every arl_fixed_level instance
// The checker looks at a few fields of each slot
/* verilator lint_off UNUSEDSIGNAL */
module arl_fixed_level_checker #(
    parameter int unsigned Level         = 0,
    parameter int unsigned Latency       = arl_pkg::FixedLevelLatency,
    parameter int unsigned WalkInfoWidth = 2 + 1 + 5 + arl_pkg::MaxBounds + arl_pkg::NodeAddrWidth
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input arl_pkg::slot_t                              prev_slot,
    input arl_pkg::action_result_t                     prev_action,
    input arl_pkg::slot_t                              next_slot,
    input arl_pkg::action_result_t                     next_action,
    input logic                                        init_done,
    input arl_pkg::ecc_event_t                         ecc_event,
    input logic                    [WalkInfoWidth-1:0] pe_walk_info
);

  import arl_pkg::*;

  localparam int unsigned WarmCycles = Latency + ActionLag + 1;

  // Cycles since reset, saturating, so that $past never looks into reset
  logic [7:0] warm_count_q;
  logic warm;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      warm_count_q <= '0;
    end else if (!warm) begin
      warm_count_q <= warm_count_q + 8'd1;
    end
  end

  assign warm = warm_count_q >= 8'(WarmCycles);

  logic reads;
  logic token_reads;

  assign reads = (prev_slot.kind == SlotLookup || prev_slot.kind == SlotTokenLow
      || prev_slot.kind == SlotTokenHigh) && prev_slot.next_level == LevelIdWidth'(Level);
  assign token_reads = reads && prev_slot.kind != SlotLookup;

  // Every slot leaves exactly Latency cycles after it arrived, with its kind and identity
  a_slot_latency :
  assert property (@(posedge clk) disable iff (!rst_n) warm |-> next_slot.kind == $past(
      prev_slot.kind, Latency
  ) && next_slot.tag == $past(
      prev_slot.tag, Latency
  ) && next_slot.seq == $past(
      prev_slot.seq, Latency
  ) && next_slot.vrf == $past(
      prev_slot.vrf, Latency
  ) && next_slot.family == $past(
      prev_slot.family, Latency
  ) && next_slot.key == $past(
      prev_slot.key, Latency
  ) && next_slot.hash == $past(
      prev_slot.hash, Latency
  ));

  a_slot_arrives :
  assert property (@(posedge clk) disable iff (!rst_n)
      prev_slot.kind != SlotIdle |-> ##Latency next_slot.kind == $past(
      prev_slot.kind, Latency
  ));

  // A slot that does not read here keeps its path and remembered match
  a_pass_through :
  assert property (@(posedge clk) disable iff (!rst_n) warm && !$past(
      reads, Latency
  ) |-> next_slot.next_level == $past(
      prev_slot.next_level, Latency
  ) && next_slot.next_addr == $past(
      prev_slot.next_addr, Latency
  ) && next_slot.match_len == $past(
      prev_slot.match_len, Latency
  ) && next_slot.matched == $past(
      prev_slot.matched, Latency
  ) && next_slot.default_hit == $past(
      prev_slot.default_hit, Latency
  ));

  // The remembered length never shrinks
  a_match_len_grows :
  assert property (@(posedge clk) disable iff (!rst_n) warm |-> next_slot.match_len >= $past(
      prev_slot.match_len, Latency
  ));

  // An action follows exactly the slots that won here, two cycles behind them
  a_action_for_winners :
  assert property (@(posedge clk) disable iff (!rst_n) warm |-> next_action.valid == ($past(
      reads, Latency + ActionLag
  ) && $past(
      next_slot.match_len, ActionLag
  ) > $past(
      prev_slot.match_len, Latency + ActionLag
  )));

  a_action_error_valid :
  assert property (@(posedge clk) disable iff (!rst_n) next_action.error |-> next_action.valid);

  // A reading slot leaves toward the next level, a spare root or nowhere
  a_next_level :
  assert property (@(posedge clk) disable iff (!rst_n) warm && $past(
      reads, Latency
  ) |-> next_slot.next_level == LevelNone ||
      (Level < FixedLevels - 1 && next_slot.next_level == LevelIdWidth'(Level + 1)) ||
      (Level == FixedLevels - 1 && next_slot.next_level == LevelSpareFirst));

  a_walk_info_tokens :
  assert property (@(posedge clk) disable iff (!rst_n) warm |->
      pe_walk_info[WalkInfoWidth-1] == $past(
      token_reads, Latency
  ));

  a_init_done_holds :
  assert property (@(posedge clk) disable iff (!rst_n) init_done |=> init_done);

  a_known_outputs :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      next_slot.kind
  ) && !$isunknown(
      next_action.valid
  ) && !$isunknown(
      ecc_event
  ));

  a_prev_action_error_valid :
  assert property (@(posedge clk) disable iff (!rst_n) prev_action.error |-> prev_action.valid);

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind arl_fixed_level arl_fixed_level_checker #(
    .Level  (Level),
    .Latency(Latency)
) u_fixed_level_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .prev_slot   (prev_slot),
    .prev_action (prev_action),
    .next_slot   (next_slot),
    .next_action (next_action),
    .init_done   (init_done),
    .ecc_event   (ecc_event),
    .pe_walk_info(pe_walk_info)
);
