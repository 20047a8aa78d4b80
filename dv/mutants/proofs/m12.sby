# m12: reset value of the request payload register in arl_cmd_fetch set to all ones.
# The proof has two parts that together cover arl_cmd_proc. Each of its three prefetch queues
# (ring, list and release list, with their parameters there) is built twice, original and mutant,
# on the same free inputs, and every output must match, the request payload while its valid is
# high. Two copies of the AXI manager, as arl_cmd_proc sets it up, take the same free inputs except
# the client requests, which may differ wherever their valid is low, and every output must match.
# The requests feed nothing but the manager, so the mutated command processor behaves exactly as
# the original. Storage without reset starts equal in both copies, and every register is compared.
# An index past the end of an array gives an undefined value, which is tied to zero in both copies
# alike.
[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang --top arl_miter arl_pkg.sv arl_ctrl_pkg.sv arl_axi_manager.sv arl_cmd_fetch.sv mutant.sv miter.sv
prep -top arl_miter
memory_map
techmap -map +/techmap.v t:$shiftx
setundef -undriven -zero
opt_clean

[files]
rtl/arl_pkg.sv
rtl/arl_ctrl_pkg.sv
rtl/arl_axi_manager.sv
rtl/arl_cmd_fetch.sv
mutant.sv

[file miter.sv]
`define SAME(path) (u_gold.path == u_gate.path)

// Original and mutant queue on the same inputs
module arl_fetch_pair
  import arl_ctrl_pkg::*;
#(
    parameter int unsigned EntryBeats  = CommandBeats,
    parameter int unsigned Depth       = 4,
    parameter int unsigned PeekEntries = 1
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      first,
    input logic                      run,
    input logic                      restart,
    input logic [ HostAddrWidth-1:0] restart_base,
    input logic [RingIndexWidth-1:0] restart_index,
    input logic [RingIndexWidth-1:0] restart_mask,
    input logic [RingIndexWidth-1:0] limit_index,
    input logic                      axi_fetch_req_ready,
    input logic                      axi_fetch_beat_valid,
    input host_read_beat_t           axi_fetch_beat,
    input logic                      entry_pop
);

  typedef struct packed {
    logic                                                   fetch_axi_req_valid;
    host_request_t                                          fetch_axi_req;
    logic                                                   entry_valid;
    logic [EntryBeats*HostDataWidth-1:0]                    entry_data;
    logic                                                   entry_error;
    logic [1:0]                                             entry_resp;
    logic [HostAddrWidth-1:0]                               entry_error_addr;
    logic [$clog2(Depth+1)-1:0]                             entry_count;
    logic [PeekEntries-1:0][HostDataWidth-1:0]              peek_header;
    logic [PeekEntries-1:0]                                 peek_error;
    logic [PeekEntries-1:0][1:0]                            peek_resp;
    logic [PeekEntries-1:0][HostAddrWidth-1:0]              peek_error_addr;
  } outputs_t;

  outputs_t gold;
  outputs_t gate;

  arl_cmd_fetch #(
      .EntryBeats (EntryBeats),
      .Depth      (Depth),
      .PeekEntries(PeekEntries)
  ) u_gold (
      .clk, .rst_n, .run, .restart, .restart_base, .restart_index, .restart_mask, .limit_index,
      .axi_fetch_req_ready, .axi_fetch_beat_valid, .axi_fetch_beat, .entry_pop,
      .fetch_axi_req_valid(gold.fetch_axi_req_valid),
      .fetch_axi_req      (gold.fetch_axi_req),
      .entry_valid        (gold.entry_valid),
      .entry_data         (gold.entry_data),
      .entry_error        (gold.entry_error),
      .entry_resp         (gold.entry_resp),
      .entry_error_addr   (gold.entry_error_addr),
      .entry_count        (gold.entry_count),
      .peek_header        (gold.peek_header),
      .peek_error         (gold.peek_error),
      .peek_resp          (gold.peek_resp),
      .peek_error_addr    (gold.peek_error_addr)
  );

  arl_cmd_fetch_mutant #(
      .EntryBeats (EntryBeats),
      .Depth      (Depth),
      .PeekEntries(PeekEntries)
  ) u_gate (
      .clk, .rst_n, .run, .restart, .restart_base, .restart_index, .restart_mask, .limit_index,
      .axi_fetch_req_ready, .axi_fetch_beat_valid, .axi_fetch_beat, .entry_pop,
      .fetch_axi_req_valid(gate.fetch_axi_req_valid),
      .fetch_axi_req      (gate.fetch_axi_req),
      .entry_valid        (gate.entry_valid),
      .entry_data         (gate.entry_data),
      .entry_error        (gate.entry_error),
      .entry_resp         (gate.entry_resp),
      .entry_error_addr   (gate.entry_error_addr),
      .entry_count        (gate.entry_count),
      .peek_header        (gate.peek_header),
      .peek_error         (gate.peek_error),
      .peek_resp          (gate.peek_resp),
      .peek_error_addr    (gate.peek_error_addr)
  );

  // Equal power-up contents of the entry storage
  always_comb begin
    if (first) begin
      assume (`SAME(error_q));
      for (int i = 0; i < Depth; i++) begin
        assume (`SAME(data_q[i]));
        assume (`SAME(resp_q[i]));
        assume (`SAME(error_addr_q[i]));
      end
    end
  end

  // Ports, the request payload only with its valid
  always_comb begin
    assert (gold.fetch_axi_req_valid == gate.fetch_axi_req_valid);
    if (gold.fetch_axi_req_valid) assert (gold.fetch_axi_req == gate.fetch_axi_req);
    assert (gold.entry_valid == gate.entry_valid);
    assert (gold.entry_data == gate.entry_data);
    assert (gold.entry_error == gate.entry_error);
    assert (gold.entry_resp == gate.entry_resp);
    assert (gold.entry_error_addr == gate.entry_error_addr);
    assert (gold.entry_count == gate.entry_count);
    assert (gold.peek_header == gate.peek_header);
    assert (gold.peek_error == gate.peek_error);
    assert (gold.peek_resp == gate.peek_resp);
    assert (gold.peek_error_addr == gate.peek_error_addr);
  end

  // Registers, the one the mutant changes only with its valid
  always_comb begin
    assert (`SAME(base_q));
    assert (`SAME(mask_q));
    assert (`SAME(index_q));
    assert (`SAME(addr_q));
    assert (`SAME(count_q));
    assert (`SAME(reserved_q));
    assert (`SAME(inflight_q));
    assert (`SAME(discard_q));
    assert (`SAME(chunk_q));
    assert (`SAME(chunk_valid_q));
    assert (`SAME(req_valid_q));
    if (u_gold.req_valid_q) assert (`SAME(req_q));
    assert (`SAME(write_ptr_q));
    assert (`SAME(read_ptr_q));
    assert (u_gold.write_ptr_q < Depth);
    assert (u_gold.read_ptr_q < Depth);
    assert (`SAME(beat_q));
    assert (`SAME(error_q));
    for (int i = 0; i < Depth; i++) begin
      assert (`SAME(data_q[i]));
      assert (`SAME(resp_q[i]));
      assert (`SAME(error_addr_q[i]));
    end
  end

