# m12: reset value of the request payload register in arl_cmd_fetch set to all ones.
# The request path of arl_cmd_proc (ring queue, list queue and the AXI manager they share) is built
# twice, once with original and once with mutant queues, and driven by the same free inputs. Every
# output towards the executor, the completion writer and AXI is compared. Storage without reset
# starts equal in both copies. The payload register may differ only while its valid is low.
[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang --top arl_miter arl_pkg.sv arl_ctrl_pkg.sv arl_axi_manager.sv arl_cmd_fetch.sv mutant.sv miter.sv
prep -top arl_miter

[files]
rtl/arl_pkg.sv
rtl/arl_ctrl_pkg.sv
rtl/arl_axi_manager.sv
rtl/arl_cmd_fetch.sv
mutant.sv

[file miter.sv]
// Inputs of one prefetch queue
typedef struct packed {
  logic                                    run;
  logic                                    restart;
  logic [arl_ctrl_pkg::HostAddrWidth-1:0]  restart_base;
  logic [arl_ctrl_pkg::RingIndexWidth-1:0] restart_index;
  logic [arl_ctrl_pkg::RingIndexWidth-1:0] restart_mask;
  logic [arl_ctrl_pkg::RingIndexWidth-1:0] limit_index;
  logic                                    entry_pop;
} fetch_inputs_t;

// Queue as in arl_cmd_proc, original or mutant
module arl_fetch_side
  import arl_ctrl_pkg::*;
#(
    parameter bit          Mutant      = 1'b0,
    parameter int unsigned EntryBeats  = CommandBeats,
    parameter int unsigned Depth       = 4,
    parameter int unsigned PeekEntries = 1
) (
    input  logic                                                   clk,
    input  logic                                                   rst_n,
    input  fetch_inputs_t                                          control,
    output logic                                                   fetch_axi_req_valid,
    input  logic                                                   axi_fetch_req_ready,
    output host_request_t                                          fetch_axi_req,
    input  logic                                                   axi_fetch_beat_valid,
    input  host_read_beat_t                                        axi_fetch_beat,
    output logic [EntryBeats*HostDataWidth+HostAddrWidth+3+3-1:0]  entry,
    output logic [PeekEntries-1:0][HostDataWidth+HostAddrWidth+3-1:0] peek
);
  logic [EntryBeats*HostDataWidth-1:0] entry_data;
  logic entry_valid, entry_error;
  logic [1:0] entry_resp;
  logic [HostAddrWidth-1:0] entry_error_addr;
  logic [2:0] entry_count;
  logic [PeekEntries-1:0][HostDataWidth-1:0] peek_header;
  logic [PeekEntries-1:0] peek_error;
  logic [PeekEntries-1:0][1:0] peek_resp;
  logic [PeekEntries-1:0][HostAddrWidth-1:0] peek_error_addr;

  if (Mutant) begin : g_fetch
    arl_cmd_fetch_mutant #(.EntryBeats(EntryBeats), .Depth(Depth), .PeekEntries(PeekEntries)) u (
        .clk, .rst_n, .run(control.run), .restart(control.restart),
        .restart_base(control.restart_base), .restart_index(control.restart_index),
        .restart_mask(control.restart_mask), .limit_index(control.limit_index),
        .fetch_axi_req_valid, .axi_fetch_req_ready, .fetch_axi_req, .axi_fetch_beat_valid,
        .axi_fetch_beat, .entry_valid, .entry_data, .entry_error, .entry_resp, .entry_error_addr,
        .entry_pop(control.entry_pop), .entry_count, .peek_header, .peek_error, .peek_resp,
        .peek_error_addr);
  end else begin : g_fetch
    arl_cmd_fetch #(.EntryBeats(EntryBeats), .Depth(Depth), .PeekEntries(PeekEntries)) u (
        .clk, .rst_n, .run(control.run), .restart(control.restart),
        .restart_base(control.restart_base), .restart_index(control.restart_index),
        .restart_mask(control.restart_mask), .limit_index(control.limit_index),
        .fetch_axi_req_valid, .axi_fetch_req_ready, .fetch_axi_req, .axi_fetch_beat_valid,
        .axi_fetch_beat, .entry_valid, .entry_data, .entry_error, .entry_resp, .entry_error_addr,
        .entry_pop(control.entry_pop), .entry_count, .peek_header, .peek_error, .peek_resp,
        .peek_error_addr);
  end

  assign entry = {entry_valid, entry_data, entry_error, entry_resp, entry_error_addr, entry_count};
  for (genvar i = 0; i < PeekEntries; i++) begin : g_peek
    assign peek[i] = {peek_header[i], peek_error[i], peek_resp[i], peek_error_addr[i]};
  end
