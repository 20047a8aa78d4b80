// ECC error log: the last Entries events with their table, word address, kind and source
//
// Each cycle one event is taken from all sources, the first uncorrectable one or else the first
// corrected one, registered, and written over the oldest entry. Entry 0 is the newest. The overflow
// flag records that an event was lost, either because several arrived in one cycle or because it
// pushed an unread entry out of a full log. A clear empties the log and the flag, and an event of
// the clearing cycle is logged after it.
module arl_error_log
  import arl_pkg::*;
#(
    parameter  int unsigned Sources    = 20,
    parameter  int unsigned Entries    = 8,
    localparam int unsigned IndexWidth = $clog2(Entries),
    localparam int unsigned CountWidth = $clog2(Entries + 1)
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  ecc_event_t [   Sources-1:0] ecc_event,
    input  logic                        clear,
    input  logic       [IndexWidth-1:0] read_index,
    output ecc_event_t                  read_entry,
    output logic       [CountWidth-1:0] count,
    output logic                        overflow
);

  localparam int unsigned SourceCountWidth = $clog2(Sources + 1);

  // Pick one event
  ecc_event_t                        pick;
  logic       [SourceCountWidth-1:0] found;
  logic                              found_uncorrectable;

  always_comb begin
    pick = '0;
    found = '0;
    found_uncorrectable = 1'b0;
    for (int unsigned source = 0; source < Sources; source++) begin
      if (ecc_event[source].corrected || ecc_event[source].uncorrectable) begin
        found = found + SourceCountWidth'(1);
        if (found == SourceCountWidth'(1)
            || (ecc_event[source].uncorrectable && !found_uncorrectable)) begin
          pick = ecc_event[source];
        end
        found_uncorrectable = found_uncorrectable || ecc_event[source].uncorrectable;
      end
    end
  end

  ecc_event_t pick_q;
  logic       pick_valid_q;
  logic       pick_lost_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_q       <= '0;
      pick_valid_q <= 1'b0;
      pick_lost_q  <= 1'b0;
    end else begin
      pick_q       <= pick;
      pick_valid_q <= found != '0;
      pick_lost_q  <= found > SourceCountWidth'(1);
    end
  end

  // Ring of entries, written at the head
  ecc_event_t [   Entries-1:0] entry_q;
  logic       [IndexWidth-1:0] head_q;
  logic       [CountWidth-1:0] count_q;
  logic                        overflow_q;
  logic                        full;

  assign full = count_q == CountWidth'(Entries);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q     <= '0;
      count_q    <= '0;
      overflow_q <= 1'b0;
    end else if (clear) begin
      head_q     <= pick_valid_q ? IndexWidth'(1) : '0;
      count_q    <= CountWidth'(pick_valid_q);
      overflow_q <= pick_lost_q;
    end else if (pick_valid_q) begin
      head_q     <= head_q + IndexWidth'(1);
      count_q    <= full ? count_q : count_q + CountWidth'(1);
      overflow_q <= overflow_q || pick_lost_q || full;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_q <= '0;
    end else if (pick_valid_q) begin
      entry_q[clear?'0 : head_q] <= pick_q;
    end
  end

  // Entry n is the nth newest
  logic [IndexWidth-1:0] read_slot;

  assign read_slot = head_q - IndexWidth'(1) - read_index;
  assign read_entry = (CountWidth'(read_index) < count_q) ? entry_q[read_slot] : '0;
  assign count = count_q;
  assign overflow = overflow_q;

endmodule
