// Assertions for arl_spare_walk
module arl_spare_walk_checker
  import arl_pkg::*;
  import arl_spare_pkg::*;
  import arl_walk_pkg::*;
#(
    parameter int unsigned SpareLevel = 1
) (
    // Each property looks at a few fields of the walk structs
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                clk,
    input logic                rst_n,
    input walk_token_t         walker_walk_token,
    input walk_control_t       walker_walk_control,
    input walk_status_t        walk_status,
    input alloc_request_t      walk_alloc_request,
    input alloc_response_t     alloc_walk_response,
    input alloc_free_t         walk_alloc_free,
    input spare_pending_load_t walk_mem_pending
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam bit HasChildLevel = SpareLevel < SpareLevels;

  // Only the bounds and the count of a node are looked at
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic well_formed(input spare_node_t node, input logic family);
    logic ok;
    ok = node.count <= ((family == FamilyIpv6) ? 3'(SpareMaxBounds6) : 3'(SpareMaxBounds4));
    for (int unsigned bound = 0; bound + 1 < SpareMaxBounds4; bound++) begin
      if (bound + 1 < 32'(node.count)) begin
        if (family == FamilyIpv6) begin
          if (bound + 1 < SpareMaxBounds6 && node.bounds[bound*KeyWidth+:KeyWidth]
              >= node.bounds[(bound+1)*KeyWidth+:KeyWidth]) begin
            ok = 1'b0;
          end
        end else if (node.bounds[bound*Ipv4Width+:Ipv4Width]
            >= node.bounds[(bound+1)*Ipv4Width+:Ipv4Width]) begin
          ok = 1'b0;
        end
      end
    end
    return ok;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Pass bookkeeping: dropped until the next start, requests and frees since the start
  logic dropped_q;
  logic [2:0] requests_q;
  logic [2:0] frees_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dropped_q  <= 1'b0;
      requests_q <= '0;
      frees_q    <= '0;
    end else if (walker_walk_control.start) begin
      dropped_q  <= 1'b0;
      requests_q <= '0;
      frees_q    <= '0;
    end else begin
      if (walker_walk_control.drop) dropped_q <= 1'b1;
      if (walk_alloc_request.valid && requests_q != '1) requests_q <= requests_q + 3'd1;
      if (walk_alloc_free.valid && frees_q != '1) frees_q <= frees_q + 3'd1;
    end
  end

  // A parked node holds no more bounds than its family allows, sorted ascending
  entry_a_well_formed_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_mem_pending.load_a && walk_mem_pending.entry_a.node_valid |->
      well_formed(walk_mem_pending.entry_a.data, walker_walk_token.family))
  else $error("spare level %0d: entry A node malformed", SpareLevel);

  entry_b_well_formed_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_mem_pending.load_b && walk_mem_pending.entry_b.node_valid |->
      well_formed(walk_mem_pending.entry_b.data, walker_walk_token.family))
  else $error("spare level %0d: entry B node malformed", SpareLevel);

  // Nothing is parked once the pass is dropped
  nothing_after_drop_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      dropped_q || walker_walk_control.drop |-> !walk_mem_pending.load_a
      && !walk_mem_pending.load_b)
  else $error("spare level %0d: entry loaded after drop", SpareLevel);

  drop_clears_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      walker_walk_control.drop |-> walk_mem_pending.clear)
  else $error("spare level %0d: drop did not clear the entries", SpareLevel);

  // One request and one free per entry and pass, none from the last level
  requests_per_pass_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_alloc_request.valid |-> HasChildLevel && requests_q < 3'd2
      && walk_alloc_request.tag.level == 2'(SpareLevel + 1))
  else $error("spare level %0d: block request out of place", SpareLevel);

  frees_per_pass_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_alloc_free.valid |-> HasChildLevel && frees_q < 3'd2
      && walk_alloc_free.tag.level == 2'(SpareLevel + 1))
  else $error("spare level %0d: free out of place", SpareLevel);

  // An answer comes exactly two cycles after a request
  answer_after_request_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_walk_response.valid |-> $past(walk_alloc_request.valid, 2))
  else $error("spare level %0d: allocator answer without a request", SpareLevel);

  // Status bits only rise within a pass
  status_sticky_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      !walker_walk_control.start |=> ((walk_status | $past(walk_status)) == walk_status))
  else $error("spare level %0d: status bit fell within a pass", SpareLevel);

endmodule
