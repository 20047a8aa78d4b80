// Next-hop and ECMP resolver
//
// The final action of a lookup is merged two cycles after the slot, when the last spare level's
// action read arrives, and decoded into a status. An ECMP action reads its group's member count
// and thresholds, counts the thresholds at or below the flow hash to pick a member, and reads that
// member's next-hop index. A next-hop action goes straight to the next-hop read. Every table is
// written by a table-write slot in the cycle a lookup in its place would read it.
module arl_nh_resolver
  import arl_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
    // The key and the walk fields of the slot are not needed past the last spare level
    /* verilator lint_off UNUSEDSIGNAL */
    input  slot_t                                   prev_slot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  action_result_t                          prev_action,
    output logic                                    resolver_fifo_valid,
    output result_t                                 resolver_fifo_result,
    output logic                                    resolver_cp_tw_done_valid,
    output logic           [TableWriteSeqWidth-1:0] resolver_cp_tw_done_seq,
    input  table_write_t                            cp_table_write,
    output logic                                    init_done,
    output ecc_event_t                              ecc_event,
    output ecc_event_t                              scrub_event
);

  localparam int unsigned CountWidth = EcmpMemberWidth + 1;
  localparam int unsigned ThresholdHalf = EcmpMaxMembers / 2;
  localparam int unsigned ThresholdWordWidth = ThresholdHalf * HashWidth;
  localparam int unsigned MemberAddrWidth = EcmpGroupWidth + EcmpMemberWidth;
  localparam int unsigned CompareCount = EcmpMaxMembers - 1;
  localparam int unsigned NextHopCodeWidth = ecc_code_width(NextHopWidth);

  // Lookup state between the stages
  typedef struct packed {
    slot_kind_e kind;
    logic [TableWriteSeqWidth-1:0] seq;
    logic [TagWidth-1:0] tag;
    logic [HashWidth-1:0] hash;
    logic [LenWidth-1:0] len;
    logic [ActionWidth-1:0] action;
    result_status_e status;
    logic ecmp;
    logic next_hop_read;
    logic [EcmpGroupWidth-1:0] group;
    logic [NextHopIndexWidth-1:0] next_hop_index;
  } work_t;

  // Next-hop table-write buffer
  logic next_hop_head_valid;
  logic [TableWriteSeqWidth-1:0] next_hop_head_seq;
  // Addresses beyond the table's depth never reach the buffer, so the upper bits go unused
  /* verilator lint_off UNUSEDSIGNAL */
  logic [TableWriteAddrWidth-1:0] next_hop_head_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic next_hop_apply;
  logic [NextHopWidth-1:0] next_hop_head_data;

  arl_tw_buffer #(
      .Width  (NextHopWidth),
      .TableId({UnitResolver, MemNextHop})
  ) u_next_hop_buffer (
      .clk           (clk),
      .rst_n         (rst_n),
      .cp_table_write(cp_table_write),
      .head_valid    (next_hop_head_valid),
      .head_seq      (next_hop_head_seq),
      .head_addr     (next_hop_head_addr),
      .head_data     (next_hop_head_data),
      .pop           (next_hop_apply)
  );

  // Init clear of every table at once
  logic init_started_q;
  logic clear_start;
  logic ecmp_clear_done;
  logic next_hop_clear_done;

  assign clear_start = !init_started_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_started_q <= 1'b0;
      init_done <= 1'b0;
    end else begin
      init_started_q <= 1'b1;
      init_done <= init_started_q && ecmp_clear_done && next_hop_clear_done;
    end
  end

  // Final action wait, keeping only what the result needs
  typedef struct packed {
    slot_kind_e kind;
    logic [TableWriteSeqWidth-1:0] seq;
    logic [TagWidth-1:0] tag;
    logic [HashWidth-1:0] hash;
    logic [LenWidth-1:0] match_len;
    logic [ActionWidth-1:0] match_action;
    logic matched;
    logic error;
  } wait_t;

  wait_t slot_s0;
  wait_t slot_s1;
  wait_t slot_s2;

  always_comb begin
    slot_s0.kind = prev_slot.kind;
    slot_s0.seq = prev_slot.seq;
    slot_s0.tag = prev_slot.tag;
    slot_s0.hash = prev_slot.hash;
    slot_s0.match_len = prev_slot.match_len;
    slot_s0.match_action = prev_slot.match_action;
    slot_s0.matched = prev_slot.matched;
    slot_s0.error = prev_slot.error;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_s1 <= '0;
      slot_s2 <= '0;
    end else begin
      slot_s1 <= slot_s0;
      slot_s2 <= slot_s1;
    end
  end

  // Access slots of the scrub ports, one per resolver cycle
  localparam int unsigned AccessStages = 8;

  access_slot_t [AccessStages-1:1] access_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_q <= '0;
    end else begin
      access_q[1] <= access_slot_of(prev_slot.kind, prev_slot.key[ScrubTargetWidth-1:0]);
      for (int unsigned stage = 2; stage < AccessStages; stage++) begin
        access_q[stage] <= access_q[stage-1];
      end
    end
  end

  // Action merge and decode
  logic [ActionWidth-1:0] final_action_s2;
  logic final_error_s2;
  // The reserved action bits are not decoded. A reduced build indexes its smaller tables with the
  // low bits of the value, so the bits above are ignored like the group's [15:12].
  /* verilator lint_off UNUSEDSIGNAL */
  action_t decoded_s2;
  /* verilator lint_on UNUSEDSIGNAL */
  work_t work_s2;

  assign final_action_s2 = prev_action.valid ? prev_action.action : slot_s2.match_action;
  assign final_error_s2 = slot_s2.error || prev_action.error;
  assign decoded_s2 = action_t'(final_action_s2);

  always_comb begin
    work_s2.kind = slot_s2.kind;
    work_s2.seq = slot_s2.seq;
    work_s2.tag = slot_s2.tag;
    work_s2.hash = slot_s2.hash;
    work_s2.len = slot_s2.match_len;
    work_s2.action = final_action_s2;
    work_s2.group = decoded_s2.value[EcmpGroupWidth-1:0];
    work_s2.next_hop_index = decoded_s2.value[NextHopIndexWidth-1:0];
    work_s2.ecmp = 1'b0;
    work_s2.next_hop_read = 1'b0;
    if (final_error_s2) begin
      work_s2.status = ResError;
    end else if (!slot_s2.matched) begin
      work_s2.status = ResMiss;
    end else begin
      unique case (decoded_s2.kind)
        ActNextHop: work_s2.status = ResForward;
        ActEcmp: work_s2.status = ResForward;
        ActDrop: work_s2.status = ResDrop;
        default: work_s2.status = ResTrap;
      endcase
      if (slot_s2.kind == SlotLookup) begin
        work_s2.ecmp = decoded_s2.kind == ActEcmp;
        work_s2.next_hop_read = decoded_s2.kind == ActNextHop;
      end
    end
  end

  // ECMP group and member tables
  logic table_write_s2;
  ecc_event_t ecmp_scrub_event;
  logic [CountWidth-1:0] count_s3;
  logic [ThresholdWordWidth-1:0] threshold_low_s3;
  logic [ThresholdWordWidth-1:0] threshold_high_s3;
  logic [2:0] group_corrected_s3;
  logic [2:0] group_uncorrectable_s3;
  work_t work_s5;
  logic [MemberAddrWidth-1:0] member_addr_s5;
  logic [NextHopIndexWidth-1:0] member_index_s6;
  logic member_dec_corrected_s6;
  logic member_dec_uncorrectable_s6;

  assign table_write_s2 = slot_s2.kind == SlotTableWrite;

  arl_ecmp_tables u_ecmp_tables (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .cp_table_write             (cp_table_write),
      .clear_start                (clear_start),
      .clear_done                 (ecmp_clear_done),
      .scrub_event                (ecmp_scrub_event),
      .group_access_s2            (access_q[2]),
      .group_read_s2              (work_s2.ecmp),
      .group_s2                   (work_s2.group),
      .group_write_slot_s2        (table_write_s2),
      .group_write_seq_s2         (slot_s2.seq),
      .count_s3                   (count_s3),
      .threshold_low_s3           (threshold_low_s3),
      .threshold_high_s3          (threshold_high_s3),
      .group_corrected_s3         (group_corrected_s3),
      .group_uncorrectable_s3     (group_uncorrectable_s3),
      .member_access_s5           (access_q[5]),
      .member_read_s5             (work_s5.ecmp),
      .member_addr_s5             (member_addr_s5),
      .member_write_slot_s5       (work_s5.kind == SlotTableWrite),
      .member_write_seq_s5        (work_s5.seq),
      .member_index_s6            (member_index_s6),
      .member_dec_corrected_s6    (member_dec_corrected_s6),
      .member_dec_uncorrectable_s6(member_dec_uncorrectable_s6)
  );

  work_t work_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      work_s3 <= '0;
    end else begin
      work_s3 <= work_s2;
    end
  end

  // Group correction
  logic group_read_corrected_s3;
  logic group_read_uncorrectable_s3;
  work_t work_next_s3;

  assign group_read_corrected_s3 = work_s3.ecmp && (|group_corrected_s3);
  assign group_read_uncorrectable_s3 = work_s3.ecmp && (|group_uncorrectable_s3);

  always_comb begin
    work_next_s3 = work_s3;
    if (group_read_uncorrectable_s3) begin
      work_next_s3.status = ResError;
      work_next_s3.ecmp   = 1'b0;
    end
  end

  work_t work_s4;
  logic [CountWidth-1:0] count_s4;
  logic [EcmpMaxMembers-1:0][HashWidth-1:0] threshold_s4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      work_s4 <= '0;
    end else begin
      work_s4 <= work_next_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (work_s3.ecmp) begin
      count_s4 <= count_s3;
      threshold_s4 <= {threshold_high_s3, threshold_low_s3};
    end
  end

  // Threshold compare against the flow hash
  logic count_bad_s4;
  logic [CompareCount-1:0] hash_ge_s4;
  work_t work_next_s4;

  assign count_bad_s4 = (count_s4 == '0) || (count_s4 > CountWidth'(EcmpMaxMembers));

  always_comb begin
    for (int unsigned index = 0; index < CompareCount; index++) begin
      hash_ge_s4[index] = (CountWidth'(index + 1) < count_s4)
          && (work_s4.hash >= threshold_s4[index]);
    end
  end

  always_comb begin
    work_next_s4 = work_s4;
    if (work_s4.ecmp && count_bad_s4) begin
      work_next_s4.status = ResError;
      work_next_s4.ecmp   = 1'b0;
    end
  end

  logic [CompareCount-1:0] hash_ge_s5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      work_s5 <= '0;
    end else begin
      work_s5 <= work_next_s4;
    end
  end

  always_ff @(posedge clk) begin
    if (work_s4.ecmp) begin
      hash_ge_s5 <= hash_ge_s4;
    end
  end

  // Member select
  logic [EcmpMemberWidth-1:0] member_s5;

  always_comb begin
    member_s5 = '0;
    for (int unsigned index = 0; index < CompareCount; index++) begin
      member_s5 = member_s5 + EcmpMemberWidth'(hash_ge_s5[index]);
    end
  end

  assign member_addr_s5 = {work_s5.group, member_s5};

  work_t work_s6;
  logic [MemberAddrWidth-1:0] member_addr_s6;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      work_s6 <= '0;
    end else begin
      work_s6 <= work_s5;
    end
  end

  always_ff @(posedge clk) begin
    if (work_s5.ecmp) begin
      member_addr_s6 <= member_addr_s5;
    end
  end

  // Member correction
  logic member_corrected_s6;
  logic member_uncorrectable_s6;
  work_t work_next_s6;

  assign member_corrected_s6 = work_s6.ecmp && member_dec_corrected_s6;
  assign member_uncorrectable_s6 = work_s6.ecmp && member_dec_uncorrectable_s6;

  always_comb begin
    work_next_s6 = work_s6;
    if (work_s6.ecmp) begin
      work_next_s6.next_hop_index = member_index_s6;
      work_next_s6.next_hop_read  = !member_dec_uncorrectable_s6;
      if (member_dec_uncorrectable_s6) begin
        work_next_s6.status = ResError;
      end
    end
  end

  work_t work_s7;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      work_s7 <= '0;
    end else begin
      work_s7 <= work_next_s6;
    end
  end

  // Next-hop read
  logic next_hop_scrub_read;
  logic next_hop_scrub_write;
  logic next_hop_scrub_access;
  ecc_event_t next_hop_scrub_event;
  logic [NextHopIndexWidth-1:0] next_hop_scrub_addr;
  logic [NextHopCodeWidth-1:0] next_hop_scrub_wdata;
  logic [NextHopCodeWidth-1:0] next_hop_wcode;
  logic [NextHopCodeWidth-1:0] next_hop_rcode_s8;

  assign next_hop_scrub_access = next_hop_scrub_read || next_hop_scrub_write;
  assign next_hop_apply = (work_s7.kind == SlotTableWrite) && next_hop_head_valid
      && (next_hop_head_seq == work_s7.seq);

  arl_secded_enc #(
      .DataWidth(NextHopWidth)
  ) u_next_hop_enc (
      .data(next_hop_head_data),
      .code(next_hop_wcode)
  );

  // The held word needs no owner check here, so its outputs stay open
  /* verilator lint_off PINCONNECTEMPTY */
  arl_scrub_port #(
      .Width  (NextHopWidth),
      .Depth  (NextHops),
      .TableId({UnitResolver, MemNextHop})
  ) u_next_hop_scrub (
      .clk           (clk),
      .rst_n         (rst_n),
      .access        (access_q[7]),
      .read_allowed  (1'b1),
      .write_allowed (1'b1),
      .touch_valid   (next_hop_apply),
      .touch_addr    (next_hop_head_addr[NextHopIndexWidth-1:0]),
      .port_mem_read (next_hop_scrub_read),
      .port_mem_write(next_hop_scrub_write),
      .port_mem_addr (next_hop_scrub_addr),
      .port_mem_wdata(next_hop_scrub_wdata),
      .mem_port_rdata(next_hop_rcode_s8),
      .held_valid    (),
      .held_addr     (),
      .scrub_event   (next_hop_scrub_event)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  arl_sram_sp #(
      .Width(NextHopCodeWidth),
      .Depth(NextHops)
  ) u_next_hop_ram (
      .clk(clk),
      .rst_n(rst_n),
      .req(work_s7.next_hop_read || next_hop_apply || next_hop_scrub_access),
      .write(next_hop_apply || next_hop_scrub_write),
      .addr       (next_hop_apply
          ? next_hop_head_addr[NextHopIndexWidth-1:0]
          : next_hop_scrub_access ? next_hop_scrub_addr : work_s7.next_hop_index),
      .wdata(next_hop_scrub_write ? next_hop_scrub_wdata : next_hop_wcode),
      .rdata(next_hop_rcode_s8),
      .clear_start(clear_start),
      .clear_done(next_hop_clear_done)
  );

  // The last stage no longer needs the hash, group or index, and synthesis drops those flops
  /* verilator lint_off UNUSEDSIGNAL */
  work_t work_s8;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      work_s8 <= '0;
    end else begin
      work_s8 <= work_s7;
    end
  end

  // Next-hop correction and result
  logic [NextHopWidth-1:0] next_hop_s8;
  logic next_hop_dec_corrected_s8;
  logic next_hop_dec_uncorrectable_s8;
  logic next_hop_corrected_s8;
  logic next_hop_uncorrectable_s8;
  result_t result_s8;

  arl_secded_dec #(
      .DataWidth(NextHopWidth)
  ) u_next_hop_dec (
      .code         (next_hop_rcode_s8),
      .data         (next_hop_s8),
      .corrected    (next_hop_dec_corrected_s8),
      .uncorrectable(next_hop_dec_uncorrectable_s8)
  );

  assign next_hop_corrected_s8 = work_s8.next_hop_read && next_hop_dec_corrected_s8;
  assign next_hop_uncorrectable_s8 = work_s8.next_hop_read && next_hop_dec_uncorrectable_s8;

  always_comb begin
    result_s8.tag = work_s8.tag;
    result_s8.status = work_s8.status;
    result_s8.len = work_s8.len;
    result_s8.action = work_s8.action;
    result_s8.next_hop = '0;
    if (next_hop_uncorrectable_s8) begin
      result_s8.status = ResError;
    end else if (work_s8.next_hop_read) begin
      result_s8.next_hop = next_hop_s8;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resolver_fifo_valid <= 1'b0;
      resolver_fifo_result <= '0;
      resolver_cp_tw_done_valid <= 1'b0;
      resolver_cp_tw_done_seq <= '0;
    end else begin
      resolver_fifo_valid <= work_s8.kind == SlotLookup;
      resolver_fifo_result <= result_s8;
      resolver_cp_tw_done_valid <= work_s8.kind == SlotTableWrite;
      resolver_cp_tw_done_seq <= work_s8.seq;
    end
  end

  // ECC events
  logic [7:0] group_table_s3;
  ecc_event_t group_event_s3;
  ecc_event_t member_event_s6;
  ecc_event_t next_hop_event_s8;

  always_comb begin
    if (group_uncorrectable_s3[0] || (!(|group_uncorrectable_s3) && group_corrected_s3[0])) begin
      group_table_s3 = {UnitResolver, MemEcmpGroup};
    end else if (group_uncorrectable_s3[1]
        || (!(|group_uncorrectable_s3) && group_corrected_s3[1])) begin
      group_table_s3 = {UnitResolver, MemEcmpThresholdLow};
    end else begin
      group_table_s3 = {UnitResolver, MemEcmpThresholdHigh};
    end
  end

  assign group_event_s3 = ecc_event_of(
      group_read_corrected_s3,
      group_read_uncorrectable_s3,
      EccSourceLookup,
      group_table_s3,
      TableWriteAddrWidth'(work_s3.group)
  );
  assign member_event_s6 = ecc_event_of(
      member_corrected_s6,
      member_uncorrectable_s6,
      EccSourceLookup,
      {UnitResolver, MemEcmpMember},
      TableWriteAddrWidth'(member_addr_s6)
  );
  assign next_hop_event_s8 = ecc_event_of(
      next_hop_corrected_s8,
      next_hop_uncorrectable_s8,
      EccSourceLookup,
      {UnitResolver, MemNextHop},
      TableWriteAddrWidth'(work_s8.next_hop_index)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecc_event <= '0;
    end else begin
      ecc_event <= ecc_event_merge(
          ecc_event_merge(group_event_s3, member_event_s6),
          next_hop_event_s8
      );
    end
  end

  assign scrub_event = ecc_event_merge(ecmp_scrub_event, next_hop_scrub_event);

endmodule
