// Walker head of the formal harnesses, with the executor's and the front end's rules towards it
module arl_formal_walker_env
  import arl_pkg::*;
  import arl_walk_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         cp_walker_valid,
    input  walk_command_t                cp_walker_command,
    input  logic                         fe_walker_token_grant,
    input  logic                         fe_walker_write_grant,
    input  slot_kind_e                   spare_walker_slot_kind,
    input  logic                         spare_walker_slot_error,
    input  logic                         spare_walker_action_error,
    input  walk_status_t  [WalkStages:0] stage_walker_status,
    input  logic                         alloc_walker_retry_ready,
    output logic                         walker_cp_done,
    output logic                         walker_fe_token_valid,
    output walk_control_t                walker_walk_control,
    output logic                         walker_alloc_settle,
    output logic                         walker_alloc_cancel,
    output logic                         walker_alloc_grace_end,
    output logic                         command_open_q
);

  // Outputs that no harness looks at
  /* verilator lint_off UNUSEDSIGNAL */
  logic [7:0] walker_cp_status;
  token_request_t walker_fe_token;
  walk_token_t walker_walk_token;
  walk_bound_t [1:0] walker_walk_bound;
  /* verilator lint_on UNUSEDSIGNAL */
  logic walker_fe_write_valid;

  arl_update_walker u_walker (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .cp_walker_valid          (cp_walker_valid),
      .cp_walker_command        (cp_walker_command),
      .walker_cp_done           (walker_cp_done),
      .walker_cp_status         (walker_cp_status),
      .walker_fe_token_valid    (walker_fe_token_valid),
      .walker_fe_token          (walker_fe_token),
      .fe_walker_token_grant    (fe_walker_token_grant),
      .walker_fe_write_valid    (walker_fe_write_valid),
      .fe_walker_write_grant    (fe_walker_write_grant),
      .spare_walker_slot_kind   (spare_walker_slot_kind),
      .spare_walker_slot_error  (spare_walker_slot_error),
      .spare_walker_action_error(spare_walker_action_error),
      .stage_walker_status      (stage_walker_status),
      .walker_walk_token        (walker_walk_token),
      .walker_walk_control      (walker_walk_control),
      .walker_walk_bound        (walker_walk_bound),
      .walker_alloc_settle      (walker_alloc_settle),
      .walker_alloc_cancel      (walker_alloc_cancel),
      .walker_alloc_grace_end   (walker_alloc_grace_end),
      .alloc_walker_retry_ready (alloc_walker_retry_ready)
  );

  // One command at a time, grants only on a request
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      command_open_q <= 1'b0;
    end else if (cp_walker_valid) begin
      command_open_q <= 1'b1;
    end else if (walker_cp_done) begin
      command_open_q <= 1'b0;
    end
  end

  always_comb assume (!cp_walker_valid || !command_open_q);
  always_comb assume (!fe_walker_token_grant || walker_fe_token_valid);
  always_comb assume (!fe_walker_write_grant || walker_fe_write_valid);

endmodule
