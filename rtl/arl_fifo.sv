// Flop FIFO with show-ahead output
//
// pop_data shows the head entry whenever empty is low. A push while full is accepted only
// together with a pop. Any other push while full, and a pop while empty, is a protocol error
// (flagged by the checker) and is ignored.
module arl_fifo #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 4,
    localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  push,
    input  logic [     Width-1:0] push_data,
    output logic                  full,
    input  logic                  pop,
    output logic [     Width-1:0] pop_data,
    output logic                  empty,
    output logic [CountWidth-1:0] count
);

  logic [Width-1:0] storage_q[Depth];
  logic [PtrWidth-1:0] write_ptr_q;
  logic [PtrWidth-1:0] read_ptr_q;
  logic [CountWidth-1:0] count_q;
  logic push_accept;
  logic pop_accept;

  assign full = count_q == CountWidth'(Depth);
  assign empty = count_q == '0;
  assign count = count_q;
  assign push_accept = push && (!full || pop);
  assign pop_accept = pop && !empty;

  // Pointers and occupancy
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else begin
      if (push_accept) begin
        write_ptr_q <= (write_ptr_q == PtrWidth'(Depth - 1)) ? '0 : write_ptr_q + PtrWidth'(1);
      end
      if (pop_accept) begin
        read_ptr_q <= (read_ptr_q == PtrWidth'(Depth - 1)) ? '0 : read_ptr_q + PtrWidth'(1);
      end
      if (push_accept != pop_accept) begin
        count_q <= push_accept ? count_q + CountWidth'(1) : count_q - CountWidth'(1);
      end
    end
  end

  // Entry storage
  always_ff @(posedge clk) begin
    if (push_accept) begin
      storage_q[write_ptr_q] <= push_data;
    end
  end

  assign pop_data = storage_q[read_ptr_q];

endmodule
