// Test plan cover points of the fixed-level walk stages

module arl_walk_stage_cover_checker #(
    parameter int unsigned Level = 0
) (
    input logic                     clk,
    input logic                     rst_n,
    input arl_walk_pkg::walk_op_e   token_op,
    input logic                     info_valid,
    input logic                     info_error,
    input logic                     info_equal
);

  import arl_walk_pkg::*;

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // An added bound meets a bound already stored in a fixed node
  plan_fixed_add_equal_bound :
  cover property (info_valid && !info_error && (token_op == WalkAdd) && info_equal);

  // Uncorrectable node read below the root level, after the levels above were walked
  plan_fixed_node_ecc_mid_walk :
  cover property (info_valid && info_error && (Level > 0));

endmodule
