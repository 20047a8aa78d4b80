// Pass sequence checks on the walker head

// The checker binds whole structs and looks at a few of their fields
/* verilator lint_off UNUSEDSIGNAL */
module arl_update_walker_checker
  import arl_pkg::*;
  import arl_walk_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 cp_walker_valid,
    input walk_command_t        cp_walker_command,
    input logic                 walker_cp_done,
    input logic           [7:0] walker_cp_status,
    input logic                 walker_fe_token_valid,
    input token_request_t       walker_fe_token,
    input logic                 fe_walker_token_grant,
    input logic                 walker_fe_write_valid,
    input logic                 fe_walker_write_grant,
    input slot_kind_e           spare_walker_slot_kind,
    input walk_token_t          walker_walk_token,
    input walk_control_t        walker_walk_control,
    input logic                 walker_alloc_settle,
    input logic                 walker_alloc_cancel,
    input logic                 walker_alloc_grace_end,
    input logic                 alloc_walker_retry_ready
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Command held by the executor from acceptance to completion
  logic command_open_q;
  logic pass_open_q;
  logic settled_q;
  logic token_granted_q;
  logic write_granted_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      command_open_q  <= 1'b0;
      pass_open_q     <= 1'b0;
      settled_q       <= 1'b0;
      token_granted_q <= 1'b0;
      write_granted_q <= 1'b0;
    end else begin
      if (cp_walker_valid) command_open_q <= 1'b1;
      else if (walker_cp_done) command_open_q <= 1'b0;

      if (walker_walk_control.start) pass_open_q <= 1'b1;
      else if (walker_walk_control.drop || walker_alloc_grace_end) pass_open_q <= 1'b0;

      if (walker_walk_control.start) settled_q <= 1'b0;
      else if (walker_alloc_settle) settled_q <= 1'b1;

      if (walker_walk_control.start) token_granted_q <= 1'b0;
      else if (walker_fe_token_valid && fe_walker_token_grant) token_granted_q <= 1'b1;

      if (walker_walk_control.start) write_granted_q <= 1'b0;
      else if (walker_fe_write_valid && fe_walker_write_grant) write_granted_q <= 1'b1;
    end
  end

  // One command and one pass at a time
  one_command :
  assert property (cp_walker_valid |-> !command_open_q);
  one_pass :
  assert property (walker_walk_control.start |-> !pass_open_q && command_open_q);
  done_closes_command :
  assert property (walker_cp_done |-> command_open_q);

  // Start one cycle before the token request, which holds until its grant
  start_before_token :
  assert property ($rose(walker_fe_token_valid) |-> $past(walker_walk_control.start));
  token_after_start :
  assert property (walker_walk_control.start |=> walker_fe_token_valid);
  token_hold :
  assert property (walker_fe_token_valid && !fe_walker_token_grant |=> walker_fe_token_valid
                   && $stable(
      walker_fe_token
  ));
  one_token_per_pass :
  assert property (walker_fe_token_valid |-> !token_granted_q);
  token_matches_broadcast :
  assert property (walker_fe_token_valid |-> walker_walk_token.valid
                   && walker_fe_token.low_bound == walker_walk_token.low_bound
                   && walker_fe_token.high_bound == walker_walk_token.high_bound
                   && walker_fe_token.high_is_top == walker_walk_token.high_is_top);
  token_stable :
  assert property (pass_open_q && !walker_walk_control.start |-> $stable(walker_walk_token));

  // The token high slot reaches the head's watch point, or no verdict would ever come
  high_slot_seen :
  assert property (walker_fe_token_valid && fe_walker_token_grant |-> ##[1:LookupLatency]
                   spare_walker_slot_kind == SlotTokenHigh);

  // Write pair only after a settled done verdict, once per pass
  write_after_settle :
  assert property (walker_fe_write_valid |-> settled_q && !walker_alloc_settle);
  write_hold :
  assert property (walker_fe_write_valid && !fe_walker_write_grant |=> walker_fe_write_valid);
  one_write_per_pass :
  assert property (walker_fe_write_valid |-> !write_granted_q);
  no_write_with_token :
  assert property (!(walker_fe_write_valid && walker_fe_token_valid));

  // Settle and cancel exclusive, each once per pass and only after the read pass
  settle_cancel_exclusive :
  assert property (!(walker_alloc_settle && walker_alloc_cancel));
  settle_after_read :
  assert property (walker_alloc_settle |-> token_granted_q && !settled_q);
  cancel_with_drop :
  assert property (walker_alloc_cancel == walker_walk_control.drop);
  cancel_after_read :
  assert property (walker_alloc_cancel |-> token_granted_q && !settled_q);
  grace_end_after_write :
  assert property (walker_alloc_grace_end |-> write_granted_q && walker_cp_done);
  no_start_with_drop :
  assert property (!(walker_walk_control.start && walker_walk_control.drop));

  // Pass controls towards the allocator, as proved in walker.sby. A pass ends exactly at its
  // verdict point, every settle gets one grace end, the pass after any cancel waits for the
  // allocator, and the next pass keeps its distance from the last settle and grace end.
  localparam int unsigned SettleGap = 64;
  localparam int unsigned GraceGap = 13;

  int unsigned grace_groups_q;
  logic retry_wait_q;
  int unsigned since_settle_q;
  int unsigned since_grace_end_q;
  logic pass_end;

  assign pass_end = walker_alloc_settle || walker_alloc_cancel;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grace_groups_q <= 0;
      retry_wait_q <= 1'b0;
      since_settle_q <= SettleGap;
      since_grace_end_q <= GraceGap;
    end else begin
      grace_groups_q <= grace_groups_q + int'(walker_alloc_settle) - int'(walker_alloc_grace_end);
      if (walker_alloc_cancel) retry_wait_q <= 1'b1;
      else if (alloc_walker_retry_ready) retry_wait_q <= 1'b0;
      if (walker_alloc_settle) since_settle_q <= 1;
      else if (since_settle_q < SettleGap) since_settle_q <= since_settle_q + 1;
      if (walker_alloc_grace_end) since_grace_end_q <= 1;
      else if (since_grace_end_q < GraceGap) since_grace_end_q <= since_grace_end_q + 1;
    end
  end

  verdict_point :
  assert property (pass_end |-> $past(spare_walker_slot_kind == SlotTokenHigh, VerdictDelay + 1));
  grace_end_open :
  assert property (walker_alloc_grace_end |-> grace_groups_q != 0);
  grace_room :
  assert property (walker_alloc_settle |-> grace_groups_q < 2);
  retry_waits :
  assert property (retry_wait_q |-> !walker_walk_control.start && !pass_end);
  settle_gap :
  assert property (walker_walk_control.start |-> since_settle_q >= SettleGap);
  grace_gap :
  assert property (walker_alloc_settle |-> since_grace_end_q >= GraceGap);
  start_after_pass_end :
  assert property (pass_end |=> !walker_walk_control.start);

  // Route shape of the open command, for the cover points below
  walk_command_t command_q;
  logic          command_done;
  logic          command_default;
  logic          command_host;

  always_ff @(posedge clk) begin
    if (cp_walker_valid) command_q <= cp_walker_command;
  end

  assign command_done = walker_cp_done && (walker_cp_status == arl_ctrl_pkg::CplDone);
  assign command_default = command_q.length == '0;
  assign command_host = command_q.length == ((command_q.family == FamilyIpv6) ? LenWidth'(128)
      : LenWidth'(32));

  // Adds and deletes of /0 and host routes in both families complete done
  plan_default_route_ipv4 :
  cover property (command_done && command_default && (command_q.family == FamilyIpv4));
  plan_default_route_ipv6 :
  cover property (command_done && command_default && (command_q.family == FamilyIpv6));
  plan_host_route_ipv4 :
  cover property (command_done && command_host && (command_q.family == FamilyIpv4));
  plan_host_route_ipv6 :
  cover property (command_done && command_host && (command_q.family == FamilyIpv6));

endmodule
/* verilator lint_on UNUSEDSIGNAL */
