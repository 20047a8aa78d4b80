# m24: reset value of the fetch address in arl_cmd_fetch set to all ones (ring and list queues).
# Each mutant queue runs beside its original inside arl_cmd_proc, with arl_regs driving the
# configuration as in arl_top, and takes every input of the original. When the outputs of both
# pairs match in every cycle, the mutated command processor behaves exactly as the original.
# The release list queue has no pair yet, so its copy of the mutation is not covered.
# Storage without reset starts equal in each pair. The ring address may differ only while a
# restart loads it, and the list address only while the list window is still closed after reset.
[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang --top arl_miter arl_pkg.sv arl_ctrl_pkg.sv arl_walk_pkg.sv arl_stats_pkg.sv arl_axi_manager.sv arl_cmd_fetch.sv arl_cmd_release.sv arl_cmd_decode.sv arl_cmd_exec.sv arl_cmd_complete.sv arl_cmd_proc.sv arl_error_log.sv arl_regs.sv mutant.sv miter.sv
prep -top arl_miter

[files]
rtl/arl_pkg.sv
rtl/arl_ctrl_pkg.sv
rtl/arl_walk_pkg.sv
rtl/arl_stats_pkg.sv
rtl/arl_axi_manager.sv
rtl/arl_cmd_fetch.sv
rtl/arl_cmd_release.sv
rtl/arl_cmd_decode.sv
rtl/arl_cmd_exec.sv
rtl/arl_cmd_complete.sv
rtl/arl_cmd_proc.sv
rtl/arl_error_log.sv
rtl/arl_regs.sv
mutant.sv

[file miter.sv]
module arl_miter
  import arl_pkg::*;
  import arl_walk_pkg::*;
  import arl_ctrl_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic [      RegAddrWidth-1:0] s_axil_awaddr,
    input logic                          s_axil_awvalid,
    input logic [                  31:0] s_axil_wdata,
    input logic [                   3:0] s_axil_wstrb,
    input logic                          s_axil_wvalid,
    input logic                          s_axil_bready,
    input logic [      RegAddrWidth-1:0] s_axil_araddr,
    input logic                          s_axil_arvalid,
    input logic                          s_axil_rready,
    input ecc_event_t [             9:0] ecc_event,
    input logic                          all_init_done,
    input logic                          fe_cp_tw_grant,
    input logic                          resolver_cp_tw_done_valid,
    input logic [TableWriteSeqWidth-1:0] resolver_cp_tw_done_seq,
    input logic                          walker_cp_done,
    input logic [                   7:0] walker_cp_status,
    input alloc_release_result_t         alloc_cp_release_result,
    input alloc_report_t                 alloc_cp_report,
    input logic                          m_axi_awready,
    input logic                          m_axi_wready,
    input logic [                   3:0] m_axi_bid,
    input logic [                   1:0] m_axi_bresp,
    input logic                          m_axi_bvalid,
    input logic                          m_axi_arready,
    input logic [                   3:0] m_axi_rid,
    input logic [     HostDataWidth-1:0] m_axi_rdata,
    input logic [                   1:0] m_axi_rresp,
    input logic                          m_axi_rlast,
    input logic                          m_axi_rvalid
);

  ctrl_config_t regs_cp_config;
  ctrl_status_t cp_regs_status;
  logic         regs_cp_resume;
  logic [SparePageWidth:0] regs_pool_size;

  arl_regs u_regs (
      .clk, .rst_n, .s_axil_awaddr, .s_axil_awvalid, .s_axil_awready(), .s_axil_wdata,
      .s_axil_wstrb, .s_axil_wvalid, .s_axil_wready(), .s_axil_bresp(), .s_axil_bvalid(),
      .s_axil_bready, .s_axil_araddr, .s_axil_arvalid, .s_axil_arready(), .s_axil_rdata(),
      .s_axil_rresp(), .s_axil_rvalid(), .s_axil_rready, .regs_cp_config, .regs_cp_resume,
      .cp_regs_status, .all_init_done, .regs_fe_scrub_interval(), .regs_fe_scrub_idle(),
      .scrubber_regs_status('0), .regs_scrubber_seek(), .regs_scrubber_seek_target(),
      .regs_stats_request(), .stats_regs_snapshot('0), .alloc_regs_stats('0), .regs_pool_size,
      .ecc_event, .irq()
  );

  arl_cmd_proc u_cmd_proc (
      .clk, .rst_n, .regs_cp_config, .regs_cp_resume, .cp_regs_status, .all_init_done,
      .regs_pool_size, .cp_table_write(), .cp_fe_tw_valid(), .cp_fe_tw_seq(), .fe_cp_tw_grant,
      .resolver_cp_tw_done_valid, .resolver_cp_tw_done_seq,
      .cp_walker_valid(), .cp_walker_command(), .walker_cp_done, .walker_cp_status,
      .cp_alloc_release(), .alloc_cp_release_result, .alloc_cp_report,
      .m_axi_awid(), .m_axi_awaddr(), .m_axi_awlen(), .m_axi_awsize(), .m_axi_awburst(),
      .m_axi_awvalid(), .m_axi_awready, .m_axi_wdata(), .m_axi_wstrb(), .m_axi_wlast(),
      .m_axi_wvalid(), .m_axi_wready, .m_axi_bid, .m_axi_bresp, .m_axi_bvalid, .m_axi_bready(),
      .m_axi_arid(), .m_axi_araddr(), .m_axi_arlen(), .m_axi_arsize(), .m_axi_arburst(),
      .m_axi_arvalid(), .m_axi_arready, .m_axi_rid, .m_axi_rdata, .m_axi_rresp, .m_axi_rlast,
      .m_axi_rvalid, .m_axi_rready()
  );

  // Ring queue pair
  typedef struct packed {
    logic                             fetch_axi_req_valid;
    host_request_t                    fetch_axi_req;
    logic                             entry_valid;
    logic [CommandWidth-1:0]          entry_data;
    logic                             entry_error;
    logic [1:0]                       entry_resp;
    logic [HostAddrWidth-1:0]         entry_error_addr;
    logic [2:0]                       entry_count;
    logic [HostDataWidth-1:0]         peek_header;
    logic                             peek_error;
    logic [1:0]                       peek_resp;
    logic [HostAddrWidth-1:0]         peek_error_addr;
  } ring_outputs_t;

  ring_outputs_t ring_gold;
  ring_outputs_t ring_gate;

  assign ring_gold.fetch_axi_req_valid = u_cmd_proc.client_axi_rd_req_valid[0];
  assign ring_gold.fetch_axi_req       = u_cmd_proc.client_axi_rd_req[0];
  assign ring_gold.entry_valid         = u_cmd_proc.ring_entry_valid;
  assign ring_gold.entry_data          = u_cmd_proc.ring_entry_data;
  assign ring_gold.entry_error         = u_cmd_proc.ring_entry_error;
  assign ring_gold.entry_resp          = u_cmd_proc.ring_entry_resp;
  assign ring_gold.entry_error_addr    = u_cmd_proc.ring_entry_error_addr;
  assign ring_gold.entry_count         = u_cmd_proc.ring_entry_count;
  assign ring_gold.peek_header         = u_cmd_proc.ring_peek_header;
  assign ring_gold.peek_error          = u_cmd_proc.ring_peek_error;
  assign ring_gold.peek_resp           = u_cmd_proc.ring_peek_resp;
  assign ring_gold.peek_error_addr     = u_cmd_proc.ring_peek_error_addr;

  arl_cmd_fetch_mutant #(
      .EntryBeats (CommandBeats),
      .Depth      (4),
      .PeekEntries(1)
  ) u_ring_gate (
      .clk,
      .rst_n,
      .run                 (u_cmd_proc.ring_run),
      .restart             (u_cmd_proc.ring_restart),
      .restart_base        (u_cmd_proc.ring_base),
      .restart_index       (u_cmd_proc.ring_index),
      .restart_mask        (u_cmd_proc.ring_mask),
      .limit_index         (regs_cp_config.cmd_prod),
      .fetch_axi_req_valid (ring_gate.fetch_axi_req_valid),
      .axi_fetch_req_ready (u_cmd_proc.axi_client_rd_req_ready[0]),
      .fetch_axi_req       (ring_gate.fetch_axi_req),
      .axi_fetch_beat_valid(u_cmd_proc.axi_client_rd_beat_valid[0]),
      .axi_fetch_beat      (u_cmd_proc.axi_client_rd_beat),
      .entry_valid         (ring_gate.entry_valid),
      .entry_data          (ring_gate.entry_data),
      .entry_error         (ring_gate.entry_error),
      .entry_resp          (ring_gate.entry_resp),
      .entry_error_addr    (ring_gate.entry_error_addr),
      .entry_pop           (u_cmd_proc.ring_entry_pop),
      .entry_count         (ring_gate.entry_count),
      .peek_header         (ring_gate.peek_header),
      .peek_error          (ring_gate.peek_error),
      .peek_resp           (ring_gate.peek_resp),
      .peek_error_addr     (ring_gate.peek_error_addr)
  );

  // List queue pair
  typedef struct packed {
    logic                                               fetch_axi_req_valid;
    host_request_t                                      fetch_axi_req;
    logic                                               entry_valid;
    logic [ListEntryWidth-1:0]                          entry_data;
    logic                                               entry_error;
    logic [1:0]                                         entry_resp;
    logic [HostAddrWidth-1:0]                           entry_error_addr;
    logic [2:0]                                         entry_count;
    logic [MaxCommitTargets-1:0][HostDataWidth-1:0]     peek_header;
    logic [MaxCommitTargets-1:0]                        peek_error;
    logic [MaxCommitTargets-1:0][1:0]                   peek_resp;
    logic [MaxCommitTargets-1:0][HostAddrWidth-1:0]     peek_error_addr;
  } list_outputs_t;

  list_outputs_t list_gold;
  list_outputs_t list_gate;

  assign list_gold.fetch_axi_req_valid = u_cmd_proc.client_axi_rd_req_valid[1];
  assign list_gold.fetch_axi_req       = u_cmd_proc.client_axi_rd_req[1];
  assign list_gold.entry_valid         = u_cmd_proc.list_entry_valid;
  assign list_gold.entry_data          = u_cmd_proc.list_entry_data;
  assign list_gold.entry_error         = u_cmd_proc.list_entry_error;
  assign list_gold.entry_resp          = u_cmd_proc.list_entry_resp;
  assign list_gold.entry_error_addr    = u_cmd_proc.list_entry_error_addr;
  assign list_gold.entry_count         = u_cmd_proc.list_entry_count;
  assign list_gold.peek_header         = u_cmd_proc.list_peek_header;
  assign list_gold.peek_error          = u_cmd_proc.list_peek_error;
  assign list_gold.peek_resp           = u_cmd_proc.list_peek_resp;
  assign list_gold.peek_error_addr     = u_cmd_proc.list_peek_error_addr;

  arl_cmd_fetch_mutant #(
      .EntryBeats (ListEntryBeats),
      .Depth      (6),
      .PeekEntries(MaxCommitTargets)
  ) u_list_gate (
      .clk,
      .rst_n,
      .run                 (1'b1),
      .restart             (u_cmd_proc.list_restart),
      .restart_base        (u_cmd_proc.list_base),
      .restart_index       ('0),
      .restart_mask        ('1),
      .limit_index         (u_cmd_proc.list_limit),
      .fetch_axi_req_valid (list_gate.fetch_axi_req_valid),
      .axi_fetch_req_ready (u_cmd_proc.axi_client_rd_req_ready[1]),
      .fetch_axi_req       (list_gate.fetch_axi_req),
      .axi_fetch_beat_valid(u_cmd_proc.axi_client_rd_beat_valid[1]),
      .axi_fetch_beat      (u_cmd_proc.axi_client_rd_beat),
      .entry_valid         (list_gate.entry_valid),
      .entry_data          (list_gate.entry_data),
      .entry_error         (list_gate.entry_error),
      .entry_resp          (list_gate.entry_resp),
      .entry_error_addr    (list_gate.entry_error_addr),
      .entry_pop           (u_cmd_proc.list_entry_pop),
      .entry_count         (list_gate.entry_count),
      .peek_header         (list_gate.peek_header),
      .peek_error          (list_gate.peek_error),
      .peek_resp           (list_gate.peek_resp),
      .peek_error_addr     (list_gate.peek_error_addr)
  );

  // Start in reset, with equal power-up contents of the storage without reset
  logic first_q = 1'b1;
  always_ff @(posedge clk) first_q <= 1'b0;
  always_comb begin
    if (first_q) begin
      assume (!rst_n);
      for (int i = 0; i < 4; i++) begin
        assume (u_cmd_proc.u_ring_fetch.data_q[i] == u_ring_gate.data_q[i]);
        assume (u_cmd_proc.u_ring_fetch.resp_q[i] == u_ring_gate.resp_q[i]);
        assume (u_cmd_proc.u_ring_fetch.error_addr_q[i] == u_ring_gate.error_addr_q[i]);
      end
      assume (u_cmd_proc.u_ring_fetch.error_q == u_ring_gate.error_q);
      for (int i = 0; i < 6; i++) begin
        assume (u_cmd_proc.u_list_fetch.data_q[i] == u_list_gate.data_q[i]);
        assume (u_cmd_proc.u_list_fetch.resp_q[i] == u_list_gate.resp_q[i]);
        assume (u_cmd_proc.u_list_fetch.error_addr_q[i] == u_list_gate.error_addr_q[i]);
      end
      assume (u_cmd_proc.u_list_fetch.error_q == u_list_gate.error_q);
    end
  end

  // Ports
  always_comb assert (ring_gold == ring_gate);
  always_comb assert (list_gold == list_gate);

  // Ring queue state
  always_comb begin
    assert (u_cmd_proc.u_ring_fetch.base_q == u_ring_gate.base_q);
    assert (u_cmd_proc.u_ring_fetch.mask_q == u_ring_gate.mask_q);
    assert (u_cmd_proc.u_ring_fetch.index_q == u_ring_gate.index_q);
    assert (u_cmd_proc.u_ring_fetch.count_q == u_ring_gate.count_q);
    assert (u_cmd_proc.u_ring_fetch.reserved_q == u_ring_gate.reserved_q);
    assert (u_cmd_proc.u_ring_fetch.inflight_q == u_ring_gate.inflight_q);
    assert (u_cmd_proc.u_ring_fetch.discard_q == u_ring_gate.discard_q);
    assert (u_cmd_proc.u_ring_fetch.req_valid_q == u_ring_gate.req_valid_q);
    assert (u_cmd_proc.u_ring_fetch.req_q == u_ring_gate.req_q);
    assert (u_cmd_proc.u_ring_fetch.write_ptr_q == u_ring_gate.write_ptr_q);
    assert (u_cmd_proc.u_ring_fetch.read_ptr_q == u_ring_gate.read_ptr_q);
    assert (u_cmd_proc.u_ring_fetch.beat_q == u_ring_gate.beat_q);
    for (int i = 0; i < 4; i++) begin
      assert (u_cmd_proc.u_ring_fetch.data_q[i] == u_ring_gate.data_q[i]);
      assert (u_cmd_proc.u_ring_fetch.resp_q[i] == u_ring_gate.resp_q[i]);
      assert (u_cmd_proc.u_ring_fetch.error_addr_q[i] == u_ring_gate.error_addr_q[i]);
    end
    assert (u_cmd_proc.u_ring_fetch.error_q == u_ring_gate.error_q);
    assert ((u_cmd_proc.u_ring_fetch.addr_q == u_ring_gate.addr_q) || u_cmd_proc.ring_restart);
  end

  // List queue state
  always_comb begin
    assert (u_cmd_proc.u_list_fetch.base_q == u_list_gate.base_q);
    assert (u_cmd_proc.u_list_fetch.mask_q == u_list_gate.mask_q);
    assert (u_cmd_proc.u_list_fetch.index_q == u_list_gate.index_q);
    assert (u_cmd_proc.u_list_fetch.count_q == u_list_gate.count_q);
    assert (u_cmd_proc.u_list_fetch.reserved_q == u_list_gate.reserved_q);
    assert (u_cmd_proc.u_list_fetch.inflight_q == u_list_gate.inflight_q);
    assert (u_cmd_proc.u_list_fetch.discard_q == u_list_gate.discard_q);
    assert (u_cmd_proc.u_list_fetch.req_valid_q == u_list_gate.req_valid_q);
    assert (u_cmd_proc.u_list_fetch.req_q == u_list_gate.req_q);
    assert (u_cmd_proc.u_list_fetch.write_ptr_q == u_list_gate.write_ptr_q);
    assert (u_cmd_proc.u_list_fetch.read_ptr_q == u_list_gate.read_ptr_q);
    assert (u_cmd_proc.u_list_fetch.beat_q == u_list_gate.beat_q);
    for (int i = 0; i < 6; i++) begin
      assert (u_cmd_proc.u_list_fetch.data_q[i] == u_list_gate.data_q[i]);
      assert (u_cmd_proc.u_list_fetch.resp_q[i] == u_list_gate.resp_q[i]);
      assert (u_cmd_proc.u_list_fetch.error_addr_q[i] == u_list_gate.error_addr_q[i]);
    end
    assert (u_cmd_proc.u_list_fetch.error_q == u_list_gate.error_q);
    assert (u_cmd_proc.u_list_fetch.read_ptr_q < 3'd6);
    assert (u_cmd_proc.u_list_fetch.write_ptr_q < 3'd6);
    assert ((u_cmd_proc.u_list_fetch.addr_q == u_list_gate.addr_q)
        || ((u_cmd_proc.u_list_fetch.index_q == '0) && (u_cmd_proc.u_cmd_exec.list_limit_q == '0)));
  end

endmodule
