// Command processor unit test: command processor, AXI manager and registers against the host
// memory model, a front-end grant model, a resolver done delay line of 50..60 cycles, a walker
// model that answers adds and deletes, and an allocator model that answers releases
// Testbench code: processes drive at the falling edge with blocking assignments, share counters
// between processes and keep plain integer arithmetic, so these style checks do not apply here.
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off MULTIDRIVENPROC */
/* verilator lint_off SYNCASYNCNET */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off UNUSEDSIGNAL */

module arl_tb_cmd_proc;
  import arl_pkg::*;
  import arl_walk_pkg::*;
  import arl_ctrl_pkg::*;

  localparam int unsigned EccSources = 4;
  localparam int unsigned WatchdogCycles = 400000;
  localparam longint unsigned CmdBase = 64'h0000_0001_0000_0E00;
  localparam int unsigned CmdSize = 16;
  localparam longint unsigned CplBase = 64'h0000_0002_0000_0FC0;
  localparam int unsigned CplSize = 8;
  localparam longint unsigned ListArea = 64'h0000_0003_0000_0000;
  localparam int unsigned CompletionDepth = 32;
  localparam logic [7:0] failure_statuses[3] = '{CplRebuildNeeded, CplEccAbort, CplBadCommand};
  localparam logic [31:0] bad_ring_sizes[3] = '{32'd0, 32'd3, 32'd131072};
  localparam int unknown_memory_kinds[5] = '{0, 1, 6, 7, 8};

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;

  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // ---------------------------------------------------------------------------------------------
  // Design under test

  ctrl_config_t regs_cp_config;
  logic regs_cp_resume;
  ctrl_status_t cp_regs_status;
  logic all_init_done;
  logic [7:0] regs_fe_scrub_interval;
  arl_stats_pkg::stats_request_t regs_stats_request;
  arl_stats_pkg::stats_snapshot_t stats_regs_snapshot = '0;
  arl_walk_pkg::alloc_stats_t alloc_regs_stats = '0;
  logic [SparePageWidth:0] regs_pool_size;

  // Spare pool pages written into SPARE_POOL_SIZE during init
  localparam int PoolPages = 5;
  ecc_event_t [EccSources-1:0] ecc_event;
  logic irq;
  table_write_t cp_table_write;
  logic cp_fe_tw_valid;
  logic [TableWriteSeqWidth-1:0] cp_fe_tw_seq;
  logic fe_cp_tw_grant;
  logic resolver_cp_tw_done_valid;
  logic [TableWriteSeqWidth-1:0] resolver_cp_tw_done_seq;
  logic cp_walker_valid;
  walk_command_t cp_walker_command;
  logic walker_cp_done;
  logic [7:0] walker_cp_status;
  alloc_release_t cp_alloc_release;
  alloc_release_result_t alloc_cp_release_result;
  alloc_report_t alloc_cp_report;

  logic [15:0] s_axil_awaddr;
  logic s_axil_awvalid;
  logic s_axil_awready;
  logic [31:0] s_axil_wdata;
  logic [3:0] s_axil_wstrb;
  logic s_axil_wvalid;
  logic s_axil_wready;
  logic [1:0] s_axil_bresp;
  logic s_axil_bvalid;
  logic s_axil_bready;
  logic [15:0] s_axil_araddr;
  logic s_axil_arvalid;
  logic s_axil_arready;
  logic [31:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic s_axil_rvalid;
  logic s_axil_rready;

  logic [3:0] m_axi_awid;
  logic [63:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic m_axi_awvalid;
  logic m_axi_awready;
  logic [127:0] m_axi_wdata;
  logic [15:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_wvalid;
  logic m_axi_wready;
  logic [3:0] m_axi_bid;
  logic [1:0] m_axi_bresp;
  logic m_axi_bvalid;
  logic m_axi_bready;
  logic [3:0] m_axi_arid;
  logic [63:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic m_axi_arvalid;
  logic m_axi_arready;
  logic [3:0] m_axi_rid;
  logic [127:0] m_axi_rdata;
  logic [1:0] m_axi_rresp;
  logic m_axi_rlast;
  logic m_axi_rvalid;
  logic m_axi_rready;

  arl_cmd_proc u_dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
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

  arl_regs #(
      .EccSources(EccSources)
  ) u_regs (
      .clk                   (clk),
      .rst_n                 (rst_n),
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
      .regs_fe_scrub_idle    (),
      .scrubber_regs_status  ('0),
      .regs_scrubber_seek    (),
      .regs_scrubber_seek_target(),
      .ecc_event             (ecc_event),
      .irq                   (irq)
  );

  arl_tb_host_memory u_host (
      .clk    (clk),
      .rst_n  (rst_n),
      .awid   (m_axi_awid),
      .awaddr (m_axi_awaddr),
      .awlen  (m_axi_awlen),
      .awsize (m_axi_awsize),
      .awburst(m_axi_awburst),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .wdata  (m_axi_wdata),
      .wstrb  (m_axi_wstrb),
      .wlast  (m_axi_wlast),
      .wvalid (m_axi_wvalid),
      .wready (m_axi_wready),
      .bid    (m_axi_bid),
      .bresp  (m_axi_bresp),
      .bvalid (m_axi_bvalid),
      .bready (m_axi_bready),
      .arid   (m_axi_arid),
      .araddr (m_axi_araddr),
      .arlen  (m_axi_arlen),
      .arsize (m_axi_arsize),
      .arburst(m_axi_arburst),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .rid    (m_axi_rid),
      .rdata  (m_axi_rdata),
      .rresp  (m_axi_rresp),
      .rlast  (m_axi_rlast),
      .rvalid (m_axi_rvalid),
      .rready (m_axi_rready)
  );

  // ---------------------------------------------------------------------------------------------
  // Reporting

  int unsigned failures = 0;

  task automatic fail(input string why);
    failures++;
    if (failures <= 20) $display("error at cycle %0d: %s", cycle, why);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Expected results

  typedef struct {
    table_id_t table_id;
    logic [TableWriteAddrWidth-1:0] addr;
    logic [TableWriteDataWidth-1:0] data;
  } write_t;

  typedef struct {write_t writes[$];} slot_group_t;

  // A completion and the block reports that follow it in the ring
  typedef struct {
    int unsigned seq;
    logic [7:0]  status;
    logic [7:0]  opcode;
    logic [127:0] reports[$];
    logic lost;
  } completion_model_t;

  slot_group_t expected_slots[$];
  completion_model_t expected_completions[$];

  // Adds and deletes the walker model will see, with the verdict and reports it answers with
  typedef struct {
    int unsigned seq;
    logic [511:0] entry;
    logic [7:0] status;
    int unsigned reports;
  } update_plan_t;

  update_plan_t expected_updates[$];

  // Release entries the allocator model will see, in order, and whether it refuses each
  typedef struct {
    int unsigned seq;
    logic [127:0] entry;
    logic refuse;
  } release_plan_t;

  release_plan_t expected_releases[$];
  int unsigned slots_needed[int unsigned];
  int unsigned slots_expected_total = 0;

  // ---------------------------------------------------------------------------------------------
  // Front end: grants a held slot request after a random delay

  int unsigned grant_delay = 0;
  int unsigned posted_in_group = 0;
  int unsigned grants_seen = 0;
  int unsigned dones_seen = 0;
  int unsigned outstanding = 0;
  int unsigned max_outstanding = 0;
  int unsigned max_grant_delay = 4;
  int unsigned slot_checks = 0;

  // A directed case holds grants beyond grant_limit and done reports while these are set
  logic hold_grants = 1'b0;
  int unsigned grant_limit = 0;
  logic hold_dones = 1'b0;

  typedef struct {
    longint unsigned due;
    logic [TableWriteSeqWidth-1:0] seq;
  } done_t;

  done_t done_line[$];
  longint unsigned last_due = 0;

  // Posted words, checked against the next expected slot
  always @(negedge clk) begin
    if (rst_n && cp_table_write.valid) begin
      if (expected_slots.size() == 0) begin
        fail($sformatf(
             "unexpected table write to %h:%h", cp_table_write.table_id, cp_table_write.addr));
      end else if (posted_in_group >= expected_slots[0].writes.size()) begin
        fail("more words posted than the slot holds");
      end else begin
        write_t expected;
        expected = expected_slots[0].writes[posted_in_group];
        if (cp_table_write.table_id != expected.table_id || cp_table_write.addr != expected.addr
            || cp_table_write.data != expected.data) begin
          fail($sformatf(
               "posted %h:%h, expected %h:%h%s",
               cp_table_write.table_id,
               cp_table_write.addr,
               expected.table_id,
               expected.addr,
               (cp_table_write.data != expected.data) ? " (data differs)" : ""
               ));
        end
        if (cp_table_write.seq != 4'(grants_seen)) begin
          fail($sformatf("posted seq %0d, expected %0d", cp_table_write.seq, 4'(grants_seen)));
        end
      end
      posted_in_group++;
    end
  end

  always @(negedge clk) begin
    if (!rst_n) begin
      fe_cp_tw_grant = 1'b0;
    end else begin
      if (fe_cp_tw_grant) begin
        // The request was granted at the rising edge just passed
        int unsigned delay;
        done_t done;
        fe_cp_tw_grant = 1'b0;
        if (expected_slots.size() == 0) begin
          fail("slot granted with nothing expected");
        end else begin
          if (posted_in_group != expected_slots[0].writes.size()) begin
            fail($sformatf(
                 "slot requested after %0d of %0d words",
                 posted_in_group,
                 expected_slots[0].writes.size()
                 ));
          end
          void'(expected_slots.pop_front());
          slot_checks++;
        end
        delay = 50 + $urandom % 11;
        done.due = cycle + delay;
        if (done.due <= last_due) done.due = last_due + 1;
        last_due = done.due;
        done.seq = 4'(grants_seen);
        done_line.push_back(done);
        grants_seen++;
        posted_in_group = 0;
        outstanding++;
        if (outstanding > max_outstanding) max_outstanding = outstanding;
        grant_delay = $urandom % (max_grant_delay + 1);
      end else if (cp_fe_tw_valid) begin
        if (cp_fe_tw_seq != 4'(grants_seen)) fail("slot request seq out of order");
        if (!hold_grants || grants_seen < grant_limit) begin
          if (grant_delay == 0) fe_cp_tw_grant = 1'b1;
          else grant_delay--;
        end
      end
    end
  end

  // Slot budget: a slot may be granted only while fewer slots are in flight than the budget in use
  // in the cycle in which it was posted, the cycle before its first word shows. A lower TW_BUDGET
  // written after a slot is posted therefore applies from the next slot. We sample at
  // the rising edge, where the grant and done report driven at the falling edge before it are
  // taken, so that the grant, the done and the budget of one cycle are seen together and
  // slots_in_flight holds the count of the current cycle at every falling edge.
  function automatic int unsigned budget_in_use(logic [BudgetWidth-1:0] value);
    if (value == '0) return 1;
    if (value > BudgetMax) return BudgetMax;
    return value;
  endfunction

  int unsigned slots_in_flight = 0;
  int unsigned budget_before = BudgetMax;
  int unsigned posted_budgets[$];
  logic slot_posted = 1'b0;
  logic [TableWriteSeqWidth-1:0] posted_seq = '0;
  logic request_before = 1'b0;
  logic [TableWriteSeqWidth-1:0] request_seq = '0;
  longint unsigned request_cycle = 0;
  longint unsigned budget_change_cycle = 0;
  int unsigned grants_past_budget = 0;

  // Armed by the directed case for the slot with single_slot_seq. From the cycle after its grant
  // no word may be posted and no slot requested while any slot is in flight.
  logic single_slot_armed = 1'b0;
  logic [TableWriteSeqWidth-1:0] single_slot_seq = '0;
  logic single_slot_watch = 1'b0;
  int unsigned watched_grant_in_flight = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      slots_in_flight = 0;
      budget_before = BudgetMax;
      posted_budgets.delete();
      slot_posted = 1'b0;
      request_before = 1'b0;
    end else begin
      int unsigned budget;
      logic granted;
      budget = budget_in_use(regs_cp_config.tw_budget);
      granted = cp_fe_tw_valid && fe_cp_tw_grant;
      if (budget != budget_before) budget_change_cycle = cycle;

      if (cp_table_write.valid && !(slot_posted && cp_table_write.seq == posted_seq)) begin
        posted_budgets.push_back(budget_before);
        slot_posted = 1'b1;
        posted_seq  = cp_table_write.seq;
      end
      if (cp_fe_tw_valid && !(request_before && cp_fe_tw_seq == request_seq)) begin
        request_seq   = cp_fe_tw_seq;
        request_cycle = cycle;
      end
      request_before = cp_fe_tw_valid;

      if (single_slot_watch && slots_in_flight != 0
          && (cp_table_write.valid || cp_fe_tw_valid)) begin
        fail($sformatf("slot %0d posted or requested at budget 1 with %0d slots in flight",
                       cp_table_write.valid ? cp_table_write.seq : cp_fe_tw_seq, slots_in_flight));
      end

      if (granted) begin
        if (posted_budgets.size() == 0) begin
          fail($sformatf("slot %0d granted before its first word", cp_fe_tw_seq));
        end else begin
          int unsigned slot_budget;
          slot_budget = posted_budgets.pop_front();
          if (slots_in_flight >= slot_budget) begin
            fail($sformatf("slot %0d granted with %0d in flight, budget %0d when it was posted",
                           cp_fe_tw_seq, slots_in_flight, slot_budget));
          end
          if (slots_in_flight >= budget) grants_past_budget++;
        end
        if (single_slot_armed && cp_fe_tw_seq == single_slot_seq) begin
          single_slot_armed = 1'b0;
          single_slot_watch = 1'b1;
          watched_grant_in_flight = slots_in_flight;
        end
      end

      slots_in_flight = slots_in_flight + int'(granted) - int'(resolver_cp_tw_done_valid);
      budget_before = budget;
    end
  end

  // Cycles in a row with budget left but no slot requested, while a bulk load has work queued.
  // A cycle in which the list queue is empty and all of it is already requested waits on the
  // host memory, whose read latency the interface does not bound, so it ends a run instead of
  // adding to it. The host model's latency of up to 50 cycles can drain the six-entry queue.
  logic measure_starved = 1'b0;
  int unsigned measure_from = 0;
  int unsigned starved_run = 0;
  int unsigned starved_run_max = 0;
  logic list_waits_on_host;

  assign list_waits_on_host = (u_dut.list_entry_count == '0)
      && ((u_dut.u_list_fetch.free_entries == '0) || (u_dut.u_list_fetch.available == '0));

  always @(negedge clk) begin
    if (measure_starved && expected_slots.size() > 4 && outstanding < 4 && !cp_fe_tw_valid
        && !list_waits_on_host && grants_seen > measure_from) begin
      starved_run++;
      if (starved_run > starved_run_max) starved_run_max = starved_run;
    end else begin
      starved_run = 0;
    end
  end

  // Window restarts that meet one still waiting in the list and release stage
  int unsigned list_reopened = 0;
  int unsigned release_behind_list = 0;

  always @(negedge clk) begin
    if (rst_n && u_dut.list_restart_q && u_dut.u_cmd_exec.list_start) list_reopened++;
    if (rst_n && u_dut.list_restart_q && u_dut.u_cmd_exec.release_start) release_behind_list++;
  end

  // Resolver: done reports in grant order, 50..60 cycles after the grant
  always @(negedge clk) begin
    if (!rst_n) begin
      resolver_cp_tw_done_valid = 1'b0;
      resolver_cp_tw_done_seq   = '0;
    end else begin
      if (resolver_cp_tw_done_valid) begin
        dones_seen++;
        outstanding--;
      end
      resolver_cp_tw_done_valid = 1'b0;
      if (!hold_dones && done_line.size() != 0 && done_line[0].due <= cycle) begin
        resolver_cp_tw_done_valid = 1'b1;
        resolver_cp_tw_done_seq   = done_line[0].seq;
        void'(done_line.pop_front());
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Block reports: one driver, one report per cycle at most, each logged for its command

  function automatic logic [127:0] report_word(alloc_report_t report);
    logic [127:0] word;
    word = '0;
    word[12:0] = report.block;
    word[17:16] = report.tag.level;
    word[51:32] = report.tag.parent;
    word[57:56] = report.tag.position;
    word[95:64] = report.tag.seq;
    word[103:96] = 8'(report.kind);
    return word;
  endfunction

  typedef struct {
    int unsigned seq;
    alloc_report_t report;
  } pending_report_t;

  pending_report_t pending_reports[$];
  logic [127:0] report_log[int unsigned][$];
  int unsigned reports_sent = 0;

  always @(negedge clk) begin
    alloc_cp_report = '0;
    if (rst_n && pending_reports.size() != 0) begin
      alloc_cp_report = pending_reports[0].report;
      report_log[pending_reports[0].seq].push_back(report_word(pending_reports[0].report));
      void'(pending_reports.pop_front());
      reports_sent++;
    end
  end

  function automatic alloc_report_t random_report(logic [1:0] kind, int unsigned seq);
    alloc_report_t report;
    report.valid = 1'b1;
    report.kind = report_kind_e'(kind);
    report.block = 13'($urandom);
    report.tag.level = 2'(1 + $urandom % 3);
    report.tag.parent = 20'($urandom);
    report.tag.position = 2'($urandom);
    report.tag.seq = seq;
    return report;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Walker: each add or delete must match its ring entry; the answer comes after a random time,
  // with the grant and free reports of the pass before it

  logic walker_busy = 1'b0;
  int unsigned walker_countdown = 0;
  int unsigned walker_reports_left = 0;
  update_plan_t walker_plan;
  int unsigned updates_seen = 0;

  always @(negedge clk) begin
    if (!rst_n) begin
      walker_cp_done = 1'b0;
      walker_cp_status = '0;
      walker_busy = 1'b0;
    end else begin
      walker_cp_done = 1'b0;
      if (cp_walker_valid) begin
        walk_command_t expected;
        if (walker_busy) fail("add or delete handed to a busy walker");
        if (cp_fe_tw_valid) fail("add or delete started with a table-write slot requested");
        if (expected_updates.size() == 0) begin
          fail("add or delete handed to the walker with none expected");
        end else begin
          walker_plan = expected_updates.pop_front();
          expected.op = (walker_plan.entry[7:0] == OpDelete) ? WalkDelete
              : (walker_plan.entry[8] ? WalkReplace : WalkAdd);
          expected.seq = walker_plan.seq;
          expected.vrf = walker_plan.entry[27:16];
          expected.family = walker_plan.entry[31];
          expected.address = walker_plan.entry[191:64];
          expected.length = walker_plan.entry[39:32];
          expected.action = walker_plan.entry[211:192];
          expected.replacement_valid = walker_plan.entry[9];
          expected.replacement_length = walker_plan.entry[47:40];
          expected.replacement_action = walker_plan.entry[243:224];
          if (cp_walker_command != expected) begin
            fail($sformatf("walker command %p, expected %p", cp_walker_command, expected));
          end
          walker_busy = 1'b1;
          walker_countdown = 3 + $urandom % 140;
          walker_reports_left = walker_plan.reports;
          updates_seen++;
        end
      end else if (walker_busy) begin
        if (cp_fe_tw_valid || cp_table_write.valid) fail("table write during an update");
        if (walker_countdown != 0) walker_countdown--;
        if (walker_reports_left != 0 && pending_reports.size() == 0 && $urandom % 3 == 0) begin
          pending_report_t pending;
          pending.seq = walker_plan.seq;
          pending.report = random_report(($urandom % 2 == 0) ? 2'd1 : 2'd2, walker_plan.seq);
          pending_reports.push_back(pending);
          walker_reports_left--;
        end
        if (walker_countdown == 0 && walker_reports_left == 0 && pending_reports.size() == 0
            && alloc_cp_report.valid == 1'b0) begin
          walker_cp_done = 1'b1;
          walker_cp_status = walker_plan.status;
          walker_busy = 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Allocator: releases in list order, only with no slot in flight, answered two cycles later;
  // a refused release is reported in the cycle of its answer

  typedef struct {
    int unsigned due;
    release_plan_t plan;
  } release_answer_t;

  release_answer_t release_answers[$];
  int unsigned releases_seen = 0;
  int unsigned refusals_seen = 0;

  always @(negedge clk) begin
    alloc_cp_release_result = '0;
    if (rst_n) begin
      if (release_answers.size() != 0 && release_answers[0].due == cycle) begin
        release_plan_t plan;
        plan = release_answers[0].plan;
        void'(release_answers.pop_front());
        alloc_cp_release_result.valid = 1'b1;
        alloc_cp_release_result.accepted = !plan.refuse;
        if (plan.refuse) begin
          pending_report_t pending;
          pending.seq = plan.seq;
          pending.report.valid = 1'b1;
          pending.report.kind = ReportRefused;
          pending.report.block = plan.entry[12:0];
          pending.report.tag.level = plan.entry[17:16];
          pending.report.tag.parent = plan.entry[51:32];
          pending.report.tag.position = plan.entry[57:56];
          pending.report.tag.seq = plan.entry[95:64];
          pending_reports.push_back(pending);
          refusals_seen++;
        end
      end
      if (cp_alloc_release.valid) begin
        releases_seen++;
        if (outstanding != 0) fail("release with a table-write slot still in flight");
        if (walker_busy) fail("release during an update");
        if (expected_releases.size() == 0) begin
          fail("release with none expected");
        end else begin
          release_answer_t answer;
          release_plan_t plan;
          plan = expected_releases.pop_front();
          if (cp_alloc_release.block != plan.entry[12:0]
              || cp_alloc_release.tag.level != plan.entry[17:16]
              || cp_alloc_release.tag.parent != plan.entry[51:32]
              || cp_alloc_release.tag.position != plan.entry[57:56]
              || cp_alloc_release.tag.seq != plan.entry[95:64]) begin
            fail($sformatf("release %p, expected entry %h", cp_alloc_release, plan.entry));
          end
          answer.due = cycle + 2;
          answer.plan = plan;
          release_answers.push_back(answer);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Host observations: no fetch before init, and completions only after their slots are done

  int unsigned reads_before_init = 0;
  int unsigned axi_request_cycles = 0;
  int unsigned reads_before_pool_fixed = 0;
  logic enable_after_init;
  int unsigned completion_writes_seen = 0;
  int unsigned write_log_index = 0;

  always @(negedge clk) begin
    if (rst_n && !all_init_done && m_axi_arvalid) reads_before_init++;
    if (rst_n && (m_axi_arvalid || m_axi_awvalid || m_axi_wvalid)) axi_request_cycles++;
    // The executor sees init done a cycle late, so the pool is fixed before the first ring read
    if (rst_n && !u_regs.pool_fixed && m_axi_arvalid) reads_before_pool_fixed++;
    while (write_log_index < u_host.write_log.size()) begin
      longint unsigned addr;
      int unsigned seq;
      addr = u_host.write_log[write_log_index].addr;
      // Report entries carry their kind in R[103:96], which is zero in a completion
      if (addr >= CplBase && addr < CplBase + CplSize * 16
          && u_host.write_log[write_log_index].data[103:96] == '0) begin
        seq = u_host.write_log[write_log_index].data[31:0];
        completion_writes_seen++;
        if (!slots_needed.exists(seq)) begin
          fail($sformatf("completion written for unknown seq %0d", seq));
        end else if (dones_seen < slots_needed[seq]) begin
          fail($sformatf(
               "completion of seq %0d written after %0d of %0d slots done",
               seq,
               dones_seen,
               slots_needed[seq]
               ));
        end
      end
      write_log_index++;
    end
  end

  // Every host access stays in its ring or the list area while ring_window_check is set
  logic ring_window_check = 1'b0;

  always @(negedge clk) begin
    if (rst_n && ring_window_check && m_axi_arvalid
        && !(m_axi_araddr >= CmdBase && m_axi_araddr < CmdBase + CmdSize * 64)
        && m_axi_araddr < ListArea) begin
      fail($sformatf("read at %h outside the command ring and the lists", m_axi_araddr));
    end
    if (rst_n && ring_window_check && m_axi_awvalid
        && !(m_axi_awaddr >= CplBase && m_axi_awaddr < CplBase + CplSize * 16)) begin
      fail($sformatf("write at %h outside the completion ring", m_axi_awaddr));
    end
  end

  // ---------------------------------------------------------------------------------------------
  // CPU model: AXI4-Lite accesses, driven at the falling edge and sampled before the rising edge

  semaphore bus = new(1);

  // The bus tasks, expect_read and fail stay inlined. Compiled as functions of their own, the bus
  // tasks change the order in which the processes draw random numbers, and with it the stimulus.
  // Register write offered at the current falling edge by a caller that holds the bus, so that
  // it transfers at the next rising edge when the port is ready
  task automatic reg_write_now(input logic [15:0] addr, input logic [31:0] data);
    s_axil_awvalid = 1'b1;
    s_axil_awaddr  = addr;
    s_axil_wvalid  = 1'b1;
    s_axil_wdata   = data;
    s_axil_wstrb   = 4'hF;
    #4;
    while (!(s_axil_awready && s_axil_wready)) begin
      @(negedge clk);
      #4;
    end
    @(negedge clk);
    s_axil_awvalid = 1'b0;
    s_axil_wvalid  = 1'b0;
    s_axil_bready  = 1'b1;
    while (!s_axil_bvalid) @(negedge clk);
    if (s_axil_bresp != 2'b00)
      fail($sformatf("register write to %h answered %0d", addr, s_axil_bresp));
    @(negedge clk);
    s_axil_bready = 1'b0;
  endtask

  task automatic reg_write(input logic [15:0] addr, input logic [31:0] data);
    bus.get(1);
    @(negedge clk);
    reg_write_now(addr, data);
    bus.put(1);
  endtask

  task automatic reg_read(input logic [15:0] addr, output logic [31:0] data);
    bus.get(1);
    @(negedge clk);
    s_axil_arvalid = 1'b1;
    s_axil_araddr  = addr;
    #4;
    while (!s_axil_arready) begin
      @(negedge clk);
      #4;
    end
    @(negedge clk);
    s_axil_arvalid = 1'b0;
    s_axil_rready  = 1'b1;
    while (!s_axil_rvalid) @(negedge clk);
    data = s_axil_rdata;
    if (s_axil_rresp != 2'b00)
      fail($sformatf("register read of %h answered %0d", addr, s_axil_rresp));
    @(negedge clk);
    s_axil_rready = 1'b0;
    bus.put(1);
  endtask

  task automatic expect_read(input logic [15:0] addr, input logic [31:0] expected,
                             input string what);
    logic [31:0] value;
    reg_read(addr, value);
    if (value !== expected) fail($sformatf("%s: read %h, expected %h", what, value, expected));
  endtask

  // ---------------------------------------------------------------------------------------------
  // Command ring producer

  int unsigned cmd_prod = 0;
  longint unsigned list_next = ListArea;

  task automatic wait_ring_space();
    /*verilator no_inline_task*/
    logic [31:0] cons;
    reg_read(RegCmdCons, cons);
    while (cmd_prod - cons >= CmdSize) begin
      repeat (20) @(negedge clk);
      reg_read(RegCmdCons, cons);
    end
  endtask

  function automatic void put_entry(longint unsigned addr, logic [511:0] entry);
    for (int beat = 0; beat < 4; beat++) u_host.poke(addr + 16 * beat, entry[128*beat+:128]);
  endfunction

  // Places a command in the ring and records its completion. The caller writes PROD.
  task automatic push_command(input logic [511:0] entry, input logic [7:0] status);
    /*verilator no_inline_task*/
    completion_model_t completion;
    wait_ring_space();
    put_entry(CmdBase + 64 * (cmd_prod % CmdSize), entry);
    completion.seq = cmd_prod;
    completion.status = status;
    completion.opcode = entry[7:0];
    expected_completions.push_back(completion);
    slots_needed[cmd_prod] = slots_expected_total;
    cmd_prod++;
  endtask

  task automatic publish();
    /*verilator no_inline_task*/
    reg_write(RegCmdProd, cmd_prod);
  endtask

  task automatic submit(input logic [511:0] entry, input logic [7:0] status);
    /*verilator no_inline_task*/
    push_command(entry, status);
    publish();
  endtask

  // Table-write list entry: header beat, then the 512-bit word
  function automatic void put_list_entry(longint unsigned addr, write_t write);
    logic [127:0] header;
    header = '0;
    header[7:0] = write.table_id;
    header[55:32] = write.addr;
    u_host.poke(addr, header);
    for (int beat = 0; beat < 4; beat++)
    u_host.poke(addr + 16 + 16 * beat, write.data[128*beat+:128]);
  endfunction

  function automatic longint unsigned alloc_list(int unsigned entries);
    longint unsigned addr;
    // Lists sometimes start just below a 4 KB page
    if ($urandom % 3 == 0) list_next = ((list_next >> 12) + 2) * 4096 - 16 * (1 + $urandom % 12);
    addr = list_next;
    list_next += 80 * entries + 16 * ($urandom % 4);
    return addr;
  endfunction

  function automatic longint unsigned alloc_bytes(int unsigned bytes);
    longint unsigned addr;
    if ($urandom % 3 == 0) list_next = ((list_next >> 12) + 2) * 4096 - 16 * (1 + $urandom % 12);
    addr = list_next;
    list_next += bytes + 16 * ($urandom % 4);
    return addr;
  endfunction

  // Release list of count entries for the command at ring index seq. The allocator model refuses
  // exactly refusals of them. A malformed entry goes at bad_at when it is not negative, and then
  // nothing may be released.
  function automatic longint unsigned release_list(int unsigned count, int unsigned seq,
                                                   int unsigned refusals, int bad_at = -1,
                                                   logic releases = 1'b1);
    longint unsigned addr;
    int unsigned refuse_left;
    addr = alloc_bytes(16 * count);
    refuse_left = refusals;
    for (int i = 0; i < count; i++) begin
      logic [127:0] entry;
      release_plan_t plan;
      entry = {$urandom, $urandom, $urandom, $urandom};
      entry[17:16] = 2'(1 + $urandom % 3);
      if (entry[17:16] == 2'd1) begin
        entry[51:32] = ($urandom % 4 == 0) ? 20'(FixedNodeDepth[5] - 1)
            : 20'($urandom % FixedNodeDepth[5]);
      end else begin
        entry[51:32] = ($urandom % 4 == 0) ? 20'(65535) : 20'($urandom % 65536);
        entry[57:56] = '0;
      end
      if (i == bad_at) begin
        case ($urandom % 3)
          0: entry[17:16] = 2'd0;
          1: begin
            entry[17:16] = 2'd1;
            entry[51:32] = 20'(FixedNodeDepth[5] + $urandom % 1000);
          end
          default: begin
            entry[17:16] = 2'(2 + $urandom % 2);
            entry[51:32] = 20'(65536 + $urandom % 100000);
          end
        endcase
      end
      u_host.poke(addr + 16 * i, entry);
      plan.seq = seq;
      plan.entry = entry;
      plan.refuse = (refuse_left != 0) && ($urandom % (count - i) < refuse_left);
      if (plan.refuse) refuse_left--;
      if (releases && bad_at < 0) expected_releases.push_back(plan);
    end
    return addr;
  endfunction

  function automatic void expect_slot(write_t writes[$]);
    slot_group_t group;
    group.writes = writes;
    expected_slots.push_back(group);
    slots_expected_total++;
  endfunction

  // Table depths: the fixed levels are build parameters, the other tables fixed by the format
  typedef struct {
    logic [7:0]  id;
    int unsigned depth;
  } table_t;

  table_t tables[$];

  function automatic void build_tables();
    tables.push_back('{8'h00, 8192});
    for (int level = 0; level < 6; level++) begin
      for (int mem = 0; mem < 3; mem++)
      tables.push_back('{8'(16 * (level + 1) + mem), FixedNodeDepth[level]});
      tables.push_back('{8'(16 * (level + 1) + 3), FixedActionDepth[level]});
    end
    tables.push_back('{8'h70, 65536});
    tables.push_back('{8'h71, 524288});
    tables.push_back('{8'h72, 64});
    tables.push_back('{8'h80, 4096});
    tables.push_back('{8'h81, 262144});
    tables.push_back('{8'h82, 65536});
    tables.push_back('{8'h83, 4096});
    tables.push_back('{8'h84, 4096});
  endfunction

  function automatic logic [511:0] random_word();
    logic [511:0] word;
    for (int i = 0; i < 16; i++) word[32*i+:32] = $urandom;
    return word;
  endfunction

  // First word of the spare tables that software may write, above the pool pages
  function automatic int unsigned software_first(logic [7:0] id);
    case (id)
      8'h70: return PoolPages * 1024;
      8'h71: return PoolPages * 8192;
      8'h72: return PoolPages;
      default: return 0;
    endcase
  endfunction

  function automatic write_t random_write();
    write_t write;
    table_t entry;
    int unsigned first;
    entry = tables[$urandom%tables.size()];
    first = software_first(entry.id);
    write.table_id = entry.id;
    write.addr = ($urandom % 4 == 0) ? 24'(entry.depth - 1)
        : 24'(first + $urandom % (entry.depth - first));
    write.data = random_word();
    return write;
  endfunction

  function automatic logic [511:0] command(logic [7:0] opcode);
    logic [511:0] entry;
    entry = random_word();
    entry[7:0] = opcode;
    entry[15:8] = '0;
    return entry;
  endfunction

  // Bulk load of valid entries, with a bad entry at bad_at when it is not negative
  task automatic bulk(input int unsigned count, input int bad_at = -1, input logic defer = 1'b0,
                      input int bad_kind = -1);
    /*verilator no_inline_task*/
    longint unsigned addr;
    logic [511:0] entry;
    addr = alloc_list(count);
    for (int i = 0; i < count; i++) begin
      write_t write;
      write = random_write();
      if (i == bad_at) begin
        table_t table_entry;
        int kind;
        kind = (bad_kind >= 0) ? bad_kind : $urandom % 6;
        case (kind)
          // Memories that the unit does not have, at an address that every table holds
          0, 1, 6, 7, 8: begin
            case (kind)
              1: write.table_id = 8'h85;
              6: write.table_id = 8'h01 + 8'($urandom % 15);
              7: write.table_id = 8'h73 + 8'($urandom % 13);
              8: write.table_id = 8'h86 + 8'($urandom % 10);
              default: write.table_id = 8'h14;
            endcase
            write.addr = 24'($urandom % 64);
          end
          2, 3, 4: begin  // a spare table word in a pool page, often the last one
            write.table_id = 8'h70 + 8'(((bad_kind >= 0) ? bad_kind : $urandom % 3 + 2) - 2);
            write.addr = ($urandom % 2 == 0) ? 24'(software_first(write.table_id) - 1)
                : 24'($urandom % software_first(write.table_id));
          end
          default: begin
            table_entry = tables[$urandom%tables.size()];
            write.table_id = table_entry.id;
            write.addr = 24'(table_entry.depth + $urandom % 4);
          end
        endcase
      end
      put_list_entry(addr + 80 * i, write);
      if (bad_at < 0 || i < bad_at) begin
        write_t writes[$];
        writes.push_back(write);
        expect_slot(writes);
      end
    end
    entry = command(OpBulkLoad);
    entry[319:256] = addr;
    entry[351:320] = count;
    push_command(entry, (bad_at >= 0) ? CplBadCommand : CplDone);
    if (!defer) publish();
  endtask

  // The first word of each spare table above the pool pages is written
  task automatic software_page_bulk();
    /*verilator no_inline_task*/
    longint unsigned addr;
    logic [511:0] entry;
    addr = alloc_list(3);
    for (int i = 0; i < 3; i++) begin
      write_t write;
      write_t writes[$];
      write.table_id = 8'h70 + 8'(i);
      write.addr = 24'(software_first(write.table_id));
      write.data = random_word();
      put_list_entry(addr + 80 * i, write);
      writes.push_back(write);
      expect_slot(writes);
    end
    entry = command(OpBulkLoad);
    entry[319:256] = addr;
    entry[351:320] = 3;
    push_command(entry, CplDone);
    publish();
  endtask

  // Commit of a fixed level's words (or a root entry) at one address
  task automatic commit(input logic root, input int unsigned count,
                        input logic expect_posts = 1'b1);
    /*verilator no_inline_task*/
    longint unsigned addr;
    logic [511:0] entry;
    write_t writes[$];
    int unsigned level;
    int unsigned mems[$] = '{0, 1, 2};
    logic [23:0] word_addr;
    mems.shuffle();
    level = $urandom % 6;
    word_addr = 24'($urandom % FixedNodeDepth[level]);
    for (int i = 0; i < count; i++) begin
      write_t write;
      write.table_id = root ? 8'h00 : 8'(16 * (level + 1) + mems[i]);
      write.addr = root ? 24'($urandom % 8192) : word_addr;
      write.data = random_word();
      writes.push_back(write);
    end
    addr = alloc_list(count);
    foreach (writes[i]) put_list_entry(addr + 80 * i, writes[i]);
    if (expect_posts) expect_slot(writes);
    entry = command(OpCommit);
    entry[319:256] = addr;
    entry[351:320] = count;
    entry[463:448] = 16'(random_release_count());
    entry[447:384] = release_list(entry[463:448], cmd_prod, $urandom % 6);
    submit(entry, CplDone);
  endtask

  function automatic int unsigned random_release_count();
    case ($urandom % 8)
      0, 1, 2: return 0;
      3: return 1;
      4: return 1 + $urandom % 200;
      default: return 1 + $urandom % 16;
    endcase
  endfunction
  // Commit of one ECMP group's member count and threshold words, one to three of them
  task automatic group_commit(input int unsigned count);
    /*verilator no_inline_task*/
    longint unsigned addr;
    logic [511:0] entry;
    write_t writes[$];
    logic [7:0] ids[$] = '{8'h80, 8'h83, 8'h84};
    logic [23:0] group;
    ids.shuffle();
    group = ($urandom % 4 == 0) ? 24'd4095 : 24'($urandom % 4096);
    for (int i = 0; i < count; i++) begin
      write_t write;
      write.table_id = ids[i];
      write.addr = group;
      write.data = random_word();
      writes.push_back(write);
    end
    addr = alloc_list(count);
    foreach (writes[i]) put_list_entry(addr + 80 * i, writes[i]);
    expect_slot(writes);
    entry = command(OpCommit);
    entry[319:256] = addr;
    entry[351:320] = count;
    entry[463:448] = '0;
    submit(entry, CplDone);
  endtask

  // ECMP group commit whose targets break one rule
  task automatic bad_group_commit(input int unsigned kind);
    /*verilator no_inline_task*/
    longint unsigned addr;
    logic [511:0] entry;
    write_t writes[$];
    logic [7:0] ids[$] = '{8'h80, 8'h83, 8'h84};
    int unsigned count;
    count = 2 + $urandom % 2;
    for (int i = 0; i < count; i++) begin
      write_t write;
      write.table_id = ids[i];
      write.addr = 24'd300;
      write.data = random_word();
      writes.push_back(write);
    end
    case (kind)
      0: writes[1].table_id = 8'h81;  // member table
      1: writes[count-1].table_id = 8'h82;  // next-hop table
      2: writes[1].table_id = writes[0].table_id;  // same table twice
      3: writes[count-1].addr = 24'd301;  // two groups
      4: writes[0].table_id = 8'h10;  // mixed with a fixed level
      5: foreach (writes[i]) writes[i].addr = 24'd4096;  // beyond the group count
      default: writes[1].table_id = 8'h00;  // root entry with others
    endcase
    addr = alloc_list(count);
    foreach (writes[i]) put_list_entry(addr + 80 * i, writes[i]);
    entry = command(OpCommit);
    entry[319:256] = addr;
    entry[351:320] = count;
    entry[463:448] = '0;
    submit(entry, CplBadCommand);
  endtask

  // Commit whose targets break one rule
  task automatic bad_commit(input int unsigned kind);
    /*verilator no_inline_task*/
    longint unsigned addr;
    logic [511:0] entry;
    write_t writes[$];
    int unsigned count;
    count = 2 + $urandom % 2;
    for (int i = 0; i < count; i++) begin
      write_t write;
      write.table_id = 8'(16 * 2 + i);
      write.addr = 24'd77;
      write.data = random_word();
      writes.push_back(write);
    end
    case (kind)
      0: writes[1].table_id = 8'h32;  // two levels
      1: writes[1].table_id = writes[0].table_id;  // same memory twice
      2: writes[1].addr = 24'd78;  // two addresses
      3: writes[0].table_id = 8'h00;  // root entry with others
      4: writes[count-1].table_id = 8'h23;  // action table
      5: begin  // beyond the level's depth
        foreach (writes[i]) writes[i].addr = 24'(FixedNodeDepth[1]);
      end
      default: writes[0].table_id = 8'h70;  // not a fixed level
    endcase
    addr = alloc_list(count);
    foreach (writes[i]) put_list_entry(addr + 80 * i, writes[i]);
    entry = command(OpCommit);
    entry[319:256] = addr;
    entry[351:320] = count;
    entry[463:448] = '0;
    submit(entry, CplBadCommand);
  endtask

  task automatic simple(input logic [7:0] opcode, input logic [7:0] status,
                        input logic defer = 1'b0);
    /*verilator no_inline_task*/
    logic [511:0] entry;
    entry = command(opcode);
    if (opcode == OpAdd || opcode == OpDelete) begin
      entry[31] = $urandom % 2;
      entry[39:32] = entry[31] ? 8'($urandom % 129) : 8'($urandom % 33);
    end
    if (opcode == OpCommit) begin
      entry[351:320] = 0;
      entry[10] = 1'b1;
      entry[463:448] = 16'(random_release_count());
      entry[447:384] = release_list(entry[463:448], cmd_prod, $urandom % 6, -1,
                                    status == CplDone);
    end
    push_command(entry, status);
    if (!defer) publish();
  endtask

  // Add or delete that reaches the walker. The walker model answers with status, after sending
  // a few grant and free reports when the pass is done.
  task automatic update(input logic [7:0] status, input logic defer = 1'b0,
                        input logic [7:0] opcode = 8'h00);
    /*verilator no_inline_task*/
    logic [511:0] entry;
    update_plan_t plan;
    entry = command(($urandom % 2 == 0) ? OpAdd : OpDelete);
    if (opcode != 8'h00) entry[7:0] = opcode;
    entry[8] = $urandom % 2;
    entry[9] = $urandom % 2;
    entry[31] = $urandom % 2;
    case ($urandom % 4)
      0: entry[39:32] = 0;
      1: entry[39:32] = entry[31] ? 8'd128 : 8'd32;
      default: entry[39:32] = entry[31] ? 8'($urandom % 129) : 8'($urandom % 33);
    endcase
    plan.seq = cmd_prod;
    plan.entry = entry;
    plan.status = status;
    plan.reports = (status == CplDone) ? $urandom % 8 : 0;
    expected_updates.push_back(plan);
    push_command(entry, status);
    if (!defer) publish();
  endtask

  // Commit of a fixed level's node word with a release list, a malformed entry at bad_at when it
  // is not negative
  task automatic commit_releasing(input int unsigned releases, input int unsigned refusals,
                                  input int bad_at = -1, input logic targets = 1'b1);
    /*verilator no_inline_task*/
    longint unsigned addr;
    logic [511:0] entry;
    write_t writes[$];
    logic good;
    good = (bad_at < 0);
    entry = command(OpCommit);
    if (targets) begin
      write_t write;
      write.table_id = 8'h40;
      write.addr = 24'($urandom % FixedNodeDepth[3]);
      write.data = random_word();
      writes.push_back(write);
      addr = alloc_list(1);
      put_list_entry(addr, write);
      if (good) expect_slot(writes);
      entry[319:256] = addr;
      entry[351:320] = 1;
      entry[10] = $urandom % 2;
    end else begin
      entry[351:320] = 0;
      entry[10] = 1'b1;
    end
    entry[463:448] = 16'(releases);
    entry[447:384] = release_list(releases, cmd_prod, refusals, bad_at);
    submit(entry, good ? CplDone : CplBadCommand);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Completion consumer

  logic consume = 1'b1;
  int unsigned cpl_cons = 0;
  int unsigned completions_checked = 0;
  int unsigned reports_checked = 0;

  // Reports still due after the last completion read, in ring order
  logic [127:0] group_reports[$];

  initial begin
    wait (rst_n);
    forever begin
      logic [31:0] prod;
      repeat (5 + $urandom % 30) @(negedge clk);
      if (consume) begin
        reg_read(RegCplProd, prod);
        if (prod - cpl_cons > CplSize)
          fail($sformatf("CPL_PROD %0d passed CPL_CONS %0d", prod, cpl_cons));
        while (cpl_cons != prod && consume) begin
          logic [127:0] value;
          value = u_host.peek(CplBase + 16 * (cpl_cons % CplSize));
          if (group_reports.size() != 0) begin
            logic [127:0] report;
            report = group_reports.pop_front();
            if (value != report) begin
              fail($sformatf("report entry %h, expected %h", value, report));
            end
            reports_checked++;
          end else if (expected_completions.size() == 0) begin
            fail("completion with nothing expected");
          end else begin
            completion_model_t expected;
            int unsigned kept;
            expected = expected_completions.pop_front();
            // The command's reports as the walker and allocator models sent them, of which the
            // first Depth - 1 fit when a commit reports more than the queue holds
            if (report_log.exists(expected.seq)) begin
              expected.reports = report_log[expected.seq];
              report_log.delete(expected.seq);
            end
            kept = expected.reports.size();
            if (expected.lost) kept = CompletionDepth - 1;
            if (value[31:0] != expected.seq || value[39:32] != expected.status
                || value[47:40] != expected.opcode || value[63:48] != kept
                || value[64] != expected.lost || value[127:65] != '0) begin
              fail($sformatf(
                   "completion seq %0d status %0d opcode %0d reports %0d lost %0d, expected %0d %0d %0d %0d %0d",
                   value[31:0],
                   value[39:32],
                   value[47:40],
                   value[63:48],
                   value[64],
                   expected.seq,
                   expected.status,
                   expected.opcode,
                   kept,
                   expected.lost
                   ));
            end
            for (int i = 0; i < kept && i < expected.reports.size(); i++) begin
              group_reports.push_back(expected.reports[i]);
            end
            completions_checked++;
          end
          cpl_cons++;
          if ($urandom % 3 == 0) reg_write(RegCplCons, cpl_cons);
        end
        reg_write(RegCplCons, cpl_cons);
      end
    end
  end

  task automatic wait_drained(input string phase);
    /*verilator no_inline_task*/
    longint unsigned start;
    start = cycle;
    while ((expected_completions.size() != 0 || expected_slots.size() != 0
            || group_reports.size() != 0) && cycle - start < 60000) begin
      repeat (50) @(negedge clk);
    end
    if (expected_completions.size() != 0 || expected_slots.size() != 0
        || group_reports.size() != 0) begin
      fail($sformatf(
           "%s: %0d completions, %0d reports and %0d slots still expected",
           phase,
           expected_completions.size(),
           group_reports.size(),
           expected_slots.size()
           ));
      expected_completions.delete();
      expected_slots.delete();
      group_reports.delete();
    end
    if (expected_updates.size() != 0 || expected_releases.size() != 0) begin
      fail($sformatf("%s: %0d updates and %0d releases never seen", phase,
                     expected_updates.size(), expected_releases.size()));
      expected_updates.delete();
      expected_releases.delete();
    end
  endtask

  task automatic wait_halted(input string phase);
    /*verilator no_inline_task*/
    logic [31:0] status;
    longint unsigned start;
    start = cycle;
    reg_read(RegStatus, status);
    while (!status[1] && cycle - start < 20000) begin
      repeat (20) @(negedge clk);
      reg_read(RegStatus, status);
    end
    if (!status[1]) fail($sformatf("%s: not halted", phase));
  endtask

  task automatic resume();
    /*verilator no_inline_task*/
    reg_write(RegErrStatus, 32'hFFFF_FFFF);
    reg_write(RegIrqStatus, 32'h2);
    reg_write(RegCtrl, 32'h3);
  endtask

  // Commands behind a failed add, delete, bulk load or commit: each completes skipped, posts
  // nothing and reaches neither the walker nor the allocator. A resume at idle then ends skipping.
  task automatic skipped_tail(input string what);
    /*verilator no_inline_task*/
    logic [511:0] entry;
    simple(OpFence, CplSkipped, 1'b1);
    entry = command(OpCommit);
    entry[351:320] = 1 + $urandom % 3;
    entry[319:256] = alloc_list(entry[351:320]);
    entry[463:448] = 16'd3;
    entry[447:384] = release_list(3, cmd_prod, 0, -1, 1'b0);
    push_command(entry, CplSkipped);
    entry = command(OpCommit);
    entry[351:320] = 0;
    entry[10] = 1'b1;
    entry[463:448] = 16'(1 + $urandom % 20);
    entry[447:384] = release_list(entry[463:448], cmd_prod, 0, -1, 1'b0);
    push_command(entry, CplSkipped);
    entry = command(OpBulkLoad);
    entry[351:320] = 1 + $urandom % 6;
    entry[319:256] = alloc_list(entry[351:320]);
    push_command(entry, CplSkipped);
    entry = command(($urandom % 2 == 0) ? OpAdd : OpDelete);
    entry[31] = 1'b0;
    entry[39:32] = 8'd24;
    push_command(entry, CplSkipped);
    simple(OpFence, CplSkipped, 1'b1);
    publish();
    wait_drained(what);
    expect_read(RegStatus, 32'h0000_000D, {what, ": STATUS skipping"});
    reg_write(RegCtrl, 32'h3);
    expect_read(RegStatus, 32'h0000_0009, {what, ": STATUS after the resume at idle"});
  endtask

  // Ring entry that fails the checks of its opcode
  task automatic bad_entry(input logic [7:0] opcode, input int unsigned kind);
    /*verilator no_inline_task*/
    logic [511:0] entry;
    entry = command(opcode);
    if (opcode == OpBulkLoad) begin
      entry[319:256] = ListArea;
      case (kind)
        0: entry[351:320] = 0;
        1: entry[351:320] = (1 << 20) + 1;
        default: begin
          entry[351:320] = 3;
          entry[319:256] = ListArea + 8;
        end
      endcase
    end else begin
      entry[319:256] = ListArea;
      entry[463:448] = 0;
      case (kind)
        0: entry[351:320] = 4;
        1: entry[351:320] = 0;
        2: begin
          entry[351:320] = 1;
          entry[319:256] = ListArea + 4;
        end
        3: begin
          entry[351:320] = 0;
          entry[10] = 1'b1;
          entry[463:448] = 1025;
          entry[447:384] = ListArea;
        end
        default: begin
          entry[351:320] = 0;
          entry[10] = 1'b1;
          entry[463:448] = 5;
          entry[447:384] = ListArea + 2;
        end
      endcase
    end
    push_command(entry, CplBadCommand);
  endtask

  // ---------------------------------------------------------------------------------------------
  // STATUS.quiet against the AXI4 port: never set while a burst is outstanding or partly sent or
  // while enabled, and set within a few cycles of the last response or of the disabling write

  localparam int unsigned QuietRiseLimit = 4;

  int unsigned axi_reads_open = 0;
  int unsigned axi_writes_open = 0;
  int unsigned axi_write_data_open = 0;
  longint unsigned last_response_cycle = 0;
  longint unsigned enable_fall_cycle = 0;
  logic quiet_before = 1'b0;
  logic enable_before = 1'b0;
  int unsigned quiet_rises = 0;
  int unsigned quiet_low_reads_only = 0;
  int unsigned quiet_low_writes = 0;

  always @(negedge clk) begin
    if (!rst_n) begin
      axi_reads_open = 0;
      axi_writes_open = 0;
      axi_write_data_open = 0;
      quiet_before = 1'b0;
    end else begin
      logic quiet;
      logic axi_open;
      quiet = cp_regs_status.quiet;
      axi_open = (axi_reads_open != 0) || (axi_writes_open != 0) || (axi_write_data_open != 0)
          || m_axi_arvalid || m_axi_awvalid || m_axi_wvalid;
      if (quiet && axi_open) begin
        fail($sformatf(
             "STATUS.quiet set with %0d reads, %0d writes and %0d write bursts' data open",
             axi_reads_open, axi_writes_open, axi_write_data_open));
      end
      if (quiet && regs_cp_config.enable) fail("STATUS.quiet set while enabled");
      if (!regs_cp_config.enable && enable_before) enable_fall_cycle = cycle;
      if (quiet && !quiet_before) begin
        longint unsigned from;
        quiet_rises++;
        from = (last_response_cycle > enable_fall_cycle) ? last_response_cycle : enable_fall_cycle;
        if (cycle > from + QuietRiseLimit) begin
          fail($sformatf("STATUS.quiet rose %0d cycles after the last response or disable",
                         cycle - from));
        end
      end
      // Outstanding reads alone hold quiet low: the executor and the completion writer are idle
      if (!regs_cp_config.enable && axi_reads_open != 0 && u_dut.exec_idle && u_dut.complete_idle)
        quiet_low_reads_only++;
      if (!regs_cp_config.enable && axi_writes_open != 0) quiet_low_writes++;
      quiet_before = quiet;
      enable_before = regs_cp_config.enable;

      // This cycle's handshakes, taken at the next rising edge
      if (m_axi_arvalid && m_axi_arready) axi_reads_open++;
      // A stray beat of the host model ends no burst
      if (m_axi_rvalid && m_axi_rready && m_axi_rlast && !u_host.stray_q) begin
        axi_reads_open--;
        last_response_cycle = cycle;
      end
      if (m_axi_awvalid && m_axi_awready) begin
        axi_writes_open++;
        axi_write_data_open++;
      end
      if (m_axi_wvalid && m_axi_wready && m_axi_wlast) axi_write_data_open--;
      if (m_axi_bvalid && m_axi_bready) begin
        axi_writes_open--;
        last_response_cycle = cycle;
      end
    end
  end

  task automatic wait_quiet(input string what);
    /*verilator no_inline_task*/
    logic [31:0] status;
    longint unsigned start;
    start = cycle;
    reg_read(RegStatus, status);
    while (!status[4] && cycle - start < 30000) begin
      repeat ($urandom % 20) @(negedge clk);
      reg_read(RegStatus, status);
    end
    if (!status[4]) fail($sformatf("%s: STATUS.quiet never set (STATUS %h)", what, status));
  endtask

  // ---------------------------------------------------------------------------------------------
  // TW_BUDGET lowered while a slot waits for its grant

  localparam int unsigned LoweredBudgetEntries = 64;

  // A bulk load at budget 4 with three slots granted and not done and the fourth requested. The
  // write of TW_BUDGET = 1 transfers either a few cycles into that request's wait or, with
  // at_request_edge, in the edge at which the request rises. The front end grants the slot in
  // the cycle after the one in which the new value first reads back. It must be granted under the
  // old value, and the next slot must wait until all four have left. request_lag is the number
  // of cycles from the third grant to the first cycle of the fourth request, which the first call
  // measures and the second uses to place its write.
  task automatic budget_lowered_in_wait(input logic at_request_edge,
                                        inout int unsigned request_lag);
    /*verilator no_inline_task*/
    int unsigned first;
    int unsigned past_budget_before;
    longint unsigned third_grant;
    longint unsigned write_cycle;
    longint unsigned start;
    string what;
    if (at_request_edge) what = "TW_BUDGET lowered in the request edge";
    else what = "TW_BUDGET lowered while the request waits";

    // Grants and done reports held, then the bulk load
    reg_write(RegTwBudget, 4);
    max_grant_delay = 0;
    grant_delay = 0;
    first = grants_seen;
    grant_limit = first;
    hold_grants = 1'b1;
    hold_dones = 1'b1;
    single_slot_seq = 4'(first + 3);
    single_slot_armed = 1'b1;
    past_budget_before = grants_past_budget;
    bulk(LoweredBudgetEntries);

    // Two slots granted and the third requested, with the list queue full behind it
    grant_limit = first + 2;
    start = cycle;
    while (!(cp_fe_tw_valid && cp_fe_tw_seq == 4'(first + 2)) && cycle - start < 5000) begin
      @(negedge clk);
    end
    repeat (200) @(negedge clk);
    if (grants_seen != first + 2 || !cp_fe_tw_valid || slots_in_flight != 2) begin
      fail($sformatf("%s: %0d grants, %0d in flight and request %0b before the third grant",
                     what, grants_seen - first, slots_in_flight, cp_fe_tw_valid));
    end

    // The third grant in a known cycle, so that the write can be placed against the fourth
    // request. The bus is taken first because the completion consumer shares it.
    bus.get(1);
    @(negedge clk);
    #1;
    grant_limit = first + 3;
    third_grant = cycle + 1;
    if (at_request_edge) begin
      repeat (request_lag) @(negedge clk);
    end else begin
      start = cycle;
      do @(negedge clk);
      while (!(cp_fe_tw_valid && cp_fe_tw_seq == 4'(first + 3)) && cycle - start < 200);
      request_lag = cycle - third_grant;
      repeat (3) @(negedge clk);
    end
    write_cycle = cycle;
    fork
      reg_write_now(RegTwBudget, 32'd1);
      begin
        @(negedge clk);
        #1;
        grant_limit = first + 4;
      end
    join
    bus.put(1);

    // The write landed where it was meant to, and the waiting slot was granted with three in
    // flight under the budget it was posted with. Nothing more may be posted while the four
    // slots stay in flight, which the watch in the slot budget sampler checks.
    repeat (100) @(negedge clk);
    if (budget_change_cycle != write_cycle + 1) begin
      fail($sformatf("%s: TW_BUDGET offered in cycle %0d reads back from cycle %0d", what,
                     write_cycle, budget_change_cycle));
    end
    if (request_seq != 4'(first + 3)) begin
      fail($sformatf("%s: last request is slot %0d, expected %0d", what, request_seq,
                     4'(first + 3)));
    end else if (at_request_edge ? (request_cycle != budget_change_cycle)
                 : (request_cycle >= budget_change_cycle)) begin
      fail($sformatf("%s: request from cycle %0d, TW_BUDGET 1 from cycle %0d", what,
                     request_cycle, budget_change_cycle));
    end
    if (!single_slot_watch || watched_grant_in_flight != 3 || grants_seen != first + 4) begin
      fail($sformatf("%s: waiting slot granted %0b with %0d in flight, %0d grants", what,
                     single_slot_watch, watched_grant_in_flight, grants_seen - first));
    end
    $display("%s: request %0d cycles after the third grant, from cycle %0d, TW_BUDGET 1 from %0d, granted with %0d in flight",
             what, request_lag, request_cycle, budget_change_cycle, watched_grant_in_flight);

    // The slots leave, and the load completes one slot at a time
    hold_grants = 1'b0;
    hold_dones = 1'b0;
    wait_drained(what);
    single_slot_armed = 1'b0;
    single_slot_watch = 1'b0;
    expect_read(RegTwBudget, 32'd1, {what, ": TW_BUDGET"});
    if (grants_seen != first + LoweredBudgetEntries) begin
      fail($sformatf("%s: %0d of %0d slots granted", what, grants_seen - first,
                     LoweredBudgetEntries));
    end
    if (grants_past_budget != past_budget_before + 1) begin
      fail($sformatf("%s: %0d grants at or past the budget of their cycle, expected 1", what,
                     grants_past_budget - past_budget_before));
    end
    max_grant_delay = 4;
  endtask

  // ---------------------------------------------------------------------------------------------
  // Read fault cases

  `include "arl_tb_cmd_proc_read_fault.svh"

  // ---------------------------------------------------------------------------------------------
  // Test sequence

  initial begin
    int unsigned seed;
    logic [31:0] value;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    build_tables();
    s_axil_awvalid = 1'b0;
    s_axil_wvalid = 1'b0;
    s_axil_arvalid = 1'b0;
    s_axil_bready = 1'b0;
    s_axil_rready = 1'b0;
    s_axil_awaddr = '0;
    s_axil_araddr = '0;
    s_axil_wdata = '0;
    s_axil_wstrb = '0;
    all_init_done = 1'b0;
    ecc_event = '0;
    u_host.stall_percent = 25;
    u_host.min_latency = 2;
    u_host.max_latency = 50;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    expect_read(RegStatus, 32'h0000_0018, "STATUS idle and quiet at reset");

    // Configure and enable before the memories finish their clear. Nothing may be fetched yet.
    reg_write(RegCmdBaseLo, CmdBase[31:0]);
    reg_write(RegCmdBaseHi, CmdBase[63:32]);
    reg_write(RegCmdSize, CmdSize);
    reg_write(RegCplBaseLo, CplBase[31:0]);
    reg_write(RegCplBaseHi, CplBase[63:32]);
    reg_write(RegCplSize, CplSize);
    reg_write(RegIrqEnable, 32'h3);
    reg_write(arl_stats_pkg::RegSparePoolSize, PoolPages);
    // Some seeds set the enable only after init, so the pool is fixed in the cycle in which the
    // ring starts
    enable_after_init = 1'($urandom % 2);
    if (!enable_after_init) reg_write(RegCtrl, 32'h1);
    simple(OpFence, CplDone);
    repeat (100) @(negedge clk);
    if (reads_before_init != 0) fail("ring fetched before init done");
    expect_read(RegCmdCons, 0, "CMD_CONS before init");
    all_init_done = 1'b1;
    if (enable_after_init) begin
      repeat (20 + $urandom % 20) @(negedge clk);
      if (u_host.read_bursts != 0) fail("ring fetched at init with CTRL.enable clear");
      expect_read(RegCmdCons, 0, "CMD_CONS at init with CTRL.enable clear");
      reg_write(RegCtrl, 32'h1);
    end
    if (enable_after_init) $display("CTRL.enable set after init");
    else $display("CTRL.enable set before init");
    wait_drained("init");
    expect_read(RegCmdCons, 1, "CMD_CONS after init");

    // Normal traffic: bulk loads, commits, fences and release-only commits, with both rings wrapping
    for (int budget = 4; budget >= 1; budget--) begin
      reg_write(RegTwBudget, budget);
      for (int n = 0; n < 12; n++) begin
        case ($urandom % 6)
          0, 1: bulk(1 + $urandom % 12);
          2:
          if ($urandom % 4 == 0) commit(1'b1, 1);
          else commit(1'b0, 1 + $urandom % 3);
          3:
          if ($urandom % 2 == 0) commit(1'b0, 3);
          else group_commit(1 + $urandom % 3);
          4: simple(OpFence, CplDone);
          default: simple(OpCommit, CplDone);
        endcase
      end
      wait_drained($sformatf("traffic with budget %0d", budget));
    end

    // A long bulk load keeps the whole budget in use
    reg_write(RegTwBudget, 4);
    max_outstanding = 0;
    max_grant_delay = 0;
    measure_starved = 1'b1;
    measure_from = grants_seen + 4;
    starved_run_max = 0;
    bulk(48);
    wait_drained("long bulk load");
    measure_starved = 1'b0;
    // Once running, the list prefetch must keep the budget full apart from the post and grant
    if (starved_run_max > 4) begin
      fail($sformatf("bulk load starved for %0d cycles with budget left", starved_run_max));
    end
    if (max_outstanding != 4) fail($sformatf("budget 4 used only up to %0d", max_outstanding));
    max_grant_delay = 4;

    // TW_BUDGET lowered to 1 while a slot waits for its grant, a few cycles into the wait and
    // then in the edge at which the request rises
    begin
      int unsigned request_lag;
      request_lag = 0;
      budget_lowered_in_wait(1'b0, request_lag);
      budget_lowered_in_wait(1'b1, request_lag);
      reg_write(RegTwBudget, 4);
    end

    // Disabled: queued commands wait and nothing is fetched, then run once enabled again
    begin
      logic [31:0] cons_before;
      int unsigned reads_before;
      reg_write(RegCtrl, 32'h0);
      reg_read(RegCmdCons, cons_before);
      reads_before = u_host.read_bursts;
      bulk(3, -1, 1'b1);
      simple(OpFence, CplDone, 1'b1);
      publish();
      repeat (500) @(negedge clk);
      expect_read(RegCmdCons, cons_before, "CMD_CONS while disabled");
      if (u_host.read_bursts != reads_before) fail("ring fetched while disabled");
      if (expected_slots.size() != 3) fail("bulk load ran while disabled");
      reg_write(RegCtrl, 32'h1);
      wait_drained("re-enabled");
    end

    // Unsupported ring sizes: the enable is refused and reported, no AXI4 read or write is made,
    // and the queued commands run once the size is mended
    foreach (bad_ring_sizes[n]) begin
      for (int ring = 0; ring < 2; ring++) begin
        logic [31:0] cons_before;
        int unsigned reads_before;
        int unsigned writes_before;
        int unsigned requests_before;
        logic [15:0] size_register;
        string what;
        size_register = (ring == 0) ? RegCmdSize : RegCplSize;
        what = $sformatf("%s %0d", (ring == 0) ? "CMD_SIZE" : "CPL_SIZE", bad_ring_sizes[n]);
        reg_write(RegCtrl, 32'h0);
        wait_quiet(what);
        reg_write(size_register, bad_ring_sizes[n]);
        reg_read(RegCmdCons, cons_before);
        reads_before  = u_host.read_bursts;
        writes_before = u_host.write_bursts;
        requests_before = axi_request_cycles;
        simple(OpFence, CplDone, 1'b1);
        bulk(2, -1, 1'b1);
        publish();
        reg_write(RegCtrl, 32'h1);
        repeat (500) @(negedge clk);
        expect_read(RegCmdCons, cons_before, {what, ": CMD_CONS"});
        expect_read(RegErrStatus, 32'h10, {what, ": ERR_STATUS"});
        reg_read(RegIrqStatus, value);
        if (!value[1]) fail({what, ": IRQ_STATUS.error clear"});
        if (!irq) fail({what, ": irq low with the error cause enabled"});
        if (u_host.read_bursts != reads_before) fail({what, ": host memory read"});
        if (u_host.write_bursts != writes_before) fail({what, ": host memory written"});
        if (axi_request_cycles != requests_before) fail({what, ": AXI4 request or data valid"});
        if (expected_slots.size() != 2) fail({what, ": bulk load ran"});
        reg_write(RegCtrl, 32'h0);
        reg_write(size_register, (ring == 0) ? CmdSize : CplSize);
        reg_write(RegErrStatus, 32'h10);
        reg_write(RegIrqStatus, 32'h2);
        expect_read(RegErrStatus, 32'h0, {what, ": ERR_STATUS after the size is mended"});
        reg_write(RegCtrl, 32'h1);
        wait_drained({what, ": mended"});
      end
    end

    // Ring sizes broken and mended with CTRL.enable left at 1. The command that is executing
    // finishes, and the ring stops behind it. The mended CMD_SIZE must reach the fetch before its
    // first read, because the fetch loaded the mask of size 0 while it was stopped. Completions
    // held back by a CPL_SIZE of 0 with the ring full would otherwise be written past its end.
    begin
      logic [31:0] cons_held;
      int unsigned reads_held;
      int unsigned writes_held;
      longint unsigned start;
      ring_window_check = 1'b1;

      // CMD_SIZE 0 while a bulk load runs
      bulk(24);
      start = cycle;
      while (expected_slots.size() > 20 && cycle - start < 20000) @(negedge clk);
      if (expected_slots.size() > 20) fail("bulk load never started");
      reg_write(RegCmdSize, 32'd0);
      simple(OpFence, CplDone, 1'b1);
      bulk(2, -1, 1'b1);
      publish();
      start = cycle;
      while ((expected_slots.size() > 2 || expected_completions.size() > 2)
             && cycle - start < 20000) begin
        @(negedge clk);
      end
      if (expected_slots.size() != 2 || expected_completions.size() != 2) begin
        fail($sformatf("CMD_SIZE 0 while running: %0d slots and %0d completions left, not 2 and 2",
                       expected_slots.size(), expected_completions.size()));
      end
      reg_read(RegCmdCons, cons_held);
      reads_held = u_host.read_bursts;
      repeat (300) @(negedge clk);
      expect_read(RegCmdCons, cons_held, "CMD_SIZE 0 while running: CMD_CONS");
      expect_read(RegErrStatus, 32'h10, "CMD_SIZE 0 while running: ERR_STATUS");
      if (u_host.read_bursts != reads_held) fail("CMD_SIZE 0 while running: ring read");
      if (cons_held < 2 * CmdSize) fail("CMD_CONS too low for a size 0 mask to leave the ring");

      // Mended while enabled
      reg_write(RegCmdSize, CmdSize);
      reg_write(RegErrStatus, 32'h10);
      reg_write(RegIrqStatus, 32'h2);
      wait_drained("CMD_SIZE mended while enabled");
      expect_read(RegErrStatus, 32'h0, "CMD_SIZE mended while enabled: ERR_STATUS");

      // CPL_SIZE 0 with the completion ring full and completions waiting
      consume = 1'b0;
      repeat (12) simple(OpFence, CplDone);
      start = cycle;
      do begin
        repeat (20) @(negedge clk);
        reg_read(RegCplProd, value);
      end while (value - cpl_cons < CplSize && cycle - start < 20000);
      repeat (300) @(negedge clk);
      if (value - cpl_cons != CplSize) fail("completion ring never filled");
      reg_write(RegCplSize, 32'd0);
      writes_held = u_host.write_bursts;
      repeat (500) @(negedge clk);
      if (u_host.write_bursts != writes_held) fail("CPL_SIZE 0: completion written");
      expect_read(RegCplProd, value, "CPL_SIZE 0: CPL_PROD");
      expect_read(RegErrStatus, 32'h10, "CPL_SIZE 0: ERR_STATUS");
      reg_read(RegStatus, value);
      if (value[1] || value[3] || value[4]) fail($sformatf("CPL_SIZE 0: STATUS %h", value));

      // Mended, then consumed
      reg_write(RegCplSize, CplSize);
      reg_write(RegErrStatus, 32'h10);
      reg_write(RegIrqStatus, 32'h2);
      consume = 1'b1;
      wait_drained("CPL_SIZE mended while enabled");
      expect_read(RegErrStatus, 32'h0, "CPL_SIZE mended while enabled: ERR_STATUS");

      // Ring reads held by ARREADY while software disables the block and writes CMD_SIZE as 0.
      // The manager takes two of the three fences' reads, and the ring queue keeps offering the
      // third, which was formed with the old mask.
      u_host.stall_percent = 100;
      repeat (3) begin
        simple(OpFence, CplDone);
        repeat (30) @(negedge clk);
      end
      reg_write(RegCtrl, 32'h0);
      reg_write(RegCmdSize, 32'd0);
      repeat (5) @(negedge clk);
      if (!u_dut.u_ring_fetch.fetch_axi_req_valid) fail("no ring read held across the size write");
      u_host.stall_percent = 25;
      reg_write(RegCmdSize, CmdSize);
      reg_write(RegCtrl, 32'h1);
      wait_drained("ring read held across a size write");
      ring_window_check = 1'b0;
    end

    // Unknown opcodes complete with bad command and do not start skipping, so the commands behind
    // them run. A fence has no check to fail, whatever its other bits hold.
    begin
      logic [511:0] entry;
      entry = command(8'h00);
      submit(entry, CplBadCommand);
      entry = command(8'h06);
      submit(entry, CplBadCommand);
      simple(OpFence, CplDone);
      entry = command(8'hFF);
      submit(entry, CplBadCommand);
      bulk(2);
      entry = command(8'h80);
      submit(entry, CplBadCommand);
      commit(1'b0, 1 + $urandom % 3);
      entry = random_word();
      entry[7:0] = OpFence;
      submit(entry, CplDone);
      entry = command(8'h07);
      submit(entry, CplBadCommand);
      update(CplDone);
      wait_drained("unknown opcodes");
      expect_read(RegStatus, 32'h0000_0009, "STATUS after unknown opcodes");
    end

    // A bulk load or commit that fails its ring entry check completes with bad command, posts
    // nothing and starts skipping
    for (int kind = 0; kind < 3; kind++) begin
      bad_entry(OpBulkLoad, kind);
      skipped_tail($sformatf("bulk load entry check %0d", kind));
    end
    for (int kind = 0; kind < 5; kind++) begin
      bad_entry(OpCommit, kind);
      skipped_tail($sformatf("commit entry check %0d", kind));
    end

    // A commit whose targets fail their checks starts skipping, so a release-only commit queued
    // behind it releases nothing
    for (int kind = 0; kind < 7; kind++) begin
      bad_commit(kind);
      skipped_tail($sformatf("commit target check %0d", kind));
    end
    for (int kind = 0; kind < 7; kind++) begin
      bad_group_commit(kind);
      skipped_tail($sformatf("group commit target check %0d", kind));
    end
    for (int count = 1; count <= 3; count++) group_commit(count);

    // A bulk load stopped by an entry keeps the entries before it and starts skipping, so the
    // commit and fence behind it complete skipped. Kinds 2 to 4 are spare table words in pool
    // pages.
    bulk(5, 0, 1'b1);
    skipped_tail("bulk load stopped at its first entry");
    bulk(6, 3, 1'b1);
    skipped_tail("bulk load stopped at entry 3");
    bulk(4, 3, 1'b1);
    skipped_tail("bulk load stopped at its last entry");
    for (int kind = 2; kind <= 4; kind++) begin
      bulk(3, 1, 1'b1, kind);
      skipped_tail($sformatf("bulk load stopped in a pool page, table %0d", kind - 2));
    end

    // Memories that their unit does not have: a fixed level's, the front end's, the spare
    // unit's and the resolver's
    foreach (unknown_memory_kinds[n]) begin
      bulk(3, 1, 1'b1, unknown_memory_kinds[n]);
      skipped_tail($sformatf("bulk load stopped at an unknown memory, kind %0d",
                             unknown_memory_kinds[n]));
    end
    software_page_bulk();
    simple(OpFence, CplDone);
    wait_drained("malformed commands");
    expect_read(RegStatus, 32'h0000_0009, "STATUS idle after malformed commands");

    // Skipping: after an add or delete every command is skipped until resume
    update(CplRebuildNeeded, 1'b1);
    simple(OpFence, CplSkipped, 1'b1);
    begin
      logic [511:0] entry;
      entry = command(OpBulkLoad);
      entry[351:320] = 2;
      entry[319:256] = alloc_list(2);
      push_command(entry, CplSkipped);
      entry = command(OpCommit);
      entry[351:320] = 1;
      entry[319:256] = alloc_list(1);
      push_command(entry, CplSkipped);
      entry = command(OpDelete);
      push_command(entry, CplSkipped);
    end
    publish();
    wait_drained("skipping");
    expect_read(RegStatus, 32'h0000_000D, "STATUS skipping");
    reg_write(RegCtrl, 32'h3);
    expect_read(RegStatus, 32'h0000_0009, "STATUS after resume");
    bulk(3);
    begin
      logic [511:0] entry;
      entry = command(OpDelete);
      entry[31] = 1'b0;
      entry[39:32] = 8'd33;
      submit(entry, CplBadCommand);
    end
    simple(OpFence, CplSkipped);
    wait_drained("bad delete");
    reg_write(RegCtrl, 32'h3);

    // Adds and deletes among other commands, with block reports after done passes
    for (int n = 0; n < 60; n++) begin
      case ($urandom % 5)
        0: bulk(1 + $urandom % 4);
        1: commit(1'b0, 1 + $urandom % 3);
        2: simple(OpCommit, CplDone);
        default: update(CplDone);
      endcase
    end
    wait_drained("updates");
    expect_read(RegStatus, 32'h0000_0009, "STATUS after updates");
    if (updates_seen == 0 || reports_sent == 0) fail("no update or report seen");

    // Every failed verdict starts skipping, and a skipped command reaches neither the walker nor
    // the allocator
    foreach (failure_statuses[i]) begin
      logic [511:0] entry;
      update(failure_statuses[i], 1'b1);
      simple(OpFence, CplSkipped, 1'b1);
      entry = command(OpCommit);
      entry[351:320] = 1;
      entry[319:256] = alloc_list(1);
      entry[463:448] = 16'd4;
      entry[447:384] = release_list(4, cmd_prod, 0, -1, 1'b0);
      push_command(entry, CplSkipped);
      entry = command(OpCommit);
      entry[351:320] = 0;
      entry[10] = 1'b1;
      entry[463:448] = 16'd3;
      entry[447:384] = release_list(3, cmd_prod, 0, -1, 1'b0);
      push_command(entry, CplSkipped);
      entry = command(OpAdd);
      entry[39:32] = 8'd8;
      entry[31] = 1'b0;
      push_command(entry, CplSkipped);
      publish();
      wait_drained($sformatf("skipping after status %0d", failure_statuses[i]));
      expect_read(RegStatus, 32'h0000_000D, "STATUS skipping after a failed update");
      reg_write(RegCtrl, 32'h3);
      update(CplDone);
      wait_drained("update after resume");
      expect_read(RegStatus, 32'h0000_0009, "STATUS after resume");
    end

    // Release lists: every entry is checked before the target is written, and a malformed one
    // fails the whole commit with nothing written or released
    commit_releasing(5, 2, 0);
    skipped_tail("malformed first release entry");
    commit_releasing(9, 0, 8);
    skipped_tail("malformed last release entry");
    commit_releasing(40, 3, 17, 1'b0);
    skipped_tail("release-only commit with a malformed entry");
    commit_releasing(12, 4);
    commit_releasing(7, 7, -1, 1'b0);
    simple(OpFence, CplDone);
    wait_drained("release checks");
    if (releases_seen == 0 || refusals_seen == 0) fail("no release or refusal seen");

    // Windows back to back: each command starts in the cycle after the one before it ends, while
    // the stop of the previous list window is still in its stage. Lists of one entry and of a
    // full queue, and commits with a release list right behind a bulk load.
    begin
      int unsigned reopened;
      int unsigned crossed;
      reopened = list_reopened;
      crossed  = release_behind_list;
      for (int n = 0; n < 6; n++) begin
        bulk(1, -1, 1'b1);
        bulk(6, -1, 1'b1);
        commit_releasing(1 + $urandom % 8, $urandom % 2);
        simple(OpFence, CplDone, 1'b1);
        bulk(12, -1, 1'b1);
        commit_releasing(1 + $urandom % 8, 0, -1, 1'b0);
      end
      wait_drained("windows back to back");
      if (list_reopened == reopened) fail("no list window reopened behind a stop in its stage");
      if (release_behind_list == crossed) fail("no release window opened behind a list stop");
    end

    // The longest list, and a list with more refusals than the completion queue can report
    commit_releasing(MaxReleaseEntries, 9);
    wait_drained("longest release list");
    begin
      int unsigned seq;
      seq = cmd_prod;
      commit_releasing(CompletionDepth + 10, CompletionDepth + 10, -1, 1'b0);
      expected_completions[expected_completions.size()-1].lost = 1'b1;
      wait_drained("reports lost");
    end

    // List fetch error on the release list: halted before the target is written, the whole
    // commit runs again after resume
    begin
      longint unsigned addr;
      logic [511:0] entry;
      write_t writes[$];
      write_t write;
      write.table_id = 8'h52;
      write.addr = 24'd99;
      write.data = random_word();
      writes.push_back(write);
      addr = alloc_list(1);
      put_list_entry(addr, write);
      entry = command(OpCommit);
      entry[319:256] = addr;
      entry[351:320] = 1;
      entry[463:448] = 16'd6;
      entry[447:384] = release_list(6, cmd_prod, 1, -1, 1'b0);
      u_host.add_region(entry[447:384] + 16 * 4, entry[447:384] + 16 * 5, 2'b10);
      push_command(entry, CplDone);
      publish();
      wait_halted("release list error");
      expect_read(RegErrStatus, 32'h202, "ERR_STATUS release list");
      expect_read(RegErrAddrLo, 32'(entry[447:384] + 16 * 4), "ERR_ADDR_LO release list");
      repeat (200) @(negedge clk);
      if (releases_seen != 0 && expected_releases.size() != 0) fail("release before resume");
      // Now the list reads cleanly: write the target once and release all six
      expect_slot(writes);
      slots_needed[cmd_prod-1] = slots_expected_total;
      for (int i = 0; i < 6; i++) begin
        release_plan_t plan;
        plan.seq = cmd_prod - 1;
        plan.entry = u_host.peek(entry[447:384] + 16 * i);
        plan.refuse = (i == 2);
        expected_releases.push_back(plan);
      end
      u_host.clear_regions();
      resume();
      wait_drained("release list resume");
    end

    // Completion ring full: the hardware waits until software frees entries
    consume = 1'b0;
    repeat (200) @(negedge clk);
    for (int n = 0; n < 12; n++) begin
      if (n % 4 == 0) bulk(2, -1, 1'b1);
      else if (n % 4 == 1) update(CplDone, 1'b1);
      else simple(OpFence, CplDone, 1'b1);
    end
    publish();
    repeat (3000) @(negedge clk);
    reg_read(RegCplProd, value);
    if (value - cpl_cons != CplSize) begin
      fail($sformatf("completion ring holds %0d entries, expected it full", value - cpl_cons));
    end
    repeat (500) @(negedge clk);
    expect_read(RegCplProd, value, "CPL_PROD while full");
    consume = 1'b1;
    wait_drained("completion ring full");

    // Interrupt: completion cause set, irq follows IRQ_ENABLE, write 1 to clear
    reg_read(RegIrqStatus, value);
    if (!value[0]) fail("completion cause not set");
    if (!irq) fail("irq low with an enabled cause");
    reg_write(RegIrqEnable, 32'h0);
    repeat (3) @(negedge clk);
    if (irq) fail("irq high with causes disabled");
    reg_write(RegIrqStatus, 32'h1);
    expect_read(RegIrqStatus, 32'h0, "IRQ_STATUS cleared");
    reg_write(RegIrqEnable, 32'h3);

    // Ring fetch error: the command before completes, the failing one waits for resume
    begin
      longint unsigned bad_entry;
      simple(OpFence, CplDone);
      wait_drained("before ring error");
      bad_entry = CmdBase + 64 * ((cmd_prod + 1) % CmdSize);
      u_host.add_region(bad_entry + 16, bad_entry + 32, 2'b10);
      simple(OpFence, CplDone, 1'b1);
      bulk(4, -1, 1'b1);
      simple(OpFence, CplDone, 1'b1);
      publish();
      wait_halted("ring fetch error");
      expect_read(RegCmdCons, cmd_prod - 2, "CMD_CONS at the failing command");
      expect_read(RegErrStatus, 32'h201, "ERR_STATUS ring fetch");
      expect_read(RegErrAddrLo, 32'(bad_entry + 16), "ERR_ADDR_LO ring fetch");
      expect_read(RegErrAddrHi, 32'((bad_entry + 16) >> 32), "ERR_ADDR_HI ring fetch");
      expect_read(RegIrqStatus, 32'h3, "error cause");
      if (!irq) fail("irq low on halt");
      repeat (300) @(negedge clk);
      if (expected_slots.size() != 4) fail("commands ran while halted");
      u_host.clear_regions();
      resume();
      wait_drained("ring fetch resume");
      expect_read(RegStatus, 32'h0000_0009, "STATUS after ring fetch resume");
    end

    // List fetch error in a bulk load: earlier entries stand, the whole load runs again
    begin
      longint unsigned addr;
      write_t writes[$];
      logic [511:0] entry;
      writes.delete();
      addr = alloc_list(6);
      for (int i = 0; i < 6; i++) begin
        writes.push_back(random_write());
        put_list_entry(addr + 80 * i, writes[i]);
      end
      u_host.add_region(addr + 80 * 3 + 32, addr + 80 * 3 + 48, 2'b11);
      for (int i = 0; i < 3; i++) begin
        write_t one[$];
        one.delete();
        one.push_back(writes[i]);
        expect_slot(one);
      end
      entry = command(OpBulkLoad);
      entry[319:256] = addr;
      entry[351:320] = 6;
      push_command(entry, CplDone);
      simple(OpFence, CplDone, 1'b1);
      publish();
      wait_halted("list fetch error");
      expect_read(RegErrStatus, 32'h302, "ERR_STATUS list fetch");
      expect_read(RegErrAddrLo, 32'(addr + 80 * 3 + 32), "ERR_ADDR_LO list fetch");
      expect_read(RegCmdCons, cmd_prod - 2, "CMD_CONS at the failing bulk load");
      if (expected_slots.size() != 0) fail("entries before the failing one not all written");
      for (int i = 0; i < 6; i++) begin
        write_t one[$];
        one.delete();
        one.push_back(writes[i]);
        expect_slot(one);
      end
      slots_needed[cmd_prod-2] = slots_expected_total;
      slots_needed[cmd_prod-1] = slots_expected_total;
      u_host.clear_regions();
      resume();
      wait_drained("list fetch resume");
    end

    // List fetch error on commit targets: nothing posted until resume
    begin
      longint unsigned addr;
      write_t writes[$];
      logic [511:0] entry;
      writes.delete();
      for (int i = 0; i < 3; i++) begin
        write_t write;
        write.table_id = 8'(16 * 4 + i);
        write.addr = 24'd1234;
        write.data = random_word();
        writes.push_back(write);
      end
      addr = alloc_list(3);
      foreach (writes[i]) put_list_entry(addr + 80 * i, writes[i]);
      u_host.add_region(addr + 80 * 2, addr + 80 * 2 + 16, 2'b10);
      entry = command(OpCommit);
      entry[319:256] = addr;
      entry[351:320] = 3;
      entry[463:448] = 0;
      push_command(entry, CplDone);
      publish();
      wait_halted("commit list error");
      expect_read(RegErrStatus, 32'h202, "ERR_STATUS commit list");
      repeat (200) @(negedge clk);
      expect_slot(writes);
      slots_needed[cmd_prod-1] = slots_expected_total;
      u_host.clear_regions();
      resume();
      wait_drained("commit list resume");
    end

    // Completion write error: logged and halted, later commands wait, the write is retried
    begin
      longint unsigned slot_addr;
      logic [31:0] prod_before;
      reg_read(RegCplProd, prod_before);
      slot_addr = CplBase + 16 * (prod_before % CplSize);
      u_host.add_region(slot_addr, slot_addr + 16, 2'b10);
      simple(OpFence, CplDone);
      wait_halted("completion write error");
      bulk(2);
      repeat (400) @(negedge clk);
      expect_read(RegCplProd, prod_before, "CPL_PROD after failed write");
      expect_read(RegErrStatus, 32'h204, "ERR_STATUS completion write");
      expect_read(RegErrAddrLo, 32'(slot_addr), "ERR_ADDR_LO completion write");
      if (expected_slots.size() != 2) fail("command ran while halted on a completion error");
      u_host.clear_regions();
      resume();
      wait_drained("completion write resume");
    end

    // A failed add, then a ring-fetch error on the delete queued behind it. The resume written
    // while halted, with STATUS.idle clear, ends the halt only, so the delete completes skipped
    // and never reaches the walker. A second resume at idle ends skipping.
    begin
      longint unsigned bad_entry;
      logic [511:0] entry;
      simple(OpFence, CplDone);
      wait_drained("before the fetch error behind a failed add");
      update(CplRebuildNeeded, 1'b1, OpAdd);
      bad_entry = CmdBase + 64 * (cmd_prod % CmdSize);
      u_host.add_region(bad_entry + 16, bad_entry + 32, 2'b10);
      entry = command(OpDelete);
      entry[31] = 1'b0;
      entry[39:32] = 8'd16;
      push_command(entry, CplSkipped);
      simple(OpFence, CplSkipped, 1'b1);
      publish();
      wait_halted("fetch error behind a failed add");
      expect_read(RegStatus, 32'h0000_0007, "STATUS halted while skipping");
      expect_read(RegCmdCons, cmd_prod - 2, "CMD_CONS at the delete behind the failed add");
      expect_read(RegErrStatus, 32'h201, "ERR_STATUS fetch error behind a failed add");
      u_host.clear_regions();
      resume();
      wait_drained("resume while not idle after a fetch error");
      expect_read(RegStatus, 32'h0000_000D, "STATUS skipping after a resume while not idle");
      reg_write(RegCtrl, 32'h3);
      expect_read(RegStatus, 32'h0000_0009, "STATUS after the resume at idle");
      update(CplDone, 1'b0, OpDelete);
      wait_drained("delete after the resume at idle");
    end

    // The same with a completion-write error on the failed add's own completion
    begin
      longint unsigned slot_addr;
      logic [31:0] prod_before;
      logic [511:0] entry;
      reg_read(RegCplProd, prod_before);
      slot_addr = CplBase + 16 * (prod_before % CplSize);
      u_host.add_region(slot_addr, slot_addr + 16, 2'b10);
      update(CplRebuildNeeded, 1'b1, OpAdd);
      entry = command(OpDelete);
      entry[31] = 1'b1;
      entry[39:32] = 8'd48;
      push_command(entry, CplSkipped);
      simple(OpFence, CplSkipped, 1'b1);
      publish();
      wait_halted("completion write error behind a failed add");
      expect_read(RegStatus, 32'h0000_0007, "STATUS halted on the failed add's completion");
      expect_read(RegCplProd, prod_before, "CPL_PROD after the failed completion write");
      u_host.clear_regions();
      resume();
      wait_drained("resume while not idle after a completion error");
      expect_read(RegStatus, 32'h0000_000D, "STATUS skipping after the completion retry");
      reg_write(RegCtrl, 32'h3);
      expect_read(RegStatus, 32'h0000_0009, "STATUS after the second resume");
      update(CplDone, 1'b0, OpAdd);
      wait_drained("add after the second resume");
    end

    // Resume with commands queued and no halt: disabled behind a failed delete, so STATUS.idle
    // is clear at the resume, which leaves skipping set
    begin
      logic [511:0] entry;
      update(CplBadCommand, 1'b0, OpDelete);
      wait_drained("failed delete");
      reg_write(RegCtrl, 32'h0);
      entry = command(OpAdd);
      entry[31] = 1'b0;
      entry[39:32] = 8'd24;
      push_command(entry, CplSkipped);
      simple(OpFence, CplSkipped, 1'b1);
      publish();
      repeat (200) @(negedge clk);
      expect_read(RegStatus, 32'h0000_0015, "STATUS skipping with commands queued");
      reg_write(RegCtrl, 32'h2);
      repeat (20) @(negedge clk);
      expect_read(RegStatus, 32'h0000_0015, "STATUS after a resume with commands queued");
      reg_write(RegCtrl, 32'h1);
      wait_drained("queued commands after a resume while not idle");
      expect_read(RegStatus, 32'h0000_000D, "STATUS skipping once the queue drained");
      reg_write(RegCtrl, 32'h3);
      expect_read(RegStatus, 32'h0000_0009, "STATUS after the resume at idle");
    end

    // STATUS.quiet: the block is disabled at random points of a busy ring, with slow host memory
    // so that ring and list fetches and completion writes are outstanding when the enable falls.
    // The running command finishes and its completion is written before quiet rises, and the
    // commands left in the ring wait for the next enable.
    begin
      int unsigned min_latency_before;
      int unsigned max_latency_before;
      min_latency_before = u_host.min_latency;
      max_latency_before = u_host.max_latency;
      u_host.min_latency = 30;
      u_host.max_latency = 90;
      for (int round = 0; round < 10; round++) begin
        logic [31:0] cons;
        logic [31:0] status;
        int unsigned reads_before;
        int unsigned writes_before;
        for (int n = 0; n < 6; n++) begin
          case ($urandom % 4)
            0: bulk(2 + $urandom % 20, -1, 1'b1);
            1: update(CplDone, 1'b1);
            2: simple(OpCommit, CplDone, 1'b1);
            default: simple(OpFence, CplDone, 1'b1);
          endcase
        end
        publish();
        // Every third round disables at once, while the first ring fetch is still outstanding
        // and the executor waits for it
        if (round % 3 != 0) repeat ($urandom % 600) @(negedge clk);
        reg_write(RegCtrl, 32'h0);
        wait_quiet($sformatf("disabled in round %0d", round));
        reg_read(RegCmdCons, cons);
        reads_before = u_host.read_bursts;
        writes_before = u_host.write_bursts;
        repeat (300) @(negedge clk);
        expect_read(RegCmdCons, cons, "CMD_CONS while quiet");
        reg_read(RegStatus, status);
        if (!status[4]) fail($sformatf("STATUS.quiet fell while disabled (STATUS %h)", status));
        if (u_host.read_bursts != reads_before || u_host.write_bursts != writes_before) begin
          fail("AXI4 bursts while quiet");
        end
        reg_write(RegCtrl, 32'h1);
        reg_read(RegStatus, status);
        if (status[4]) fail("STATUS.quiet still set after the enable");
        wait_drained($sformatf("quiet round %0d", round));
      end

      // A completion that waits for room in the completion ring keeps quiet clear, although no
      // transfer is outstanding
      consume = 1'b0;
      repeat (200) @(negedge clk);
      for (int n = 0; n < CplSize + 3; n++) simple(OpFence, CplDone, 1'b1);
      publish();
      repeat (2000) @(negedge clk);
      reg_write(RegCtrl, 32'h0);
      repeat (500) @(negedge clk);
      reg_read(RegStatus, value);
      if (value[4]) fail("STATUS.quiet set with completions queued");
      if (cp_regs_status.quiet) fail("quiet set with completions queued");
      consume = 1'b1;
      wait_quiet("completions written");
      reg_write(RegCtrl, 32'h1);
      wait_drained("completions queued while disabled");
      // A completion write that failed keeps quiet clear, and a resume written with the enable
      // left at 0 retries it, after which quiet rises
      begin
        longint unsigned slot_addr;
        logic [31:0] prod_before;
        reg_read(RegCplProd, prod_before);
        slot_addr = CplBase + 16 * (prod_before % CplSize);
        u_host.add_region(slot_addr, slot_addr + 16, 2'b10);
        simple(OpFence, CplDone);
        wait_halted("completion write error before disabling");
        reg_write(RegCtrl, 32'h0);
        repeat (500) @(negedge clk);
        reg_read(RegStatus, value);
        if (value[4] || !value[1]) begin
          fail($sformatf("STATUS %h with a failed completion write, expected halted and not quiet",
                         value));
        end
        u_host.clear_regions();
        reg_write(RegErrStatus, 32'hFFFF_FFFF);
        reg_write(RegIrqStatus, 32'h2);
        reg_write(RegCtrl, 32'h2);
        wait_quiet("failed completion write retried while disabled");
        wait_drained("failed completion write retried while disabled");
        reg_write(RegCtrl, 32'h1);
      end
      u_host.min_latency = min_latency_before;
      u_host.max_latency = max_latency_before;
      $display("STATUS.quiet rose %0d times, held by reads alone %0d cycles, writes open while disabled %0d cycles",
               quiet_rises, quiet_low_reads_only, quiet_low_writes);
      if (quiet_low_reads_only == 0 || quiet_low_writes == 0) begin
        fail("no disabled cycle with only reads outstanding, or none with a write outstanding");
      end
    end

    // Final state
    repeat (200) @(negedge clk);
    expect_read(RegStatus, 32'h0000_0009, "STATUS idle at the end");
    expect_read(RegCmdCons, cmd_prod, "CMD_CONS at the end");
    // CPL_PROD counts report entries too
    expect_read(RegCplProd, cmd_prod + reports_checked, "CPL_PROD at the end");
    if (u_host.protocol_errors != 0) fail("host memory saw protocol errors");
    if (reads_before_pool_fixed != 0) begin
      fail($sformatf("%0d AXI4 read cycles before the spare pool was fixed", reads_before_pool_fixed
           ));
    end
    if (completion_writes_seen < cmd_prod) fail("fewer completion writes than commands");
    $display("%0d commands, %0d slots checked, %0d completions checked", cmd_prod, slot_checks,
             completions_checked);
    $display("%0d updates, %0d releases (%0d refused), %0d reports checked", updates_seen,
             releases_seen, refusals_seen, reports_checked);
    $display("list window reopened behind a stop %0d times, release window behind one %0d times",
             list_reopened, release_behind_list);

    // A host that breaks AXI4, each fault ended by a reset of the block
    read_fault_cases();
    if (u_host.protocol_errors != 0) fail("host memory saw protocol errors");
    if (failures == 0) begin
      $display("TEST PASSED cmd_proc");
      $finish;
    end else begin
      $display("TEST FAILED cmd_proc: %0d mismatches", failures);
      $fatal(1);
    end
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("TEST FAILED cmd_proc: watchdog at %0d commands", cmd_prod);
    $fatal(1);
  end

endmodule

bind arl_cmd_proc arl_cmd_proc_checker #(
    .RingDepth(RingDepth),
    .ListDepth(ListDepth)
) u_checker (.*);

bind arl_cmd_fetch arl_cmd_fetch_checker #(.Depth(Depth)) u_checker (.*);

// The checker of a legal host runs outside the read and write fault cases. Those cases send beats
// and responses that fit no burst on purpose, which its r_known, r_last and b_after_w checks would
// flag, so during them it is held in reset and a second instance with StrayReads and
// StrayResponses set runs instead. That instance keeps every other check and adds those of the
// manager's drop, report, read fault and write fault. The two swap only while the block is in
// reset, when neither has anything to track.
bind arl_axi_manager arl_axi_manager_checker #(
    .ReadClients   (ReadClients),
    .MaxBurstBeats (MaxBurstBeats),
    .MaxOutstanding(MaxOutstanding)
) u_checker (
    .*,
    .rst_n(rst_n && !arl_tb_cmd_proc.host_breaks_axi)
);

bind arl_axi_manager arl_axi_manager_checker #(
    .ReadClients   (ReadClients),
    .MaxBurstBeats (MaxBurstBeats),
    .MaxOutstanding(MaxOutstanding),
    .StrayReads    (1'b1),
    .StrayResponses(1'b1)
) u_stray_checker (
    .*,
    .rst_n(rst_n && arl_tb_cmd_proc.host_breaks_axi)
);
