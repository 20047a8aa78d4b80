// Lookup scoreboard: expectations at acceptance, checks in order at the result port

// Testbench processes keep their own state in blocking variables.
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off MULTIDRIVEN */
/* verilator lint_off SYNCASYNCNET */

module arl_tb_scoreboard (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             req_valid,
    input logic                             req_ready,
    input logic [    arl_pkg::VrfWidth-1:0] req_vrf,
    input logic                             req_family,
    input logic [    arl_pkg::KeyWidth-1:0] req_addr,
    input logic [   arl_pkg::HashWidth-1:0] req_hash,
    input logic [    arl_pkg::TagWidth-1:0] req_tag,
    input logic                             res_valid,
    input logic                             res_ready,
    input logic [    arl_pkg::TagWidth-1:0] res_tag,
    input logic [                      2:0] res_status,
    input logic [    arl_pkg::LenWidth-1:0] res_len,
    input logic [ arl_pkg::ActionWidth-1:0] res_action,
    input logic [arl_pkg::NextHopWidth-1:0] res_next_hop
);

  import arl_pkg::*;
  import arl_tb_pkg::*;

  typedef struct packed {
    logic [TagWidth-1:0] tag;
    logic [VrfWidth-1:0] vrf;
    logic family;
    logic [KeyWidth-1:0] key;
    logic [HashWidth-1:0] hash;
    longint unsigned cycle;
    expect_t answer_before;
    expect_t answer_after;
    logic either;
    logic strict;
  } pending_t;

  pending_t pending[$];
  longint unsigned local_cycle;

  function automatic string show(expect_t value);
    return $sformatf(
        "status %0d len %0d action %05h next_hop %08h",
        value.status,
        value.len,
        value.action,
        value.next_hop
    );
  endfunction

  // An error result carries no meaningful length or action
  function automatic bit same_answer(expect_t seen, expect_t expected);
    if (expected.status == ResError) return seen.status == ResError && seen.next_hop == '0;
    return seen == expected;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending.delete();
      results_pending = 0;
      local_cycle = 0;
    end else begin
      local_cycle++;

      // Acceptance
      if (req_valid && req_ready) begin
        pending_t entry;
        entry.tag = req_tag;
        entry.vrf = req_vrf;
        entry.family = req_family;
        entry.key = req_addr;
        entry.hash = req_hash;
        entry.cycle = local_cycle;
        entry.strict = latency_exact;
        if (model_now == null) begin
          report_error("request accepted before the testbench loaded a model");
          entry.answer_before = '0;
        end else begin
          entry.answer_before = model_now.predict(req_vrf, req_family, req_addr, req_hash);
        end
        if (model_compare != null && model_now != null && model_compare.predict(
                req_vrf, req_family, req_addr, req_hash
            ) != entry.answer_before)
          changed_lookups++;
        entry.either = window_open && model_next != null;
        entry.answer_after = entry.either ?
            model_next.predict(req_vrf, req_family, req_addr, req_hash) : entry.answer_before;
        pending.push_back(entry);
      end

      // Result
      if (res_valid && res_ready) begin
        if (pending.size() == 0) begin
          report_error($sformatf("result tag %h with no lookup in flight", res_tag));
        end else begin
          pending_t entry;
          expect_t seen;
          int unsigned latency;
          entry = pending.pop_front();
          latency = 32'(local_cycle - entry.cycle);
          seen.status = result_status_e'(res_status);
          seen.len = res_len;
          seen.action = res_action;
          seen.next_hop = res_next_hop;
          if (res_tag != entry.tag) begin
            report_error($sformatf("result tag %h, expected %h (order or loss)", res_tag, entry.tag
                         ));
          end else if (!same_answer(
                  seen, entry.answer_before
              ) && !(entry.either && same_answer(
                  seen, entry.answer_after
              ))) begin
            report_error($sformatf(
                         "lookup tag %h vrf %0d family %0d key %h hash %h: seen %s, expected %s%s",
                         entry.tag,
                         entry.vrf,
                         entry.family,
                         entry.key,
                         entry.hash,
                         show(
                             seen
                         ),
                         show(
                             entry.answer_before
                         ),
                         entry.either ? {" or ", show(
                             entry.answer_after
                         )} : ""
                         ));
          end
          if (entry.either) begin
            window_result_count++;
            window_lookups++;
          end
          lookups_checked++;
          status_count[res_status]++;
          vrf_lookups[entry.vrf]++;
          if (entry.answer_before.len == 0 && entry.answer_before.status != ResMiss) begin
            vrf_default_hits[entry.vrf]++;
          end
          check(latency >= ExpectedLatency, $sformatf(
                "tag %h left answer_after %0d edges, below %0d", entry.tag, latency, ExpectedLatency
                ));
          if (entry.strict) begin
            check(latency == ExpectedLatency, $sformatf(
                  "tag %h left answer_after %0d edges with the consumer ready, expected %0d",
                  entry.tag,
                  latency,
                  ExpectedLatency
                  ));
            if (latency < latency_min) latency_min = latency;
            if (latency > latency_max) latency_max = latency;
          end
          if (results_checked == 0) first_result_cycle = local_cycle;
          last_result_cycle = local_cycle;
          results_checked++;
        end
      end
      results_pending = pending.size();
    end
  end

endmodule
