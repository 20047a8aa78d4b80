// AXI4-Lite register block: ring and control registers, interrupt, error log and ECC counters.
// One write and one read are handled at a time, and both ports stay not ready until the cycle
// after reset is released. ECC events from every unit are counted in two stages, a registered
// population count and then the add.

module arl_regs
  import arl_pkg::*;
  import arl_ctrl_pkg::*;
  import arl_stats_pkg::*;
#(
    parameter int unsigned EccSources = 10
) (
    input logic clk,
    input logic rst_n,

    // AXI4-Lite subordinate
    input  logic [RegAddrWidth-1:0] s_axil_awaddr,
    input  logic                    s_axil_awvalid,
    output logic                    s_axil_awready,
    input  logic [            31:0] s_axil_wdata,
    input  logic [             3:0] s_axil_wstrb,
    input  logic                    s_axil_wvalid,
    output logic                    s_axil_wready,
    output logic [             1:0] s_axil_bresp,
    output logic                    s_axil_bvalid,
    input  logic                    s_axil_bready,
    input  logic [RegAddrWidth-1:0] s_axil_araddr,
    input  logic                    s_axil_arvalid,
    output logic                    s_axil_arready,
    output logic [            31:0] s_axil_rdata,
    output logic [             1:0] s_axil_rresp,
    output logic                    s_axil_rvalid,
    input  logic                    s_axil_rready,

    // Command processor
    output ctrl_config_t regs_cp_config,
    output logic         regs_cp_resume,
    input  ctrl_status_t cp_regs_status,
    input  logic         all_init_done,

    // Front end and scrubber
    output logic [7:0] regs_fe_scrub_interval,
    output logic regs_fe_scrub_idle,
    input scrub_status_t scrubber_regs_status,
    output logic regs_scrubber_seek,
    output scrub_target_t regs_scrubber_seek_target,

    // Statistics and spare occupancy
    output stats_request_t             regs_stats_request,
    input  stats_snapshot_t            stats_regs_snapshot,
    input  arl_walk_pkg::alloc_stats_t alloc_regs_stats,

    // Spare pool size in effect, for the allocator and the command checks
    output logic [SparePageWidth:0] regs_pool_size,

    // ECC events, one per unit
    input ecc_event_t [EccSources-1:0] ecc_event,

    output logic irq
);

  localparam int unsigned EventCountWidth = $clog2(EccSources + 1);
  localparam int unsigned PoolSizeFieldWidth = 7;

  function automatic logic [31:0] apply_strobe(
      input logic [31:0] old_value, input logic [31:0] new_value, input logic [3:0] strobe);
    logic [31:0] merged;
    for (int b = 0; b < 4; b++) begin
      merged[8*b+:8] = strobe[b] ? new_value[8*b+:8] : old_value[8*b+:8];
    end
    return merged;
  endfunction

  function automatic logic [BudgetWidth-1:0] clamp_budget(input logic [BudgetWidth-1:0] value);
    if (value == '0) return BudgetWidth'(1);
    if (value > BudgetMax) return BudgetMax;
    return value;
  endfunction

  // Ports open one cycle after reset
  logic port_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) port_open_q <= 1'b0;
    else port_open_q <= 1'b1;
  end

  // Write channel
  logic                    bvalid_q;
  logic                    write_accept;
  logic [RegAddrWidth-1:0] write_addr;
  logic [            31:0] write_mask;

  assign write_accept = port_open_q && s_axil_awvalid && s_axil_wvalid && !bvalid_q;
  assign write_addr = {s_axil_awaddr[RegAddrWidth-1:2], 2'b00};
  assign write_mask = {
    {8{s_axil_wstrb[3]}}, {8{s_axil_wstrb[2]}}, {8{s_axil_wstrb[1]}}, {8{s_axil_wstrb[0]}}
  };

  assign s_axil_awready = write_accept;
  assign s_axil_wready = write_accept;
  assign s_axil_bvalid = bvalid_q;
  assign s_axil_bresp = AxiRespOkay;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) bvalid_q <= 1'b0;
    else if (write_accept) bvalid_q <= 1'b1;
    else if (s_axil_bready) bvalid_q <= 1'b0;
  end

  function automatic logic write_hits(input logic [RegAddrWidth-1:0] offset);
    return write_accept && (write_addr == offset);
  endfunction

  // Register state
  logic                       enable_q;
  logic                       resume_q;
  logic [      IrqCauses-1:0] irq_status_q;
  logic [      IrqCauses-1:0] irq_enable_q;
  logic [    BudgetWidth-1:0] tw_budget_q;
  logic [                7:0] scrub_interval_q;
  logic                       scrub_idle_q;
  logic [  HostAddrWidth-1:0] cmd_base_q;
  logic [ RingIndexWidth-1:0] cmd_size_q;
  logic                       cmd_size_ok_q;
  logic [ RingIndexWidth-1:0] cmd_prod_q;
  logic [  HostAddrWidth-1:0] cpl_base_q;
  logic [ RingIndexWidth-1:0] cpl_size_q;
  logic                       cpl_size_ok_q;
  logic [ RingIndexWidth-1:0] cpl_cons_q;
  logic [     ErrSources-1:0] err_source_q;
  logic                       err_unknown_rid_q;
  logic                       err_ring_size_q;
  logic [                1:0] err_resp_q;
  logic [  HostAddrWidth-1:0] err_addr_q;
  logic [               31:0] ecc_corrected_q;
  logic [               31:0] ecc_uncorrectable_q;
  logic                       irq_q;

  // ECC event counts, first stage
  logic [EventCountWidth-1:0] count_corrected;
  logic [EventCountWidth-1:0] count_uncorrectable;
  logic [EventCountWidth-1:0] corrected_events_q;
  logic [EventCountWidth-1:0] uncorrectable_events_q;

  always_comb begin
    count_corrected = '0;
    count_uncorrectable = '0;
    for (int unit = 0; unit < EccSources; unit++) begin
      count_corrected = count_corrected + EventCountWidth'(ecc_event[unit].corrected);
      count_uncorrectable = count_uncorrectable + EventCountWidth'(ecc_event[unit].uncorrectable);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corrected_events_q     <= '0;
      uncorrectable_events_q <= '0;
    end else begin
      corrected_events_q     <= count_corrected;
      uncorrectable_events_q <= count_uncorrectable;
    end
  end

  // ERR_STATUS.unknown_rid clear
  logic unknown_rid_clear;

  assign unknown_rid_clear = write_hits(
      RegErrStatus
  ) && write_mask[ErrUnknownReadId] && s_axil_wdata[ErrUnknownReadId];

  // Ring sizes, checked as they are written. The command processor stays stopped while CTRL.enable
  // is set with an unsupported size, and that refusal is reported for as long as it lasts.
  logic [RingIndexWidth-1:0] cmd_size_written;
  logic [RingIndexWidth-1:0] cpl_size_written;
  logic                      ring_size_refused;
  logic                      ring_size_clear;

  assign cmd_size_written = apply_strobe(cmd_size_q, s_axil_wdata, s_axil_wstrb);
  assign cpl_size_written = apply_strobe(cpl_size_q, s_axil_wdata, s_axil_wstrb);
  assign ring_size_refused = enable_q && !(cmd_size_ok_q && cpl_size_ok_q);
  assign ring_size_clear = write_hits(
      RegErrStatus
  ) && write_mask[ErrRingSize] && s_axil_wdata[ErrRingSize];

  // Saturating counter step
  function automatic logic [31:0] count_up(input logic [31:0] value,
                                           input logic [EventCountWidth-1:0] events);
    logic [32:0] sum;
    sum = {1'b0, value} + 33'(events);
    return sum[32] ? '1 : sum[31:0];
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q            <= 1'b0;
      resume_q            <= 1'b0;
      irq_status_q        <= '0;
      irq_enable_q        <= '0;
      tw_budget_q         <= BudgetMax;
      scrub_interval_q    <= '0;
      scrub_idle_q        <= 1'b0;
      cmd_base_q          <= '0;
      cmd_size_q          <= '0;
      cmd_size_ok_q       <= 1'b0;
      cmd_prod_q          <= '0;
      cpl_base_q          <= '0;
      cpl_size_q          <= '0;
      cpl_size_ok_q       <= 1'b0;
      cpl_cons_q          <= '0;
      err_source_q        <= '0;
      err_unknown_rid_q   <= 1'b0;
      err_ring_size_q     <= 1'b0;
      err_resp_q          <= '0;
      err_addr_q          <= '0;
      ecc_corrected_q     <= '0;
      ecc_uncorrectable_q <= '0;
      irq_q               <= 1'b0;
    end else begin
      // Control
      resume_q <= write_hits(RegCtrl) && s_axil_wstrb[0] && s_axil_wdata[1];
      if (write_hits(RegCtrl) && s_axil_wstrb[0]) enable_q <= s_axil_wdata[0];
      if (write_hits(RegIrqEnable) && s_axil_wstrb[0]) irq_enable_q <= s_axil_wdata[IrqCauses-1:0];
      if (write_hits(RegTwBudget) && s_axil_wstrb[0]) begin
        tw_budget_q <= clamp_budget(s_axil_wdata[BudgetWidth-1:0]);
      end
      if (write_hits(RegScrubInterval) && s_axil_wstrb[0]) scrub_interval_q <= s_axil_wdata[7:0];
      if (write_hits(RegScrubInterval) && s_axil_wstrb[1]) begin
        scrub_idle_q <= s_axil_wdata[ScrubIdleBit];
      end

      // Rings
      if (write_hits(RegCmdBaseLo)) begin
        cmd_base_q[31:0] <= apply_strobe(cmd_base_q[31:0], s_axil_wdata, s_axil_wstrb);
      end
      if (write_hits(RegCmdBaseHi)) begin
        cmd_base_q[63:32] <= apply_strobe(cmd_base_q[63:32], s_axil_wdata, s_axil_wstrb);
      end
      if (write_hits(RegCmdSize)) begin
        cmd_size_q    <= cmd_size_written;
        cmd_size_ok_q <= ring_size_supported(cmd_size_written);
      end
      if (write_hits(RegCmdProd)) begin
        cmd_prod_q <= apply_strobe(cmd_prod_q, s_axil_wdata, s_axil_wstrb);
      end
      if (write_hits(RegCplBaseLo)) begin
        cpl_base_q[31:0] <= apply_strobe(cpl_base_q[31:0], s_axil_wdata, s_axil_wstrb);
      end
      if (write_hits(RegCplBaseHi)) begin
        cpl_base_q[63:32] <= apply_strobe(cpl_base_q[63:32], s_axil_wdata, s_axil_wstrb);
      end
      if (write_hits(RegCplSize)) begin
        cpl_size_q    <= cpl_size_written;
        cpl_size_ok_q <= ring_size_supported(cpl_size_written);
      end
      if (write_hits(RegCplCons)) begin
        cpl_cons_q <= apply_strobe(cpl_cons_q, s_axil_wdata, s_axil_wstrb);
      end

      // Interrupt causes: a new event wins over a clear in the same cycle
      irq_status_q <= (irq_status_q & ~(write_hits(
          RegIrqStatus
      ) ? write_mask[IrqCauses-1:0] & s_axil_wdata[IrqCauses-1:0] : '0)) |
          {(uncorrectable_events_q != '0),
           cp_regs_status.error.valid | cp_regs_status.unknown_rid | ring_size_refused,
           cp_regs_status.completion_written};
      irq_q <= |(irq_status_q & irq_enable_q);

      // Error log
      if (cp_regs_status.error.valid) begin
        err_source_q <= err_source_q | cp_regs_status.error.source;
        err_resp_q   <= cp_regs_status.error.resp;
        err_addr_q   <= cp_regs_status.error.addr;
      end else if (write_hits(RegErrStatus)) begin
        err_source_q <= err_source_q & ~(write_mask[ErrSources-1:0] & s_axil_wdata[ErrSources-1:0]);
        err_resp_q <= err_resp_q & ~(write_mask[9:8] & s_axil_wdata[9:8]);
      end

      // A dropped R beat sets its own bit, whose clear loses to a new one
      if (cp_regs_status.unknown_rid) begin
        err_unknown_rid_q <= 1'b1;
      end else if (unknown_rid_clear) begin
        err_unknown_rid_q <= 1'b0;
      end

      // A refused enable holds its bit against a clear
      if (ring_size_refused) begin
        err_ring_size_q <= 1'b1;
      end else if (ring_size_clear) begin
        err_ring_size_q <= 1'b0;
      end

      // ECC counters, a write clears and keeps this cycle's events
      ecc_corrected_q <= write_hits(
          RegEccCorrected
      ) ? 32'(corrected_events_q) : count_up(
          ecc_corrected_q, corrected_events_q
      );
      ecc_uncorrectable_q <= write_hits(
          RegEccUncorrectable
      ) ? 32'(uncorrectable_events_q) : count_up(
          ecc_uncorrectable_q, uncorrectable_events_q
      );
    end
  end

  // Statistics snapshot: one request at a time, all four halves latched together
  logic                          stats_busy_q;
  logic                          stats_error_q;
  logic                          stats_clear_q;
  logic           [VrfWidth-1:0] stats_vrf_q;
  vrf_counters_t                 stats_counters_q;
  stats_request_t                stats_request_q;
  logic                          stats_start;
  logic           [        31:0] stats_ctrl_value;
  logic           [        31:0] stats_ctrl_written;

  assign stats_ctrl_value = {stats_busy_q, stats_error_q, 13'd0, stats_clear_q, 4'd0, stats_vrf_q};
  assign stats_ctrl_written = apply_strobe(stats_ctrl_value, s_axil_wdata, s_axil_wstrb);
  assign stats_start = write_hits(RegStatsCtrl) && !stats_busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stats_busy_q     <= 1'b0;
      stats_error_q    <= 1'b0;
      stats_clear_q    <= 1'b0;
      stats_vrf_q      <= '0;
      stats_counters_q <= '0;
      stats_request_q  <= '0;
    end else begin
      stats_request_q <= '0;
      if (stats_start) begin
        stats_busy_q <= 1'b1;
        stats_error_q <= 1'b0;
        stats_vrf_q <= stats_ctrl_written[VrfWidth-1:0];
        stats_clear_q <= stats_ctrl_written[StatsCtrlClear];
        stats_request_q <= '{
            valid: 1'b1,
            vrf: stats_ctrl_written[VrfWidth-1:0],
            clear: stats_ctrl_written[StatsCtrlClear]
        };
      end else if (stats_regs_snapshot.valid) begin
        stats_busy_q     <= 1'b0;
        stats_error_q    <= stats_regs_snapshot.uncorrectable;
        stats_counters_q <= stats_regs_snapshot.counters;
      end
    end
  end

  assign regs_stats_request = stats_request_q;

  // Spare occupancy, sampled, with high-water marks that a write resets to the current count
  arl_walk_pkg::alloc_stats_t                                          occupancy_q;
  logic                       [   SpareLevels-1:0][OccupancyWidth-1:0] level_high_water_q;
  logic                       [OccupancyWidth-1:0]                     total_high_water_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occupancy_q        <= '0;
      level_high_water_q <= '0;
      total_high_water_q <= '0;
    end else begin
      occupancy_q <= alloc_regs_stats;
      for (int level = 0; level < SpareLevels; level++) begin
        if (write_hits(RegSpareLevel1 + RegAddrWidth'(4 * level))) begin
          level_high_water_q[level] <= occupancy_q.level_blocks[level];
        end else if (occupancy_q.level_blocks[level] > level_high_water_q[level]) begin
          level_high_water_q[level] <= occupancy_q.level_blocks[level];
        end
      end
      if (write_hits(RegSpareTotal)) begin
        total_high_water_q <= occupancy_q.total_blocks;
      end else if (occupancy_q.total_blocks > total_high_water_q) begin
        total_high_water_q <= occupancy_q.total_blocks;
      end
    end
  end

  // Spare pool size. The allocator and the command checks use the value in effect, which takes
  // every write until the first cycle with init done and the block enabled, and then holds until
  // the next reset. Both copies load from the write itself, so the value in effect never lags the
  // size, and a write in the cycle before the pool is fixed still counts.
  localparam logic [SparePageWidth:0] PoolPagesAll = (SparePageWidth + 1)'(SparePages);

  logic                          pool_fixed_q;
  logic                          pool_fixed;
  logic                          pool_size_write;
  logic [PoolSizeFieldWidth-1:0] pool_size_field;
  logic [      SparePageWidth:0] pool_size_q;
  logic [      SparePageWidth:0] pool_size_in_effect_q;
  logic [      SparePageWidth:0] pool_size_written;

  assign pool_fixed = pool_fixed_q || (all_init_done && enable_q);
  assign pool_size_write = write_hits(RegSparePoolSize) && s_axil_wstrb[0];
  assign pool_size_field = s_axil_wdata[PoolSizeFieldWidth-1:0];
  assign pool_size_written = (pool_size_field > PoolSizeFieldWidth'(SparePages)) ? PoolPagesAll
      : (SparePageWidth + 1)'(pool_size_field);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_fixed_q <= 1'b0;
      pool_size_q <= PoolPagesAll;
      pool_size_in_effect_q <= PoolPagesAll;
    end else begin
      pool_fixed_q <= pool_fixed;
      if (pool_size_write) pool_size_q <= pool_size_written;
      if (pool_size_write && !pool_fixed) pool_size_in_effect_q <= pool_size_written;
    end
  end

  assign regs_pool_size = pool_size_in_effect_q;

  // Only the VRF and clear fields are writable, and the marks are kept here, not by the allocator
  logic unused_stats_ok;
  assign unused_stats_ok = ^{
    stats_ctrl_written[31:StatsCtrlClear+1],
    stats_ctrl_written[StatsCtrlClear-1:VrfWidth],
    occupancy_q.level_high_water,
    occupancy_q.total_high_water
  };

  // Statistics and occupancy read values. The documented fields keep their positions and widths
  // at every build size, and the narrower counts of the reduced sizes are zero-extended into them.
  localparam int unsigned OccupancyFieldWidth = 14;
  localparam int unsigned HighWaterLsb = 16;
  localparam int unsigned PoolSizeInEffectLsb = 16;

  function automatic logic [31:0] occupancy_word(input logic [OccupancyWidth-1:0] blocks,
                                                 input logic [OccupancyWidth-1:0] high_water);
    logic [31:0] word;
    word = '0;
    word[0+:OccupancyFieldWidth] = OccupancyFieldWidth'(blocks);
    word[HighWaterLsb+:OccupancyFieldWidth] = OccupancyFieldWidth'(high_water);
    return word;
  endfunction

  function automatic logic [31:0] pool_size_word(input logic [SparePageWidth:0] size,
                                                 input logic [SparePageWidth:0] size_in_effect);
    logic [31:0] word;
    word = '0;
    word[0+:PoolSizeFieldWidth] = PoolSizeFieldWidth'(size);
    word[PoolSizeInEffectLsb+:PoolSizeFieldWidth] = PoolSizeFieldWidth'(size_in_effect);
    return word;
  endfunction

  logic [31:0] stats_read_value;

  always_comb begin
    stats_read_value = '0;
    case ({
      s_axil_araddr[RegAddrWidth-1:2], 2'b00
    })
      RegStatsCtrl: stats_read_value = stats_ctrl_value;
      RegStatsLookupsLo: stats_read_value = stats_counters_q.lookups[31:0];
      RegStatsLookupsHi: stats_read_value = stats_counters_q.lookups[63:32];
      RegStatsDefaultHitsLo: stats_read_value = stats_counters_q.default_hits[31:0];
      RegStatsDefaultHitsHi: stats_read_value = stats_counters_q.default_hits[63:32];
      RegSpareLevel1, RegSpareLevel2, RegSpareLevel3: begin
        for (int level = 0; level < SpareLevels; level++) begin
          if (s_axil_araddr[3:2] == 2'(level)) begin
            stats_read_value =
                occupancy_word(occupancy_q.level_blocks[level], level_high_water_q[level]);
          end
        end
      end
      RegSpareTotal: begin
        stats_read_value = occupancy_word(occupancy_q.total_blocks, total_high_water_q);
      end
      RegSpareFreePages: stats_read_value = 32'(occupancy_q.free_pages);
      RegSparePoolSize: stats_read_value = pool_size_word(pool_size_q, pool_size_in_effect_q);
      default: stats_read_value = '0;
    endcase
  end
  // ECC error log
  localparam int unsigned LogIndexWidth = $clog2(ErrorLogEntries);
  localparam int unsigned LogCountWidth = $clog2(ErrorLogEntries + 1);

  logic                     log_read_hit;
  logic [LogIndexWidth-1:0] log_read_index;
  ecc_event_t               log_read_entry;
  logic [             31:0] log_read_word;
  logic [LogCountWidth-1:0] log_count;
  logic                     log_overflow;

  assign log_read_hit = (s_axil_araddr >= RegErrorLogFirst)
      && (s_axil_araddr < RegErrorLogFirst + RegAddrWidth'(8 * ErrorLogEntries));
  assign log_read_index = s_axil_araddr[3+:LogIndexWidth];
  assign log_read_word = s_axil_araddr[2] ? 32'(log_read_entry.addr)
      : {(log_read_entry.corrected || log_read_entry.uncorrectable), 15'd0,
         log_read_entry.table_id, 2'd0, log_read_entry.source, 3'd0,
         log_read_entry.uncorrectable};

  arl_error_log #(
      .Sources(EccSources),
      .Entries(ErrorLogEntries)
  ) u_error_log (
      .clk       (clk),
      .rst_n     (rst_n),
      .ecc_event (ecc_event),
      .clear     (write_hits(RegErrorLogStatus)),
      .read_index(log_read_index),
      .read_entry(log_read_entry),
      .count     (log_count),
      .overflow  (log_overflow)
  );

  // Read channel
  logic        rvalid_q;
  logic [31:0] rdata_q;
  logic        read_accept;
  logic [31:0] read_value;

  assign read_accept = port_open_q && s_axil_arvalid && !rvalid_q;
  assign s_axil_arready = read_accept;
  assign s_axil_rvalid = rvalid_q;
  assign s_axil_rdata = rdata_q;
  assign s_axil_rresp = AxiRespOkay;

  always_comb begin
    read_value = '0;
    case ({
      s_axil_araddr[RegAddrWidth-1:2], 2'b00
    })
      RegId: read_value = IdValue;
      RegParams: read_value = {16'd0, 8'(LookupLatency), 4'(SpareLevels), 4'(FixedLevels)};
      RegCtrl: read_value = {31'd0, enable_q};
      RegStatus: begin
        read_value = {
          27'd0,
          cp_regs_status.quiet,
          cp_regs_status.idle,
          cp_regs_status.skipping,
          cp_regs_status.halted,
          all_init_done
        };
      end
      RegIrqStatus: read_value = 32'(irq_status_q);
      RegIrqEnable: read_value = 32'(irq_enable_q);
      RegTwBudget: read_value = 32'(tw_budget_q);
      RegScrubInterval: read_value = {23'd0, scrub_idle_q, scrub_interval_q};
      RegCmdBaseLo: read_value = cmd_base_q[31:0];
      RegCmdBaseHi: read_value = cmd_base_q[63:32];
      RegCmdSize: read_value = cmd_size_q;
      RegCmdProd: read_value = cmd_prod_q;
      RegCmdCons: read_value = cp_regs_status.cmd_cons;
      RegCplBaseLo: read_value = cpl_base_q[31:0];
      RegCplBaseHi: read_value = cpl_base_q[63:32];
      RegCplSize: read_value = cpl_size_q;
      RegCplProd: read_value = cp_regs_status.cpl_prod;
      RegCplCons: read_value = cpl_cons_q;
      RegErrStatus: begin
        read_value = {22'd0, err_resp_q, 3'd0, err_ring_size_q, err_unknown_rid_q, err_source_q};
      end
      RegErrAddrLo: read_value = err_addr_q[31:0];
      RegErrAddrHi: read_value = err_addr_q[63:32];
      RegEccCorrected: read_value = ecc_corrected_q;
      RegEccUncorrectable: read_value = ecc_uncorrectable_q;
      RegScrubPasses: read_value = scrubber_regs_status.passes;
      RegScrubPosition: read_value = scrubber_regs_status.position;
      RegErrorLogStatus: read_value = {23'd0, log_overflow, 4'd0, 4'(log_count)};
      default: read_value = log_read_hit ? log_read_word : '0;
    endcase
    read_value = read_value | stats_read_value;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rvalid_q <= 1'b0;
      rdata_q  <= '0;
    end else if (read_accept) begin
      rvalid_q <= 1'b1;
      rdata_q  <= read_value;
    end else if (s_axil_rready) begin
      rvalid_q <= 1'b0;
    end
  end

  // Outputs
  assign regs_cp_config = '{
          enable: enable_q,
          cmd_size_ok: cmd_size_ok_q,
          cpl_size_ok: cpl_size_ok_q,
          tw_budget: tw_budget_q,
          cmd_base: cmd_base_q,
          cmd_size: cmd_size_q,
          cmd_prod: cmd_prod_q,
          cpl_base: cpl_base_q,
          cpl_size: cpl_size_q,
          cpl_cons: cpl_cons_q
      };
  assign regs_cp_resume = resume_q;

  // Registers are word aligned, so the byte offset and upper strobes of narrow fields are unused
  logic unused_ok;
  assign unused_ok = ^{s_axil_awaddr[1:0], s_axil_araddr[1:0], write_mask[31:10],
                       write_mask[7:IrqCauses]};
  assign regs_fe_scrub_interval = scrub_interval_q;
  assign regs_fe_scrub_idle = scrub_idle_q;
  assign regs_scrubber_seek = write_hits(RegScrubPosition);
  assign regs_scrubber_seek_target = apply_strobe(
      scrubber_regs_status.position, s_axil_wdata, s_axil_wstrb
  );
  assign irq = irq_q;

endmodule
