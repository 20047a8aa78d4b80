// Gate-level testbench of the whole block: the synthesized arl_top, driven at its ports only

// Testbench processes keep their own state in blocking variables.
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off MULTIDRIVEN */
/* verilator lint_off SYNCASYNCNET */

module arl_gate_tb_top;

  import arl_pkg::*;
  import arl_tb_pkg::*;

  localparam int HalfPeriod = 938;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  // The host memory and the register master share the block's reset
  logic host_rst_n;
  assign host_rst_n = rst_n;

  `include "arl_tb_dut.svh"

  `include "arl_gate_tb_tests.svh"

endmodule
