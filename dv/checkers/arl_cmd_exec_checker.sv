// Test plan cover points of the command executor

module arl_cmd_exec_checker
  import arl_ctrl_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       start,
    input logic       finish,
    input logic [7:0] finish_status,
    input logic [7:0] cmd_opcode,
    input logic       cmd_update,
    input logic       halt_ring,
    input logic       halt_list,
    input logic       halt_release,
    input logic       complete_exec_failed,
    input logic       exec_halted
);

  // Window after a command ends in which the next one counts as back to back
  localparam int unsigned BackToBack = 16;

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // A commit starts right behind an add or delete, and an add or delete right behind a commit
  plan_commit_behind_update :
  cover property (finish && cmd_update ##[1:BackToBack] start && (cmd_opcode == OpCommit));
  plan_update_behind_commit :
  cover property (finish && (cmd_opcode == OpCommit) ##[1:BackToBack] start && cmd_update);

  // AXI error responses halt the processor: ring fetch, list or release read, completion write
  plan_halt_ring_fetch :
  cover property (halt_ring && !exec_halted);
  plan_halt_list_read :
  cover property ((halt_list || halt_release) && !exec_halted);
  plan_halt_completion_write :
  cover property (complete_exec_failed && !exec_halted);

  // A command behind a failed one completes skipped
  plan_skipped_completion :
  cover property (finish && (finish_status == CplSkipped));

endmodule
