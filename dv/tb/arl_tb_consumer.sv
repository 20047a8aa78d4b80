// Result consumer with random stalls, long stalls, or none

// Testbench processes keep their own state in blocking variables.
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off MULTIDRIVEN */
/* verilator lint_off SYNCASYNCNET */

module arl_tb_consumer (
    input  logic clk,
    input  logic rst_n,
    input  logic res_valid,
    output logic res_ready
);

  import arl_tb_pkg::*;

  int stall_left;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_ready  <= 1'b1;
      stall_left <= 0;
    end else if (consumer_never_stall) begin
      res_ready  <= 1'b1;
      stall_left <= 0;
    end else if (stall_left > 0) begin
      res_ready  <= 1'b0;
      stall_left <= stall_left - 1;
    end else if ($urandom_range(999) < 3) begin
      // Long stalls fill the result FIFO and use up the request credits
      res_ready  <= 1'b0;
      stall_left <= $urandom_range(300, 40);
    end else begin
      res_ready <= ($urandom_range(99) < consumer_ready_percent);
    end
  end

endmodule
