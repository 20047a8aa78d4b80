// Test plan cover points of the spare node edit

module arl_spare_node_edit_checker
  import arl_pkg::*;
  import arl_spare_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic                              walk_edit_valid_e0,
    input logic                              op_add,
    input logic                              op_delete,
    input logic [1:0]                        counted_e0,
    input logic [1:0][SpareCounterWidth-1:0] counter_e0,
    input logic                              has_block_e0
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic [1:0] last_route;

  always_comb begin
    for (int unsigned bound = 0; bound < 2; bound++) begin
      last_route[bound] = counted_e0[bound] && (counter_e0[bound] == SpareCounterWidth'(1));
    end
  end

  // An added bound equal to a bound of the spare node bumps its counter
  plan_spare_add_equal_bound :
  cover property (walk_edit_valid_e0 && op_add && (|counted_e0));

  // A delete takes a counter to zero while the node still has a child block, so the bound stays
  plan_delete_counter_zero_with_children :
  cover property (walk_edit_valid_e0 && op_delete && (|last_route) && has_block_e0);

endmodule
