// Slots that entered a stage, Latency cycles deep. Only the fields that name a slot (kind, table
// write sequence and lookup tag) are kept, so the node and action data drop out of the model and
// the other fields of left read zero.
module arl_formal_slot_history
  import arl_pkg::*;
#(
    parameter int unsigned Latency = FixedLevelLatency
) (
    input  logic  clk,
    input  logic  rst_n,
    input  slot_t prev_slot,
    output logic  left_valid,
    output slot_t left
);

  typedef struct packed {
    slot_kind_e kind;
    logic [TableWriteSeqWidth-1:0] seq;
    logic [TagWidth-1:0] tag;
  } slot_name_t;

  slot_name_t entering;
  slot_name_t leaving;

  assign entering = '{kind: prev_slot.kind, seq: prev_slot.seq, tag: prev_slot.tag};

  arl_formal_delay #(
      .T      (slot_name_t),
      .Latency(Latency)
  ) u_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in       (entering),
      .out_valid(left_valid),
      .out      (leaving)
  );

  always_comb begin
    left      = '0;
    left.kind = leaving.kind;
    left.seq  = leaving.seq;
    left.tag  = leaving.tag;
  end

endmodule
