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

  localparam int unsigned MaxAlternatives = CmdSize + 2;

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
    // Answers with updates in flight, each valid over a range of update numbers
    int unsigned alternatives;
    expect_t [MaxAlternatives-1:0] answer_alternative;
    logic [MaxAlternatives-1:0][31:0] number_low;
    logic [MaxAlternatives-1:0][31:0] number_high;
  } pending_t;

  // Lookups see updates in ring order, so the update numbers they match never go back
  int unsigned number_floor;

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

  // The routes of this VRF and family with each update in flight applied in turn
  function automatic void add_alternatives(ref pending_t entry);
    int slot = int'({entry.family, entry.vrf});
    route_t list[$];
    int count = 0;
    logic [ActionWidth-1:0] default_field = '0;
    entry.alternatives = 0;
    entry.answer_alternative = '0;
    entry.number_low = '0;
    entry.number_high = '0;
    if (model_now == null) return;
    if (model_now.poisoned.exists(slot)) return;
    foreach (flight_slot[n]) if (flight_slot[n] == slot) count++;
    entry.number_low[0] = applied_number;
    entry.number_high[0] = 32'hFFFF_FFFF;
    entry.alternatives = 1;
    if (count == 0) return;
    if (model_now.routes.routes.exists(slot)) list = model_now.routes.routes[slot];
    if (model_now.routes.default_field.exists(slot)) default_field = model_now.routes.default_field[slot];
    foreach (flight_slot[n]) begin
      if (flight_slot[n] == slot && entry.alternatives < MaxAlternatives) begin
        int index = -1;
        if (flight_route[n].len == 0) begin
          default_field = (flight_op[n] == OpDelete) ? '0 : flight_route[n].action;
        end
        foreach (list[m]) begin
          if (list[m].len == flight_route[n].len && list[m].addr == flight_route[n].addr) index = m;
        end
        if (flight_op[n] == OpDelete) begin
          if (index >= 0) list.delete(index);
        end else if (index >= 0) begin
          list[index].action = flight_route[n].action;
        end else begin
          list.push_back(flight_route[n]);
        end
        entry.number_high[entry.alternatives-1] = flight_number[n] - 1;
        entry.number_low[entry.alternatives] = flight_number[n];
        entry.number_high[entry.alternatives] = 32'hFFFF_FFFF;
        entry.answer_alternative[entry.alternatives] = model_now.predict_list(
            list, entry.key, entry.hash);
        if (entry.answer_alternative[entry.alternatives].status == ResMiss) begin
          entry.answer_alternative[entry.alternatives].action = default_field;
        end
        entry.alternatives++;
      end
    end
  endfunction

  // First answer that matches at or after the floor; -1 when none matches at all,
  // -2 when only older ones match
  function automatic int match_alternative(pending_t entry, expect_t seen);
    bit any = 0;
    for (int n = 0; n < int'(entry.alternatives); n++) begin
      expect_t answer = (n == 0) ? entry.answer_before : entry.answer_alternative[n];
      if (same_answer(seen, answer)) begin
        any = 1;
        if (entry.number_high[n] >= number_floor) return n;
      end
    end
    return any ? -2 : -1;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      number_floor = 0;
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
        add_alternatives(entry);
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
          if (entry.alternatives > 1) begin
            int chosen;
            chosen = match_alternative(entry, seen);
            if (chosen >= 0) begin
              if (entry.number_low[chosen] > number_floor) number_floor = entry.number_low[chosen];
              seen = entry.answer_before;
              window_lookups++;
            end else if (chosen == -2) begin
              report_error($sformatf(
                           "lookup tag %h vrf %0d family %0d key %h: %s matches only a table older than one an earlier lookup saw",
                           entry.tag, entry.vrf, entry.family, entry.key, show(seen)));
              seen = entry.answer_before;
            end else begin
              report_error($sformatf(
                           "lookup tag %h vrf %0d family %0d key %h hash %h: seen %s, expected %s or one of %0d answers with updates in flight",
                           entry.tag, entry.vrf, entry.family, entry.key, entry.hash, show(seen),
                           show(entry.answer_before), entry.alternatives - 1));
              seen = entry.answer_before;
            end
          end else if (entry.alternatives == 1 && entry.number_low[0] > number_floor) begin
            number_floor = entry.number_low[0];
          end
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
