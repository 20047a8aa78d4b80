// Command processor: command ring prefetch, executor, completion writer and their AXI4 manager.
// Ring entries, table-write list entries and release list entries are read ahead by three
// prefetch queues on their own read IDs. The executor issues table writes, hands adds and deletes
// to the update walker and releases to the allocator, and queues completions in ring order. The
// completion writer posts them with their block reports once their slots are done.

module arl_cmd_proc
  import arl_pkg::*;
  import arl_walk_pkg::*;
  import arl_ctrl_pkg::*;
#(
    parameter int unsigned RingDepth       = 4,
    parameter int unsigned ListDepth       = 6,
    parameter int unsigned ReleaseDepth    = 8,
    parameter int unsigned CompletionDepth = 32,
    parameter int unsigned CompletionBatch = 8,
    parameter int unsigned MaxBurstBeats   = 16,
    parameter int unsigned MaxOutstanding  = 8
) (
    input logic clk,
    input logic rst_n,

    // Registers
    input  ctrl_config_t regs_cp_config,
    input  logic         regs_cp_resume,
    output ctrl_status_t cp_regs_status,
    input  logic         all_init_done,

    // Spare pool size in effect
    input logic [SparePageWidth:0] regs_pool_size,

    // Table writes and slots
    output table_write_t                          cp_table_write,
    output logic                                  cp_fe_tw_valid,
    output logic         [TableWriteSeqWidth-1:0] cp_fe_tw_seq,
    input  logic                                  fe_cp_tw_grant,
    input  logic                                  resolver_cp_tw_done_valid,
    input  logic         [TableWriteSeqWidth-1:0] resolver_cp_tw_done_seq,

    // Update walker and allocator
    output logic                        cp_walker_valid,
    output walk_command_t               cp_walker_command,
    input  logic                        walker_cp_done,
    input  logic                  [7:0] walker_cp_status,
    output alloc_release_t              cp_alloc_release,
    input  alloc_release_result_t       alloc_cp_release_result,
    input  alloc_report_t               alloc_cp_report,

    // AXI4 manager
    output logic [              3:0] m_axi_awid,
    output logic [HostAddrWidth-1:0] m_axi_awaddr,
    output logic [              7:0] m_axi_awlen,
    output logic [              2:0] m_axi_awsize,
    output logic [              1:0] m_axi_awburst,
    output logic                     m_axi_awvalid,
    input  logic                     m_axi_awready,
    output logic [HostDataWidth-1:0] m_axi_wdata,
    output logic [HostBeatBytes-1:0] m_axi_wstrb,
    output logic                     m_axi_wlast,
    output logic                     m_axi_wvalid,
    input  logic                     m_axi_wready,
    input  logic [              3:0] m_axi_bid,
    input  logic [              1:0] m_axi_bresp,
    input  logic                     m_axi_bvalid,
    output logic                     m_axi_bready,
    output logic [              3:0] m_axi_arid,
    output logic [HostAddrWidth-1:0] m_axi_araddr,
    output logic [              7:0] m_axi_arlen,
    output logic [              2:0] m_axi_arsize,
    output logic [              1:0] m_axi_arburst,
    output logic                     m_axi_arvalid,
    input  logic                     m_axi_arready,
    input  logic [              3:0] m_axi_rid,
    input  logic [HostDataWidth-1:0] m_axi_rdata,
    input  logic [              1:0] m_axi_rresp,
    input  logic                     m_axi_rlast,
    input  logic                     m_axi_rvalid,
    output logic                     m_axi_rready
);

  localparam int unsigned ReadClients = 3;
  localparam int unsigned ClientRing = 0;
  localparam int unsigned ClientList = 1;
  localparam int unsigned ClientRelease = 2;
  localparam logic [RingIndexWidth-1:0] ListMask = '1;

  // Manager clients
  logic             [           ReadClients-1:0]                    client_axi_rd_req_valid;
  logic             [           ReadClients-1:0]                    axi_client_rd_req_ready;
  host_request_t    [           ReadClients-1:0]                    client_axi_rd_req;
  logic             [           ReadClients-1:0]                    axi_client_rd_beat_valid;
  host_read_beat_t                                                  axi_client_rd_beat;

  logic                                                             complete_axi_wr_req_valid;
  logic                                                             axi_complete_wr_req_ready;
  host_request_t                                                    complete_axi_wr_req;
  logic                                                             complete_axi_wr_data_valid;
  logic                                                             axi_complete_wr_data_ready;
  logic             [         HostDataWidth-1:0]                    complete_axi_wr_data;
  logic                                                             axi_complete_wr_done_valid;
  host_write_done_t                                                 axi_complete_wr_done;

  // Ring prefetch
  logic                                                             ring_run;
  logic                                                             ring_restart;
  logic             [         HostAddrWidth-1:0]                    ring_base;
  logic             [        RingIndexWidth-1:0]                    ring_index;
  logic             [        RingIndexWidth-1:0]                    ring_mask;
  logic                                                             ring_entry_valid;
  logic             [          CommandWidth-1:0]                    ring_entry_data;
  logic                                                             ring_entry_error;
  logic             [                       1:0]                    ring_entry_resp;
  logic             [         HostAddrWidth-1:0]                    ring_entry_error_addr;
  logic                                                             ring_entry_pop;
  logic             [   $clog2(RingDepth+1)-1:0]                    ring_entry_count;
  logic             [         HostDataWidth-1:0]                    ring_peek_header;
  logic                                                             ring_peek_error;
  logic             [                       1:0]                    ring_peek_resp;
  logic             [         HostAddrWidth-1:0]                    ring_peek_error_addr;

  // List prefetch
  logic                                                             list_restart;
  logic             [         HostAddrWidth-1:0]                    list_base;
  logic             [        RingIndexWidth-1:0]                    list_limit;
  logic                                                             list_restart_q;
  logic             [         HostAddrWidth-1:0]                    list_base_q;
  logic             [        RingIndexWidth-1:0]                    list_limit_q;
  logic                                                             list_queue_valid;
  logic             [   $clog2(ListDepth+1)-1:0]                    list_queue_count;
  logic                                                             list_entry_valid;
  logic             [        ListEntryWidth-1:0]                    list_entry_data;
  logic                                                             list_entry_error;
  logic             [                       1:0]                    list_entry_resp;
  logic             [         HostAddrWidth-1:0]                    list_entry_error_addr;
  logic                                                             list_entry_pop;
  logic             [   $clog2(ListDepth+1)-1:0]                    list_entry_count;
  logic             [      MaxCommitTargets-1:0][HostDataWidth-1:0] list_peek_header;
  logic             [      MaxCommitTargets-1:0]                    list_peek_error;
  logic             [      MaxCommitTargets-1:0][              1:0] list_peek_resp;
  logic             [      MaxCommitTargets-1:0][HostAddrWidth-1:0] list_peek_error_addr;

  // Release list prefetch
  logic                                                             release_restart;
  logic             [         HostAddrWidth-1:0]                    release_base;
  logic             [        RingIndexWidth-1:0]                    release_limit;
  logic                                                             release_restart_q;
  logic             [         HostAddrWidth-1:0]                    release_base_q;
  logic             [        RingIndexWidth-1:0]                    release_limit_q;
  logic                                                             release_queue_valid;
  logic             [$clog2(ReleaseDepth+1)-1:0]                    release_queue_count;
  logic                                                             release_entry_valid;
  logic             [         HostDataWidth-1:0]                    release_entry_data;
  logic                                                             release_entry_error;
  logic             [                       1:0]                    release_entry_resp;
  logic             [         HostAddrWidth-1:0]                    release_entry_error_addr;
  logic                                                             release_entry_pop;
  logic             [$clog2(ReleaseDepth+1)-1:0]                    release_entry_count;
  logic             [         HostDataWidth-1:0]                    release_peek_header;
  logic                                                             release_peek_error;
  logic             [                       1:0]                    release_peek_resp;
  logic             [         HostAddrWidth-1:0]                    release_peek_error_addr;

  // Completion queue
  logic                                                             exec_complete_push;
  completion_t                                                      exec_complete_entry;
  logic             [        SlotCountWidth-1:0]                    exec_complete_target;
  logic                                                             complete_exec_space;
  logic             [        SlotCountWidth-1:0]                    exec_complete_done_count;
  logic                                                             complete_exec_failed;

  // Status
  logic                                                             exec_halted;
  logic                                                             exec_skipping;
  logic                                                             exec_idle;
  logic             [        RingIndexWidth-1:0]                    exec_cmd_cons;
  ctrl_error_t                                                      exec_error;
  logic             [        RingIndexWidth-1:0]                    complete_cpl_prod;
  logic                                                             complete_written;
  logic                                                             complete_idle;
  ctrl_error_t                                                      complete_error;
  logic                                                             resume_idle;
  logic                                                             axi_quiet;
  logic                                                             axi_unknown_rid;
  logic                                                             all_init_done_q;

  // The init flag is the AND of every unit's RAM clears across the block, and it rises once after
  // reset and holds, so it is registered here before it starts the ring prefetch. The ring starts
  // a cycle later, and the registers have fixed the pool size by then.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      all_init_done_q <= 1'b0;
    end else begin
      all_init_done_q <= all_init_done;
    end
  end

  arl_axi_manager #(
      .ReadClients   (ReadClients),
      .MaxBurstBeats (MaxBurstBeats),
      .MaxOutstanding(MaxOutstanding)
  ) u_axi_manager (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .client_axi_rd_req_valid (client_axi_rd_req_valid),
      .axi_client_rd_req_ready (axi_client_rd_req_ready),
      .client_axi_rd_req       (client_axi_rd_req),
      .axi_client_rd_beat_valid(axi_client_rd_beat_valid),
      .axi_client_rd_beat      (axi_client_rd_beat),
      .client_axi_wr_req_valid (complete_axi_wr_req_valid),
      .axi_client_wr_req_ready (axi_complete_wr_req_ready),
      .client_axi_wr_req       (complete_axi_wr_req),
      .client_axi_wr_data_valid(complete_axi_wr_data_valid),
      .axi_client_wr_data_ready(axi_complete_wr_data_ready),
      .client_axi_wr_data      (complete_axi_wr_data),
      .axi_client_wr_done_valid(axi_complete_wr_done_valid),
      .axi_client_wr_done      (axi_complete_wr_done),
      .axi_client_quiet        (axi_quiet),
      .axi_regs_unknown_rid    (axi_unknown_rid),
      .m_axi_awid              (m_axi_awid),
      .m_axi_awaddr            (m_axi_awaddr),
      .m_axi_awlen             (m_axi_awlen),
      .m_axi_awsize            (m_axi_awsize),
      .m_axi_awburst           (m_axi_awburst),
      .m_axi_awvalid           (m_axi_awvalid),
      .m_axi_awready           (m_axi_awready),
      .m_axi_wdata             (m_axi_wdata),
      .m_axi_wstrb             (m_axi_wstrb),
      .m_axi_wlast             (m_axi_wlast),
      .m_axi_wvalid            (m_axi_wvalid),
      .m_axi_wready            (m_axi_wready),
      .m_axi_bid               (m_axi_bid),
      .m_axi_bresp             (m_axi_bresp),
      .m_axi_bvalid            (m_axi_bvalid),
      .m_axi_bready            (m_axi_bready),
      .m_axi_arid              (m_axi_arid),
      .m_axi_araddr            (m_axi_araddr),
      .m_axi_arlen             (m_axi_arlen),
      .m_axi_arsize            (m_axi_arsize),
      .m_axi_arburst           (m_axi_arburst),
      .m_axi_arvalid           (m_axi_arvalid),
      .m_axi_arready           (m_axi_arready),
      .m_axi_rid               (m_axi_rid),
      .m_axi_rdata             (m_axi_rdata),
      .m_axi_rresp             (m_axi_rresp),
      .m_axi_rlast             (m_axi_rlast),
      .m_axi_rvalid            (m_axi_rvalid),
      .m_axi_rready            (m_axi_rready)
  );

  arl_cmd_fetch #(
      .EntryBeats (CommandBeats),
      .Depth      (RingDepth),
      .PeekEntries(1)
  ) u_ring_fetch (
      .clk                 (clk),
      .rst_n               (rst_n),
      .run                 (ring_run),
      .restart             (ring_restart),
      .restart_base        (ring_base),
      .restart_index       (ring_index),
      .restart_mask        (ring_mask),
      .limit_index         (regs_cp_config.cmd_prod),
      .fetch_axi_req_valid (client_axi_rd_req_valid[ClientRing]),
      .axi_fetch_req_ready (axi_client_rd_req_ready[ClientRing]),
      .fetch_axi_req       (client_axi_rd_req[ClientRing]),
      .axi_fetch_beat_valid(axi_client_rd_beat_valid[ClientRing]),
      .axi_fetch_beat      (axi_client_rd_beat),
      .entry_valid         (ring_entry_valid),
      .entry_data          (ring_entry_data),
      .entry_error         (ring_entry_error),
      .entry_resp          (ring_entry_resp),
      .entry_error_addr    (ring_entry_error_addr),
      .entry_pop           (ring_entry_pop),
      .entry_count         (ring_entry_count),
      .peek_header         (ring_peek_header),
      .peek_error          (ring_peek_error),
      .peek_resp           (ring_peek_resp),
      .peek_error_addr     (ring_peek_error_addr)
  );

  // List and release windows reach their queues a cycle after the executor opens or closes them,
  // because the executor decides from the entries at the queue heads. A queue shows no entry in
  // the cycle its restart waits here, so the executor never reads one from the closed window.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_restart_q    <= 1'b0;
      list_limit_q      <= '0;
      release_restart_q <= 1'b0;
      release_limit_q   <= '0;
    end else begin
      list_restart_q    <= list_restart;
      list_limit_q      <= list_limit;
      release_restart_q <= release_restart;
      release_limit_q   <= release_limit;
    end
  end

  always_ff @(posedge clk) begin
    if (list_restart) list_base_q <= list_base;
    if (release_restart) release_base_q <= release_base;
  end

  assign list_entry_valid = list_queue_valid && !list_restart_q;
  assign list_entry_count = list_restart_q ? '0 : list_queue_count;
  assign release_entry_valid = release_queue_valid && !release_restart_q;
  assign release_entry_count = release_restart_q ? '0 : release_queue_count;

  arl_cmd_fetch #(
      .EntryBeats (ListEntryBeats),
      .Depth      (ListDepth),
      .PeekEntries(MaxCommitTargets)
  ) u_list_fetch (
      .clk                 (clk),
      .rst_n               (rst_n),
      .run                 (1'b1),
      .restart             (list_restart_q),
      .restart_base        (list_base_q),
      .restart_index       ('0),
      .restart_mask        (ListMask),
      .limit_index         (list_limit_q),
      .fetch_axi_req_valid (client_axi_rd_req_valid[ClientList]),
      .axi_fetch_req_ready (axi_client_rd_req_ready[ClientList]),
      .fetch_axi_req       (client_axi_rd_req[ClientList]),
      .axi_fetch_beat_valid(axi_client_rd_beat_valid[ClientList]),
      .axi_fetch_beat      (axi_client_rd_beat),
      .entry_valid         (list_queue_valid),
      .entry_data          (list_entry_data),
      .entry_error         (list_entry_error),
      .entry_resp          (list_entry_resp),
      .entry_error_addr    (list_entry_error_addr),
      .entry_pop           (list_entry_pop),
      .entry_count         (list_queue_count),
      .peek_header         (list_peek_header),
      .peek_error          (list_peek_error),
      .peek_resp           (list_peek_resp),
      .peek_error_addr     (list_peek_error_addr)
  );

  arl_cmd_fetch #(
      .EntryBeats (1),
      .Depth      (ReleaseDepth),
      .PeekEntries(1)
  ) u_release_fetch (
      .clk                 (clk),
      .rst_n               (rst_n),
      .run                 (1'b1),
      .restart             (release_restart_q),
      .restart_base        (release_base_q),
      .restart_index       ('0),
      .restart_mask        (ListMask),
      .limit_index         (release_limit_q),
      .fetch_axi_req_valid (client_axi_rd_req_valid[ClientRelease]),
      .axi_fetch_req_ready (axi_client_rd_req_ready[ClientRelease]),
      .fetch_axi_req       (client_axi_rd_req[ClientRelease]),
      .axi_fetch_beat_valid(axi_client_rd_beat_valid[ClientRelease]),
      .axi_fetch_beat      (axi_client_rd_beat),
      .entry_valid         (release_queue_valid),
      .entry_data          (release_entry_data),
      .entry_error         (release_entry_error),
      .entry_resp          (release_entry_resp),
      .entry_error_addr    (release_entry_error_addr),
      .entry_pop           (release_entry_pop),
      .entry_count         (release_queue_count),
      .peek_header         (release_peek_header),
      .peek_error          (release_peek_error),
      .peek_resp           (release_peek_resp),
      .peek_error_addr     (release_peek_error_addr)
  );

  arl_cmd_exec #(
      .ListDepth(ListDepth)
  ) u_cmd_exec (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .regs_cp_config           (regs_cp_config),
      .regs_cp_resume           (regs_cp_resume),
      .regs_cp_resume_idle      (resume_idle),
      .all_init_done            (all_init_done_q),
      .regs_pool_size           (regs_pool_size),
      .ring_run                 (ring_run),
      .ring_restart             (ring_restart),
      .ring_base                (ring_base),
      .ring_index               (ring_index),
      .ring_mask                (ring_mask),
      .ring_entry_valid         (ring_entry_valid),
      .ring_entry_data          (ring_entry_data),
      .ring_entry_error         (ring_entry_error),
      .ring_entry_resp          (ring_entry_resp),
      .ring_entry_error_addr    (ring_entry_error_addr),
      .ring_entry_pop           (ring_entry_pop),
      .list_restart             (list_restart),
      .list_base                (list_base),
      .list_limit               (list_limit),
      .list_entry_valid         (list_entry_valid),
      .list_entry_data          (list_entry_data),
      .list_entry_error         (list_entry_error),
      .list_entry_resp          (list_entry_resp),
      .list_entry_error_addr    (list_entry_error_addr),
      .list_entry_pop           (list_entry_pop),
      .list_entry_count         (list_entry_count),
      .list_peek_header         (list_peek_header),
      .list_peek_error          (list_peek_error),
      .list_peek_resp           (list_peek_resp),
      .list_peek_error_addr     (list_peek_error_addr),
      .release_restart          (release_restart),
      .release_base             (release_base),
      .release_limit            (release_limit),
      .release_entry_valid      (release_entry_valid),
      .release_entry_data       (release_entry_data),
      .release_entry_error      (release_entry_error),
      .release_entry_resp       (release_entry_resp),
      .release_entry_error_addr (release_entry_error_addr),
      .release_entry_pop        (release_entry_pop),
      .cp_walker_valid          (cp_walker_valid),
      .cp_walker_command        (cp_walker_command),
      .walker_cp_done           (walker_cp_done),
      .walker_cp_status         (walker_cp_status),
      .cp_alloc_release         (cp_alloc_release),
      .alloc_cp_release_result  (alloc_cp_release_result),
      .cp_table_write           (cp_table_write),
      .cp_fe_tw_valid           (cp_fe_tw_valid),
      .cp_fe_tw_seq             (cp_fe_tw_seq),
      .fe_cp_tw_grant           (fe_cp_tw_grant),
      .resolver_cp_tw_done_valid(resolver_cp_tw_done_valid),
      .resolver_cp_tw_done_seq  (resolver_cp_tw_done_seq),
      .exec_complete_push       (exec_complete_push),
      .exec_complete_entry      (exec_complete_entry),
      .exec_complete_target     (exec_complete_target),
      .complete_exec_space      (complete_exec_space),
      .exec_complete_done_count (exec_complete_done_count),
      .complete_exec_failed     (complete_exec_failed),
      .exec_halted              (exec_halted),
      .exec_skipping            (exec_skipping),
      .exec_idle                (exec_idle),
      .exec_cmd_cons            (exec_cmd_cons),
      .exec_error               (exec_error)
  );

  arl_cmd_complete #(
      .Depth   (CompletionDepth),
      .MaxBatch(CompletionBatch)
  ) u_cmd_complete (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .regs_cp_config            (regs_cp_config),
      .regs_cp_resume            (regs_cp_resume),
      .exec_complete_push        (exec_complete_push),
      .exec_complete_entry       (exec_complete_entry),
      .exec_complete_target      (exec_complete_target),
      .complete_exec_space       (complete_exec_space),
      .exec_complete_done_count  (exec_complete_done_count),
      .complete_exec_failed      (complete_exec_failed),
      .alloc_cp_report           (alloc_cp_report),
      .complete_axi_wr_req_valid (complete_axi_wr_req_valid),
      .axi_complete_wr_req_ready (axi_complete_wr_req_ready),
      .complete_axi_wr_req       (complete_axi_wr_req),
      .complete_axi_wr_data_valid(complete_axi_wr_data_valid),
      .axi_complete_wr_data_ready(axi_complete_wr_data_ready),
      .complete_axi_wr_data      (complete_axi_wr_data),
      .axi_complete_wr_done_valid(axi_complete_wr_done_valid),
      .axi_complete_wr_done      (axi_complete_wr_done),
      .complete_cpl_prod         (complete_cpl_prod),
      .complete_written          (complete_written),
      .complete_idle             (complete_idle),
      .complete_error            (complete_error)
  );

  // Status towards the registers. Two errors in one cycle share the log entry.
  always_comb begin
    cp_regs_status.cmd_cons = exec_cmd_cons;
    cp_regs_status.cpl_prod = complete_cpl_prod;
    cp_regs_status.halted = exec_halted;
    cp_regs_status.skipping = exec_skipping;
    cp_regs_status.idle = exec_idle && complete_idle && (regs_cp_config.cmd_prod == exec_cmd_cons);
    cp_regs_status.quiet = !regs_cp_config.enable && exec_idle && complete_idle && axi_quiet;
    cp_regs_status.completion_written = complete_written;
    cp_regs_status.error = exec_error.valid ? exec_error : complete_error;
    cp_regs_status.error.source = exec_error.source | complete_error.source;
    cp_regs_status.unknown_rid = axi_unknown_rid;
  end

  // Resume strobe with STATUS.idle as the write takes effect
  assign resume_idle = regs_cp_resume && cp_regs_status.idle;

  logic unused_ok;
  assign unused_ok = ^{ring_entry_count, ring_peek_header, ring_peek_error, ring_peek_resp,
                       ring_peek_error_addr, release_entry_count, release_peek_header,
                       release_peek_error, release_peek_resp, release_peek_error_addr};

endmodule
