// AXI4 manager for the command processor's host traffic.
// Each read client hands over requests of up to 256 beats, which we cut into INCR bursts of at most
// MaxBurstBeats that never cross a 4 KB page, with up to MaxOutstanding bursts in flight per client.
// A client uses its own read ID, so its beats come back in order and are returned to it with the
// address of every beat and the response. The one write client streams its data after its request.
// We cut it the same way and report one outcome per request once every burst response is back.
// A beat or response that fits no open burst is dropped and reported. One that comes while a burst
// of its direction is open puts that direction into a fault, in which we end every read with
// SLVERR beats or every write with SLVERR responses of our own.

module arl_axi_manager
  import arl_ctrl_pkg::*;
#(
    parameter int unsigned ReadClients = 2,
    parameter int unsigned MaxBurstBeats = 16,
    parameter int unsigned MaxOutstanding = 8
) (
    input logic clk,
    input logic rst_n,

    // Read clients
    input  logic            [ReadClients-1:0] client_axi_rd_req_valid,
    output logic            [ReadClients-1:0] axi_client_rd_req_ready,
    input  host_request_t   [ReadClients-1:0] client_axi_rd_req,
    output logic            [ReadClients-1:0] axi_client_rd_beat_valid,
    output host_read_beat_t                   axi_client_rd_beat,

    // Write client
    input  logic                                 client_axi_wr_req_valid,
    output logic                                 axi_client_wr_req_ready,
    input  host_request_t                        client_axi_wr_req,
    input  logic                                 client_axi_wr_data_valid,
    output logic                                 axi_client_wr_data_ready,
    input  logic             [HostDataWidth-1:0] client_axi_wr_data,
    output logic                                 axi_client_wr_done_valid,
    output host_write_done_t                     axi_client_wr_done,

    // No request waiting and no burst outstanding or partly sent
    output logic axi_client_quiet,

    // Registers: an R beat or B response that fits no open burst was dropped
    output logic axi_regs_unknown_rid,

    // AXI4 write address
    output logic [              3:0] m_axi_awid,
    output logic [HostAddrWidth-1:0] m_axi_awaddr,
    output logic [              7:0] m_axi_awlen,
    output logic [              2:0] m_axi_awsize,
    output logic [              1:0] m_axi_awburst,
    output logic                     m_axi_awvalid,
    input  logic                     m_axi_awready,

    // AXI4 write data
    output logic [HostDataWidth-1:0] m_axi_wdata,
    output logic [HostBeatBytes-1:0] m_axi_wstrb,
    output logic                     m_axi_wlast,
    output logic                     m_axi_wvalid,
    input  logic                     m_axi_wready,

    // AXI4 write response
    input  logic [3:0] m_axi_bid,
    input  logic [1:0] m_axi_bresp,
    input  logic       m_axi_bvalid,
    output logic       m_axi_bready,

    // AXI4 read address
    output logic [              3:0] m_axi_arid,
    output logic [HostAddrWidth-1:0] m_axi_araddr,
    output logic [              7:0] m_axi_arlen,
    output logic [              2:0] m_axi_arsize,
    output logic [              1:0] m_axi_arburst,
    output logic                     m_axi_arvalid,
    input  logic                     m_axi_arready,

    // AXI4 read data
    input  logic [              3:0] m_axi_rid,
    input  logic [HostDataWidth-1:0] m_axi_rdata,
    input  logic [              1:0] m_axi_rresp,
    input  logic                     m_axi_rlast,
    input  logic                     m_axi_rvalid,
    output logic                     m_axi_rready
);

  localparam int unsigned ClientWidth = (ReadClients > 1) ? $clog2(ReadClients) : 1;
  localparam int unsigned SlotWidth = $clog2(MaxOutstanding);
  localparam int unsigned CountWidth = $clog2(MaxOutstanding + 1);
  localparam int unsigned PageBeatWidth = HostPageShift - HostBeatShift;
  localparam int unsigned LenWidth = (MaxBurstBeats > 1) ? $clog2(MaxBurstBeats) : 1;
  localparam logic [RequestBeatsWidth-1:0] BurstLimit = RequestBeatsWidth'(MaxBurstBeats);
  localparam logic [CountWidth-1:0] OutstandingLimit = CountWidth'(MaxOutstanding);

  typedef struct packed {
    logic [HostAddrWidth-1:0] addr;
    logic last;
  } burst_record_t;

  // Beats that fit before the next 4 KB page, capped by the request and the burst limit
  function automatic logic [RequestBeatsWidth-1:0] burst_beats(
      input logic [PageBeatWidth-1:0] page_beat, input logic [RequestBeatsWidth-1:0] beats_left);
    logic [RequestBeatsWidth-1:0] to_page;
    logic [RequestBeatsWidth-1:0] beats;
    to_page = RequestBeatsWidth'(MaxRequestBeats) - RequestBeatsWidth'(page_beat);
    beats   = (beats_left < to_page) ? beats_left : to_page;
    return (beats < BurstLimit) ? beats : BurstLimit;
  endfunction

  // Address after a burst, where only the page number can carry
  function automatic logic [HostAddrWidth-1:0] advance(
      input logic [HostAddrWidth-1:HostBeatShift] addr, input logic [RequestBeatsWidth-1:0] beats);
    logic [PageBeatWidth:0] offset;
    logic [HostAddrWidth-HostPageShift-1:0] page;
    offset = {1'b0, addr[HostPageShift-1:HostBeatShift]} + beats[PageBeatWidth:0];
    page = addr[HostAddrWidth-1:HostPageShift] +
        (HostAddrWidth - HostPageShift)'(offset[PageBeatWidth]);
    return {page, offset[PageBeatWidth-1:0], {HostBeatShift{1'b0}}};
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Read request splitters, one per client

  logic [   ReadClients-1:0]                        rd_active_q;
  logic [   ReadClients-1:0][    HostAddrWidth-1:0] rd_addr_q;
  logic [   ReadClients-1:0][RequestBeatsWidth-1:0] rd_beats_q;
  logic [   ReadClients-1:0][RequestBeatsWidth-1:0] rd_burst_beats;
  logic [   ReadClients-1:0]                        rd_candidate;
  logic [   ReadClients-1:0]                        rd_issue;

  // Outstanding bursts per client, oldest first. rd_count_q counts a burst from its load into
  // the address register, rd_open_q only once the host has accepted its address.
  logic [   ReadClients-1:0][       CountWidth-1:0] rd_count_q;
  logic [   ReadClients-1:0][       CountWidth-1:0] rd_open_q;
  logic [   ReadClients-1:0][        SlotWidth-1:0] rd_push_ptr_q;
  logic [   ReadClients-1:0][        SlotWidth-1:0] rd_pop_ptr_q;
  logic [MaxOutstanding-1:0][    HostAddrWidth-1:0] rd_burst_addr_q  [ReadClients];
  logic [MaxOutstanding-1:0][         LenWidth-1:0] rd_burst_len_q   [ReadClients];
  logic [   ReadClients-1:0][    PageBeatWidth-1:0] rd_beat_offset_q;
  logic [   ReadClients-1:0]                        rd_open;
  logic [   ReadClients-1:0]                        rd_at_last;
  logic [   ReadClients-1:0]                        rd_pop;
  logic [   ReadClients-1:0]                        rd_close;
  logic                                             rd_fault_q;

  logic                                             ar_load;
  logic                                             ar_done;
  logic                                             ar_valid_q;
  logic [   ClientWidth-1:0]                        ar_client_q;
  logic [ HostAddrWidth-1:0]                        ar_addr_q;
  logic [               7:0]                        ar_len_q;
  logic [   ClientWidth-1:0]                        rr_next_q;
  logic [   ClientWidth-1:0]                        ar_pick;
  logic                                             ar_pick_valid;

  always_comb begin
    for (int c = 0; c < ReadClients; c++) begin
      axi_client_rd_req_ready[c] = !rd_active_q[c];
      rd_burst_beats[c] = burst_beats(rd_addr_q[c][HostPageShift-1:HostBeatShift], rd_beats_q[c]);
      rd_candidate[c] = rd_active_q[c] && (rd_count_q[c] < OutstandingLimit);
    end
  end

  // Round-robin pick starting at rr_next_q
  always_comb begin
    ar_pick = '0;
    ar_pick_valid = 1'b0;
    for (int step = ReadClients - 1; step >= 0; step--) begin
      int unsigned index;
      index = int'(rr_next_q) + step;
      if (index >= ReadClients) index = index - ReadClients;
      if (rd_candidate[index]) begin
        ar_pick = ClientWidth'(index);
        ar_pick_valid = 1'b1;
      end
    end
  end

  assign ar_load = ar_pick_valid && (!ar_valid_q || m_axi_arready);
  assign ar_done = ar_valid_q && m_axi_arready;

  always_comb begin
    rd_issue = '0;
    if (ar_load) rd_issue[ar_pick] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_active_q <= '0;
      rd_addr_q   <= '0;
      rd_beats_q  <= '0;
    end else begin
      for (int c = 0; c < ReadClients; c++) begin
        if (client_axi_rd_req_valid[c] && axi_client_rd_req_ready[c]) begin
          rd_active_q[c] <= 1'b1;
          rd_addr_q[c] <= {
            client_axi_rd_req[c].addr[HostAddrWidth-1:HostBeatShift], {HostBeatShift{1'b0}}
          };
          rd_beats_q[c] <= client_axi_rd_req[c].beats;
        end else if (rd_issue[c]) begin
          rd_active_q[c] <= (rd_beats_q[c] != rd_burst_beats[c]);
          rd_addr_q[c]   <= advance(rd_addr_q[c][HostAddrWidth-1:HostBeatShift], rd_burst_beats[c]);
          rd_beats_q[c]  <= rd_beats_q[c] - rd_burst_beats[c];
        end
      end
    end
  end

  // Read address channel register. After a read fault a burst is still loaded and recorded, but
  // its address never goes out, because its beats are made here.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid_q  <= 1'b0;
      ar_client_q <= '0;
      ar_addr_q   <= '0;
      ar_len_q    <= '0;
      rr_next_q   <= '0;
    end else begin
      if (ar_load) begin
        ar_valid_q  <= !rd_fault_q;
        ar_client_q <= ar_pick;
        ar_addr_q   <= rd_addr_q[ar_pick];
        ar_len_q    <= 8'(rd_burst_beats[ar_pick] - 1'b1);
        rr_next_q   <= (int'(ar_pick) == ReadClients - 1) ? '0 : ar_pick + 1'b1;
      end else if (m_axi_arready) begin
        ar_valid_q <= 1'b0;
      end
    end
  end

  assign m_axi_arvalid = ar_valid_q;
  assign m_axi_arid    = 4'(ar_client_q);
  assign m_axi_araddr  = ar_addr_q;
  assign m_axi_arlen   = ar_len_q;
  assign m_axi_arsize  = AxiSize16;
  assign m_axi_arburst = AxiBurstIncr;

  // ---------------------------------------------------------------------------------------------
  // Read data, routed by ID

  // Every client reserves room before it asks, so read data is always taken.
  assign m_axi_rready = 1'b1;

  // Oldest open burst of each client, and whether its next beat is the last one
  always_comb begin
    for (int c = 0; c < ReadClients; c++) begin
      rd_open[c] = (rd_open_q[c] != '0);
      rd_at_last[c] = (rd_beat_offset_q[c] == PageBeatWidth'(rd_burst_len_q[c][rd_pop_ptr_q[c]]));
    end
  end

  // A beat fits when its ID names a client with an open burst and its RLAST falls where that
  // burst's length puts it. Any other beat breaks AXI4. We take it so that the bus keeps moving,
  // pass it to no client, leave every count alone and report it. Its client index is forced to 0
  // so that no record is read past the end.
  logic [ClientWidth-1:0] r_client;
  logic                   r_known;
  logic                   r_unknown;
  logic                   r_fits;
  logic                   r_take;
  logic                   r_misfit;
  logic                   r_stray;
  logic                   unknown_rid_q;

  assign r_known   = (int'(m_axi_rid) < ReadClients);
  assign r_unknown = m_axi_rvalid && !r_known;
  assign r_client  = r_known ? m_axi_rid[ClientWidth-1:0] : '0;
  assign r_fits    = r_known && rd_open[r_client] && (m_axi_rlast == rd_at_last[r_client]);
  assign r_take    = m_axi_rvalid && r_fits && !rd_fault_q;
  assign r_misfit  = m_axi_rvalid && r_known && !r_take;
  assign r_stray   = r_unknown || r_misfit;

  // A stray beat taken while a read is open may have been one of its beats, and every later beat
  // of that ID would then land one place off. We take no more read data from the host until reset
  // and end every burst already asked for with SLVERR beats of our own, so each client gets its
  // full count and the command processor halts on the first entry that holds one.
  logic [ClientWidth-1:0] fill_client;
  logic                   fill_valid;
  logic                   beat_take;
  logic [ClientWidth-1:0] beat_client;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_fault_q <= 1'b0;
    end else if (r_stray && (|rd_open)) begin
      rd_fault_q <= 1'b1;
    end
  end

  always_comb begin
    fill_client = '0;
    fill_valid  = 1'b0;
    for (int c = ReadClients - 1; c >= 0; c--) begin
      if (rd_count_q[c] != '0) begin
        fill_client = ClientWidth'(c);
        fill_valid  = rd_fault_q;
      end
    end
  end

  assign beat_take   = r_take || fill_valid;
  assign beat_client = rd_fault_q ? fill_client : r_client;

  // Write responses that fit no burst are reported here as well
  logic b_stray;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unknown_rid_q <= 1'b0;
    end else begin
      unknown_rid_q <= r_stray || b_stray;
    end
  end

  assign axi_regs_unknown_rid = unknown_rid_q;

  // A taken beat fits its burst, so the burst's own length tells where it ends
  always_comb begin
    rd_pop   = '0;
    rd_close = '0;
    if (beat_take && rd_at_last[beat_client]) rd_pop[beat_client] = 1'b1;
    if (r_take && m_axi_rlast) rd_close[r_client] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_count_q       <= '0;
      rd_open_q        <= '0;
      rd_push_ptr_q    <= '0;
      rd_pop_ptr_q     <= '0;
      rd_beat_offset_q <= '0;
    end else begin
      for (int c = 0; c < ReadClients; c++) begin
        case ({
          rd_issue[c], rd_pop[c]
        })
          2'b10:   rd_count_q[c] <= rd_count_q[c] + 1'b1;
          2'b01:   rd_count_q[c] <= rd_count_q[c] - 1'b1;
          default: rd_count_q[c] <= rd_count_q[c];
        endcase
        case ({
          ar_done && (ar_client_q == ClientWidth'(c)), rd_close[c]
        })
          2'b10:   rd_open_q[c] <= rd_open_q[c] + 1'b1;
          2'b01:   rd_open_q[c] <= rd_open_q[c] - 1'b1;
          default: rd_open_q[c] <= rd_open_q[c];
        endcase
        if (rd_issue[c]) rd_push_ptr_q[c] <= rd_push_ptr_q[c] + 1'b1;
        if (rd_pop[c]) rd_pop_ptr_q[c] <= rd_pop_ptr_q[c] + 1'b1;
        if (beat_take && (beat_client == ClientWidth'(c))) begin
          rd_beat_offset_q[c] <= rd_at_last[c] ? '0 : rd_beat_offset_q[c] + 1'b1;
        end
      end
    end
  end

  // Burst addresses and lengths are data only, the pointers above are reset
  always_ff @(posedge clk) begin
    for (int c = 0; c < ReadClients; c++) begin
      if (rd_issue[c]) begin
        rd_burst_addr_q[c][rd_push_ptr_q[c]] <= rd_addr_q[c];
        rd_burst_len_q[c][rd_push_ptr_q[c]]  <= LenWidth'(rd_burst_beats[c] - 1'b1);
      end
    end
  end

  // Beat register towards the clients
  logic            [              ReadClients-1:0] beat_valid_q;
  host_read_beat_t                                 beat_q;
  logic            [HostAddrWidth-1:HostBeatShift] beat_burst_addr;

  assign beat_burst_addr =
      rd_burst_addr_q[beat_client][rd_pop_ptr_q[beat_client]][HostAddrWidth-1:HostBeatShift];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_q <= '0;
    end else begin
      beat_valid_q <= '0;
      if (beat_take) beat_valid_q[beat_client] <= 1'b1;
    end
  end

  // Beats of our own carry zero data
  always_ff @(posedge clk) begin
    if (m_axi_rvalid && r_known) begin
      beat_q.data <= m_axi_rdata;
    end
    if (fill_valid) beat_q.data <= '0;
    if (beat_take) begin
      beat_q.error <= fill_valid || m_axi_rresp[1];
      beat_q.resp <= fill_valid ? AxiRespSlvErr : m_axi_rresp;
      beat_q.addr <= {
        beat_burst_addr[HostAddrWidth-1:HostPageShift],
        beat_burst_addr[HostPageShift-1:HostBeatShift] + rd_beat_offset_q[beat_client],
        {HostBeatShift{1'b0}}
      };
    end
  end

  assign axi_client_rd_beat_valid = beat_valid_q;
  assign axi_client_rd_beat       = beat_q;

  // ---------------------------------------------------------------------------------------------
  // Write request splitter

  logic                                  wr_active_q;
  logic          [    HostAddrWidth-1:0] wr_addr_q;
  logic          [RequestBeatsWidth-1:0] wr_beats_q;
  logic          [RequestBeatsWidth-1:0] wr_burst_beats;
  logic                                  wr_last_burst;
  logic                                  aw_load;
  logic                                  aw_valid_q;
  logic                                  aw_silent_q;
  logic          [    HostAddrWidth-1:0] aw_addr_q;
  logic          [                  7:0] aw_len_q;
  logic                                  aw_done;

  // Burst records for responses, and burst lengths for the data channel
  logic          [       CountWidth-1:0] b_count_q;
  logic          [        SlotWidth-1:0] b_push_ptr_q;
  logic          [        SlotWidth-1:0] b_pop_ptr_q;
  burst_record_t                         b_record_q      [MaxOutstanding];
  logic          [       CountWidth-1:0] w_count_q;
  logic          [        SlotWidth-1:0] w_push_ptr_q;
  logic          [        SlotWidth-1:0] w_pop_ptr_q;
  logic          [                  7:0] w_len_q         [MaxOutstanding];
  logic                                  w_silent_burst_q[MaxOutstanding];
  logic          [                  7:0] w_beat_q;
  logic          [       CountWidth-1:0] b_due_q;
  logic                                  b_fits;
  logic                                  b_fill;
  logic                                  b_pop;
  logic                                  wr_fault_q;

  assign axi_client_wr_req_ready = !wr_active_q;
  assign wr_burst_beats = burst_beats(wr_addr_q[HostPageShift-1:HostBeatShift], wr_beats_q);
  assign wr_last_burst = (wr_beats_q == wr_burst_beats);
  assign aw_done = aw_valid_q && (m_axi_awready || aw_silent_q);
  assign aw_load = wr_active_q && (b_count_q < OutstandingLimit) && (!aw_valid_q || aw_done);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_active_q <= 1'b0;
      wr_addr_q   <= '0;
      wr_beats_q  <= '0;
      aw_valid_q  <= 1'b0;
      aw_silent_q <= 1'b0;
      aw_addr_q   <= '0;
      aw_len_q    <= '0;
    end else begin
      if (client_axi_wr_req_valid && axi_client_wr_req_ready) begin
        wr_active_q <= 1'b1;
        wr_addr_q <= {client_axi_wr_req.addr[HostAddrWidth-1:HostBeatShift], {HostBeatShift{1'b0}}};
        wr_beats_q <= client_axi_wr_req.beats;
      end else if (aw_load) begin
        wr_active_q <= !wr_last_burst;
        wr_addr_q   <= advance(wr_addr_q[HostAddrWidth-1:HostBeatShift], wr_burst_beats);
        wr_beats_q  <= wr_beats_q - wr_burst_beats;
      end

      if (aw_load) begin
        aw_valid_q  <= 1'b1;
        aw_silent_q <= wr_fault_q;
        aw_addr_q   <= wr_addr_q;
        aw_len_q    <= 8'(wr_burst_beats - 1'b1);
      end else if (aw_done) begin
        aw_valid_q <= 1'b0;
      end
    end
  end

  // After a write fault a burst still passes the address register, but as a silent one that
  // never reaches the host and leaves in its first cycle there.
  assign m_axi_awvalid = aw_valid_q && !aw_silent_q;
  assign m_axi_awid    = '0;
  assign m_axi_awaddr  = aw_addr_q;
  assign m_axi_awlen   = aw_len_q;
  assign m_axi_awsize  = AxiSize16;
  assign m_axi_awburst = AxiBurstIncr;

  // Write data register. A burst's beats follow its accepted address. A beat of a silent burst is
  // taken from the client and dropped after one cycle in the register.
  logic                     w_valid_q;
  logic                     w_silent_q;
  logic [HostDataWidth-1:0] w_data_q;
  logic                     w_last_q;
  logic                     w_load;
  logic                     w_load_last;
  logic                     w_done;

  assign w_done = w_valid_q && (m_axi_wready || w_silent_q);
  assign w_load = client_axi_wr_data_valid && (w_count_q != '0) && (!w_valid_q || w_done);
  assign w_load_last = (w_beat_q == w_len_q[w_pop_ptr_q]);
  assign axi_client_wr_data_ready = w_load;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_valid_q    <= 1'b0;
      w_silent_q   <= 1'b0;
      w_last_q     <= 1'b0;
      w_beat_q     <= '0;
      w_count_q    <= '0;
      w_push_ptr_q <= '0;
      w_pop_ptr_q  <= '0;
    end else begin
      if (w_load) begin
        w_valid_q  <= 1'b1;
        w_silent_q <= w_silent_burst_q[w_pop_ptr_q];
        w_last_q   <= w_load_last;
        w_beat_q   <= w_load_last ? '0 : w_beat_q + 1'b1;
      end else if (w_done) begin
        w_valid_q <= 1'b0;
      end

      case ({
        aw_done, w_load && w_load_last
      })
        2'b10:   w_count_q <= w_count_q + 1'b1;
        2'b01:   w_count_q <= w_count_q - 1'b1;
        default: w_count_q <= w_count_q;
      endcase
      if (aw_done) w_push_ptr_q <= w_push_ptr_q + 1'b1;
      if (w_load && w_load_last) w_pop_ptr_q <= w_pop_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (w_load) w_data_q <= client_axi_wr_data;
    if (aw_done) begin
      w_len_q[w_push_ptr_q] <= aw_len_q;
      w_silent_burst_q[w_push_ptr_q] <= aw_silent_q;
    end
  end

  assign m_axi_wvalid = w_valid_q && !w_silent_q;
  assign m_axi_wdata = w_data_q;
  assign m_axi_wstrb = '1;
  assign m_axi_wlast = w_last_q;

  // ---------------------------------------------------------------------------------------------
  // Write responses, merged per request

  // A response fits only a burst whose last W beat has gone out, and only with our write ID
  assign m_axi_bready = 1'b1;
  assign b_fits = (m_axi_bid == '0) && (b_due_q != '0) && !wr_fault_q;
  assign b_stray = m_axi_bvalid && !b_fits;

  // A stray response taken while a write is open may have been the response of that write, which
  // would then never complete. We take no more responses from the host until reset and answer
  // every burst ourselves with SLVERR once its last beat has left, so the completion writer halts
  // as on an error response. b_count_q counts a burst from its AW load, so a response that comes
  // before its burst's address handshake faults as well.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_fault_q <= 1'b0;
    end else if (b_stray && (b_count_q != '0)) begin
      wr_fault_q <= 1'b1;
    end
  end

  assign b_fill = wr_fault_q && (b_due_q != '0);
  assign b_pop  = (m_axi_bvalid && b_fits) || b_fill;

  logic                   done_valid_q;
  host_write_done_t       done_q;
  host_write_done_t       outcome_q;
  host_write_done_t       merged;
  logic             [1:0] b_resp;

  assign b_resp = b_fill ? AxiRespSlvErr : m_axi_bresp;

  always_comb begin
    merged = outcome_q;
    if (b_resp[1] && !outcome_q.error) begin
      merged.error = 1'b1;
      merged.resp  = b_resp;
      merged.addr  = b_record_q[b_pop_ptr_q].addr;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_count_q    <= '0;
      b_due_q      <= '0;
      b_push_ptr_q <= '0;
      b_pop_ptr_q  <= '0;
      done_valid_q <= 1'b0;
      done_q       <= '0;
      outcome_q    <= '0;
    end else begin
      case ({
        aw_load, b_pop
      })
        2'b10:   b_count_q <= b_count_q + 1'b1;
        2'b01:   b_count_q <= b_count_q - 1'b1;
        default: b_count_q <= b_count_q;
      endcase
      case ({
        w_done && w_last_q, b_pop
      })
        2'b10:   b_due_q <= b_due_q + 1'b1;
        2'b01:   b_due_q <= b_due_q - 1'b1;
        default: b_due_q <= b_due_q;
      endcase
      if (aw_load) b_push_ptr_q <= b_push_ptr_q + 1'b1;
      if (b_pop) b_pop_ptr_q <= b_pop_ptr_q + 1'b1;

      done_valid_q <= 1'b0;
      if (b_pop) begin
        if (b_record_q[b_pop_ptr_q].last) begin
          done_valid_q <= 1'b1;
          done_q <= merged;
          outcome_q <= '0;
        end else begin
          outcome_q <= merged;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (aw_load) b_record_q[b_push_ptr_q] <= '{addr: wr_addr_q, last: wr_last_burst};
  end

  assign axi_client_wr_done_valid = done_valid_q;
  assign axi_client_wr_done       = done_q;

  // ---------------------------------------------------------------------------------------------
  // Quiet: a client request already offered counts, because it becomes a burst without any
  // further command. A burst whose address is still valid, or whose last W beat has not left the
  // register, counts until its response. b_count_q covers a write from its AW load to its B.
  // After a read or write fault the host may still hold beats or responses of ours, so we never
  // report quiet.
  logic [ReadClients-1:0] rd_client_quiet;

  always_comb begin
    for (int c = 0; c < ReadClients; c++) begin
      rd_client_quiet[c] = !client_axi_rd_req_valid[c] && !rd_active_q[c] && (rd_count_q[c] == '0);
    end
  end

  assign axi_client_quiet = (&rd_client_quiet) && !ar_valid_q && !client_axi_wr_req_valid
      && !wr_active_q && !aw_valid_q && (b_count_q == '0) && (w_count_q == '0) && !w_valid_q
      && !rd_fault_q && !wr_fault_q;

endmodule
