// Assertions for arl_result_fifo
module arl_result_fifo_checker
  import arl_pkg::*;
(
    input logic    clk,
    input logic    rst_n,
    input logic    res_valid,
    input logic    res_ready,
    input result_t res_result,
    input logic    buffer_push,
    input logic    buffer_pop,
    input logic    buffer_full,
    input logic    fifo_fe_credit_return
);

  // Credits keep the buffer from overflowing
  no_overflow_a :
  assert property (@(posedge clk) disable iff (!rst_n) !(buffer_push && buffer_full && !buffer_pop))
  else $error("result FIFO overflow");

  // A result is held until it is taken
  hold_valid_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid && !res_ready |=> res_valid && $stable(
      res_result
  ));

  credit_per_transfer_a :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> fifo_fe_credit_return == $past(
      res_valid && res_ready
  ));

  // The first edge of a simulation samples flops that the reset has not reached yet
  logic reset_seen_q = 1'b0;

  always_ff @(posedge clk) begin
    reset_seen_q <= !rst_n;
  end

  reset_idle_a :
  assert property (@(posedge clk) reset_seen_q && !rst_n |-> !res_valid);

endmodule
