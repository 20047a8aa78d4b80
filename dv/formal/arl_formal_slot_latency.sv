// Slot order and latency of a level: every slot leaves exactly Latency cycles after it entered,
// so none passes another
module arl_formal_slot_latency
  import arl_pkg::*;
#(
    parameter int unsigned Latency = FixedLevelLatency
) (
    input logic  clk,
    input logic  rst_n,
    input slot_t prev_slot,
    input slot_t next_slot
);

  logic  left_valid;
  slot_t left;

  arl_formal_slot_history #(.Latency(Latency)) u_history (.*);

  always_comb
    slot_latency_a :
    assert (!left_valid
        || (next_slot.kind == left.kind && next_slot.seq == left.seq && next_slot.tag == left.tag));

endmodule
