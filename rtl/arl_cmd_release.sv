// Release list of a commit: the fetch window, the entry decode and check, and the releases in
// flight to the allocator. The executor reads the list once to check it and once to release it.

module arl_cmd_release
  import arl_pkg::*;
  import arl_walk_pkg::*;
  import arl_ctrl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Executor
    input  logic                     exec_release_start,
    input  logic                     exec_release_stop,
    input  logic                     exec_release_send,
    input  logic                     exec_release_fail,
    input  logic                     exec_idle,
    input  logic [             15:0] cmd_release_count,
    input  logic [HostAddrWidth-1:0] cmd_release_addr,
    input  logic                     release_entry_pop,
    input  logic [HostDataWidth-1:0] release_entry_data,
    output logic                     release_malformed,
    output logic                     release_last,
    output logic                     release_quiet,
    output logic                     release_failed,

    // Release list prefetch
    output logic                      release_restart,
    output logic [ HostAddrWidth-1:0] release_base,
    output logic [RingIndexWidth-1:0] release_limit,

    // Allocator
    output alloc_release_t        cp_alloc_release,
    input  alloc_release_result_t alloc_cp_release_result
);

  // Cycles after the last answer in which the allocator may still report a refusal
  localparam int unsigned ReportLag = 2;
  localparam int unsigned LagWidth = $clog2(ReportLag + 1);
  localparam int unsigned CountWidth = $clog2(MaxReleaseEntries + 1);
  localparam int unsigned SpareBlockCount = SpareNodes / SpareBlockNodes;

  // Entry decode and check
  logic           [12:0] entry_block;
  logic           [31:0] entry_seq;
  alloc_release_t        entry;

  assign entry_block = release_entry_data[12:0];
  assign entry_seq   = release_entry_data[95:64];

  always_comb begin
    entry.valid        = 1'b1;
    entry.block        = entry_block[SpareBlockWidth-1:0];
    entry.tag.level    = release_entry_data[17:16];
    entry.tag.parent   = release_entry_data[51:32];
    entry.tag.position = release_entry_data[57:56];
    entry.tag.seq      = entry_seq[CommandSeqWidth-1:0];
  end

  // A block number beyond the spare pages can only occur in a reduced build. We fail it as
  // malformed rather than drop its high bits, which would release another block.
  assign release_malformed = (entry.tag.level == '0)
      || (32'(entry_block) >= SpareBlockCount)
      || ((entry.tag.level == 2'd1) && (32'(entry.tag.parent) >= FixedNodeDepth[FixedLevels-1]))
      || ((entry.tag.level != 2'd1) && (32'(entry.tag.parent) >= SpareNodes));

  // Entries taken in this read of the list, answers still due, and the report lag
  logic           [    CountWidth-1:0] taken_q;
  logic           [    CountWidth-1:0] open_q;
  logic           [      LagWidth-1:0] lag_q;
  logic                                failed_q;
  logic           [RingIndexWidth-1:0] limit_q;
  alloc_release_t                      release_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q   <= '0;
      open_q    <= '0;
      lag_q     <= '0;
      failed_q  <= 1'b0;
      limit_q   <= '0;
      release_q <= '0;
    end else begin
      if (exec_release_start || exec_release_stop) begin
        taken_q <= '0;
      end else if (release_entry_pop) begin
        taken_q <= taken_q + 1'b1;
      end

      if (exec_release_send != alloc_cp_release_result.valid) begin
        open_q <= exec_release_send ? open_q + 1'b1 : open_q - 1'b1;
      end

      if (alloc_cp_release_result.valid) begin
        lag_q <= LagWidth'(ReportLag);
      end else if (lag_q != '0) begin
        lag_q <= lag_q - 1'b1;
      end

      if (exec_release_fail) begin
        failed_q <= 1'b1;
      end else if (exec_idle) begin
        failed_q <= 1'b0;
      end

      if (exec_release_start) begin
        limit_q <= RingIndexWidth'(cmd_release_count);
      end else if (exec_release_stop) begin
        limit_q <= '0;
      end

      release_q.valid <= exec_release_send;
      if (exec_release_send) begin
        release_q.block <= entry.block;
        release_q.tag   <= entry.tag;
      end
    end
  end

  assign release_last = (32'(taken_q) + 1 == 32'(cmd_release_count));
  assign release_quiet = (open_q == '0) && (lag_q == '0) && !alloc_cp_release_result.valid;
  assign release_failed = failed_q;

  assign cp_alloc_release = release_q;

  // Fetch window, restarted for each read of the list and closed when the command ends
  assign release_restart = exec_release_start || exec_release_stop;
  assign release_base = {cmd_release_addr[HostAddrWidth-1:HostBeatShift], {HostBeatShift{1'b0}}};
  assign release_limit = exec_release_start ? RingIndexWidth'(cmd_release_count)
      : (exec_release_stop ? '0 : limit_q);

  // Reserved entry bits, the address bits below the alignment that the command check covers, the
  // grant sequence bits above the formal build's tag, and the answer's outcome, which only the
  // report carries
  logic unused_ok;
  assign unused_ok = ^{
    cmd_release_addr[HostBeatShift-1:0],
    release_entry_data[HostDataWidth-1:96],
    release_entry_data[63:58],
    release_entry_data[55:52],
    release_entry_data[31:18],
    release_entry_data[15:13],
    entry_seq,
    entry.valid,
    alloc_cp_release_result.accepted
  };

endmodule
