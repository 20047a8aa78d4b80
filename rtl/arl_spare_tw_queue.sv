// Table-write buffer of one spare table, with a registered head
//
// Works like arl_tw_buffer, but the oldest write sits in a head register and the next head is
// shown a cycle ahead, so the spare memory can decode its page and look up its owner before the
// slot arrives. A write captured into an empty queue is at the head in the next cycle, as in
// arl_tw_buffer.
module arl_spare_tw_queue #(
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
    output logic                                                     next_valid,
    output logic                  [ arl_pkg::TableWriteSeqWidth-1:0] next_seq,
    output logic                  [arl_pkg::TableWriteAddrWidth-1:0] next_addr,
    output logic                  [                       Width-1:0] next_data,
    input  logic                                                     pop
);

  import arl_pkg::*;

  typedef struct packed {
    logic [TableWriteSeqWidth-1:0]  seq;
    logic [TableWriteAddrWidth-1:0] addr;
    logic [Width-1:0]               data;
  } queue_entry_t;

  localparam int unsigned EntryWidth = $bits(queue_entry_t);
  localparam int unsigned BehindDepth = Depth - 1;

  logic capture;
  queue_entry_t capture_entry;

  assign capture = cp_table_write.valid && (cp_table_write.table_id == TableId);
  assign capture_entry.seq = cp_table_write.seq;
  assign capture_entry.addr = cp_table_write.addr;
  assign capture_entry.data = cp_table_write.data[Width-1:0];

  // Entries behind the head
  logic head_leaving;
  logic head_from_fifo;
  logic head_from_capture;
  logic fifo_push;
  logic fifo_empty;
  queue_entry_t fifo_head;
  // The budget keeps the FIFO from filling, and its checker flags an overflow
  /* verilator lint_off UNUSEDSIGNAL */
  logic fifo_full;
  logic [$clog2(BehindDepth+1)-1:0] fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign head_leaving = !head_valid || pop;
  assign head_from_fifo = head_leaving && !fifo_empty;
  assign head_from_capture = head_leaving && fifo_empty && capture;
  assign fifo_push = capture && !head_from_capture;

  arl_fifo #(
      .Width(EntryWidth),
      .Depth(BehindDepth)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (fifo_push),
      .push_data(capture_entry),
      .full     (fifo_full),
      .pop      (head_from_fifo),
      .pop_data (fifo_head),
      .empty    (fifo_empty),
      .count    (fifo_count)
  );

  // Head register
  queue_entry_t head_q;
  queue_entry_t next_entry;

  always_comb begin
    next_entry = head_q;
    if (head_from_fifo) begin
      next_entry = fifo_head;
    end else if (head_from_capture) begin
      next_entry = capture_entry;
    end
  end

  assign next_valid = !head_leaving || head_from_fifo || head_from_capture;
  assign next_seq   = next_entry.seq;
  assign next_addr  = next_entry.addr;
  assign next_data  = next_entry.data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid <= 1'b0;
    end else begin
      head_valid <= next_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (head_from_fifo || head_from_capture) begin
      head_q <= next_entry;
    end
  end

  assign head_seq  = head_q.seq;
  assign head_addr = head_q.addr;
  assign head_data = head_q.data;

endmodule
