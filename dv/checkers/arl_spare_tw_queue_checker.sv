// Assertions for arl_spare_tw_queue
module arl_spare_tw_queue_checker (
    input logic clk,
    input logic rst_n,
    input logic head_valid,
    input logic fifo_empty,
    input logic pop
);

  pop_with_head_a :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> head_valid)
  else $error("pop without a head entry");

  // Writes never wait behind an empty head register
  head_first_a :
  assert property (@(posedge clk) disable iff (!rst_n) !head_valid |-> fifo_empty)
  else $error("queued table write behind an empty head");

endmodule
