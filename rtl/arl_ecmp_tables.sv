// ECMP tables of the resolver
//
// Holds the group tables (member count, low and high thresholds) and the member table, each with
// its table-write buffer, SECDED and scrub port. The group tables are read or written two cycles
// after the final action merge and the member table at the member read stage, so a table-write
// slot applies each buffered word in the cycle a lookup in its place would read the table.
module arl_ecmp_tables
  import arl_pkg::*;
#(
    localparam int unsigned CountWidth         = EcmpMemberWidth + 1,
    localparam int unsigned ThresholdWordWidth = (EcmpMaxMembers / 2) * HashWidth,
    localparam int unsigned MemberAddrWidth    = EcmpGroupWidth + EcmpMemberWidth
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  table_write_t                          cp_table_write,
    input  logic                                  clear_start,
    output logic                                  clear_done,
    output ecc_event_t                            scrub_event,
    // Group read
    input  access_slot_t                          group_access_s2,
    input  logic                                  group_read_s2,
    input  logic         [    EcmpGroupWidth-1:0] group_s2,
    input  logic                                  group_write_slot_s2,
    input  logic         [TableWriteSeqWidth-1:0] group_write_seq_s2,
    output logic         [        CountWidth-1:0] count_s3,
    output logic         [ThresholdWordWidth-1:0] threshold_low_s3,
    output logic         [ThresholdWordWidth-1:0] threshold_high_s3,
    output logic         [                   2:0] group_corrected_s3,
    output logic         [                   2:0] group_uncorrectable_s3,
    // Member read
    input  access_slot_t                          member_access_s5,
    input  logic                                  member_read_s5,
    input  logic         [   MemberAddrWidth-1:0] member_addr_s5,
    input  logic                                  member_write_slot_s5,
    input  logic         [TableWriteSeqWidth-1:0] member_write_seq_s5,
    output logic         [ NextHopIndexWidth-1:0] member_index_s6,
    output logic                                  member_dec_corrected_s6,
    output logic                                  member_dec_uncorrectable_s6
);

  localparam int unsigned MemberEntries = EcmpGroups * EcmpMaxMembers;
  localparam int unsigned CountCodeWidth = ecc_code_width(CountWidth);
  localparam int unsigned ThresholdCodeWidth = ecc_code_width(ThresholdWordWidth);
  localparam int unsigned MemberCodeWidth = ecc_code_width(NextHopIndexWidth);
  localparam int unsigned TableCount = 4;

  typedef enum int unsigned {
    TableGroupCount = 0,
    TableThresholdLow = 1,
    TableThresholdHigh = 2,
    TableMember = 3
  } table_index_e;

  // Table-write buffers
  logic [TableCount-1:0] head_valid;
  logic [TableCount-1:0][TableWriteSeqWidth-1:0] head_seq;
  // Addresses beyond a table's depth never reach a buffer, so the upper bits go unused
  /* verilator lint_off UNUSEDSIGNAL */
  logic [TableCount-1:0][TableWriteAddrWidth-1:0] head_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [TableCount-1:0] head_apply;
  logic [CountWidth-1:0] count_head_data;
  logic [ThresholdWordWidth-1:0] threshold_low_head_data;
  logic [ThresholdWordWidth-1:0] threshold_high_head_data;
  logic [NextHopIndexWidth-1:0] member_head_data;

  arl_tw_buffer #(
      .Width  (CountWidth),
      .TableId({UnitResolver, MemEcmpGroup})
  ) u_count_buffer (
      .clk           (clk),
      .rst_n         (rst_n),
      .cp_table_write(cp_table_write),
      .head_valid    (head_valid[TableGroupCount]),
      .head_seq      (head_seq[TableGroupCount]),
      .head_addr     (head_addr[TableGroupCount]),
      .head_data     (count_head_data),
      .pop           (head_apply[TableGroupCount])
  );

  arl_tw_buffer #(
      .Width  (ThresholdWordWidth),
      .TableId({UnitResolver, MemEcmpThresholdLow})
  ) u_threshold_low_buffer (
      .clk           (clk),
      .rst_n         (rst_n),
      .cp_table_write(cp_table_write),
      .head_valid    (head_valid[TableThresholdLow]),
      .head_seq      (head_seq[TableThresholdLow]),
      .head_addr     (head_addr[TableThresholdLow]),
      .head_data     (threshold_low_head_data),
      .pop           (head_apply[TableThresholdLow])
  );

  arl_tw_buffer #(
      .Width  (ThresholdWordWidth),
      .TableId({UnitResolver, MemEcmpThresholdHigh})
  ) u_threshold_high_buffer (
      .clk           (clk),
      .rst_n         (rst_n),
      .cp_table_write(cp_table_write),
      .head_valid    (head_valid[TableThresholdHigh]),
      .head_seq      (head_seq[TableThresholdHigh]),
      .head_addr     (head_addr[TableThresholdHigh]),
      .head_data     (threshold_high_head_data),
      .pop           (head_apply[TableThresholdHigh])
  );

  arl_tw_buffer #(
      .Width  (NextHopIndexWidth),
      .TableId({UnitResolver, MemEcmpMember})
  ) u_member_buffer (
      .clk           (clk),
      .rst_n         (rst_n),
      .cp_table_write(cp_table_write),
      .head_valid    (head_valid[TableMember]),
      .head_seq      (head_seq[TableMember]),
      .head_addr     (head_addr[TableMember]),
      .head_data     (member_head_data),
      .pop           (head_apply[TableMember])
  );

  // Scrub ports, at the access point of each table
  logic [TableCount-1:0] scrub_read;
  logic [TableCount-1:0] scrub_write;
  logic [TableCount-1:0] scrub_access;
  ecc_event_t [TableCount-1:0] table_scrub_event;
  logic [EcmpGroupWidth-1:0] count_scrub_addr;
  logic [EcmpGroupWidth-1:0] threshold_low_scrub_addr;
  logic [EcmpGroupWidth-1:0] threshold_high_scrub_addr;
  logic [MemberAddrWidth-1:0] member_scrub_addr;
  logic [CountCodeWidth-1:0] count_scrub_wdata;
  logic [ThresholdCodeWidth-1:0] threshold_low_scrub_wdata;
  logic [ThresholdCodeWidth-1:0] threshold_high_scrub_wdata;
  logic [MemberCodeWidth-1:0] member_scrub_wdata;
  logic [TableCount-1:0] table_clear_done;

  assign scrub_access = scrub_read | scrub_write;
  assign clear_done   = &table_clear_done;

  // Group tables
  logic [CountCodeWidth-1:0] count_wcode;
  logic [ThresholdCodeWidth-1:0] threshold_low_wcode;
  logic [ThresholdCodeWidth-1:0] threshold_high_wcode;
  logic [CountCodeWidth-1:0] count_rcode_s3;
  logic [ThresholdCodeWidth-1:0] threshold_low_rcode_s3;
  logic [ThresholdCodeWidth-1:0] threshold_high_rcode_s3;

  assign head_apply[TableGroupCount] = group_write_slot_s2 && head_valid[TableGroupCount]
      && (head_seq[TableGroupCount] == group_write_seq_s2);
  assign head_apply[TableThresholdLow] = group_write_slot_s2 && head_valid[TableThresholdLow]
      && (head_seq[TableThresholdLow] == group_write_seq_s2);
  assign head_apply[TableThresholdHigh] = group_write_slot_s2 && head_valid[TableThresholdHigh]
      && (head_seq[TableThresholdHigh] == group_write_seq_s2);

  arl_secded_enc #(
      .DataWidth(CountWidth)
  ) u_count_enc (
      .data(count_head_data),
      .code(count_wcode)
  );

  arl_secded_enc #(
      .DataWidth(ThresholdWordWidth)
  ) u_threshold_low_enc (
      .data(threshold_low_head_data),
      .code(threshold_low_wcode)
  );

  arl_secded_enc #(
      .DataWidth(ThresholdWordWidth)
  ) u_threshold_high_enc (
      .data(threshold_high_head_data),
      .code(threshold_high_wcode)
  );

  // The held words need no owner check here, so their outputs stay open
  /* verilator lint_off PINCONNECTEMPTY */
  arl_scrub_port #(
      .Width  (CountWidth),
      .Depth  (EcmpGroups),
      .TableId({UnitResolver, MemEcmpGroup})
  ) u_count_scrub (
      .clk           (clk),
      .rst_n         (rst_n),
      .access        (group_access_s2),
      .read_allowed  (1'b1),
      .write_allowed (1'b1),
      .touch_valid   (head_apply[TableGroupCount]),
      .touch_addr    (head_addr[TableGroupCount][EcmpGroupWidth-1:0]),
      .port_mem_read (scrub_read[TableGroupCount]),
      .port_mem_write(scrub_write[TableGroupCount]),
      .port_mem_addr (count_scrub_addr),
      .port_mem_wdata(count_scrub_wdata),
      .mem_port_rdata(count_rcode_s3),
      .held_valid    (),
      .held_addr     (),
      .scrub_event   (table_scrub_event[TableGroupCount])
  );
  /* verilator lint_on PINCONNECTEMPTY */

  arl_sram_sp #(
      .Width(CountCodeWidth),
      .Depth(EcmpGroups)
  ) u_count_ram (
      .clk(clk),
      .rst_n(rst_n),
      .req(group_read_s2 || head_apply[TableGroupCount] || scrub_access[TableGroupCount]),
      .write(head_apply[TableGroupCount] || scrub_write[TableGroupCount]),
      .addr       (head_apply[TableGroupCount]
          ? head_addr[TableGroupCount][EcmpGroupWidth-1:0]
          : scrub_access[TableGroupCount] ? count_scrub_addr : group_s2),
      .wdata(scrub_write[TableGroupCount] ? count_scrub_wdata : count_wcode),
      .rdata(count_rcode_s3),
      .clear_start(clear_start),
      .clear_done(table_clear_done[TableGroupCount])
  );

  /* verilator lint_off PINCONNECTEMPTY */
  arl_scrub_port #(
      .Width  (ThresholdWordWidth),
      .Depth  (EcmpGroups),
      .TableId({UnitResolver, MemEcmpThresholdLow})
  ) u_threshold_low_scrub (
      .clk           (clk),
      .rst_n         (rst_n),
      .access        (group_access_s2),
      .read_allowed  (1'b1),
      .write_allowed (1'b1),
      .touch_valid   (head_apply[TableThresholdLow]),
      .touch_addr    (head_addr[TableThresholdLow][EcmpGroupWidth-1:0]),
      .port_mem_read (scrub_read[TableThresholdLow]),
      .port_mem_write(scrub_write[TableThresholdLow]),
      .port_mem_addr (threshold_low_scrub_addr),
      .port_mem_wdata(threshold_low_scrub_wdata),
      .mem_port_rdata(threshold_low_rcode_s3),
      .held_valid    (),
      .held_addr     (),
      .scrub_event   (table_scrub_event[TableThresholdLow])
  );
  /* verilator lint_on PINCONNECTEMPTY */

  arl_sram_sp #(
      .Width(ThresholdCodeWidth),
      .Depth(EcmpGroups)
  ) u_threshold_low_ram (
      .clk(clk),
      .rst_n(rst_n),
      .req(group_read_s2 || head_apply[TableThresholdLow] || scrub_access[TableThresholdLow]),
      .write(head_apply[TableThresholdLow] || scrub_write[TableThresholdLow]),
      .addr       (head_apply[TableThresholdLow]
          ? head_addr[TableThresholdLow][EcmpGroupWidth-1:0]
          : scrub_access[TableThresholdLow] ? threshold_low_scrub_addr : group_s2),
      .wdata(scrub_write[TableThresholdLow] ? threshold_low_scrub_wdata : threshold_low_wcode),
      .rdata(threshold_low_rcode_s3),
      .clear_start(clear_start),
      .clear_done(table_clear_done[TableThresholdLow])
  );

  /* verilator lint_off PINCONNECTEMPTY */
  arl_scrub_port #(
      .Width  (ThresholdWordWidth),
      .Depth  (EcmpGroups),
      .TableId({UnitResolver, MemEcmpThresholdHigh})
  ) u_threshold_high_scrub (
      .clk           (clk),
      .rst_n         (rst_n),
      .access        (group_access_s2),
      .read_allowed  (1'b1),
      .write_allowed (1'b1),
      .touch_valid   (head_apply[TableThresholdHigh]),
      .touch_addr    (head_addr[TableThresholdHigh][EcmpGroupWidth-1:0]),
      .port_mem_read (scrub_read[TableThresholdHigh]),
      .port_mem_write(scrub_write[TableThresholdHigh]),
      .port_mem_addr (threshold_high_scrub_addr),
      .port_mem_wdata(threshold_high_scrub_wdata),
      .mem_port_rdata(threshold_high_rcode_s3),
      .held_valid    (),
      .held_addr     (),
      .scrub_event   (table_scrub_event[TableThresholdHigh])
  );
  /* verilator lint_on PINCONNECTEMPTY */

  arl_sram_sp #(
      .Width(ThresholdCodeWidth),
      .Depth(EcmpGroups)
  ) u_threshold_high_ram (
      .clk(clk),
      .rst_n(rst_n),
      .req(group_read_s2 || head_apply[TableThresholdHigh] || scrub_access[TableThresholdHigh]),
      .write(head_apply[TableThresholdHigh] || scrub_write[TableThresholdHigh]),
      .addr       (head_apply[TableThresholdHigh]
          ? head_addr[TableThresholdHigh][EcmpGroupWidth-1:0]
          : scrub_access[TableThresholdHigh] ? threshold_high_scrub_addr : group_s2),
      .wdata(scrub_write[TableThresholdHigh] ? threshold_high_scrub_wdata : threshold_high_wcode),
      .rdata(threshold_high_rcode_s3),
      .clear_start(clear_start),
      .clear_done(table_clear_done[TableThresholdHigh])
  );

  arl_secded_dec #(
      .DataWidth(CountWidth)
  ) u_count_dec (
      .code         (count_rcode_s3),
      .data         (count_s3),
      .corrected    (group_corrected_s3[0]),
      .uncorrectable(group_uncorrectable_s3[0])
  );

  arl_secded_dec #(
      .DataWidth(ThresholdWordWidth)
  ) u_threshold_low_dec (
      .code         (threshold_low_rcode_s3),
      .data         (threshold_low_s3),
      .corrected    (group_corrected_s3[1]),
      .uncorrectable(group_uncorrectable_s3[1])
  );

  arl_secded_dec #(
      .DataWidth(ThresholdWordWidth)
  ) u_threshold_high_dec (
      .code         (threshold_high_rcode_s3),
      .data         (threshold_high_s3),
      .corrected    (group_corrected_s3[2]),
      .uncorrectable(group_uncorrectable_s3[2])
  );

  // Member table
  logic [MemberCodeWidth-1:0] member_wcode;
  logic [MemberCodeWidth-1:0] member_rcode_s6;

  assign head_apply[TableMember] = member_write_slot_s5 && head_valid[TableMember]
      && (head_seq[TableMember] == member_write_seq_s5);

  arl_secded_enc #(
      .DataWidth(NextHopIndexWidth)
  ) u_member_enc (
      .data(member_head_data),
      .code(member_wcode)
  );

  /* verilator lint_off PINCONNECTEMPTY */
  arl_scrub_port #(
      .Width  (NextHopIndexWidth),
      .Depth  (MemberEntries),
      .TableId({UnitResolver, MemEcmpMember})
  ) u_member_scrub (
      .clk           (clk),
      .rst_n         (rst_n),
      .access        (member_access_s5),
      .read_allowed  (1'b1),
      .write_allowed (1'b1),
      .touch_valid   (head_apply[TableMember]),
      .touch_addr    (head_addr[TableMember][MemberAddrWidth-1:0]),
      .port_mem_read (scrub_read[TableMember]),
      .port_mem_write(scrub_write[TableMember]),
      .port_mem_addr (member_scrub_addr),
      .port_mem_wdata(member_scrub_wdata),
      .mem_port_rdata(member_rcode_s6),
      .held_valid    (),
      .held_addr     (),
      .scrub_event   (table_scrub_event[TableMember])
  );
  /* verilator lint_on PINCONNECTEMPTY */

  arl_sram_sp #(
      .Width(MemberCodeWidth),
      .Depth(MemberEntries)
  ) u_member_ram (
      .clk(clk),
      .rst_n(rst_n),
      .req(member_read_s5 || head_apply[TableMember] || scrub_access[TableMember]),
      .write(head_apply[TableMember] || scrub_write[TableMember]),
      .addr(head_apply[TableMember] ? head_addr[TableMember][MemberAddrWidth-1:0]
          : scrub_access[TableMember] ? member_scrub_addr : member_addr_s5),
      .wdata(scrub_write[TableMember] ? member_scrub_wdata : member_wcode),
      .rdata(member_rcode_s6),
      .clear_start(clear_start),
      .clear_done(table_clear_done[TableMember])
  );

  arl_secded_dec #(
      .DataWidth(NextHopIndexWidth)
  ) u_member_dec (
      .code         (member_rcode_s6),
      .data         (member_index_s6),
      .corrected    (member_dec_corrected_s6),
      .uncorrectable(member_dec_uncorrectable_s6)
  );

  assign scrub_event = ecc_event_merge(
      ecc_event_merge(
          table_scrub_event[TableGroupCount], table_scrub_event[TableThresholdLow]
      ),
      ecc_event_merge(
          table_scrub_event[TableThresholdHigh], table_scrub_event[TableMember])
  );

endmodule
