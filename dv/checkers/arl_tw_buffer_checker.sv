// Assertions for arl_tw_buffer
module arl_tw_buffer_checker (
    input logic clk,
    input logic rst_n,
    input logic capture,
    input logic buffer_full,
    input logic head_valid,
    input logic pop
);

  // The table-write budget keeps every buffer from overflowing
  no_overflow_a :
  assert property (@(posedge clk) disable iff (!rst_n) !(capture && buffer_full && !pop))
  else $error("table write captured while the buffer is full");

  pop_with_head_a :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> head_valid)
  else $error("pop without a head entry");

endmodule
