// Protocol checks on the AXI4 manager's host port and client handshakes
// With StrayReads set, the host may return R beats that fit none of the block's bursts, and with
// StrayResponses set, B responses that fit no write. The host checks below then skip them, and the
// manager's handling of them, its read fault and its write fault are checked instead.

module arl_axi_manager_checker
  import arl_ctrl_pkg::*;
#(
    parameter int unsigned ReadClients    = 2,
    parameter int unsigned MaxBurstBeats  = 16,
    parameter int unsigned MaxOutstanding = 8,
    parameter bit          StrayReads     = 1'b0,
    parameter bit          StrayResponses = 1'b0
) (
    input logic clk,
    input logic rst_n,

    input logic             [  ReadClients-1:0] client_axi_rd_req_valid,
    input logic             [  ReadClients-1:0] axi_client_rd_req_ready,
    input host_request_t    [  ReadClients-1:0] client_axi_rd_req,
    input logic                                 client_axi_wr_req_valid,
    input logic                                 axi_client_wr_req_ready,
    input host_request_t                        client_axi_wr_req,
    input logic                                 client_axi_wr_data_valid,
    input logic                                 axi_client_wr_data_ready,
    input logic             [HostDataWidth-1:0] client_axi_wr_data,
    input logic                                 axi_client_quiet,
    input logic             [  ReadClients-1:0] axi_client_rd_beat_valid,
    input host_read_beat_t                      axi_client_rd_beat,
    input logic                                 axi_client_wr_done_valid,
    input host_write_done_t                     axi_client_wr_done,
    input logic                                 axi_regs_unknown_rid,

    input logic [              3:0] m_axi_awid,
    input logic [HostAddrWidth-1:0] m_axi_awaddr,
    input logic [              7:0] m_axi_awlen,
    input logic [              2:0] m_axi_awsize,
    input logic [              1:0] m_axi_awburst,
    input logic                     m_axi_awvalid,
    input logic                     m_axi_awready,
    input logic [HostDataWidth-1:0] m_axi_wdata,
    input logic [HostBeatBytes-1:0] m_axi_wstrb,
    input logic                     m_axi_wlast,
    input logic                     m_axi_wvalid,
    input logic                     m_axi_wready,
    input logic [              3:0] m_axi_bid,
    input logic                     m_axi_bvalid,
    input logic                     m_axi_bready,
    input logic [              3:0] m_axi_arid,
    input logic [HostAddrWidth-1:0] m_axi_araddr,
    input logic [              7:0] m_axi_arlen,
    input logic [              2:0] m_axi_arsize,
    input logic [              1:0] m_axi_arburst,
    input logic                     m_axi_arvalid,
    input logic                     m_axi_arready,
    input logic [              3:0] m_axi_rid,
    input logic                     m_axi_rlast,
    input logic                     m_axi_rvalid,
    input logic                     m_axi_rready
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Address channels hold until accepted
  ar_hold :
  assert property (m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst}
  ));
  aw_hold :
  assert property (m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst}
  ));
  w_hold :
  assert property (m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ));

  // Burst shape: 16-byte INCR beats, within one 4 KB page and the burst limit
  ar_shape :
  assert property (m_axi_arvalid |-> m_axi_arsize == AxiSize16 && m_axi_arburst == AxiBurstIncr
                   && m_axi_araddr[3:0] == '0 && int'(m_axi_arlen) < MaxBurstBeats);
  aw_shape :
  assert property (m_axi_awvalid |-> m_axi_awsize == AxiSize16 && m_axi_awburst == AxiBurstIncr
                   && m_axi_awaddr[3:0] == '0 && int'(m_axi_awlen) < MaxBurstBeats);
  ar_page :
  assert property (m_axi_arvalid |-> {1'b0, m_axi_araddr[11:4]} + {1'b0, m_axi_arlen} < 9'd256);
  aw_page :
  assert property (m_axi_awvalid |-> {1'b0, m_axi_awaddr[11:4]} + {1'b0, m_axi_awlen} < 9'd256);
  w_strobe :
  assert property (m_axi_wvalid |-> m_axi_wstrb == '1);

  // Write data follows accepted bursts, and wlast marks exactly each burst's last beat
  logic [7:0] aw_len_queue[$];
  int unsigned w_beat;
  int unsigned writes_open;
  int unsigned writes_due;
  logic [7:0] ar_len_queue[16][$];
  int unsigned r_beat[16];

  // Kept as signals of their own so that the assertions sample these bits every cycle instead of
  // copies of every burst queue
  logic w_expect_last  /*verilator public_flat_rd*/;
  logic w_have_burst  /*verilator public_flat_rd*/;
  logic r_expect_last  /*verilator public_flat_rd*/;
  logic r_known_id  /*verilator public_flat_rd*/;
  logic r_reads_open  /*verilator public_flat_rd*/;
  logic ar_id_two_open  /*verilator public_flat_rd*/;

  always_comb begin
    w_have_burst = (aw_len_queue.size() != 0);
    w_expect_last = w_have_burst && (w_beat == int'(aw_len_queue[0]));
    r_expect_last = (ar_len_queue[m_axi_rid].size() != 0)
        && (r_beat[m_axi_rid] == int'(ar_len_queue[m_axi_rid][0]));
    r_known_id = ar_len_queue[m_axi_rid].size() != 0;
    r_reads_open = 1'b0;
    for (int id = 0; id < ReadClients; id++) begin
      if (ar_len_queue[id].size() != 0) r_reads_open = 1'b1;
    end
    ar_id_two_open = ar_len_queue[m_axi_arid].size() >= 2;
  end

  // A beat fits when its ID names a client with a burst open and its RLAST falls where that
  // burst's length puts it. After a stray beat taken while a read was open, the manager takes no
  // host beat at all.
  logic r_fault;
  logic r_fits;
  logic r_stray;
  logic r_checked;
  logic b_fits;
  logic b_stray;
  logic w_fault;

  assign r_fits = m_axi_rvalid && (int'(m_axi_rid) < ReadClients) && r_known_id
      && (m_axi_rlast == r_expect_last) && !r_fault;
  assign r_stray = m_axi_rvalid && !r_fits;
  assign r_checked = m_axi_rvalid && !StrayReads;
  assign b_fits = m_axi_bvalid && (m_axi_bid == '0) && (writes_due != 0) && !w_fault;
  assign b_stray = m_axi_bvalid && !b_fits;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_len_queue.delete();
      w_beat <= 0;
      writes_open <= 0;
      writes_due <= 0;
      r_fault <= 1'b0;
      w_fault <= 1'b0;
      for (int id = 0; id < 16; id++) begin
        ar_len_queue[id].delete();
        r_beat[id] <= 0;
      end
    end else begin
      if (m_axi_wvalid && m_axi_wready && w_have_burst) begin
        if (m_axi_wlast) begin
          void'(aw_len_queue.pop_front());
          w_beat <= 0;
        end else begin
          w_beat <= w_beat + 1;
        end
      end
      if (m_axi_awvalid && m_axi_awready) aw_len_queue.push_back(m_axi_awlen);
      writes_open <= writes_open + ((m_axi_awvalid && m_axi_awready) ? 1 : 0)
          - ((m_axi_bvalid && m_axi_bready && (!StrayResponses || b_fits)) ? 1 : 0);
      writes_due <= writes_due + ((m_axi_wvalid && m_axi_wready && m_axi_wlast) ? 1 : 0)
          - ((b_fits && m_axi_bready) ? 1 : 0);
      if (m_axi_rready && (r_fits || (r_checked && r_known_id))) begin
        if (m_axi_rlast) begin
          void'(ar_len_queue[m_axi_rid].pop_front());
          r_beat[m_axi_rid] <= 0;
        end else begin
          r_beat[m_axi_rid] <= r_beat[m_axi_rid] + 1;
        end
      end
      if (m_axi_arvalid && m_axi_arready) ar_len_queue[m_axi_arid].push_back(m_axi_arlen);
      if (StrayReads && r_stray && r_reads_open) r_fault <= 1'b1;
      // A write is open from its AW load, which shows as AWVALID in the next cycle
      if (StrayResponses && b_stray && (writes_open != 0 || m_axi_awvalid)) w_fault <= 1'b1;
    end
  end

  w_after_aw :
  assert property (m_axi_wvalid |-> w_have_burst);
  w_last :
  assert property (m_axi_wvalid |-> m_axi_wlast == w_expect_last);
  b_after_w :
  assert property (m_axi_bvalid && !StrayResponses |-> writes_due != 0 && m_axi_bid == '0);

  // The host returns only beats that fit, unless the test sends strays on purpose
  r_known :
  assert property (r_checked |-> r_known_id);
  r_last :
  assert property (r_checked |-> m_axi_rlast == r_expect_last);

  // A beat or response that fits nothing is taken, given to no client and reported once
  stray_taken :
  assert property (r_stray |-> m_axi_rready);
  stray_dropped :
  assert property (r_stray && !r_fault |=> axi_client_rd_beat_valid == '0);
  stray_reported :
  assert property (r_stray || b_stray |=> axi_regs_unknown_rid);
  stray_report_only :
  assert property (!r_stray && !b_stray |=> !axi_regs_unknown_rid);
  response_stray_taken :
  assert property (b_stray |-> m_axi_bready);

  // A stray response leaves the write outcomes alone. With no fitting response in a cycle, the
  // next cycle reports no outcome. After a write fault every outcome is an error of the manager's
  // own, and no further write address reaches the host.
  response_stray_dropped :
  assert property (!b_fits && !w_fault |=> !axi_client_wr_done_valid);
  fault_outcome_error :
  assert property (w_fault |=> !axi_client_wr_done_valid || axi_client_wr_done.error);
  fault_write_address_held :
  assert property (w_fault |=> !m_axi_awvalid || $past(m_axi_awvalid));

  // Before a read fault, every beat to a client is a fitting host beat of that client's ID from the
  // cycle before. After one, every beat to a client is an error beat of the manager's own.
  for (genvar c = 0; c < ReadClients; c++) begin : g_beat
    beat_from_host :
    assert property (!r_fault ##1 axi_client_rd_beat_valid[c] |-> $past(
        r_fits && (int'(m_axi_rid) == c)
    ));
  end
  beat_one_client :
  assert property ($onehot0(axi_client_rd_beat_valid));
  fault_beat_error :
  assert property (r_fault |=> axi_client_rd_beat_valid == '0
                   || (axi_client_rd_beat.error && axi_client_rd_beat.resp == AxiRespSlvErr));
  fault_address_held :
  assert property (r_fault |=> !m_axi_arvalid || $past(m_axi_arvalid));

  // Quiet: no client request offered, every burst answered and every W beat sent
  int unsigned reads_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_open <= 0;
    end else begin
      reads_open <= reads_open + int'(m_axi_arvalid && m_axi_arready)
          - int'(m_axi_rready && m_axi_rlast && (r_fits || (r_checked && r_known_id)));
    end
  end

  quiet_nothing_open :
  assert property (axi_client_quiet |-> reads_open == 0 && writes_open == 0 && !w_have_burst
                   && !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid);
  quiet_no_request :
  assert property (axi_client_quiet |-> !(|client_axi_rd_req_valid) && !client_axi_wr_req_valid);
  quiet_stays_silent :
  assert property (axi_client_quiet |=> !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid);
  quiet_not_after_fault :
  assert property (r_fault || w_fault |-> !axi_client_quiet);

  // Client handshakes hold their payload
  for (genvar c = 0; c < ReadClients; c++) begin : g_client
    rd_req_hold :
    assert property (client_axi_rd_req_valid[c] && !axi_client_rd_req_ready[c] |=>
                     client_axi_rd_req_valid[c] && $stable(
        client_axi_rd_req[c]
    ));
    rd_req_size :
    assert property (client_axi_rd_req_valid[c] |-> client_axi_rd_req[c].beats != '0
                     && int'(client_axi_rd_req[c].beats) <= MaxRequestBeats);
  end

  wr_req_hold :
  assert property (client_axi_wr_req_valid && !axi_client_wr_req_ready |=>
                   client_axi_wr_req_valid && $stable(
      client_axi_wr_req
  ));
  wr_data_hold :
  assert property (client_axi_wr_data_valid && !axi_client_wr_data_ready |=>
                   client_axi_wr_data_valid && $stable(
      client_axi_wr_data
  ));

  // Several reads in flight at once must be seen
  cover_reads_overlap :
  cover property (m_axi_arvalid && m_axi_arready && ar_id_two_open);

  logic unused_ok;
  assign unused_ok = ^{MaxOutstanding};

endmodule
