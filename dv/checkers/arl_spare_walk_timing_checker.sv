// Points of a spare level's block requests, frees and amendments, as proved in spare_walk.sby
// Cycles count from the one in which the pass's token high slot is on the level's prev_slot.

// Only the kind of each slot and the valid bits of the walk outputs are looked at
/* verilator lint_off UNUSEDSIGNAL */
module arl_spare_walk_timing_checker
  import arl_pkg::*;
  import arl_walk_pkg::*;
#(
    parameter int unsigned SpareLevel = 1
) (
    input logic           clk,
    input logic           rst_n,
    input slot_t          prev_slot,
    input walk_control_t  walker_walk_control,
    input alloc_request_t walk_alloc_request,
    input alloc_free_t    walk_alloc_free,
    input walk_amend_t    prev_walk_amend
);

  localparam int unsigned RequestDelay = 7;
  localparam int unsigned AmendDelay = 11;
  localparam int unsigned FreeDelay = AmendDelay + SpareLevelLatency + 1;

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic high;

  assign high = prev_slot.kind == SlotTokenHigh;

  request_point :
  assert property (walk_alloc_request.valid |-> $past(
      high, RequestDelay
  ) || $past(
      high, RequestDelay + 1
  ));
  free_point :
  assert property (walk_alloc_free.valid |-> $past(high, FreeDelay) || $past(high, FreeDelay + 1));
  amend_point :
  assert property ($rose(
      prev_walk_amend.low
  ) || $rose(
      prev_walk_amend.high
  ) |-> $past(
      high, AmendDelay
  ));
  amend_clear :
  assert property (walker_walk_control.start |=> prev_walk_amend == '0);

endmodule
/* verilator lint_on UNUSEDSIGNAL */
