// Assertions for arl_result_fifo
module arl_result_fifo_checker
  import arl_pkg::*;
(
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  resolver_fifo_valid,
    input result_t                               resolver_fifo_result,
    input logic                                  res_valid,
    input logic                                  res_ready,
    input result_t                               res_result,
    input logic                                  buffer_push,
    input logic                                  buffer_pop,
    input logic                                  buffer_full,
    input logic    [$clog2(ResultFifoDepth)-1:0] buffer_count,
    input logic                                  fifo_fe_credit_return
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

  // Results leave in the order they came, each once and unchanged. The queue holds every result
  // between the resolver and the result port.
`ifndef FORMAL
  result_t expected[$];
  logic held_wrong;
  logic order_wrong;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected.delete();
    end else begin
      if (res_valid && res_ready && expected.size() != 0) begin
        void'(expected.pop_front());
      end
      if (resolver_fifo_valid) begin
        expected.push_back(resolver_fifo_result);
      end
    end
  end

  always_comb begin
    held_wrong = 32'(buffer_count) + 32'(res_valid) != expected.size()
        || expected.size() > ResultFifoDepth;
    order_wrong = res_valid && (expected.size() == 0 || res_result != expected[0]);
  end

  held_count_a :
  assert property (@(posedge clk) disable iff (!rst_n) !held_wrong)
  else
    $error(
        "result FIFO holds %0d results, %0d came in and were not taken",
        32'(buffer_count) + 32'(res_valid),
        expected.size()
    );

  order_a :
  assert property (@(posedge clk) disable iff (!rst_n) !order_wrong)
  else $error("result with tag %h offered out of order or changed", res_result.tag);
`endif

  // The first edge of a simulation samples flops that the reset has not reached yet
  logic reset_seen_q = 1'b0;

  always_ff @(posedge clk) begin
    reset_seen_q <= !rst_n;
  end

  reset_idle_a :
  assert property (@(posedge clk) reset_seen_q && !rst_n |-> !res_valid);

endmodule
