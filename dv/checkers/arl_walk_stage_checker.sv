// Assertions of the fixed-level update walk and its pending writes, bound to every arl_fixed_level
// The checker looks at a few fields of the token, the slots and the pending entries
/* verilator lint_off UNUSEDSIGNAL */
module arl_walk_stage_checker #(
    parameter int unsigned Level = 0
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input arl_walk_pkg::walk_token_t              walker_walk_token,
    input arl_walk_pkg::walk_control_t            walker_walk_control,
    input arl_walk_pkg::walk_status_t             walk_status,
    input arl_walk_pkg::alloc_request_t           walk_alloc_request,
    input arl_walk_pkg::alloc_response_t          alloc_walk_response,
    input arl_walk_pkg::alloc_free_t              walk_alloc_free,
    input arl_walk_pkg::walk_amend_t              prev_walk_amend,
    input logic                             [1:0] walk_mem_child_park,
    input arl_walk_pkg::fixed_child_entry_t [1:0] walk_mem_child_entry,
    input logic                             [1:0] walk_mem_leaf_park,
    input logic                             [1:0] node_pending_slot,
    input logic                             [1:0] action_pending_slot,
    input logic                                   node_pending_write,
    input logic                                   child_pending_write,
    input logic                                   action_pending_write
);

  import arl_pkg::*;
  import arl_walk_pkg::*;

  localparam int unsigned ChildAccessDelay = 2;
  localparam int unsigned ResponseDelay = 2;

  // Pass state seen from the ports: dropped, and which entries already carry an action write
  logic dropped_q;
  logic [1:0] action_parked_q;
  logic [2:0] warm_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dropped_q <= 1'b0;
      action_parked_q <= '0;
      warm_q <= '0;
    end else begin
      if (warm_q != '1) warm_q <= warm_q + 3'd1;
      if (walker_walk_control.start) begin
        dropped_q <= 1'b0;
        action_parked_q <= '0;
      end else begin
        if (walker_walk_control.drop) dropped_q <= 1'b1;
        for (int unsigned entry = 0; entry < 2; entry++) begin
          if (walk_mem_child_park[entry] && walk_mem_child_entry[entry].action_valid) begin
            action_parked_q[entry] <= 1'b1;
          end
        end
      end
    end
  end

  // Pending words reach memory only as a write slot passes that memory's access point
  a_node_write_by_slot :
  assert property (@(posedge clk) disable iff (!rst_n) node_pending_write |-> node_pending_slot != '0);

  a_child_write_by_slot :
  assert property (@(posedge clk) disable iff (!rst_n) warm_q == '1 && child_pending_write |-> $past(
      node_pending_slot != '0, ChildAccessDelay
  ));

  a_action_write_by_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      action_pending_write |-> action_pending_slot != '0);

  // A dropped pass parks nothing until the next start
  a_no_park_after_drop :
  assert property (@(posedge clk) disable iff (!rst_n)
      dropped_q |-> walk_mem_child_park == '0 && walk_mem_leaf_park == '0 && !walk_alloc_free.valid);

  // Parks, requests and frees belong to a running token
  a_park_in_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      (walk_mem_child_park != '0 || walk_mem_leaf_park != '0) |-> walker_walk_token.valid);

  a_request_in_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_alloc_request.valid |-> walker_walk_token.valid && Level == FixedLevels - 1);

  a_free_at_leaf :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_alloc_free.valid |-> Level == FixedLevels - 1);

  // One action write per node per pass: each entry once, and A and B on different nodes
  a_one_action_per_entry :
  assert property (@(posedge clk) disable iff (!rst_n) !walker_walk_control.start |->
      (action_parked_q & walk_mem_child_park) == '0);

  a_entries_on_two_nodes :
  assert property (@(posedge clk) disable iff (!rst_n) walk_mem_child_park == 2'b11 |->
      walk_mem_child_entry[0].node_addr != walk_mem_child_entry[1].node_addr);

  // Each request is answered exactly two cycles later
  a_request_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_alloc_request.valid |-> ##ResponseDelay alloc_walk_response.valid);

  // Status is sticky for the pass
  a_status_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      walker_walk_control.start
  ) && warm_q == '1 |-> ($past(
      walk_status
  ) & ~walk_status) == '0);

  a_no_amend_up :
  assert property (@(posedge clk) disable iff (!rst_n) prev_walk_amend == '0);

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind arl_fixed_level arl_walk_stage_checker #(
    .Level(Level)
) u_walk_stage_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .walker_walk_token   (walker_walk_token),
    .walker_walk_control (walker_walk_control),
    .walk_status         (walk_status),
    .walk_alloc_request  (walk_alloc_request),
    .alloc_walk_response (alloc_walk_response),
    .walk_alloc_free     (walk_alloc_free),
    .prev_walk_amend     (prev_walk_amend),
    .walk_mem_child_park (walk_mem_child_park),
    .walk_mem_child_entry(walk_mem_child_entry),
    .walk_mem_leaf_park  (walk_mem_leaf_park),
    .node_pending_slot   (node_pending_slot),
    .action_pending_slot (action_pending_slot),
    .node_pending_write  (u_mem.u_write.node_pending_write),
    .child_pending_write (u_mem.u_write.child_pending_write),
    .action_pending_write(u_mem.u_write.action_pending_write)
);
