// Recycle FIFO of one spare level.
// The entries sit in a RAM ring buffer with SECDED, and the oldest three are kept in a flop head
// buffer, so the head is valid whenever the FIFO holds an entry and one entry can be popped every
// cycle. A push into a FIFO with nothing in RAM goes straight into the head buffer. Every entry in
// the head buffer carries its stale verdict in a flop: the generation is compared as the entry
// comes in, and a page return marks the held entries of that page. The ring is cleared after
// reset and scrubbed through its own port in cycles that leave the RAM ports free. A ring position
// outside the waiting entries is dead to the scrubber.
module arl_spare_alloc_fifo
  import arl_pkg::*;
  import arl_alloc_pkg::*;
#(
    parameter int unsigned Depth = SpareBlocks,
    parameter int unsigned TileDepth = AllocTileDepth,
    parameter logic [7:0] TableId = {UnitAlloc, MemAllocFifoFirst},
    localparam int unsigned PtrWidth = $clog2(Depth),
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   push,
    input  recycle_entry_t                         push_entry,
    input  logic                                   push_stale,
    input  logic                                   pop,
    input  generation_table_t                      page_generation,
    input  logic                                   page_return,
    input  logic              [SparePageWidth-1:0] return_page,
    output logic                                   head_valid,
    output recycle_entry_t                         head_entry,
    output logic                                   head_error,
    output logic                                   head_stale,
    output logic                                   next_valid,
    output recycle_entry_t                         next_entry,
    output logic                                   next_stale,
    output logic                                   empty,
    output logic              [    CountWidth-1:0] count,
    input  access_slot_t                           scrub_access,
    output logic                                   init_done,
    output ecc_event_t                             ecc_event,
    output ecc_event_t                             scrub_event,
    output logic                                   scrub_taken
);

  localparam int unsigned EntryWidth = $bits(recycle_entry_t);
  localparam int unsigned CodeWidth = ecc_code_width(EntryWidth);
  localparam int unsigned HeadEntries = 3;
  localparam int unsigned HeadCountWidth = 2;

  // The stale flag includes the error flag
  typedef struct packed {
    recycle_entry_t entry;
    logic error;
    logic stale;
  } head_slot_t;

  // Occupancy
  logic [PtrWidth-1:0] write_ptr_q;
  logic [PtrWidth-1:0] read_ptr_q;
  logic [CountWidth-1:0] ram_count_q;
  logic [CountWidth-1:0] count_q;
  logic read_pending_q;
  head_slot_t [HeadEntries-1:0] head_q;
  logic [HeadCountWidth-1:0] head_count_q;

  logic pop_accept;
  logic room_now;
  logic room_after_pop;
  logic push_head;
  logic push_ram;
  logic read_issue;
  head_slot_t [HeadEntries-1:0] head_d;
  logic [HeadCountWidth-1:0] head_count_d;

  // RAM port
  logic [CodeWidth-1:0] push_code;
  logic [CodeWidth-1:0] ram_rdata;
  recycle_entry_t read_entry;
  logic read_corrected;
  logic read_uncorrectable;

  assign pop_accept = pop && (head_count_q != '0);

  // Routing of a push
  assign push_head = push && (ram_count_q == '0) && !read_pending_q
      && ((head_count_q < HeadCountWidth'(HeadEntries)) || pop_accept);
  assign push_ram = push && !push_head;

  // Refill from RAM. Reads stay ahead of pops by the RAM's one-cycle latency. The pop arrives
  // late, so it only selects between two room checks made from the registers, which keeps it
  // short on its way through the ring's read port to the scrub taken output.
  assign room_now = (32'(head_count_q) + 32'(read_pending_q)) < HeadEntries;
  assign room_after_pop = (32'(head_count_q) + 32'(read_pending_q)) < HeadEntries + 1;
  assign read_issue = (ram_count_q != '0) && (room_now || (pop_accept && room_after_pop));

  // Stale verdicts. A return in this cycle moves its page to a new generation in the next, so it
  // marks the entries of that page as they are written. An entry read from the ring is compared
  // with its page's generation on its way into the head buffer, which keeps the compare off the
  // pop.
  head_slot_t [HeadEntries-1:0] head_kept;
  logic [SparePageWidth-1:0] read_page;
  logic [SparePageWidth-1:0] push_page;
  logic read_stale;
  logic push_stale_now;

  assign read_page = block_page(read_entry.block);
  assign push_page = block_page(push_entry.block);
  assign read_stale = read_uncorrectable || (read_entry.generation != page_generation[read_page])
      || (page_return && (read_page == return_page));
  assign push_stale_now = push_stale || (page_return && (push_page == return_page));

  always_comb begin
    for (int unsigned slot = 0; slot < HeadEntries; slot++) begin
      head_kept[slot] = head_q[slot];
      head_kept[slot].stale = head_q[slot].stale ||
          (page_return && (block_page(head_q[slot].entry.block) == return_page));
    end
    head_d = head_kept;
    head_count_d = head_count_q;
    if (pop_accept) begin
      for (int unsigned slot = 0; slot < HeadEntries - 1; slot++) begin
        head_d[slot] = head_kept[slot+1];
      end
      head_count_d = head_count_d - HeadCountWidth'(1);
    end
    if (read_pending_q) begin
      head_d[head_count_d] = '{entry: read_entry, error: read_uncorrectable, stale: read_stale};
      head_count_d = head_count_d + HeadCountWidth'(1);
    end else if (push_head) begin
      head_d[head_count_d] = '{entry: push_entry, error: 1'b0, stale: push_stale_now};
      head_count_d = head_count_d + HeadCountWidth'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      ram_count_q <= '0;
      count_q <= '0;
      read_pending_q <= 1'b0;
      head_count_q <= '0;
    end else begin
      if (push_ram) begin
        write_ptr_q <= write_ptr_q + PtrWidth'(1);
      end
      if (read_issue) begin
        read_ptr_q <= read_ptr_q + PtrWidth'(1);
      end
      if (push_ram != read_issue) begin
        ram_count_q <= push_ram ? ram_count_q + CountWidth'(1) : ram_count_q - CountWidth'(1);
      end
      if (push != pop_accept) begin
        count_q <= push ? count_q + CountWidth'(1) : count_q - CountWidth'(1);
      end
      read_pending_q <= read_issue;
      head_count_q   <= head_count_d;
    end
  end

  // Head buffer data needs no reset, head_count_q says which slots hold entries
  always_ff @(posedge clk) begin
    if (pop_accept || read_pending_q || push_head || page_return) begin
      head_q <= head_d;
    end
  end

  assign head_valid = head_count_q != '0;
  assign head_entry = head_q[0].entry;
  assign head_error = head_q[0].error;
  assign head_stale = head_q[0].stale;
  assign next_valid = head_count_q > HeadCountWidth'(1);
  assign next_entry = head_q[1].entry;
  assign next_stale = head_q[1].stale;
  assign empty = count_q == '0;
  assign count = count_q;

  // Ring buffer
  arl_secded_enc #(
      .DataWidth(EntryWidth)
  ) u_encoder (
      .data(push_entry),
      .code(push_code)
  );

  // Ring clear after reset, so that every word is a codeword for the scrubber
  logic clear_started_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_started_q <= 1'b0;
    end else begin
      clear_started_q <= 1'b1;
    end
  end

  // Ring positions outside the waiting entries hold no live data
  logic [PtrWidth-1:0] scrub_offset;
  logic                scrub_dead;

  assign scrub_offset = PtrWidth'(scrub_access.target.addr) - read_ptr_q;
  assign scrub_dead   = CountWidth'(scrub_offset) >= ram_count_q;

  arl_scrubbed_1r1w #(
      .Width    (EntryWidth),
      .Depth    (Depth),
      .TileDepth(TileDepth),
      .TableId  (TableId)
  ) u_ring (
      .clk         (clk),
      .rst_n       (rst_n),
      .rd_req      (read_issue),
      .rd_addr     (read_ptr_q),
      .rdata       (ram_rdata),
      .wr_req      (push_ram),
      .wr_addr     (write_ptr_q),
      .wdata       (push_code),
      .clear_start (!clear_started_q),
      .clear_done  (init_done),
      .scrub_access(scrub_access),
      .scrub_dead  (scrub_dead),
      .scrub_taken (scrub_taken),
      .scrub_event (scrub_event)
  );

  arl_secded_dec #(
      .DataWidth(EntryWidth)
  ) u_decoder (
      .code         (ram_rdata),
      .data         (read_entry),
      .corrected    (read_corrected),
      .uncorrectable(read_uncorrectable)
  );

  // Corrections are counted as the entry enters the head buffer
  logic [PtrWidth-1:0] read_addr_q;

  always_ff @(posedge clk) begin
    if (read_issue) begin
      read_addr_q <= read_ptr_q;
    end
  end

  assign ecc_event = ecc_event_of(
      read_pending_q && read_corrected,
      read_pending_q && read_uncorrectable,
      EccSourceUpdate,
      TableId,
      TableWriteAddrWidth'(read_addr_q)
  );

endmodule
