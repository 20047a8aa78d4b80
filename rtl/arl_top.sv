// Annecy-LPM route lookup engine.
// One slot enters the pipeline every cycle and moves through the front end, six fixed trie levels,
// three spare levels and the next-hop resolver without stalling, so every lookup leaves at the same
// latency. Table writes from the command processor ride the same pipeline as slots, which keeps
// each lookup wholly before or wholly after every write.

module arl_top
  import arl_pkg::*;
  import arl_walk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Lookup request
    input  logic                 req_valid,
    output logic                 req_ready,
    input  logic [ VrfWidth-1:0] req_vrf,
    input  logic                 req_family,
    input  logic [ KeyWidth-1:0] req_addr,
    input  logic [HashWidth-1:0] req_hash,
    input  logic [ TagWidth-1:0] req_tag,

    // Lookup result
    output logic                    res_valid,
    input  logic                    res_ready,
    output logic [    TagWidth-1:0] res_tag,
    output logic [             2:0] res_status,
    output logic [    LenWidth-1:0] res_len,
    output logic [ ActionWidth-1:0] res_action,
    output logic [NextHopWidth-1:0] res_next_hop,

    // AXI4 manager
    output logic [  3:0] m_axi_awid,
    output logic [ 63:0] m_axi_awaddr,
    output logic [  7:0] m_axi_awlen,
    output logic [  2:0] m_axi_awsize,
    output logic [  1:0] m_axi_awburst,
    output logic         m_axi_awvalid,
    input  logic         m_axi_awready,
    output logic [127:0] m_axi_wdata,
    output logic [ 15:0] m_axi_wstrb,
    output logic         m_axi_wlast,
    output logic         m_axi_wvalid,
    input  logic         m_axi_wready,
    input  logic [  3:0] m_axi_bid,
    input  logic [  1:0] m_axi_bresp,
    input  logic         m_axi_bvalid,
    output logic         m_axi_bready,
    output logic [  3:0] m_axi_arid,
    output logic [ 63:0] m_axi_araddr,
    output logic [  7:0] m_axi_arlen,
    output logic [  2:0] m_axi_arsize,
    output logic [  1:0] m_axi_arburst,
    output logic         m_axi_arvalid,
    input  logic         m_axi_arready,
    input  logic [  3:0] m_axi_rid,
    input  logic [127:0] m_axi_rdata,
    input  logic [  1:0] m_axi_rresp,
    input  logic         m_axi_rlast,
    input  logic         m_axi_rvalid,
    output logic         m_axi_rready,

    // AXI4-Lite registers
    input  logic [15:0] s_axil_awaddr,
    input  logic        s_axil_awvalid,
    output logic        s_axil_awready,
    input  logic [31:0] s_axil_wdata,
    input  logic [ 3:0] s_axil_wstrb,
    input  logic        s_axil_wvalid,
    output logic        s_axil_wready,
    output logic [ 1:0] s_axil_bresp,
    output logic        s_axil_bvalid,
    input  logic        s_axil_bready,
    input  logic [15:0] s_axil_araddr,
    input  logic        s_axil_arvalid,
    output logic        s_axil_arready,
    output logic [31:0] s_axil_rdata,
    output logic [ 1:0] s_axil_rresp,
    output logic        s_axil_rvalid,
    input  logic        s_axil_rready,

    output logic irq
);

  localparam int unsigned Units = FixedLevels + 5;
  localparam int unsigned AllocUnit = FixedLevels + 3;

  logic rst_n_sync;

  // Slot chain
  slot_t fe_level_slot;
  action_result_t fe_level_action;
  slot_t [FixedLevels:0] fixed_slot;
  action_result_t [FixedLevels:0] fixed_action;
  slot_t [SpareLevels:0] spare_slot;
  action_result_t [SpareLevels:0] spare_action;

  // Table writes and scheduling
  table_write_t cp_table_write;
  logic cp_fe_tw_valid;
  logic [TableWriteSeqWidth-1:0] cp_fe_tw_seq;
  logic fe_cp_tw_grant;
  logic resolver_cp_tw_done_valid;
  logic [TableWriteSeqWidth-1:0] resolver_cp_tw_done_seq;

  // Results and credits
  logic resolver_fifo_valid;
  result_t resolver_fifo_result;
  result_t res_result;
  logic fifo_fe_credit_return;

  // Init and errors
  logic [Units-1:0] unit_init_done;
  logic all_init_done;
  ecc_event_t [Units-1:0] unit_ecc_event;
  logic [7:0] regs_fe_scrub_interval;

  // Scrubber
  logic regs_fe_scrub_idle;
  scrub_target_t scrubber_fe_target;
  logic fe_scrubber_take;
  scrub_status_t scrubber_regs_status;
  logic regs_scrubber_seek;
  scrub_target_t regs_scrubber_seek_target;
  ecc_event_t [Units-1:0] unit_scrub_event;
  access_slot_t [SpareLevels-1:0] spare_node_access;
  access_slot_t [SpareLevels-1:0] spare_action_access;
  logic hold_scrubber_taken;
  logic hold_scrubber_pass;

  arl_scrubber u_scrubber (
      .clk                 (clk),
      .rst_n               (rst_n_sync),
      .fe_scrubber_take         (fe_scrubber_take),
      .hold_scrubber_taken      (hold_scrubber_taken),
      .hold_scrubber_pass       (hold_scrubber_pass),
      .regs_scrubber_seek       (regs_scrubber_seek),
      .regs_scrubber_seek_target(regs_scrubber_seek_target),
      .scrubber_fe_target  (scrubber_fe_target),
      .scrubber_regs_status(scrubber_regs_status)
  );

  // The spare pool sees each spare level's slot at that level's node and action access points
  for (genvar spare = 0; spare < SpareLevels; spare++) begin : g_spare_access
    assign spare_node_access[spare] = access_slot_of(
        spare_slot[spare].kind, spare_slot[spare].key[ScrubTargetWidth-1:0]
    );
    assign spare_action_access[spare] = access_slot_of(
        spare_slot[spare+1].kind, spare_slot[spare+1].key[ScrubTargetWidth-1:0]
    );
  end

  // The allocator and the statistics take their scrub reads from one hold, which sees scrub slots
  // where they enter the resolver
  // Only the target of the access slot is used
  /* verilator lint_off UNUSEDSIGNAL */
  access_slot_t tap_access;
  /* verilator lint_on UNUSEDSIGNAL */
  access_slot_t hold_unit_access;
  logic alloc_hold_taken;
  logic stats_hold_taken;

  assign tap_access = access_slot_of(
      spare_slot[SpareLevels].kind, spare_slot[SpareLevels].key[ScrubTargetWidth-1:0]
  );

  arl_scrub_hold u_scrub_hold (
      .clk                (clk),
      .rst_n              (rst_n_sync),
      .tap_hold_target    (tap_access.target),
      .alloc_hold_taken   (alloc_hold_taken),
      .stats_hold_taken   (stats_hold_taken),
      .hold_unit_access   (hold_unit_access),
      .hold_scrubber_taken(hold_scrubber_taken),
      .hold_scrubber_pass (hold_scrubber_pass)
  );

  arl_reset_sync u_reset_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(rst_n_sync)
  );

  assign all_init_done = &unit_init_done;

  // Update path: walker head, token broadcast and walk statuses
  logic walker_fe_token_valid;
  token_request_t walker_fe_token;
  logic fe_walker_token_grant;
  logic walker_fe_write_valid;
  logic fe_walker_write_grant;
  walk_token_t walker_walk_token;
  walk_control_t walker_walk_control;
  walk_bound_t [1:0] walker_walk_bound;
  walk_status_t [WalkStages:0] stage_walker_status;
  logic cp_walker_valid;
  walk_command_t cp_walker_command;
  logic walker_cp_done;
  logic [7:0] walker_cp_status;
  logic walker_alloc_settle;
  logic walker_alloc_cancel;
  logic walker_alloc_grace_end;
  logic alloc_walker_retry_ready;
  alloc_release_t cp_alloc_release;
  alloc_release_result_t alloc_cp_release_result;
  alloc_report_t alloc_cp_report;
  walk_status_t [FixedLevels-1:0] fixed_walk_status;
  walk_status_t [SpareLevels-1:0] spare_walk_status;
  alloc_response_t [SpareLevels-1:0] alloc_walk_response;
  walk_amend_t [SpareLevels:0] spare_walk_amend;
  owner_write_t alloc_mem_owner_write;

  // Statuses: front end, fixed levels 0 to 5, spare levels 1 to 3
  assign stage_walker_status[FixedLevels:1] = fixed_walk_status;
  assign stage_walker_status[WalkStages:FixedLevels+1] = spare_walk_status;

  arl_update_walker u_update_walker (
      .clk                     (clk),
      .rst_n                   (rst_n_sync),
      .cp_walker_valid         (cp_walker_valid),
      .cp_walker_command       (cp_walker_command),
      .walker_cp_done          (walker_cp_done),
      .walker_cp_status        (walker_cp_status),
      .walker_fe_token_valid   (walker_fe_token_valid),
      .walker_fe_token         (walker_fe_token),
      .fe_walker_token_grant   (fe_walker_token_grant),
      .walker_fe_write_valid   (walker_fe_write_valid),
      .fe_walker_write_grant   (fe_walker_write_grant),
      .spare_walker_slot_kind  (spare_slot[SpareLevels].kind),
      .spare_walker_slot_error (spare_slot[SpareLevels].error),
      .spare_walker_action_error(spare_action[SpareLevels].error),
      .stage_walker_status     (stage_walker_status),
      .walker_walk_token       (walker_walk_token),
      .walker_walk_control     (walker_walk_control),
      .walker_walk_bound       (walker_walk_bound),
      .walker_alloc_settle     (walker_alloc_settle),
      .walker_alloc_cancel     (walker_alloc_cancel),
      .walker_alloc_grace_end  (walker_alloc_grace_end),
      .alloc_walker_retry_ready(alloc_walker_retry_ready)
  );

  // Front end
  /* verilator lint_off PINCONNECTEMPTY */
  arl_key_front_end u_key_front_end (
      .clk                   (clk),
      .rst_n                 (rst_n_sync),
      .req_valid             (req_valid),
      .req_ready             (req_ready),
      .req_vrf               (req_vrf),
      .req_family            (req_family),
      .req_addr              (req_addr),
      .req_hash              (req_hash),
      .req_tag               (req_tag),
      .cp_fe_tw_valid        (cp_fe_tw_valid),
      .cp_fe_tw_seq          (cp_fe_tw_seq),
      .fe_cp_tw_grant        (fe_cp_tw_grant),
      .walker_fe_token_valid (walker_fe_token_valid),
      .walker_fe_token       (walker_fe_token),
      .fe_walker_token_grant (fe_walker_token_grant),
      .walker_fe_write_valid (walker_fe_write_valid),
      .fe_walker_write_grant (fe_walker_write_grant),
      .walker_walk_token     (walker_walk_token),
      .walker_walk_control   (walker_walk_control),
      .walk_status           (stage_walker_status[0]),
      .regs_fe_scrub_interval(regs_fe_scrub_interval),
      .regs_fe_scrub_idle    (regs_fe_scrub_idle),
      .scrubber_fe_target    (scrubber_fe_target),
      .fe_scrubber_take      (fe_scrubber_take),
      .fifo_fe_credit_return (fifo_fe_credit_return),
      .all_init_done         (all_init_done),
      .cp_table_write        (cp_table_write),
      .next_slot             (fe_level_slot),
      .next_action           (fe_level_action),
      .init_done             (unit_init_done[0]),
      .ecc_event             (unit_ecc_event[0]),
      .scrub_event           (unit_scrub_event[0])
  );

  assign fixed_slot[0]   = fe_level_slot;
  assign fixed_action[0] = fe_level_action;

  // Update walk through the fixed levels. Only level 5 asks for blocks and takes amendments from
  // spare level 1, so the other levels' block and amendment ports are tied off or left unread.
  /* verilator lint_off UNUSEDSIGNAL */
  walk_bound_t [FixedLevels:0][1:0] fixed_walk_bound;
  alloc_request_t [FixedLevels-1:0] fixed_walk_alloc_request;
  alloc_free_t [FixedLevels-1:0] fixed_walk_alloc_free;
  walk_amend_t [FixedLevels-1:0] fixed_prev_walk_amend;
  /* verilator lint_on UNUSEDSIGNAL */
  alloc_response_t [FixedLevels-1:0] fixed_alloc_walk_response;
  walk_amend_t [FixedLevels-1:0] fixed_next_walk_amend;

  assign fixed_walk_bound[0] = walker_walk_bound;

  always_comb begin
    fixed_alloc_walk_response = '0;
    fixed_next_walk_amend = '0;
    fixed_alloc_walk_response[FixedLevels-1] = alloc_walk_response[0];
    fixed_next_walk_amend[FixedLevels-1] = spare_walk_amend[0];
  end

  // Fixed trie levels
  for (genvar level = 0; level < FixedLevels; level++) begin : g_fixed
    arl_fixed_level #(
        .Level      (level),
        .NodeDepth  (FixedNodeDepth[level]),
        .ActionDepth(FixedActionDepth[level]),
        .Latency    (level >= FixedLevels - 2 ? DeepLevelLatency : FixedLevelLatency)
    ) u_fixed_level (
        .clk                (clk),
        .rst_n              (rst_n_sync),
        .prev_slot          (fixed_slot[level]),
        .prev_action        (fixed_action[level]),
        .next_slot          (fixed_slot[level+1]),
        .next_action        (fixed_action[level+1]),
        .cp_table_write     (cp_table_write),
        .init_done          (unit_init_done[1+level]),
        .ecc_event          (unit_ecc_event[1+level]),
        .scrub_event        (unit_scrub_event[1+level]),
        .pe_walk_info       (),
        .walker_walk_token  (walker_walk_token),
        .walker_walk_control(walker_walk_control),
        .prev_walk_bound    (fixed_walk_bound[level]),
        .next_walk_bound    (fixed_walk_bound[level+1]),
        .walk_status        (fixed_walk_status[level]),
        .walk_alloc_request (fixed_walk_alloc_request[level]),
        .alloc_walk_response(fixed_alloc_walk_response[level]),
        .walk_alloc_free    (fixed_walk_alloc_free[level]),
        .next_walk_amend    (fixed_next_walk_amend[level]),
        .prev_walk_amend    (fixed_prev_walk_amend[level])
    );
  end

  assign spare_slot[0]   = fixed_slot[FixedLevels];
  assign spare_action[0] = fixed_action[FixedLevels];

  // Spare walk stages, chained from fixed level 5 down to spare level 3. Spare levels 1 and 2 ask
  // for child blocks, and spare level 3 has no level below.
  /* verilator lint_off UNUSEDSIGNAL */
  walk_bound_t [SpareLevels:0][1:0] spare_walk_bound;
  alloc_request_t [SpareLevels-1:0] spare_alloc_request;
  alloc_free_t [SpareLevels-1:0] spare_alloc_free;
  /* verilator lint_on UNUSEDSIGNAL */
  alloc_response_t [SpareLevels-1:0] spare_alloc_response;
  arl_spare_pkg::spare_pending_load_t [SpareLevels-1:0] level_mem_pending;

  assign spare_walk_bound[0] = fixed_walk_bound[FixedLevels];
  assign spare_walk_amend[SpareLevels] = '0;
  always_comb begin
    spare_alloc_response = '0;
    spare_alloc_response[1:0] = alloc_walk_response[2:1];
  end

  // Spare levels and their shared pool
  arl_spare_pkg::spare_node_req_t [SpareLevels-1:0] level_mem_node_req;
  arl_spare_pkg::spare_node_resp_t [SpareLevels-1:0] mem_level_node_resp;
  arl_spare_pkg::spare_action_req_t [SpareLevels-1:0] level_mem_action_req;
  arl_spare_pkg::spare_action_resp_t [SpareLevels-1:0] mem_level_action_resp;

  for (genvar spare = 0; spare < SpareLevels; spare++) begin : g_spare
    arl_spare_level #(
        .SpareLevel(spare + 1)
    ) u_spare_level (
        .clk                  (clk),
        .rst_n                (rst_n_sync),
        .prev_slot            (spare_slot[spare]),
        .prev_action          (spare_action[spare]),
        .next_slot            (spare_slot[spare+1]),
        .next_action          (spare_action[spare+1]),
        .level_mem_node_req   (level_mem_node_req[spare]),
        .mem_level_node_resp  (mem_level_node_resp[spare]),
        .level_mem_action_req (level_mem_action_req[spare]),
        .mem_level_action_resp(mem_level_action_resp[spare]),
        .pe_walk_info         (),
        .walker_walk_token    (walker_walk_token),
        .walker_walk_control  (walker_walk_control),
        .prev_walk_bound      (spare_walk_bound[spare]),
        .next_walk_bound      (spare_walk_bound[spare+1]),
        .walk_status          (spare_walk_status[spare]),
        .walk_alloc_request   (spare_alloc_request[spare]),
        .alloc_walk_response  (spare_alloc_response[spare]),
        .walk_alloc_free      (spare_alloc_free[spare]),
        .next_walk_amend      (spare_walk_amend[spare+1]),
        .prev_walk_amend      (spare_walk_amend[spare]),
        .level_mem_pending    (level_mem_pending[spare])
    );
  end

  arl_spare_mem u_spare_mem (
      .clk                  (clk),
      .rst_n                (rst_n_sync),
      .level_mem_node_req   (level_mem_node_req),
      .mem_level_node_resp  (mem_level_node_resp),
      .level_mem_action_req (level_mem_action_req),
      .mem_level_action_resp(mem_level_action_resp),
      .cp_table_write       (cp_table_write),
      .level_mem_pending    (level_mem_pending),
      .alloc_mem_owner_write(alloc_mem_owner_write),
      .level_mem_node_access  (spare_node_access),
      .level_mem_action_access(spare_action_access),
      .init_done            (unit_init_done[FixedLevels+1]),
      .ecc_event            (unit_ecc_event[FixedLevels+1]),
      .scrub_event          (unit_scrub_event[FixedLevels+1])
  );

  // Final action and next hop
  arl_nh_resolver u_nh_resolver (
      .clk                      (clk),
      .rst_n                    (rst_n_sync),
      .prev_slot                (spare_slot[SpareLevels]),
      .prev_action              (spare_action[SpareLevels]),
      .resolver_fifo_valid      (resolver_fifo_valid),
      .resolver_fifo_result     (resolver_fifo_result),
      .resolver_cp_tw_done_valid(resolver_cp_tw_done_valid),
      .resolver_cp_tw_done_seq  (resolver_cp_tw_done_seq),
      .cp_table_write           (cp_table_write),
      .init_done                (unit_init_done[FixedLevels+2]),
      .ecc_event                (unit_ecc_event[FixedLevels+2]),
      .scrub_event              (unit_scrub_event[FixedLevels+2])
  );

  arl_result_fifo u_result_fifo (
      .clk                  (clk),
      .rst_n                (rst_n_sync),
      .resolver_fifo_valid  (resolver_fifo_valid),
      .resolver_fifo_result (resolver_fifo_result),
      .res_valid            (res_valid),
      .res_ready            (res_ready),
      .res_result           (res_result),
      .fifo_fe_credit_return(fifo_fe_credit_return)
  );

  assign res_tag      = res_result.tag;
  assign res_status   = res_result.status;
  assign res_len      = res_result.len;
  assign res_action   = res_result.action;
  assign res_next_hop = res_result.next_hop;

  // Spare block allocator: requests and frees from fixed level 5 and spare levels 1 and 2
  alloc_request_t [SpareLevels-1:0] walk_alloc_request;
  alloc_free_t [SpareLevels-1:0] walk_alloc_free;
  alloc_stats_t alloc_regs_stats;

  // Spare pool size in effect, from SPARE_POOL_SIZE at the end of init
  logic [SparePageWidth:0] regs_pool_size;

  assign walk_alloc_request = {
    spare_alloc_request[1], spare_alloc_request[0], fixed_walk_alloc_request[FixedLevels-1]
  };
  assign walk_alloc_free = {
    spare_alloc_free[1], spare_alloc_free[0], fixed_walk_alloc_free[FixedLevels-1]
  };

  arl_spare_alloc u_spare_alloc (
      .clk                     (clk),
      .rst_n                   (rst_n_sync),
      .walk_alloc_request      (walk_alloc_request),
      .alloc_walk_response     (alloc_walk_response),
      .walk_alloc_free         (walk_alloc_free),
      .walker_alloc_settle     (walker_alloc_settle),
      .walker_alloc_cancel     (walker_alloc_cancel),
      .walker_alloc_grace_end  (walker_alloc_grace_end),
      .alloc_walker_retry_ready(alloc_walker_retry_ready),
      .regs_pool_size          (regs_pool_size),
      .cp_alloc_release        (cp_alloc_release),
      .alloc_cp_release_result (alloc_cp_release_result),
      .alloc_cp_report         (alloc_cp_report),
      .alloc_mem_owner_write   (alloc_mem_owner_write),
      .alloc_regs_stats        (alloc_regs_stats),
      .hold_alloc_access       (hold_unit_access),
      .alloc_hold_taken        (alloc_hold_taken),
      .init_done               (unit_init_done[AllocUnit]),
      .ecc_event               (unit_ecc_event[AllocUnit]),
      .scrub_event             (unit_scrub_event[AllocUnit])
  );

  /* verilator lint_on PINCONNECTEMPTY */

  // Per-VRF statistics, counted from the slot entering the resolver
  localparam int unsigned StatsUnit = FixedLevels + 4;

  arl_stats_pkg::stats_request_t regs_stats_request;
  arl_stats_pkg::stats_snapshot_t stats_regs_snapshot;

  arl_vrf_stats u_vrf_stats (
      .clk                (clk),
      .rst_n              (rst_n_sync),
      .tap_slot           (spare_slot[SpareLevels]),
      .hold_stats_access  (hold_unit_access),
      .stats_hold_taken   (stats_hold_taken),
      .regs_stats_request (regs_stats_request),
      .stats_regs_snapshot(stats_regs_snapshot),
      .init_done          (unit_init_done[StatsUnit]),
      .ecc_event          (unit_ecc_event[StatsUnit]),
      .scrub_event        (unit_scrub_event[StatsUnit])
  );


  // Control path
  arl_ctrl_pkg::ctrl_config_t regs_cp_config;
  arl_ctrl_pkg::ctrl_status_t cp_regs_status;
  logic regs_cp_resume;


  arl_regs #(
      .EccSources(2 * Units)
  ) u_regs (
      .clk                   (clk),
      .rst_n                 (rst_n_sync),
      .s_axil_awaddr         (s_axil_awaddr),
      .s_axil_awvalid        (s_axil_awvalid),
      .s_axil_awready        (s_axil_awready),
      .s_axil_wdata          (s_axil_wdata),
      .s_axil_wstrb          (s_axil_wstrb),
      .s_axil_wvalid         (s_axil_wvalid),
      .s_axil_wready         (s_axil_wready),
      .s_axil_bresp          (s_axil_bresp),
      .s_axil_bvalid         (s_axil_bvalid),
      .s_axil_bready         (s_axil_bready),
      .s_axil_araddr         (s_axil_araddr),
      .s_axil_arvalid        (s_axil_arvalid),
      .s_axil_arready        (s_axil_arready),
      .s_axil_rdata          (s_axil_rdata),
      .s_axil_rresp          (s_axil_rresp),
      .s_axil_rvalid         (s_axil_rvalid),
      .s_axil_rready         (s_axil_rready),
      .regs_cp_config        (regs_cp_config),
      .regs_cp_resume        (regs_cp_resume),
      .cp_regs_status        (cp_regs_status),
      .all_init_done         (all_init_done),
      .regs_fe_scrub_interval(regs_fe_scrub_interval),
      .regs_stats_request    (regs_stats_request),
      .stats_regs_snapshot   (stats_regs_snapshot),
      .alloc_regs_stats      (alloc_regs_stats),
      .regs_pool_size        (regs_pool_size),
      .regs_fe_scrub_idle    (regs_fe_scrub_idle),
      .scrubber_regs_status  (scrubber_regs_status),
      .regs_scrubber_seek    (regs_scrubber_seek),
      .regs_scrubber_seek_target(regs_scrubber_seek_target),
      .ecc_event             ({unit_scrub_event, unit_ecc_event}),
      .irq                   (irq)
  );

  arl_cmd_proc u_cmd_proc (
      .clk                      (clk),
      .rst_n                    (rst_n_sync),
      .regs_cp_config           (regs_cp_config),
      .regs_cp_resume           (regs_cp_resume),
      .cp_regs_status           (cp_regs_status),
      .all_init_done            (all_init_done),
      .regs_pool_size           (regs_pool_size),
      .cp_table_write           (cp_table_write),
      .cp_fe_tw_valid           (cp_fe_tw_valid),
      .cp_fe_tw_seq             (cp_fe_tw_seq),
      .fe_cp_tw_grant           (fe_cp_tw_grant),
      .resolver_cp_tw_done_valid(resolver_cp_tw_done_valid),
      .resolver_cp_tw_done_seq  (resolver_cp_tw_done_seq),
      .cp_walker_valid          (cp_walker_valid),
      .cp_walker_command        (cp_walker_command),
      .walker_cp_done           (walker_cp_done),
      .walker_cp_status         (walker_cp_status),
      .cp_alloc_release         (cp_alloc_release),
      .alloc_cp_release_result  (alloc_cp_release_result),
      .alloc_cp_report          (alloc_cp_report),
      .m_axi_awid               (m_axi_awid),
      .m_axi_awaddr             (m_axi_awaddr),
      .m_axi_awlen              (m_axi_awlen),
      .m_axi_awsize             (m_axi_awsize),
      .m_axi_awburst            (m_axi_awburst),
      .m_axi_awvalid            (m_axi_awvalid),
      .m_axi_awready            (m_axi_awready),
      .m_axi_wdata              (m_axi_wdata),
      .m_axi_wstrb              (m_axi_wstrb),
      .m_axi_wlast              (m_axi_wlast),
      .m_axi_wvalid             (m_axi_wvalid),
      .m_axi_wready             (m_axi_wready),
      .m_axi_bid                (m_axi_bid),
      .m_axi_bresp              (m_axi_bresp),
      .m_axi_bvalid             (m_axi_bvalid),
      .m_axi_bready             (m_axi_bready),
      .m_axi_arid               (m_axi_arid),
      .m_axi_araddr             (m_axi_araddr),
      .m_axi_arlen              (m_axi_arlen),
      .m_axi_arsize             (m_axi_arsize),
      .m_axi_arburst            (m_axi_arburst),
      .m_axi_arvalid            (m_axi_arvalid),
      .m_axi_arready            (m_axi_arready),
      .m_axi_rid                (m_axi_rid),
      .m_axi_rdata              (m_axi_rdata),
      .m_axi_rresp              (m_axi_rresp),
      .m_axi_rlast              (m_axi_rlast),
      .m_axi_rvalid             (m_axi_rvalid),
      .m_axi_rready             (m_axi_rready)
  );

endmodule
