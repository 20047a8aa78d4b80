// Scrub reads of the allocator and statistics RAMs
//
// These RAMs are off the lookup path, so a scrub slot naming one of them at the tap only queues
// its read, and the owning unit takes the oldest queued read when its RAM port is free. The
// scrubber names these words in walk order and keeps at most ScrubHeldReads of them outstanding,
// so the queue needs only a head target and a count, the word behind the head being always the
// next word of the walk. Each taken read goes back to the scrubber as a credit, and the read of
// the walk's last word completes the pass.
module arl_scrub_hold
  import arl_pkg::*;
(
    input  logic          clk,
    input  logic          rst_n,
    input  scrub_target_t tap_hold_target,
    input  logic          alloc_hold_taken,
    input  logic          stats_hold_taken,
    output access_slot_t  hold_unit_access,
    output logic          hold_scrubber_taken,
    output logic          hold_scrubber_pass
);

  localparam int unsigned CountWidth = $clog2(ScrubHeldReads + 1);
  localparam int unsigned AllocDepth = SpareNodes / SpareBlockNodes;
  localparam int unsigned StatsDepth = 1 << VrfWidth;
  localparam logic [7:0] AllocLast = {UnitAlloc, 4'(MemAllocFifoFirst + 4'(SpareLevels - 1))};
  localparam logic [7:0] StatsFirst = {UnitStats, MemStatsCopyFirst};
  localparam logic [7:0] StatsLast = {UnitStats, 4'(MemStatsCopyFirst + 4'd1)};

  // Decode of the tap slot
  logic tap_alloc;
  logic tap_stats;
  logic arrive;

  assign tap_alloc = tap_hold_target.table_id.unit == UnitAlloc
      && tap_hold_target.table_id.mem <= AllocLast[3:0];
  assign tap_stats = tap_hold_target.table_id.unit == UnitStats
      && tap_hold_target.table_id.mem <= StatsLast[3:0];
  assign arrive = tap_alloc || tap_stats;

  // Queue
  logic [CountWidth-1:0] count_q;
  scrub_target_t head_q;
  logic taken;
  logic head_last;
  logic head_pass;
  scrub_target_t head_next;

  assign taken = alloc_hold_taken || stats_hold_taken;
  assign head_last = head_q.addr == TableWriteAddrWidth'(
      (head_q.table_id.unit == UnitStats) ? StatsDepth - 1 : AllocDepth - 1);
  assign head_pass = head_last && (8'(head_q.table_id) == StatsLast);

  // Next word of the walk, across the held tables in order
  always_comb begin
    head_next = head_q;
    head_next.addr = head_q.addr + TableWriteAddrWidth'(1);
    if (head_last) begin
      head_next.addr = '0;
      if (8'(head_q.table_id) == AllocLast) begin
        head_next.table_id = table_id_t'(StatsFirst);
      end else if (8'(head_q.table_id) == StatsLast) begin
        head_next.table_id = table_id_t'({UnitAlloc, MemAllocState});
      end else begin
        head_next.table_id.mem = head_q.table_id.mem + 4'd1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      hold_scrubber_taken <= 1'b0;
      hold_scrubber_pass <= 1'b0;
    end else begin
      count_q <= count_q + CountWidth'(arrive) - CountWidth'(taken);
      hold_scrubber_taken <= taken;
      hold_scrubber_pass <= taken && head_pass;
    end
  end

  // An empty queue takes the arriving target, otherwise the head moves on when it is taken
  always_ff @(posedge clk) begin
    if (arrive && (count_q == CountWidth'(taken))) begin
      head_q <= tap_hold_target;
    end else if (taken) begin
      head_q <= head_next;
    end
  end

  // The units' RAMs have no fixed access point, so every cycle is free for a write-back
  always_comb begin
    hold_unit_access = '{free: 1'b1, update: 1'b0, target: head_q};
    if (count_q == '0) begin
      hold_unit_access.target = scrub_target_t'({ScrubTableNone, TableWriteAddrWidth'(0)});
    end
  end

endmodule