endmodule

// Both queues and the AXI manager
module arl_request_path
  import arl_ctrl_pkg::*;
#(
    parameter bit Mutant = 1'b0
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  fetch_inputs_t                   ring_control,
    input  fetch_inputs_t                   list_control,
    input  logic                            client_axi_wr_req_valid,
    input  host_request_t                   client_axi_wr_req,
    input  logic                            client_axi_wr_data_valid,
    input  logic [       HostDataWidth-1:0] client_axi_wr_data,
    input  logic                            m_axi_awready,
    input  logic                            m_axi_wready,
    input  logic [                     3:0] m_axi_bid,
    input  logic [                     1:0] m_axi_bresp,
    input  logic                            m_axi_bvalid,
    input  logic                            m_axi_arready,
    input  logic [                     3:0] m_axi_rid,
    input  logic [       HostDataWidth-1:0] m_axi_rdata,
    input  logic [                     1:0] m_axi_rresp,
    input  logic                            m_axi_rlast,
    input  logic                            m_axi_rvalid,
    output logic [                  4095:0] outputs
);
  logic            [1:0] rd_req_valid;
  logic            [1:0] rd_req_ready;
  host_request_t   [1:0] rd_req;
  logic            [1:0] rd_beat_valid;
  host_read_beat_t       rd_beat;

  logic [CommandBeats*HostDataWidth+HostAddrWidth+5:0] ring_entry;
  logic [0:0][HostDataWidth+HostAddrWidth+2:0] ring_peek;
  logic [ListEntryBeats*HostDataWidth+HostAddrWidth+5:0] list_entry;
  logic [MaxCommitTargets-1:0][HostDataWidth+HostAddrWidth+2:0] list_peek;

  logic wr_req_ready, wr_data_ready, wr_done_valid;
  host_write_done_t wr_done;
  logic [3:0] awid, arid;
  logic [HostAddrWidth-1:0] awaddr, araddr;
  logic [7:0] awlen, arlen;
  logic [2:0] awsize, arsize;
  logic [1:0] awburst, arburst;
  logic awvalid, wlast, wvalid, bready, arvalid, rready;
  logic [HostDataWidth-1:0] wdata;
  logic [HostBeatBytes-1:0] wstrb;

  arl_axi_manager u_axi_manager (
      .clk, .rst_n, .client_axi_rd_req_valid(rd_req_valid),
      .axi_client_rd_req_ready(rd_req_ready), .client_axi_rd_req(rd_req),
      .axi_client_rd_beat_valid(rd_beat_valid), .axi_client_rd_beat(rd_beat),
      .client_axi_wr_req_valid, .axi_client_wr_req_ready(wr_req_ready), .client_axi_wr_req,
      .client_axi_wr_data_valid, .axi_client_wr_data_ready(wr_data_ready), .client_axi_wr_data,
      .axi_client_wr_done_valid(wr_done_valid), .axi_client_wr_done(wr_done),
      .m_axi_awid(awid), .m_axi_awaddr(awaddr), .m_axi_awlen(awlen), .m_axi_awsize(awsize),
      .m_axi_awburst(awburst), .m_axi_awvalid(awvalid), .m_axi_awready, .m_axi_wdata(wdata),
      .m_axi_wstrb(wstrb), .m_axi_wlast(wlast), .m_axi_wvalid(wvalid), .m_axi_wready,
      .m_axi_bid, .m_axi_bresp, .m_axi_bvalid, .m_axi_bready(bready), .m_axi_arid(arid),
      .m_axi_araddr(araddr), .m_axi_arlen(arlen), .m_axi_arsize(arsize),
      .m_axi_arburst(arburst), .m_axi_arvalid(arvalid), .m_axi_arready, .m_axi_rid,
      .m_axi_rdata, .m_axi_rresp, .m_axi_rlast, .m_axi_rvalid, .m_axi_rready(rready)
  );

  arl_fetch_side #(
      .Mutant(Mutant), .EntryBeats(CommandBeats), .Depth(4), .PeekEntries(1)
  ) u_ring (
      .clk, .rst_n, .control(ring_control), .fetch_axi_req_valid(rd_req_valid[0]),
      .axi_fetch_req_ready(rd_req_ready[0]), .fetch_axi_req(rd_req[0]),
      .axi_fetch_beat_valid(rd_beat_valid[0]), .axi_fetch_beat(rd_beat), .entry(ring_entry),
      .peek(ring_peek)
  );

  arl_fetch_side #(
      .Mutant(Mutant), .EntryBeats(ListEntryBeats), .Depth(6), .PeekEntries(MaxCommitTargets)
  ) u_list (
      .clk, .rst_n, .control(list_control), .fetch_axi_req_valid(rd_req_valid[1]),
      .axi_fetch_req_ready(rd_req_ready[1]), .fetch_axi_req(rd_req[1]),
      .axi_fetch_beat_valid(rd_beat_valid[1]), .axi_fetch_beat(rd_beat), .entry(list_entry),
      .peek(list_peek)
  );

  assign outputs = 4096'({ring_entry, ring_peek, list_entry, list_peek, wr_req_ready,
      wr_data_ready, wr_done_valid, wr_done, awid, awaddr, awlen, awsize, awburst, awvalid, wdata,
      wstrb, wlast, wvalid, bready, arid, araddr, arlen, arsize, arburst, arvalid, rready});