endmodule

// Two managers whose client requests may differ only while their valid is low
module arl_manager_pair
  import arl_ctrl_pkg::*;
#(
    parameter int unsigned ReadClients    = 3,
    parameter int unsigned MaxBurstBeats  = 16,
    parameter int unsigned MaxOutstanding = 8
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    first,
    input logic            [    ReadClients-1:0]   client_axi_rd_req_valid,
    input host_request_t   [    ReadClients-1:0]   gold_rd_req,
    input host_request_t   [    ReadClients-1:0]   gate_rd_req,
    input logic                                    client_axi_wr_req_valid,
    input host_request_t                           client_axi_wr_req,
    input logic                                    client_axi_wr_data_valid,
    input logic            [  HostDataWidth-1:0]   client_axi_wr_data,
    input logic                                    m_axi_awready,
    input logic                                    m_axi_wready,
    input logic            [                3:0]   m_axi_bid,
    input logic            [                1:0]   m_axi_bresp,
    input logic                                    m_axi_bvalid,
    input logic                                    m_axi_arready,
    input logic            [                3:0]   m_axi_rid,
    input logic            [  HostDataWidth-1:0]   m_axi_rdata,
    input logic            [                1:0]   m_axi_rresp,
    input logic                                    m_axi_rlast,
    input logic                                    m_axi_rvalid
);

  typedef struct packed {
    logic [ReadClients-1:0]   axi_client_rd_req_ready;
    logic [ReadClients-1:0]   axi_client_rd_beat_valid;
    host_read_beat_t          axi_client_rd_beat;
    logic                     axi_client_wr_req_ready;
    logic                     axi_client_wr_data_ready;
    logic                     axi_client_wr_done_valid;
    host_write_done_t         axi_client_wr_done;
    logic                     axi_client_quiet;
    logic                     axi_regs_unknown_rid;
    logic [3:0]               m_axi_awid;
    logic [HostAddrWidth-1:0] m_axi_awaddr;
    logic [7:0]               m_axi_awlen;
    logic [2:0]               m_axi_awsize;
    logic [1:0]               m_axi_awburst;
    logic                     m_axi_awvalid;
    logic [HostDataWidth-1:0] m_axi_wdata;
    logic [HostBeatBytes-1:0] m_axi_wstrb;
    logic                     m_axi_wlast;
    logic                     m_axi_wvalid;
    logic                     m_axi_bready;
    logic [3:0]               m_axi_arid;
    logic [HostAddrWidth-1:0] m_axi_araddr;
    logic [7:0]               m_axi_arlen;
    logic [2:0]               m_axi_arsize;
    logic [1:0]               m_axi_arburst;
    logic                     m_axi_arvalid;
    logic                     m_axi_rready;
  } outputs_t;

  outputs_t gold;
  outputs_t gate;

  arl_axi_manager #(
      .ReadClients   (ReadClients),
      .MaxBurstBeats (MaxBurstBeats),
      .MaxOutstanding(MaxOutstanding)
  ) u_gold (
      .clk, .rst_n, .client_axi_rd_req_valid, .client_axi_wr_req_valid, .client_axi_wr_req,
      .client_axi_wr_data_valid, .client_axi_wr_data, .m_axi_awready, .m_axi_wready, .m_axi_bid,
      .m_axi_bresp, .m_axi_bvalid, .m_axi_arready, .m_axi_rid, .m_axi_rdata, .m_axi_rresp,
      .m_axi_rlast, .m_axi_rvalid,
      .client_axi_rd_req       (gold_rd_req),
      .axi_client_rd_req_ready (gold.axi_client_rd_req_ready),
      .axi_client_rd_beat_valid(gold.axi_client_rd_beat_valid),
      .axi_client_rd_beat      (gold.axi_client_rd_beat),
      .axi_client_wr_req_ready (gold.axi_client_wr_req_ready),
      .axi_client_wr_data_ready(gold.axi_client_wr_data_ready),
      .axi_client_wr_done_valid(gold.axi_client_wr_done_valid),
      .axi_client_wr_done      (gold.axi_client_wr_done),
      .axi_client_quiet        (gold.axi_client_quiet),
      .axi_regs_unknown_rid    (gold.axi_regs_unknown_rid),
      .m_axi_awid              (gold.m_axi_awid),
      .m_axi_awaddr            (gold.m_axi_awaddr),
      .m_axi_awlen             (gold.m_axi_awlen),
      .m_axi_awsize            (gold.m_axi_awsize),
      .m_axi_awburst           (gold.m_axi_awburst),
      .m_axi_awvalid           (gold.m_axi_awvalid),
      .m_axi_wdata             (gold.m_axi_wdata),
      .m_axi_wstrb             (gold.m_axi_wstrb),
      .m_axi_wlast             (gold.m_axi_wlast),
      .m_axi_wvalid            (gold.m_axi_wvalid),
      .m_axi_bready            (gold.m_axi_bready),
      .m_axi_arid              (gold.m_axi_arid),
      .m_axi_araddr            (gold.m_axi_araddr),
      .m_axi_arlen             (gold.m_axi_arlen),
      .m_axi_arsize            (gold.m_axi_arsize),
      .m_axi_arburst           (gold.m_axi_arburst),
      .m_axi_arvalid           (gold.m_axi_arvalid),
      .m_axi_rready            (gold.m_axi_rready)
  );

  arl_axi_manager #(
      .ReadClients   (ReadClients),
      .MaxBurstBeats (MaxBurstBeats),
      .MaxOutstanding(MaxOutstanding)
  ) u_gate (
      .clk, .rst_n, .client_axi_rd_req_valid, .client_axi_wr_req_valid, .client_axi_wr_req,
      .client_axi_wr_data_valid, .client_axi_wr_data, .m_axi_awready, .m_axi_wready, .m_axi_bid,
      .m_axi_bresp, .m_axi_bvalid, .m_axi_arready, .m_axi_rid, .m_axi_rdata, .m_axi_rresp,
      .m_axi_rlast, .m_axi_rvalid,
      .client_axi_rd_req       (gate_rd_req),
      .axi_client_rd_req_ready (gate.axi_client_rd_req_ready),
      .axi_client_rd_beat_valid(gate.axi_client_rd_beat_valid),
      .axi_client_rd_beat      (gate.axi_client_rd_beat),
      .axi_client_wr_req_ready (gate.axi_client_wr_req_ready),
      .axi_client_wr_data_ready(gate.axi_client_wr_data_ready),
      .axi_client_wr_done_valid(gate.axi_client_wr_done_valid),
      .axi_client_wr_done      (gate.axi_client_wr_done),
      .axi_client_quiet        (gate.axi_client_quiet),
      .axi_regs_unknown_rid    (gate.axi_regs_unknown_rid),
      .m_axi_awid              (gate.m_axi_awid),
      .m_axi_awaddr            (gate.m_axi_awaddr),
      .m_axi_awlen             (gate.m_axi_awlen),
      .m_axi_awsize            (gate.m_axi_awsize),
      .m_axi_awburst           (gate.m_axi_awburst),
      .m_axi_awvalid           (gate.m_axi_awvalid),
      .m_axi_wdata             (gate.m_axi_wdata),
      .m_axi_wstrb             (gate.m_axi_wstrb),
      .m_axi_wlast             (gate.m_axi_wlast),
      .m_axi_wvalid            (gate.m_axi_wvalid),
      .m_axi_bready            (gate.m_axi_bready),
      .m_axi_arid              (gate.m_axi_arid),
      .m_axi_araddr            (gate.m_axi_araddr),
      .m_axi_arlen             (gate.m_axi_arlen),
      .m_axi_arsize            (gate.m_axi_arsize),
      .m_axi_arburst           (gate.m_axi_arburst),
      .m_axi_arvalid           (gate.m_axi_arvalid),
      .m_axi_rready            (gate.m_axi_rready)
  );

  // Requests agree wherever they are offered
  always_comb begin
    for (int c = 0; c < ReadClients; c++) begin
      if (client_axi_rd_req_valid[c]) assume (gold_rd_req[c] == gate_rd_req[c]);
    end
  end

  // Equal power-up contents of the storage without reset
  always_comb begin
    if (first) begin
      assume (`SAME(beat_q));
      assume (`SAME(w_data_q));
      for (int i = 0; i < MaxOutstanding; i++) begin
        for (int c = 0; c < ReadClients; c++) begin
          assume (`SAME(rd_burst_addr_q[c][i]));
          assume (`SAME(rd_burst_len_q[c][i]));
        end
        assume (`SAME(b_record_q[i]));
        assume (`SAME(w_len_q[i]));
        assume (`SAME(w_silent_burst_q[i]));
      end
    end
  end

  // Ports and registers
  always_comb begin
    assert (gold == gate);
    assert (`SAME(rd_active_q));
    assert (`SAME(rd_addr_q));
    assert (`SAME(rd_beats_q));
    assert (`SAME(rd_count_q));
    assert (`SAME(rd_open_q));
    assert (`SAME(rd_fault_q));
    assert (`SAME(rd_push_ptr_q));
    assert (`SAME(rd_pop_ptr_q));
    assert (`SAME(rd_beat_offset_q));
    assert (`SAME(ar_valid_q));
    assert (`SAME(ar_client_q));
    assert (`SAME(ar_addr_q));
    assert (`SAME(ar_len_q));
    assert (`SAME(rr_next_q));
    assert (`SAME(beat_valid_q));
    assert (`SAME(unknown_rid_q));
    assert (`SAME(beat_q));
    assert (`SAME(wr_active_q));
    assert (`SAME(wr_addr_q));
    assert (`SAME(wr_beats_q));
    assert (`SAME(aw_valid_q));
    assert (`SAME(aw_silent_q));
    assert (`SAME(aw_addr_q));
    assert (`SAME(aw_len_q));
    assert (`SAME(b_count_q));
    assert (`SAME(b_due_q));
    assert (`SAME(wr_fault_q));
    assert (`SAME(b_push_ptr_q));
    assert (`SAME(b_pop_ptr_q));
    assert (`SAME(w_count_q));
    assert (`SAME(w_push_ptr_q));
    assert (`SAME(w_pop_ptr_q));
    assert (`SAME(w_beat_q));
    assert (`SAME(w_valid_q));
    assert (`SAME(w_silent_q));
    assert (`SAME(w_last_q));
    assert (`SAME(w_data_q));
    assert (`SAME(done_valid_q));
    assert (`SAME(done_q));
    assert (`SAME(outcome_q));
    for (int i = 0; i < MaxOutstanding; i++) begin
      for (int c = 0; c < ReadClients; c++) begin
        assert (`SAME(rd_burst_addr_q[c][i]));
        assert (`SAME(rd_burst_len_q[c][i]));
      end
      assert (`SAME(b_record_q[i]));
      assert (`SAME(w_len_q[i]));
      assert (`SAME(w_silent_burst_q[i]));
    end
  end

