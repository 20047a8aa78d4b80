// Result order and latency of the next-hop resolver. Every lookup slot gives one result and every
// table-write slot one done, FinalActionLatency + ResolverLatency cycles after the slot entered.
module arl_formal_resolver
  import arl_pkg::*;
(
    input logic           clk,
    input slot_t          prev_slot,
    input action_result_t prev_action,
    input table_write_t   cp_table_write
);

  localparam int unsigned Latency = FinalActionLatency + ResolverLatency;

  typedef struct packed {
    slot_kind_e kind;
    logic [TableWriteSeqWidth-1:0] seq;
    logic [TagWidth-1:0] tag;
  } slot_name_t;

  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  logic resolver_fifo_valid;
  result_t resolver_fifo_result;
  logic resolver_cp_tw_done_valid;
  logic [TableWriteSeqWidth-1:0] resolver_cp_tw_done_seq;

  /* verilator lint_off PINCONNECTEMPTY */
  arl_nh_resolver u_resolver (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .prev_slot                (prev_slot),
      .prev_action              (prev_action),
      .resolver_fifo_valid      (resolver_fifo_valid),
      .resolver_fifo_result     (resolver_fifo_result),
      .resolver_cp_tw_done_valid(resolver_cp_tw_done_valid),
      .resolver_cp_tw_done_seq  (resolver_cp_tw_done_seq),
      .cp_table_write           (cp_table_write),
      .init_done                (),
      .ecc_event                (),
      .scrub_event              ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  slot_name_t [Latency-1:0] entered_q;
  logic [Latency-1:0] entered_valid_q;
  slot_name_t entering;
  slot_name_t left;

  assign entering = '{kind: prev_slot.kind, seq: prev_slot.seq, tag: prev_slot.tag};
  assign left = entered_q[Latency-1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entered_valid_q <= '0;
    end else begin
      entered_valid_q <= {entered_valid_q[Latency-2:0], 1'b1};
    end
    entered_q <= {entered_q[Latency-2:0], entering};
  end

  // A result for exactly the lookups, in slot order, and a done for exactly the table writes
  always_comb begin
    result_latency_a :
    assert (!rst_n || !entered_valid_q[Latency-1]
        || (resolver_fifo_valid == (left.kind == SlotLookup)
        && (!resolver_fifo_valid || resolver_fifo_result.tag == left.tag)));
  end

  always_comb begin
    tw_done_latency_a :
    assert (!rst_n || !entered_valid_q[Latency-1]
        || (resolver_cp_tw_done_valid == (left.kind == SlotTableWrite)
        && (!resolver_cp_tw_done_valid || resolver_cp_tw_done_seq == left.seq)));
  end

endmodule
