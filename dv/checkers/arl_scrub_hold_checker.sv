// Assertions for the scrub hold of the allocator and statistics reads
module arl_scrub_hold_checker
  import arl_pkg::*;
#(
    parameter int unsigned CountWidth = 6
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          arrive,
    input logic                          alloc_hold_taken,
    input logic                          stats_hold_taken,
    input logic         [CountWidth-1:0] count_q,
    input access_slot_t                  hold_unit_access
);

  // The scrubber's credit limit bounds the queue
  count_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count_q) <= ScrubHeldReads)
  else $error("scrub hold holds %0d reads", count_q);

  // A credit comes back only after its read was taken, so an arrival always finds room
  arrival_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) arrive |-> 32'(count_q) < ScrubHeldReads)
  else $error("scrub read arrives at a full hold");

  // A unit takes only the read presented to it, one per cycle
  one_taker_a :
  assert property (@(posedge clk) disable iff (!rst_n) !(alloc_hold_taken && stats_hold_taken))
  else $error("both units took the held scrub read");

  alloc_taken_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_hold_taken |-> count_q != '0 && hold_unit_access.target.table_id.unit == UnitAlloc)
  else $error("allocator took a scrub read that the hold does not present to it");

  stats_taken_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      stats_hold_taken |-> count_q != '0 && hold_unit_access.target.table_id.unit == UnitStats)
  else $error("statistics took a scrub read that the hold does not present to it");

  empty_names_none_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      count_q == '0 |-> hold_unit_access.target.table_id == table_id_t'(ScrubTableNone))
  else $error("empty scrub hold names a table");

endmodule
