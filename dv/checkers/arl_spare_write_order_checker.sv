// Table-write slots at the spare memory's ports, in the order the per-level write queues rely on
// A write for a page of level 2 or 3 is queued when its table-write slot makes the node request of
// spare level 1 and applied when a request of its owner level carries the same seq. These checks
// tie every table-write request of levels 2 and 3, node and action, to level 1's node request of
// that slot a fixed number of cycles earlier, so the queue head meets its own slot and no other.

// Only the slot marker and seq of each request are looked at
/* verilator lint_off UNUSEDSIGNAL */
module arl_spare_write_order_checker
  import arl_pkg::*;
  import arl_spare_pkg::*;
(
    input logic                                clk,
    input logic                                rst_n,
    input spare_node_req_t   [SpareLevels-1:0] level_mem_node_req,
    input spare_action_req_t [SpareLevels-1:0] level_mem_action_req
);

  // The action request leaves a level's engine one slot time after its node request
  localparam int unsigned ActionAccess = SpareLevelLatency;

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  for (genvar level = 1; level < SpareLevels; level++) begin : gen_level
    localparam int unsigned Distance = level * SpareLevelLatency;

    node_slot_from_first :
    assert property (level_mem_node_req[level].table_write |-> $past(
        level_mem_node_req[0].table_write, Distance
    ) && $past(
        level_mem_node_req[0].seq, Distance
    ) == level_mem_node_req[level].seq);

    node_slot_reaches_level :
    assert property (level_mem_node_req[0].table_write |-> ##Distance
        level_mem_node_req[level].table_write
        && level_mem_node_req[level].seq == $past(
        level_mem_node_req[0].seq, Distance
    ));
  end

  for (genvar level = 0; level < SpareLevels; level++) begin : gen_action
    localparam int unsigned Distance = level * SpareLevelLatency + ActionAccess;

    action_slot_from_first :
    assert property (level_mem_action_req[level].table_write |-> $past(
        level_mem_node_req[0].table_write, Distance
    ) && $past(
        level_mem_node_req[0].seq, Distance
    ) == level_mem_action_req[level].seq);

    action_slot_reaches_level :
    assert property (level_mem_node_req[0].table_write |-> ##Distance
        level_mem_action_req[level].table_write
        && level_mem_action_req[level].seq == $past(
        level_mem_node_req[0].seq, Distance
    ));
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