endmodule

module arl_miter
  import arl_ctrl_pkg::*;
(
    input logic                                   clk,
    input logic                                   rst_n,
    input logic            [                 2:0] run,
    input logic            [                 2:0] restart,
    input logic            [ HostAddrWidth-1:0]   restart_base,
    input logic            [RingIndexWidth-1:0]   restart_index,
    input logic            [RingIndexWidth-1:0]   restart_mask,
    input logic            [RingIndexWidth-1:0]   limit_index,
    input logic            [                 2:0] axi_fetch_req_ready,
    input logic            [                 2:0] axi_fetch_beat_valid,
    input host_read_beat_t                        axi_fetch_beat,
    input logic            [                 2:0] entry_pop,
    input logic            [                 2:0] client_axi_rd_req_valid,
    input host_request_t   [                 2:0] gold_rd_req,
    input host_request_t   [                 2:0] gate_rd_req,
    input logic                                   client_axi_wr_req_valid,
    input host_request_t                          client_axi_wr_req,
    input logic                                   client_axi_wr_data_valid,
    input logic            [  HostDataWidth-1:0]  client_axi_wr_data,
    input logic                                   m_axi_awready,
    input logic                                   m_axi_wready,
    input logic            [                 3:0] m_axi_bid,
    input logic            [                 1:0] m_axi_bresp,
    input logic                                   m_axi_bvalid,
    input logic                                   m_axi_arready,
    input logic            [                 3:0] m_axi_rid,
    input logic            [  HostDataWidth-1:0]  m_axi_rdata,
    input logic            [                 1:0] m_axi_rresp,
    input logic                                   m_axi_rlast,
    input logic                                   m_axi_rvalid
);

  // Start in reset
  logic first_q = 1'b1;
  always_ff @(posedge clk) first_q <= 1'b0;
  always_comb if (first_q) assume (!rst_n);

  // Queues with the parameters of arl_cmd_proc
  arl_fetch_pair #(
      .EntryBeats (CommandBeats),
      .Depth      (4),
      .PeekEntries(1)
  ) u_ring (
      .clk, .rst_n, .first(first_q), .restart_base, .restart_index, .restart_mask, .limit_index,
      .axi_fetch_beat,
      .run                 (run[0]),
      .restart             (restart[0]),
      .axi_fetch_req_ready (axi_fetch_req_ready[0]),
      .axi_fetch_beat_valid(axi_fetch_beat_valid[0]),
      .entry_pop           (entry_pop[0])
  );

  arl_fetch_pair #(
      .EntryBeats (ListEntryBeats),
      .Depth      (6),
      .PeekEntries(MaxCommitTargets)
  ) u_list (
      .clk, .rst_n, .first(first_q), .restart_base, .restart_index, .restart_mask, .limit_index,
      .axi_fetch_beat,
      .run                 (run[1]),
      .restart             (restart[1]),
      .axi_fetch_req_ready (axi_fetch_req_ready[1]),
      .axi_fetch_beat_valid(axi_fetch_beat_valid[1]),
      .entry_pop           (entry_pop[1])
  );

  arl_fetch_pair #(
      .EntryBeats (1),
      .Depth      (8),
      .PeekEntries(1)
  ) u_release (
      .clk, .rst_n, .first(first_q), .restart_base, .restart_index, .restart_mask, .limit_index,
      .axi_fetch_beat,
      .run                 (run[2]),
      .restart             (restart[2]),
      .axi_fetch_req_ready (axi_fetch_req_ready[2]),
      .axi_fetch_beat_valid(axi_fetch_beat_valid[2]),
      .entry_pop           (entry_pop[2])
  );

  arl_manager_pair #(
      .ReadClients   (3),
      .MaxBurstBeats (16),
      .MaxOutstanding(8)
  ) u_manager (
      .clk, .rst_n, .first(first_q), .client_axi_rd_req_valid, .gold_rd_req, .gate_rd_req,
      .client_axi_wr_req_valid, .client_axi_wr_req, .client_axi_wr_data_valid,
      .client_axi_wr_data, .m_axi_awready, .m_axi_wready, .m_axi_bid, .m_axi_bresp, .m_axi_bvalid,
      .m_axi_arready, .m_axi_rid, .m_axi_rdata, .m_axi_rresp, .m_axi_rlast, .m_axi_rvalid
  );

endmodule
