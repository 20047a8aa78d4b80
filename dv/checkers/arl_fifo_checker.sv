// Assertions for arl_fifo
module arl_fifo_checker #(
    parameter int unsigned Depth = 4,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  push,
    input logic                  full,
    input logic                  pop,
    input logic                  empty,
    input logic [CountWidth-1:0] count
);

  logic push_accept;
  logic pop_accept;

  assign push_accept = push && (!full || pop);
  assign pop_accept  = pop && !empty;

  // Protocol
  push_when_full_a :
  assert property (@(posedge clk) disable iff (!rst_n) !(push && full && !pop))
  else $error("push while full");

  pop_when_empty_a :
  assert property (@(posedge clk) disable iff (!rst_n) !(pop && empty))
  else $error("pop while empty");

  // Occupancy
  count_range_a :
  assert property (@(posedge clk) disable iff (!rst_n) count <= CountWidth'(Depth));

  flags_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (full == (count == CountWidth'(Depth))) && (empty == (count == '0)));

  count_step_a :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> count == $past(
      count
  ) + $past(
      push_accept
  ) - $past(
      pop_accept
  ));

  // Reset
  reset_empty_a :
  assert property (@(posedge clk) $rose(rst_n) |-> empty);

endmodule
