// Table-write buffer of one memory
//
// Captures every broadcast table write addressed to TableId and offers the oldest one at the head
// until the owner pops it at its access point. The command processor's budget keeps the buffer
// from overflowing, so a capture while full is only flagged by the checker and dropped.
module arl_tw_buffer #(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = arl_pkg::TableWriteBufferDepth,
    parameter logic [7:0] TableId = 8'h00
) (
    input  logic                                                     clk,
    input  logic                                                     rst_n,
    input  arl_pkg::table_write_t                                    cp_table_write,
    output logic                                                     head_valid,
    output logic                  [ arl_pkg::TableWriteSeqWidth-1:0] head_seq,
    output logic                  [arl_pkg::TableWriteAddrWidth-1:0] head_addr,
    output logic                  [                       Width-1:0] head_data,
    input  logic                                                     pop
);

  import arl_pkg::*;

  typedef struct packed {
    logic [TableWriteSeqWidth-1:0]  seq;
    logic [TableWriteAddrWidth-1:0] addr;
    logic [Width-1:0]               data;
  } buffer_entry_t;

  localparam int unsigned EntryWidth = $bits(buffer_entry_t);
  localparam int unsigned CountWidth = $clog2(Depth + 1);

  logic capture;
  buffer_entry_t capture_entry;
  buffer_entry_t head_entry;
  // Full and count are read by the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic buffer_full;
  logic buffer_empty;
  logic [CountWidth-1:0] buffer_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign capture = cp_table_write.valid && (cp_table_write.table_id == TableId);
  assign capture_entry.seq = cp_table_write.seq;
  assign capture_entry.addr = cp_table_write.addr;
  assign capture_entry.data = cp_table_write.data[Width-1:0];

  arl_fifo #(
      .Width(EntryWidth),
      .Depth(Depth)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (capture),
      .push_data(capture_entry),
      .full     (buffer_full),
      .pop      (pop),
      .pop_data (head_entry),
      .empty    (buffer_empty),
      .count    (buffer_count)
  );

  assign head_valid = !buffer_empty;
  assign head_seq   = head_entry.seq;
  assign head_addr  = head_entry.addr;
  assign head_data  = head_entry.data;

endmodule
