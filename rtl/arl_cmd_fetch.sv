// Prefetch queue of fixed-size host entries (command ring entries or table-write list entries).
// We read ahead from index to limit_index, in requests of whole entries that fit the free queue
// space, so read data never waits. A ring wraps at restart_mask, and a list uses an all-ones mask.
// A restart drops the queue and every beat still in flight, and fetching resumes at the new index.

module arl_cmd_fetch
  import arl_ctrl_pkg::*;
#(
    parameter int unsigned EntryBeats  = CommandBeats,
    parameter int unsigned Depth       = 4,
    parameter int unsigned PeekEntries = 1
) (
    input logic clk,
    input logic rst_n,

    // Fetch window
    input logic                      run,
    input logic                      restart,
    input logic [ HostAddrWidth-1:0] restart_base,
    input logic [RingIndexWidth-1:0] restart_index,
    input logic [RingIndexWidth-1:0] restart_mask,
    input logic [RingIndexWidth-1:0] limit_index,

    // AXI manager client
    output logic            fetch_axi_req_valid,
    input  logic            axi_fetch_req_ready,
    output host_request_t   fetch_axi_req,
    input  logic            axi_fetch_beat_valid,
    input  host_read_beat_t axi_fetch_beat,

    // Entries, oldest first
    output logic                                                   entry_valid,
    output logic [EntryBeats*HostDataWidth-1:0]                    entry_data,
    output logic                                                   entry_error,
    output logic [                         1:0]                    entry_resp,
    output logic [           HostAddrWidth-1:0]                    entry_error_addr,
    input  logic                                                   entry_pop,
    output logic [         $clog2(Depth+1)-1:0]                    entry_count,
    output logic [             PeekEntries-1:0][HostDataWidth-1:0] peek_header,
    output logic [             PeekEntries-1:0]                    peek_error,
    output logic [             PeekEntries-1:0][              1:0] peek_resp,
    output logic [             PeekEntries-1:0][HostAddrWidth-1:0] peek_error_addr
);

  localparam int unsigned EntryBytes = EntryBeats * HostBeatBytes;
  localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam int unsigned BeatWidth = (EntryBeats > 1) ? $clog2(EntryBeats) : 1;
  localparam int unsigned InflightWidth = $clog2(Depth * EntryBeats + 1);
  localparam logic [CountWidth-1:0] DepthCount = CountWidth'(Depth);

  function automatic logic [PtrWidth-1:0] next_ptr(input logic [PtrWidth-1:0] ptr,
                                                   input int unsigned step);
    int unsigned sum;
    sum = int'(ptr) + step;
    if (sum >= Depth) sum = sum - Depth;
    return PtrWidth'(sum);
  endfunction

  // Window state
  logic          [ HostAddrWidth-1:0]                    base_q;
  logic          [RingIndexWidth-1:0]                    mask_q;
  logic          [RingIndexWidth-1:0]                    index_q;
  logic          [ HostAddrWidth-1:0]                    addr_q;

  // Space accounting
  logic          [    CountWidth-1:0]                    count_q;
  logic          [    CountWidth-1:0]                    reserved_q;
  logic          [ InflightWidth-1:0]                    inflight_q;
  logic          [ InflightWidth-1:0]                    discard_q;

  // Request register
  logic                                                  req_valid_q;
  host_request_t                                         req_q;

  // Queue storage
  logic          [      PtrWidth-1:0]                    write_ptr_q;
  logic          [      PtrWidth-1:0]                    read_ptr_q;
  logic          [     BeatWidth-1:0]                    beat_q;
  logic          [    EntryBeats-1:0][HostDataWidth-1:0] data_q        [Depth];
  logic          [         Depth-1:0]                    error_q;
  logic          [               1:0]                    resp_q        [Depth];
  logic          [ HostAddrWidth-1:0]                    error_addr_q  [Depth];

  // Next request size
  logic          [RingIndexWidth-1:0]                    available;
  logic          [  RingIndexWidth:0]                    to_wrap;
  logic          [    CountWidth-1:0]                    free_entries;
  logic          [    CountWidth-1:0]                    chunk;
  logic          [    CountWidth-1:0]                    chunk_q;
  logic                                                  chunk_valid_q;
  logic                                                  request_load;
  logic          [RingIndexWidth-1:0]                    index_after;

  assign available = limit_index - index_q;
  assign to_wrap = {1'b0, ~index_q & mask_q} + 1'b1;
  assign free_entries = DepthCount - count_q - reserved_q;

  always_comb begin
    chunk = free_entries;
    if (available < RingIndexWidth'(chunk)) chunk = CountWidth'(available);
    if (to_wrap < (RingIndexWidth + 1)'(chunk)) chunk = CountWidth'(to_wrap);
  end

  // The size is registered before a request uses it, which keeps the limit compare out of the
  // address update. Between restarts the limit only moves forward and a pop only adds space, so
  // only a request or a restart can make the registered size too large. A restart drops it for a
  // cycle. A request holds req_valid_q high in the next cycle, which blocks a second request until
  // the size has been taken again. A size taken while the queue was stopped is dropped as well, so
  // a queue still makes no request before its first restart as long as its run input is low or its
  // limit is zero.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chunk_q       <= '0;
      chunk_valid_q <= 1'b0;
    end else begin
      chunk_q       <= chunk;
      chunk_valid_q <= run && !restart;
    end
  end

  assign request_load = run && !restart && chunk_valid_q && !req_valid_q && (discard_q == '0)
      && (chunk_q != '0);
  assign index_after = index_q + RingIndexWidth'(chunk_q);

  // Beat arrival
  logic beat_keep;
  logic beat_last;
  logic entry_push;

  assign beat_keep  = axi_fetch_beat_valid && (discard_q == '0);
  assign beat_last  = (beat_q == BeatWidth'(EntryBeats - 1));
  assign entry_push = beat_keep && beat_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_q      <= '0;
      mask_q      <= '0;
      index_q     <= '0;
      addr_q      <= '0;
      req_valid_q <= 1'b0;
      req_q       <= '0;
    end else begin
      if (restart) begin
        base_q <= restart_base;
        mask_q <= restart_mask;
        index_q <= restart_index;
        addr_q <= restart_base
            + HostAddrWidth'(RingIndexWidth'(restart_index & restart_mask) * EntryBytes);
      end else if (request_load) begin
        index_q <= index_after;
        addr_q <= ((index_after & mask_q) == '0) ? base_q :
            addr_q + HostAddrWidth'(chunk_q * EntryBytes);
      end

      // A request already offered is never withdrawn. A restart discards its data instead.
      if (request_load) begin
        req_valid_q <= 1'b1;
        req_q.addr  <= addr_q;
        req_q.beats <= RequestBeatsWidth'(chunk_q * EntryBeats);
      end else if (axi_fetch_req_ready) begin
        req_valid_q <= 1'b0;
      end
    end
  end

  assign fetch_axi_req_valid = req_valid_q;
  assign fetch_axi_req = req_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q     <= '0;
      reserved_q  <= '0;
      inflight_q  <= '0;
      discard_q   <= '0;
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      beat_q      <= '0;
    end else begin
      inflight_q <= inflight_q
          + (request_load ? InflightWidth'(chunk_q * EntryBeats) : '0)
          - (axi_fetch_beat_valid ? InflightWidth'(1) : '0);

      if (restart) begin
        count_q     <= '0;
        reserved_q  <= '0;
        discard_q   <= inflight_q - (axi_fetch_beat_valid ? InflightWidth'(1) : '0);
        write_ptr_q <= '0;
        read_ptr_q  <= '0;
        beat_q      <= '0;
      end else begin
        if (axi_fetch_beat_valid && (discard_q != '0)) discard_q <= discard_q - 1'b1;
        count_q <= count_q + (entry_push ? CountWidth'(1) : '0)
            - ((entry_pop && entry_valid) ? CountWidth'(1) : '0);
        reserved_q <= reserved_q + (request_load ? chunk_q : '0)
            - (entry_push ? CountWidth'(1) : '0);
        if (beat_keep) beat_q <= beat_last ? '0 : beat_q + 1'b1;
        if (entry_push) write_ptr_q <= next_ptr(write_ptr_q, 1);
        if (entry_pop && entry_valid) read_ptr_q <= next_ptr(read_ptr_q, 1);
      end
    end
  end

  // Entry storage is data only
  always_ff @(posedge clk) begin
    if (beat_keep) begin
      data_q[write_ptr_q][beat_q] <= axi_fetch_beat.data;
      if (beat_q == '0) begin
        error_q[write_ptr_q] <= axi_fetch_beat.error;
        resp_q[write_ptr_q] <= axi_fetch_beat.resp;
        error_addr_q[write_ptr_q] <= axi_fetch_beat.addr;
      end else if (axi_fetch_beat.error && !error_q[write_ptr_q]) begin
        error_q[write_ptr_q] <= 1'b1;
        resp_q[write_ptr_q] <= axi_fetch_beat.resp;
        error_addr_q[write_ptr_q] <= axi_fetch_beat.addr;
      end
    end
  end

  assign entry_valid      = (count_q != '0);
  assign entry_data       = data_q[read_ptr_q];
  assign entry_error      = error_q[read_ptr_q];
  assign entry_resp       = resp_q[read_ptr_q];
  assign entry_error_addr = error_addr_q[read_ptr_q];
  assign entry_count      = count_q;

  always_comb begin
    for (int i = 0; i < PeekEntries; i++) begin
      peek_header[i] = data_q[next_ptr(read_ptr_q, i)][0];
      peek_error[i] = error_q[next_ptr(read_ptr_q, i)];
      peek_resp[i] = resp_q[next_ptr(read_ptr_q, i)];
      peek_error_addr[i] = error_addr_q[next_ptr(read_ptr_q, i)];
    end
  end

endmodule
