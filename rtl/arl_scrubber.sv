// Scrub sequencer
//
// Names the target of every scrub slot that the front end launches. The walk reads every word of
// every SECDED table, table by table and address by address. Every read slot is followed by a
// slot that names no table, which leaves each memory free for the write-back of a word that its
// port corrected. Reads of the allocator and statistics tables wait at the tap until their unit
// takes them, so we keep at most ScrubHeldReads of them outstanding and count a pass when the
// read of the walk's last word, which is one of them, has been taken.
module arl_scrubber
  import arl_pkg::*;
(
    input  logic          clk,
    input  logic          rst_n,
    input  logic          fe_scrubber_take,
    input  logic          hold_scrubber_taken,
    input  logic          hold_scrubber_pass,
    input  logic          regs_scrubber_seek,
    input  scrub_target_t regs_scrubber_seek_target,
    output scrub_target_t scrubber_fe_target,
    output scrub_status_t scrubber_regs_status
);

  localparam int unsigned AllocTables = 1 + SpareLevels;
  localparam int unsigned StatsCopies = 2;
  localparam int unsigned Tables = 1 + 4 * FixedLevels + 2 + 5 + AllocTables + StatsCopies;
  localparam int unsigned TableIndexWidth = $clog2(Tables);
  localparam int unsigned AddrWidth = TableWriteAddrWidth;
  localparam int unsigned HeldFirst = 4 * FixedLevels + 8;
  localparam int unsigned HeldWidth = $clog2(ScrubHeldReads + 1);

  typedef struct packed {
    logic [7:0] table_id;
    logic [AddrWidth-1:0] last_addr;
  } walk_entry_t;

  // Walk order: root, fixed levels top down, spare pool, resolver, allocator, statistics
  function automatic walk_entry_t walk_entry(int unsigned index);
    walk_entry_t entry;
    int unsigned level;
    int unsigned depth;
    level = (index - 1) / 4;
    if (index == 0) begin
      entry.table_id = {UnitFrontEnd, MemRoot};
      depth = RootEntries;
    end else if (index <= 4 * FixedLevels) begin
      entry.table_id = {4'(UnitFixedFirst + level), 4'((index - 1) % 4)};
      depth = (((index - 1) % 4) == 3) ? FixedActionDepth[level] : FixedNodeDepth[level];
    end else begin
      unique case (index - 4 * FixedLevels - 1)
        0: begin
          entry.table_id = {UnitSpare, MemSpareNode};
          depth = SpareNodes;
        end
        1: begin
          entry.table_id = {UnitSpare, MemSpareAction};
          depth = SpareNodes * SpareBlockNodes;
        end
        2: begin
          entry.table_id = {UnitResolver, MemEcmpGroup};
          depth = EcmpGroups;
        end
        3: begin
          entry.table_id = {UnitResolver, MemEcmpThresholdLow};
          depth = EcmpGroups;
        end
        4: begin
          entry.table_id = {UnitResolver, MemEcmpThresholdHigh};
          depth = EcmpGroups;
        end
        5: begin
          entry.table_id = {UnitResolver, MemEcmpMember};
          depth = EcmpGroups * EcmpMaxMembers;
        end
        6: begin
          entry.table_id = {UnitResolver, MemNextHop};
          depth = NextHops;
        end
        7: begin
          entry.table_id = {UnitAlloc, MemAllocState};
          depth = SpareNodes / SpareBlockNodes;
        end
        8, 9, 10: begin
          entry.table_id = {UnitAlloc, 4'(MemAllocFifoFirst + 4'(index - 4 * FixedLevels - 9))};
          depth = SpareNodes / SpareBlockNodes;
        end
        default: begin
          entry.table_id = {UnitStats, 4'(MemStatsCopyFirst + 4'(index - 4 * FixedLevels - 12))};
          depth = 1 << VrfWidth;
        end
      endcase
    end
    entry.last_addr = AddrWidth'(depth - 1);
    return entry;
  endfunction

  function automatic walk_entry_t [Tables-1:0] walk_table();
    walk_entry_t [Tables-1:0] entries;
    for (int unsigned index = 0; index < Tables; index++) begin
      entries[index] = walk_entry(index);
    end
    return entries;
  endfunction

  localparam walk_entry_t [Tables-1:0] Walk = walk_table();

  // Position and pass count
  logic                              gap_q;
  logic        [TableIndexWidth-1:0] table_q;
  logic        [      AddrWidth-1:0] addr_q;
  logic        [               31:0] passes_q;
  walk_entry_t                       entry;
  logic                              table_last;
  logic                              walk_last;
  logic                              step;

  // Outstanding reads of the held tables. After a seek the next held read waits until none is
  // outstanding, because the tap expects the held reads in walk order.
  logic        [      HeldWidth-1:0] held_q;
  logic                              restart_q;
  logic                              entry_held;
  logic                              blocked;
  logic                              issue_held;

  assign entry = Walk[table_q];
  assign table_last = addr_q == entry.last_addr;
  assign walk_last = table_last && (table_q == TableIndexWidth'(Tables - 1));
  assign entry_held = table_q >= TableIndexWidth'(HeldFirst);
  assign blocked = !gap_q && entry_held && ((held_q == HeldWidth'(ScrubHeldReads))
      || (restart_q && held_q != '0));
  assign step = fe_scrubber_take && !gap_q && !blocked;
  assign issue_held = step && entry_held;

  // Seek to a written position. An unknown table id is ignored, and an address beyond the table
  // starts the table from its first word.
  logic                       seek_found;
  logic [TableIndexWidth-1:0] seek_table;
  logic [      AddrWidth-1:0] seek_addr;

  always_comb begin
    seek_found = 1'b0;
    seek_table = '0;
    seek_addr  = '0;
    for (int unsigned index = 0; index < Tables; index++) begin
      if (Walk[index].table_id == 8'(regs_scrubber_seek_target.table_id)) begin
        seek_found = 1'b1;
        seek_table = TableIndexWidth'(index);
        seek_addr  = (regs_scrubber_seek_target.addr > Walk[index].last_addr) ? '0
            : regs_scrubber_seek_target.addr;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_q   <= 1'b0;
      table_q <= '0;
      addr_q  <= '0;
    end else if (regs_scrubber_seek && seek_found) begin
      gap_q   <= 1'b0;
      table_q <= seek_table;
      addr_q  <= seek_addr;
    end else begin
      if (fe_scrubber_take && !blocked) begin
        gap_q <= !gap_q;
      end
      if (step) begin
        addr_q <= table_last ? '0 : addr_q + AddrWidth'(1);
      end
      if (step && table_last) begin
        table_q <= walk_last ? '0 : table_q + TableIndexWidth'(1);
      end
    end
  end

  // A slot launched in the cycle of a seek still carries the old target, so it counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q    <= '0;
      restart_q <= 1'b0;
      passes_q  <= '0;
    end else begin
      held_q <= held_q + HeldWidth'(issue_held) - HeldWidth'(hold_scrubber_taken);
      if (regs_scrubber_seek && seek_found) begin
        restart_q <= 1'b1;
      end else if (held_q == '0) begin
        restart_q <= 1'b0;
      end
      if (hold_scrubber_pass) begin
        passes_q <= passes_q + 32'd1;
      end
    end
  end

  // Target of the next scrub slot
  logic silent;

  assign silent = gap_q || blocked;

  always_comb begin
    scrubber_fe_target.table_id = table_id_t'(silent ? ScrubTableNone : entry.table_id);
    scrubber_fe_target.addr = silent ? '0 : addr_q;
  end

  assign scrubber_regs_status.passes   = passes_q;
  assign scrubber_regs_status.position = '{table_id: table_id_t'(entry.table_id), addr: addr_q};

endmodule
