// Assertions for arl_spare_level
module arl_spare_level_checker
  import arl_pkg::*;
  import arl_spare_pkg::*;
#(
    parameter int unsigned SpareLevel = 1
) (
    // Each property looks at a few fields of the slot structs
    /* verilator lint_off UNUSEDSIGNAL */
    input logic              clk,
    input logic              rst_n,
    input slot_t             prev_slot,
    input slot_t             next_slot,
    input action_result_t    next_action,
    input spare_node_req_t   level_mem_node_req,
    input spare_action_req_t level_mem_action_req
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam logic [LevelIdWidth-1:0] LevelId = LevelIdWidth'(5 + SpareLevel);
  localparam logic [LevelIdWidth-1:0] ChildLevelId = LevelIdWidth'(6 + SpareLevel);
  localparam int unsigned WarmCycles = SpareLevelLatency + ActionLag + 1;

  // Cycles since reset, so that $past never looks into reset
  logic [3:0] warm_q;
  logic warm;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) warm_q <= '0;
    else if (!warm) warm_q <= warm_q + 4'd1;
  end

  assign warm = warm_q >= 4'(WarmCycles);

  // Every slot leaves exactly SpareLevelLatency cycles after it arrived
  fixed_latency_a :
  assert property (@(posedge clk) disable iff (!rst_n) warm |-> next_slot.kind == $past(
      prev_slot.kind, SpareLevelLatency
  ) && next_slot.tag == $past(
      prev_slot.tag, SpareLevelLatency
  ) && next_slot.key == $past(
      prev_slot.key, SpareLevelLatency
  ) && next_slot.seq == $past(
      prev_slot.seq, SpareLevelLatency
  ))
  else
    $error("spare level %0d: slot did not leave after %0d cycles", SpareLevel, SpareLevelLatency);

  // A win raises the remembered length, and exactly then an action follows two cycles later
  action_after_win_a :
  assert property (@(posedge clk) disable iff (!rst_n) warm |-> next_action.valid == ($past(
      next_slot.match_len, ActionLag
  ) > $past(
      prev_slot.match_len, SpareLevelLatency + ActionLag
  )))
  else $error("spare level %0d: next_action without a win, or a win without an action", SpareLevel);

  action_request_on_win_a :
  assert property (@(posedge clk) disable iff (!rst_n) warm |->
      level_mem_action_req.valid == (next_slot.match_len
          > $past(
      prev_slot.match_len, SpareLevelLatency
  )))
  else $error("spare level %0d: action read does not match the win", SpareLevel);

  // A slot not addressed to this level keeps its walk state
  pass_through_a :
  assert property (@(posedge clk) disable iff (!rst_n) warm && $past(
      prev_slot.next_level, SpareLevelLatency
  ) != LevelId |-> next_slot.next_level == $past(
      prev_slot.next_level, SpareLevelLatency
  ) && next_slot.next_addr == $past(
      prev_slot.next_addr, SpareLevelLatency
  ) && next_slot.match_len == $past(
      prev_slot.match_len, SpareLevelLatency
  ))
  else $error("spare level %0d: pass-through slot changed", SpareLevel);

  // A slot read here goes to the next spare level or nowhere
  read_destination_a :
  assert property (@(posedge clk) disable iff (!rst_n) warm && $past(
      level_mem_node_req.valid, SpareLevelLatency
  ) |-> next_slot.next_level == LevelNone ||
      (SpareLevel < SpareLevels && next_slot.next_level == ChildLevelId))
  else $error("spare level %0d: read slot sent to level %0d", SpareLevel, next_slot.next_level);

  // Only lookup and token slots read
  read_kind_a :
  assert property (@(posedge clk) disable iff (!rst_n) level_mem_node_req.valid |->
      prev_slot.kind inside {SlotLookup, SlotTokenLow, SlotTokenHigh}
      && prev_slot.next_level == LevelId)
  else $error("spare level %0d: node read for a slot of kind %0d", SpareLevel, prev_slot.kind);

  no_action_read_on_table_write_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      level_mem_action_req.table_write |-> !level_mem_action_req.valid)
  else $error("spare level %0d: action read by a table-write slot", SpareLevel);

endmodule
