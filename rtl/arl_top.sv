// Annecy-LPM route lookup engine.
// One slot enters the pipeline every cycle and moves through the front end, six fixed trie levels,
// three spare levels and the next-hop resolver without stalling, so every lookup leaves at the same
// latency. Table writes from the command processor ride the same pipeline as slots, which keeps
// each lookup wholly before or wholly after every write.

module arl_top
  import arl_pkg::*;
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

  localparam int unsigned Units = FixedLevels + 4;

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

  arl_scrubber u_scrubber (
      .clk                 (clk),
      .rst_n               (rst_n_sync),
      .fe_scrubber_take         (fe_scrubber_take),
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

  assign unit_scrub_event[FixedLevels+3] = '0;

  arl_reset_sync u_reset_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(rst_n_sync)
  );

  assign all_init_done = &unit_init_done;

  // Front end
  // The update walker is not part of this build, so its request inputs are tied off and the
  // grant and walk-info outputs are left open.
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
      .walker_fe_token_valid (1'b0),
      .walker_fe_token       ('0),
      .fe_walker_token_grant (),
      .walker_fe_write_valid (1'b0),
      .fe_walker_write_grant (),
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

  // Fixed trie levels
  for (genvar level = 0; level < FixedLevels; level++) begin : g_fixed
    arl_fixed_level #(
        .Level      (level),
        .NodeDepth  (FixedNodeDepth[level]),
        .ActionDepth(FixedActionDepth[level]),
        .Latency    (level >= FixedLevels - 2 ? DeepLevelLatency : FixedLevelLatency)
    ) u_fixed_level (
        .clk           (clk),
        .rst_n         (rst_n_sync),
        .prev_slot     (fixed_slot[level]),
        .prev_action   (fixed_action[level]),
        .next_slot     (fixed_slot[level+1]),
        .next_action   (fixed_action[level+1]),
        .cp_table_write(cp_table_write),
        .init_done     (unit_init_done[1+level]),
        .ecc_event     (unit_ecc_event[1+level]),
        .scrub_event   (unit_scrub_event[1+level]),
        .pe_walk_info  ()
    );
  end

  assign spare_slot[0]   = fixed_slot[FixedLevels];
  assign spare_action[0] = fixed_action[FixedLevels];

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
        .pe_walk_info         ()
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

  /* verilator lint_on PINCONNECTEMPTY */

  // Control path
  arl_ctrl_pkg::ctrl_config_t regs_cp_config;
  arl_ctrl_pkg::ctrl_status_t cp_regs_status;
  logic regs_cp_resume;

  // The control path owns no table memory
  assign unit_init_done[FixedLevels+3] = 1'b1;
  assign unit_ecc_event[FixedLevels+3] = '0;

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
      .cp_table_write           (cp_table_write),
      .cp_fe_tw_valid           (cp_fe_tw_valid),
      .cp_fe_tw_seq             (cp_fe_tw_seq),
      .fe_cp_tw_grant           (fe_cp_tw_grant),
      .resolver_cp_tw_done_valid(resolver_cp_tw_done_valid),
      .resolver_cp_tw_done_seq  (resolver_cp_tw_done_seq),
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