endmodule

module arl_miter
  import arl_ctrl_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input fetch_inputs_t            ring_control,
    input fetch_inputs_t            list_control,
    input logic                     client_axi_wr_req_valid,
    input host_request_t            client_axi_wr_req,
    input logic                     client_axi_wr_data_valid,
    input logic [HostDataWidth-1:0] client_axi_wr_data,
    input logic                     m_axi_awready,
    input logic                     m_axi_wready,
    input logic [              3:0] m_axi_bid,
    input logic [              1:0] m_axi_bresp,
    input logic                     m_axi_bvalid,
    input logic                     m_axi_arready,
    input logic [              3:0] m_axi_rid,
    input logic [HostDataWidth-1:0] m_axi_rdata,
    input logic [              1:0] m_axi_rresp,
    input logic                     m_axi_rlast,
    input logic                     m_axi_rvalid
);
  logic [4095:0] gold;
  logic [4095:0] gate;

  arl_request_path #(.Mutant(1'b0)) u_gold (
      .clk, .rst_n, .ring_control, .list_control, .client_axi_wr_req_valid, .client_axi_wr_req,
      .client_axi_wr_data_valid, .client_axi_wr_data, .m_axi_awready, .m_axi_wready, .m_axi_bid,
      .m_axi_bresp, .m_axi_bvalid, .m_axi_arready, .m_axi_rid, .m_axi_rdata, .m_axi_rresp,
      .m_axi_rlast, .m_axi_rvalid, .outputs(gold)
  );

  arl_request_path #(.Mutant(1'b1)) u_gate (
      .clk, .rst_n, .ring_control, .list_control, .client_axi_wr_req_valid, .client_axi_wr_req,
      .client_axi_wr_data_valid, .client_axi_wr_data, .m_axi_awready, .m_axi_wready, .m_axi_bid,
      .m_axi_bresp, .m_axi_bvalid, .m_axi_arready, .m_axi_rid, .m_axi_rdata, .m_axi_rresp,
      .m_axi_rlast, .m_axi_rvalid, .outputs(gate)
  );

  // Start in reset, with equal power-up contents of the storage without reset
  logic first_q = 1'b1;
  always_ff @(posedge clk) first_q <= 1'b0;
  always_comb begin
    if (first_q) begin
      assume (!rst_n);
      assume (u_gold.u_axi_manager.beat_q == u_gate.u_axi_manager.beat_q);
      assume (u_gold.u_axi_manager.w_data_q == u_gate.u_axi_manager.w_data_q);
      for (int i = 0; i < 8; i++) begin
        assume (u_gold.u_axi_manager.rd_burst_addr_q[0][i]
            == u_gate.u_axi_manager.rd_burst_addr_q[0][i]);
        assume (u_gold.u_axi_manager.rd_burst_addr_q[1][i]
            == u_gate.u_axi_manager.rd_burst_addr_q[1][i]);
        assume (u_gold.u_axi_manager.b_record_q[i] == u_gate.u_axi_manager.b_record_q[i]);
        assume (u_gold.u_axi_manager.w_len_q[i] == u_gate.u_axi_manager.w_len_q[i]);
      end
      for (int i = 0; i < 4; i++) begin
        assume (u_gold.u_ring.g_fetch.u.data_q[i] == u_gate.u_ring.g_fetch.u.data_q[i]);
        assume (u_gold.u_ring.g_fetch.u.resp_q[i] == u_gate.u_ring.g_fetch.u.resp_q[i]);
        assume (u_gold.u_ring.g_fetch.u.error_addr_q[i]
            == u_gate.u_ring.g_fetch.u.error_addr_q[i]);
      end
      assume (u_gold.u_ring.g_fetch.u.error_q == u_gate.u_ring.g_fetch.u.error_q);
      for (int i = 0; i < 6; i++) begin
        assume (u_gold.u_list.g_fetch.u.data_q[i] == u_gate.u_list.g_fetch.u.data_q[i]);
        assume (u_gold.u_list.g_fetch.u.resp_q[i] == u_gate.u_list.g_fetch.u.resp_q[i]);
        assume (u_gold.u_list.g_fetch.u.error_addr_q[i]
            == u_gate.u_list.g_fetch.u.error_addr_q[i]);
      end
      assume (u_gold.u_list.g_fetch.u.error_q == u_gate.u_list.g_fetch.u.error_q);
    end
  end

  // Ports
  always_comb assert (gold == gate);

  // Manager state
  always_comb begin
    assert (u_gold.u_axi_manager.rd_active_q == u_gate.u_axi_manager.rd_active_q);
    assert (u_gold.u_axi_manager.rd_addr_q == u_gate.u_axi_manager.rd_addr_q);
    assert (u_gold.u_axi_manager.rd_beats_q == u_gate.u_axi_manager.rd_beats_q);
    assert (u_gold.u_axi_manager.rd_count_q == u_gate.u_axi_manager.rd_count_q);
    assert (u_gold.u_axi_manager.rd_push_ptr_q == u_gate.u_axi_manager.rd_push_ptr_q);
    assert (u_gold.u_axi_manager.rd_pop_ptr_q == u_gate.u_axi_manager.rd_pop_ptr_q);
    assert (u_gold.u_axi_manager.rd_beat_offset_q == u_gate.u_axi_manager.rd_beat_offset_q);
    assert (u_gold.u_axi_manager.ar_valid_q == u_gate.u_axi_manager.ar_valid_q);
    assert (u_gold.u_axi_manager.ar_client_q == u_gate.u_axi_manager.ar_client_q);
    assert (u_gold.u_axi_manager.ar_addr_q == u_gate.u_axi_manager.ar_addr_q);
    assert (u_gold.u_axi_manager.ar_len_q == u_gate.u_axi_manager.ar_len_q);
    assert (u_gold.u_axi_manager.rr_next_q == u_gate.u_axi_manager.rr_next_q);
    assert (u_gold.u_axi_manager.beat_valid_q == u_gate.u_axi_manager.beat_valid_q);
    assert (u_gold.u_axi_manager.beat_q == u_gate.u_axi_manager.beat_q);
    assert (u_gold.u_axi_manager.wr_active_q == u_gate.u_axi_manager.wr_active_q);
    assert (u_gold.u_axi_manager.wr_addr_q == u_gate.u_axi_manager.wr_addr_q);
    assert (u_gold.u_axi_manager.wr_beats_q == u_gate.u_axi_manager.wr_beats_q);
    assert (u_gold.u_axi_manager.aw_valid_q == u_gate.u_axi_manager.aw_valid_q);
    assert (u_gold.u_axi_manager.aw_addr_q == u_gate.u_axi_manager.aw_addr_q);
    assert (u_gold.u_axi_manager.aw_len_q == u_gate.u_axi_manager.aw_len_q);
    assert (u_gold.u_axi_manager.b_count_q == u_gate.u_axi_manager.b_count_q);
    assert (u_gold.u_axi_manager.b_push_ptr_q == u_gate.u_axi_manager.b_push_ptr_q);
    assert (u_gold.u_axi_manager.b_pop_ptr_q == u_gate.u_axi_manager.b_pop_ptr_q);
    assert (u_gold.u_axi_manager.w_count_q == u_gate.u_axi_manager.w_count_q);
    assert (u_gold.u_axi_manager.w_push_ptr_q == u_gate.u_axi_manager.w_push_ptr_q);
    assert (u_gold.u_axi_manager.w_pop_ptr_q == u_gate.u_axi_manager.w_pop_ptr_q);
    assert (u_gold.u_axi_manager.w_beat_q == u_gate.u_axi_manager.w_beat_q);
    assert (u_gold.u_axi_manager.w_valid_q == u_gate.u_axi_manager.w_valid_q);
    assert (u_gold.u_axi_manager.w_last_q == u_gate.u_axi_manager.w_last_q);
    assert (u_gold.u_axi_manager.w_data_q == u_gate.u_axi_manager.w_data_q);
    assert (u_gold.u_axi_manager.done_valid_q == u_gate.u_axi_manager.done_valid_q);
    assert (u_gold.u_axi_manager.done_q == u_gate.u_axi_manager.done_q);
    assert (u_gold.u_axi_manager.outcome_q == u_gate.u_axi_manager.outcome_q);
    for (int i = 0; i < 8; i++) begin
      assert (u_gold.u_axi_manager.rd_burst_addr_q[0][i]
          == u_gate.u_axi_manager.rd_burst_addr_q[0][i]);
      assert (u_gold.u_axi_manager.rd_burst_addr_q[1][i]
          == u_gate.u_axi_manager.rd_burst_addr_q[1][i]);
      assert (u_gold.u_axi_manager.b_record_q[i] == u_gate.u_axi_manager.b_record_q[i]);
      assert (u_gold.u_axi_manager.w_len_q[i] == u_gate.u_axi_manager.w_len_q[i]);
    end
  end

  // Queue state; the payload register the mutant changes only with its valid
  `define ARL_FETCH_STATE(gold_fetch, gate_fetch, entries)                        \
    assert (gold_fetch.base_q == gate_fetch.base_q);                               \
    assert (gold_fetch.mask_q == gate_fetch.mask_q);                               \
    assert (gold_fetch.index_q == gate_fetch.index_q);                             \
    assert (gold_fetch.addr_q == gate_fetch.addr_q);                               \
    assert (gold_fetch.count_q == gate_fetch.count_q);                             \
    assert (gold_fetch.reserved_q == gate_fetch.reserved_q);                       \
    assert (gold_fetch.inflight_q == gate_fetch.inflight_q);                       \
    assert (gold_fetch.discard_q == gate_fetch.discard_q);                         \
    assert (gold_fetch.req_valid_q == gate_fetch.req_valid_q);                     \
    if (gold_fetch.req_valid_q) assert (gold_fetch.req_q == gate_fetch.req_q);     \
    assert (gold_fetch.write_ptr_q == gate_fetch.write_ptr_q);                     \
    assert (gold_fetch.read_ptr_q == gate_fetch.read_ptr_q);                       \
    assert (gold_fetch.write_ptr_q < entries);                                     \
    assert (gold_fetch.read_ptr_q < entries);                                      \
    assert (gold_fetch.beat_q == gate_fetch.beat_q);                               \
    assert (gold_fetch.error_q == gate_fetch.error_q);                             \
    for (int i = 0; i < entries; i++) begin                                        \
      assert (gold_fetch.data_q[i] == gate_fetch.data_q[i]);                       \
      assert (gold_fetch.resp_q[i] == gate_fetch.resp_q[i]);                       \
      assert (gold_fetch.error_addr_q[i] == gate_fetch.error_addr_q[i]);           \
    end

  always_comb begin
    `ARL_FETCH_STATE(u_gold.u_ring.g_fetch.u, u_gate.u_ring.g_fetch.u, 4)
  end

  always_comb begin
    `ARL_FETCH_STATE(u_gold.u_list.g_fetch.u, u_gate.u_list.g_fetch.u, 6)
  end

endmodule
