// Assertions for arl_nh_resolver
module arl_nh_resolver_checker
  import arl_pkg::*;
(
    // Each property looks at a few fields of the slot and result
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                             clk,
    input logic                             rst_n,
    input slot_t                            prev_slot,
    input logic                             resolver_fifo_valid,
    input result_t                          resolver_fifo_result,
    input logic                             resolver_cp_tw_done_valid,
    input logic    [TableWriteSeqWidth-1:0] resolver_cp_tw_done_seq
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned Latency = FinalActionLatency + ResolverLatency;

  logic [3:0] warm_q;
  logic warm;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) warm_q <= '0;
    else if (!warm) warm_q <= warm_q + 4'd1;
  end

  assign warm = warm_q >= 4'(Latency);

  // Exactly one result per lookup, at the fixed latency, and none for other slots
  fixed_latency_a :
  assert property (@(posedge clk) disable iff (!rst_n) warm |-> resolver_fifo_valid == ($past(
      prev_slot.kind, Latency
  ) == SlotLookup))
  else $error("result valid does not follow a lookup by %0d cycles", Latency);

  result_tag_a :
  assert property (@(posedge clk) disable iff (!rst_n) warm && resolver_fifo_valid |->
      resolver_fifo_result.tag == $past(
      prev_slot.tag, Latency
  ) && resolver_fifo_result.len == $past(
      prev_slot.match_len, Latency
  ))
  else $error("result tag or length does not belong to its lookup");

  // A table-write slot reports done as it leaves
  table_write_done_a :
  assert property (@(posedge clk) disable iff (!rst_n) warm |-> resolver_cp_tw_done_valid == ($past(
      prev_slot.kind, Latency
  ) == SlotTableWrite) && (!resolver_cp_tw_done_valid || resolver_cp_tw_done_seq == $past(
      prev_slot.seq, Latency
  )))
  else $error("table-write done does not follow its slot");

  // Only a forwarded result carries a next hop
  next_hop_only_forward_a :
  assert property (@(posedge clk) disable iff (!rst_n) resolver_fifo_valid
      && resolver_fifo_result.status != ResForward |-> resolver_fifo_result.next_hop == '0)
  else $error("next hop on a result that is not forwarded");

  // An error or a miss before the resolver is never turned into another status
  error_kept_a :
  assert property (@(posedge clk) disable iff (!rst_n) warm && resolver_fifo_valid && $past(
      prev_slot.error, Latency
  ) |-> resolver_fifo_result.status == ResError)
  else $error("slot error lost in the resolver");

  miss_kept_a :
  assert property (@(posedge clk) disable iff (!rst_n) warm && resolver_fifo_valid && !$past(
      prev_slot.error, Latency
  ) && !$past(
      prev_slot.matched, Latency
  ) |-> resolver_fifo_result.status inside {ResMiss, ResError})
  else $error("unmatched lookup did not miss");

  status_legal_a :
  assert property (@(posedge clk) disable iff (!rst_n) resolver_fifo_valid |->
      resolver_fifo_result.status inside {ResForward, ResMiss, ResDrop, ResTrap, ResError})
  else $error("illegal result status");

endmodule
