// Completion queue and completion ring writer.
// The queue holds ring entries: each command's completion followed by its block reports. Reports
// of the running command are stored behind a place kept for its completion, which is filled in
// when the command finishes. A completion becomes ready once the table-write slots it waits for
// are done, and its reports follow it. We write every ready entry that fits the ring in one burst
// and advance CPL_PROD only after the write response. A failed write keeps the entries for a
// retry after resume.

module arl_cmd_complete
  import arl_ctrl_pkg::*;
  import arl_walk_pkg::*;
#(
    parameter int unsigned Depth      = 32,
    parameter int unsigned MaxBatch   = 8,
    parameter int unsigned ReportRoom = 16
) (
    input logic clk,
    input logic rst_n,

    input ctrl_config_t regs_cp_config,
    input logic         regs_cp_resume,

    // Queue input
    input  logic                             exec_complete_push,
    input  completion_t                      exec_complete_entry,
    input  logic        [SlotCountWidth-1:0] exec_complete_target,
    output logic                             complete_exec_space,
    input  logic        [SlotCountWidth-1:0] exec_complete_done_count,
    output logic                             complete_exec_failed,

    // Block reports of the running command
    input alloc_report_t alloc_cp_report,

    // AXI manager write client
    output logic                                 complete_axi_wr_req_valid,
    input  logic                                 axi_complete_wr_req_ready,
    output host_request_t                        complete_axi_wr_req,
    output logic                                 complete_axi_wr_data_valid,
    input  logic                                 axi_complete_wr_data_ready,
    output logic             [HostDataWidth-1:0] complete_axi_wr_data,
    input  logic                                 axi_complete_wr_done_valid,
    input  host_write_done_t                     axi_complete_wr_done,

    // Status
    output logic        [RingIndexWidth-1:0] complete_cpl_prod,
    output logic                             complete_written,
    output logic                             complete_idle,
    output ctrl_error_t                      complete_error
);

  localparam int unsigned PtrWidth = $clog2(Depth);
  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam logic [CountWidth-1:0] DepthCount = CountWidth'(Depth);
  localparam logic [CountWidth-1:0] BatchLimit = CountWidth'(MaxBatch);

  typedef enum logic [1:0] {
    WriterIdle,
    WriterData,
    WriterResponse,
    WriterFailed
  } writer_e;

  // Queue storage, one ring entry per element
  logic          [ HostDataWidth-1:0] entry_q       [Depth];
  logic          [SlotCountWidth-1:0] target_q      [Depth];
  logic          [         Depth-1:0] report_q;
  logic          [      PtrWidth-1:0] write_ptr_q;
  logic          [    CountWidth-1:0] open_q;
  logic                               lost_q;
  logic          [      PtrWidth-1:0] ready_ptr_q;
  logic          [      PtrWidth-1:0] read_ptr_q;
  logic          [    CountWidth-1:0] count_q;
  logic          [    CountWidth-1:0] ready_count_q;

  // Writer
  writer_e                            writer_q;
  logic          [    CountWidth-1:0] batch_q;
  logic          [    CountWidth-1:0] beat_q;
  logic                               req_valid_q;
  host_request_t                      req_q;
  logic          [RingIndexWidth-1:0] prod_q;
  logic                               written_q;
  ctrl_error_t                        error_q;

  // Entry at the ready pointer is done once its target slot count is reached
  logic                               pending;
  logic          [SlotCountWidth-1:0] done_margin;
  logic                               make_ready;

  assign pending = (count_q != ready_count_q);
  assign done_margin = exec_complete_done_count - target_q[ready_ptr_q];
  assign make_ready = pending && (report_q[ready_ptr_q] || !done_margin[SlotCountWidth-1]);

  // Batch size: ready entries that fit the ring before the full mark and the wrap
  logic [RingIndexWidth-1:0] ring_mask;
  logic [RingIndexWidth-1:0] ring_free;
  logic [RingIndexWidth-1:0] ring_to_wrap;
  logic [    CountWidth-1:0] batch;
  logic                      batch_start;
  logic                      batch_done;
  logic                      batch_ok;
  logic                      data_beat;

  assign ring_mask = regs_cp_config.cpl_size - 1'b1;
  assign ring_free = regs_cp_config.cpl_size - (prod_q - regs_cp_config.cpl_cons);
  assign ring_to_wrap = regs_cp_config.cpl_size - (prod_q & ring_mask);

  always_comb begin
    batch = ready_count_q;
    if (batch > BatchLimit) batch = BatchLimit;
    if (ring_free < RingIndexWidth'(batch)) batch = CountWidth'(ring_free);
    if (ring_to_wrap < RingIndexWidth'(batch)) batch = CountWidth'(ring_to_wrap);
  end

  // Completions wait while CPL_SIZE is unsupported, because its mask could reach past the ring
  assign batch_start = (writer_q == WriterIdle) && (batch != '0) && regs_cp_config.cpl_size_ok;
  assign data_beat = complete_axi_wr_data_valid && axi_complete_wr_data_ready;
  assign batch_done = (writer_q == WriterResponse) && axi_complete_wr_done_valid;
  assign batch_ok = batch_done && !axi_complete_wr_done.error;

  function automatic logic [PtrWidth-1:0] advance(input logic [PtrWidth-1:0] ptr,
                                                  input logic [CountWidth-1:0] step);
    logic [PtrWidth:0] sum;
    sum = {1'b0, ptr} + (PtrWidth + 1)'(step);
    if (sum >= (PtrWidth + 1)'(Depth)) sum = sum - (PtrWidth + 1)'(Depth);
    return sum[PtrWidth-1:0];
  endfunction

  // A report is kept while the group still leaves room for its completion. Updates cannot lose one,
  // because a command starts only with ReportRoom entries free, so only refusals can be lost.
  logic                     report_take;
  logic                     report_lost;
  logic [   CountWidth-1:0] group_reports;
  logic [   CountWidth-1:0] group_size;
  logic [     PtrWidth-1:0] report_ptr;
  logic [HostDataWidth-1:0] completion_entry;
  logic [HostDataWidth-1:0] report_entry;

  assign report_take = alloc_cp_report.valid
      && ((CountWidth + 1)'(count_q) + (CountWidth + 1)'(open_q) + 2 <= (CountWidth + 1)'(Depth));
  assign report_lost = alloc_cp_report.valid && !report_take;
  assign group_reports = open_q + (report_take ? CountWidth'(1) : '0);
  assign group_size = group_reports + CountWidth'(1);
  assign report_ptr = advance(write_ptr_q, open_q + CountWidth'(1));

  always_comb begin
    completion_entry = '0;
    completion_entry[31:0] = exec_complete_entry.seq;
    completion_entry[39:32] = exec_complete_entry.status;
    completion_entry[47:40] = exec_complete_entry.opcode;
    completion_entry[63:48] = 16'(group_reports);
    completion_entry[64] = lost_q || report_lost;
  end

  always_comb begin
    report_entry = '0;
    report_entry[12:0] = 13'(alloc_cp_report.block);
    report_entry[17:16] = alloc_cp_report.tag.level;
    report_entry[51:32] = alloc_cp_report.tag.parent;
    report_entry[57:56] = alloc_cp_report.tag.position;
    report_entry[95:64] = 32'(alloc_cp_report.tag.seq);
    report_entry[103:96] = 8'(alloc_cp_report.kind);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q   <= '0;
      open_q        <= '0;
      lost_q        <= 1'b0;
      ready_ptr_q   <= '0;
      read_ptr_q    <= '0;
      count_q       <= '0;
      ready_count_q <= '0;
      writer_q      <= WriterIdle;
      batch_q       <= '0;
      beat_q        <= '0;
      req_valid_q   <= 1'b0;
      req_q         <= '0;
      prod_q        <= '0;
      written_q     <= 1'b0;
      error_q       <= '0;
    end else begin
      if (exec_complete_push) write_ptr_q <= advance(write_ptr_q, group_size);
      if (make_ready) ready_ptr_q <= advance(ready_ptr_q, CountWidth'(1));
      if (batch_ok) read_ptr_q <= advance(read_ptr_q, batch_q);
      count_q <= count_q + (exec_complete_push ? group_size : '0) - (batch_ok ? batch_q : '0);
      if (exec_complete_push) begin
        open_q <= '0;
        lost_q <= 1'b0;
      end else begin
        open_q <= group_reports;
        lost_q <= lost_q || report_lost;
      end
      ready_count_q <= ready_count_q + (make_ready ? CountWidth'(1) : '0)
          - (batch_ok ? batch_q : '0);

      written_q <= batch_ok;
      error_q <= '0;

      case (writer_q)
        WriterIdle: begin
          if (batch_start) begin
            writer_q <= WriterData;
            batch_q <= batch;
            beat_q <= '0;
            req_valid_q <= 1'b1;
            req_q.addr  <= {regs_cp_config.cpl_base[HostAddrWidth-1:HostBeatShift],
                            {HostBeatShift{1'b0}}}
                + HostAddrWidth'({(prod_q & ring_mask), {HostBeatShift{1'b0}}});
            req_q.beats <= RequestBeatsWidth'(batch);
          end
        end
        WriterData: begin
          if (axi_complete_wr_req_ready) req_valid_q <= 1'b0;
          if (data_beat) begin
            beat_q <= beat_q + 1'b1;
            if (beat_q == batch_q - 1'b1) writer_q <= WriterResponse;
          end
        end
        WriterResponse: begin
          if (axi_complete_wr_req_ready) req_valid_q <= 1'b0;
          if (batch_done) begin
            if (axi_complete_wr_done.error) begin
              writer_q <= WriterFailed;
              error_q <= '{
                  valid: 1'b1,
                  source: ErrSources'(1 << ErrCompletionWrite),
                  resp: axi_complete_wr_done.resp,
                  addr: axi_complete_wr_done.addr
              };
            end else begin
              writer_q <= WriterIdle;
              prod_q   <= prod_q + RingIndexWidth'(batch_q);
            end
          end
        end
        WriterFailed: begin
          if (regs_cp_resume) writer_q <= WriterIdle;
        end
        default: writer_q <= WriterIdle;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (exec_complete_push) begin
      entry_q[write_ptr_q]  <= completion_entry;
      target_q[write_ptr_q] <= exec_complete_target;
    end
    if (report_take) begin
      entry_q[report_ptr]  <= report_entry;
      target_q[report_ptr] <= '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_q <= '0;
    end else begin
      if (exec_complete_push) report_q[write_ptr_q] <= 1'b0;
      if (report_take) report_q[report_ptr] <= 1'b1;
    end
  end

  assign complete_axi_wr_req_valid = req_valid_q;
  assign complete_axi_wr_req = req_q;
  assign complete_axi_wr_data_valid = (writer_q == WriterData);
  assign complete_axi_wr_data = entry_q[advance(read_ptr_q, beat_q)];

  // Room for the next command's completion and its reports
  assign complete_exec_space = (DepthCount - count_q - open_q) >= CountWidth'(ReportRoom);
  assign complete_exec_failed = error_q.valid;
  assign complete_cpl_prod = prod_q;
  assign complete_written = written_q;
  assign complete_idle = (count_q == '0) && (writer_q == WriterIdle);
  assign complete_error = error_q;

  logic unused_ok;
  assign unused_ok = ^{regs_cp_config.enable, regs_cp_config.cmd_size_ok, regs_cp_config.tw_budget,
                       regs_cp_config.cmd_base, regs_cp_config.cmd_size, regs_cp_config.cmd_prod};

endmodule
