// Slot order and latency of one fixed level
module arl_formal_fixed_level
  import arl_pkg::*;
  import arl_walk_pkg::*;
#(
    parameter int unsigned Level = 0,
    parameter int unsigned Latency = FixedLevelLatency
) (
    input logic                          clk,
    input slot_t                         prev_slot,
    input action_result_t                prev_action,
    input table_write_t                  cp_table_write,
    input walk_token_t                   walker_walk_token,
    input walk_control_t                 walker_walk_control,
    input walk_bound_t             [1:0] prev_walk_bound,
    input alloc_response_t               alloc_walk_response,
    input walk_amend_t                   next_walk_amend
);

  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  slot_t next_slot;

  /* verilator lint_off PINCONNECTEMPTY */
  arl_fixed_level #(
      .Level  (Level),
      .Latency(Latency)
  ) u_level (
      .clk                (clk),
      .rst_n              (rst_n),
      .prev_slot          (prev_slot),
      .prev_action        (prev_action),
      .next_slot          (next_slot),
      .next_action        (),
      .cp_table_write     (cp_table_write),
      .init_done          (),
      .ecc_event          (),
      .scrub_event        (),
      .pe_walk_info       (),
      .walker_walk_token  (walker_walk_token),
      .walker_walk_control(walker_walk_control),
      .prev_walk_bound    (prev_walk_bound),
      .next_walk_bound    (),
      .walk_status        (),
      .walk_alloc_request (),
      .alloc_walk_response(alloc_walk_response),
      .walk_alloc_free    (),
      .next_walk_amend    (next_walk_amend),
      .prev_walk_amend    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  arl_formal_slot_latency #(.Latency(Latency)) u_slot_latency (.*);

endmodule
