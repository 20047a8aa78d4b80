// Register block unit test: reset behaviour, every field's access type, interrupt and ECC counters

// Testbench code: processes drive at the falling edge with blocking assignments, share counters
// between processes and keep plain integer arithmetic, so these style checks do not apply here.
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off MULTIDRIVENPROC */
/* verilator lint_off SYNCASYNCNET */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off UNUSEDSIGNAL */

module arl_tb_regs;
  import arl_pkg::*;
  import arl_ctrl_pkg::*;

  localparam int unsigned EccSources = 10;
  localparam int unsigned WatchdogCycles = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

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

  ctrl_config_t regs_cp_config;
  logic regs_cp_resume;
  ctrl_status_t cp_regs_status;
  logic all_init_done;
  logic [7:0] regs_fe_scrub_interval;
  arl_stats_pkg::stats_request_t regs_stats_request;
  arl_stats_pkg::stats_snapshot_t stats_regs_snapshot;
  arl_walk_pkg::alloc_stats_t alloc_regs_stats;
  logic scrub_idle;
  scrub_status_t scrub_status;
  logic scrub_seek;
  scrub_target_t scrub_seek_target;
  ecc_event_t [EccSources-1:0] ecc_event;
  logic irq;
  logic [SparePageWidth:0] pool_size;

  arl_regs #(
      .EccSources(EccSources)
  ) u_dut (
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
      .regs_pool_size        (pool_size),
      .regs_fe_scrub_idle    (scrub_idle),
      .scrubber_regs_status  (scrub_status),
      .regs_scrubber_seek    (scrub_seek),
      .regs_scrubber_seek_target(scrub_seek_target),
      .ecc_event             (ecc_event),
      .irq                   (irq)
  );

  int unsigned failures = 0;
  int unsigned resume_pulses = 0;

  // Ring sizes tried against a supported size of the other ring
  logic [31:0] ring_size_cases[] = '{
      32'd0,
      32'd1,
      32'd2,
      32'd3,
      32'd6,
      32'd16,
      32'd65535,
      32'd65536,
      32'd65537,
      32'd131072,
      32'h8000_0000,
      32'hFFFF_FFFF
  };

  // Spare pool size model, as documented: size in [6:0], size_in_effect in [22:16], and a write
  // above the page count is stored as the page count
  localparam int unsigned SpareBlocks = SpareNodes / SpareBlockNodes;
  localparam int unsigned PoolPagesMost = SparePages * 3 / 4;
  localparam int unsigned PoolPagesFixed = SparePages - 2;

  function automatic int unsigned pool_clamp(input logic [6:0] written);
    return (written > SparePages) ? SparePages : int'(written);
  endfunction

  function automatic logic [31:0] pool_word(input int unsigned size, input int unsigned in_effect);
    return {9'd0, 7'(in_effect), 9'd0, 7'(size)};
  endfunction

  // Register words written out per build size
  typedef struct {
    int unsigned written;
    logic [31:0] expected;
  } pool_case_t;

`ifdef ARL_LAYOUT_SIZE
  localparam logic [31:0] PoolSizeResetWord = 32'h0004_0004;
  localparam logic [31:0] OccupancyFullWord = 32'h0200_0200;
  pool_case_t pool_cases[] = '{
      '{64, 32'h0004_0004},
      '{8, 32'h0004_0004},
      '{9, 32'h0004_0004},
      '{127, 32'h0004_0004},
      '{3, 32'h0003_0003}
  };
`else
  localparam logic [31:0] PoolSizeResetWord = 32'h0040_0040;
  localparam logic [31:0] OccupancyFullWord = 32'h2000_2000;
  pool_case_t pool_cases[] = '{
      '{64, 32'h0040_0040},
      '{8, 32'h0008_0008},
      '{9, 32'h0009_0009},
      '{127, 32'h0040_0040},
      '{3, 32'h0003_0003}
  };
`endif

  task automatic fail(input string why);
    /*verilator no_inline_task*/
    failures++;
    if (failures <= 10) $display("error: %s", why);
  endtask

  // AXI4-Lite accesses: drive at the falling edge, sample ready just before the rising edge
  `include "arl_tb_axil_tasks.svh"

  task automatic expect_read(input logic [15:0] addr, input logic [31:0] expected,
                             input string what);
    /*verilator no_inline_task*/
    logic [31:0] value;
    axil_read(addr, value);
    if (value !== expected) fail($sformatf("%s: read %h, expected %h", what, value, expected));
  endtask

  // Read-write model of the plain registers
  typedef struct {
    logic [15:0] addr;
    logic [31:0] mask;
    logic [31:0] value;
  } plain_t;

  plain_t plain[$];

  function automatic logic [31:0] merge(logic [31:0] old_value, logic [31:0] new_value,
                                        logic [3:0] strobe, logic [31:0] mask);
    logic [31:0] result;
    for (int b = 0; b < 4; b++) begin
      result[8*b+:8] = strobe[b] ? new_value[8*b+:8] : old_value[8*b+:8];
    end
    return result & mask;
  endfunction

  // ECC event model
  localparam logic [31:0] CounterNearFull = 32'hFFFF_FFFF - 32'd200;
  localparam longint unsigned CounterMax = 64'h0000_0000_FFFF_FFFF;
  longint unsigned corrected_model = 0;
  longint unsigned uncorrectable_model = 0;
  logic drive_ecc = 1'b0;

  always @(negedge clk) begin
    if (regs_cp_resume) resume_pulses++;
    if (drive_ecc) begin
      for (int unit = 0; unit < EccSources; unit++) begin
        ecc_event[unit].corrected = ($urandom % 3) == 0;
        ecc_event[unit].uncorrectable = ($urandom % 7) == 0;
        corrected_model += ecc_event[unit].corrected;
        uncorrectable_model += ecc_event[unit].uncorrectable;
      end
    end else begin
      ecc_event = '0;
    end
  end

  // Statistics unit stand-in: answers each request after a random delay with random counters
  int unsigned stats_requests = 0;
  arl_stats_pkg::stats_request_t stats_last_request;
  arl_stats_pkg::stats_snapshot_t stats_answer;
  int unsigned stats_delay = 0;
  logic stats_waiting = 1'b0;

  always @(negedge clk) begin
    stats_regs_snapshot = '0;
    if (regs_stats_request.valid) begin
      if (stats_waiting) fail("snapshot request while one is outstanding");
      stats_requests++;
      stats_last_request = regs_stats_request;
      stats_waiting = 1'b1;
      stats_delay = $urandom_range(1, 40);
    end else if (stats_waiting) begin
      if (stats_delay == 0) begin
        stats_answer.valid = 1'b1;
        stats_answer.counters.lookups = {$urandom, $urandom};
        stats_answer.counters.default_hits = {$urandom, $urandom};
        stats_answer.uncorrectable = ($urandom % 4) == 0;
        stats_regs_snapshot = stats_answer;
        stats_waiting = 1'b0;
      end else begin
        stats_delay--;
      end
    end
  end

  // Error log model: newest entry first, as the interface specification describes
  ecc_event_t log_model[$];
  bit log_overflow_model;
  logic drive_log = 1'b0;
  int unsigned log_events_per_cycle = 1;
  int unsigned log_multi_cycles;

  function automatic ecc_event_t random_event();
    ecc_event_t event_value;
    event_value = '0;
    event_value.uncorrectable = ($urandom % 3) == 0;
    event_value.corrected = !event_value.uncorrectable || (($urandom % 4) == 0);
    event_value.source = ecc_source_e'($urandom % 3);
    event_value.table_id = table_id_t'(8'($urandom));
    event_value.addr = 24'($urandom);
    return event_value;
  endfunction

  always @(negedge clk) begin
    if (drive_log) begin
      int unsigned count;
      int picked;
      count = $urandom % (log_events_per_cycle + 1);
      picked = -1;
      ecc_event = '0;
      for (int n = 0; n < count; n++) begin
        ecc_event[$urandom % EccSources] = random_event();
      end
      count = 0;
      for (int unit = 0; unit < EccSources; unit++) begin
        if (ecc_event[unit].corrected || ecc_event[unit].uncorrectable) begin
          count++;
          if (picked < 0 || (ecc_event[unit].uncorrectable && !ecc_event[picked].uncorrectable)) begin
            picked = unit;
          end
        end
      end
      if (count != 0) begin
        if (count > 1 || log_model.size() == ErrorLogEntries) log_overflow_model = 1'b1;
        if (count > 1) log_multi_cycles++;
        log_model.push_front(ecc_event[picked]);
        if (log_model.size() > ErrorLogEntries) void'(log_model.pop_back());
      end
    end
  end

  // Spare occupancy model: sampled one cycle late, marks are the maximum since the last write
  logic drive_occupancy = 1'b0;
  int unsigned level_mark[3];
  int unsigned total_mark;
  int unsigned level_now[3];
  int unsigned total_now;

  task automatic set_occupancy(input int unsigned levels[3], input int unsigned pages);
    /*verilator no_inline_task*/
    @(negedge clk);
    for (int level = 0; level < 3; level++) begin
      alloc_regs_stats.level_blocks[level] = 14'(levels[level]);
      alloc_regs_stats.level_high_water[level] = 14'($urandom);
      level_now[level] = levels[level];
      if (levels[level] > level_mark[level]) level_mark[level] = levels[level];
    end
    total_now = levels[0] + levels[1] + levels[2];
    alloc_regs_stats.total_blocks = 14'(total_now);
    alloc_regs_stats.total_high_water = 14'($urandom);
    alloc_regs_stats.free_pages = 7'(pages);
    if (total_now > total_mark) total_mark = total_now;
    repeat (2) @(negedge clk);
  endtask

  task automatic check_log(input string what);
    /*verilator no_inline_task*/
    logic [31:0] info;
    logic [31:0] addr;
    ecc_event_t expected;
    expect_read(RegErrorLogStatus, {23'd0, log_overflow_model, 4'd0, 4'(log_model.size())},
                {what, " ELOG_STATUS"});
    for (int n = 0; n < ErrorLogEntries; n++) begin
      axil_read(RegErrorLogFirst + 16'(8 * n), info);
      axil_read(RegErrorLogFirst + 16'(8 * n + 4), addr);
      expected = (n < log_model.size()) ? log_model[n] : '0;
      if (info !== {(n < log_model.size()), 15'd0, 8'(expected.table_id), 2'd0, 2'(expected.source),
                    3'd0, expected.uncorrectable}
          || addr !== 32'(expected.addr)) begin
        fail($sformatf("%s entry %0d: %h %h, expected %p", what, n, info, addr, expected));
      end
    end
  endtask

  task automatic pulse_status(input logic completion, input logic error, input logic [2:0] source,
                              input logic [1:0] resp, input logic [63:0] addr);
    /*verilator no_inline_task*/
    @(negedge clk);
    cp_regs_status.completion_written = completion;
    cp_regs_status.error = '{valid: error, source: source, resp: resp, addr: addr};
    @(negedge clk);
    cp_regs_status.completion_written = 1'b0;
    cp_regs_status.error = '0;
  endtask

  // Ring sizes the block runs with, written independently of the RTL's check
  function automatic logic size_supported(input logic [31:0] size);
    return size >= 2 && size <= 65536 && $countones(size) == 1;
  endfunction

  // One enable with the given ring sizes: refused and reported while a size is unsupported, the
  // report held against a clear while enabled, and nothing left behind once disabled and cleared
  task automatic check_ring_sizes(input logic [31:0] cmd_size, input logic [31:0] cpl_size);
    /*verilator no_inline_task*/
    logic refused;
    string sizes;
    refused = !(size_supported(cmd_size) && size_supported(cpl_size));
    sizes = $sformatf("CMD_SIZE %0d, CPL_SIZE %0d", cmd_size, cpl_size);
    axil_write(RegCmdSize, cmd_size);
    axil_write(RegCplSize, cpl_size);
    if (regs_cp_config.cmd_size_ok != size_supported(cmd_size)) fail({"cmd_size_ok, ", sizes});
    if (regs_cp_config.cpl_size_ok != size_supported(cpl_size)) fail({"cpl_size_ok, ", sizes});
    expect_read(RegErrStatus, 32'h0, {"ERR_STATUS before the enable, ", sizes});
    expect_read(RegIrqStatus, 32'h0, {"IRQ_STATUS before the enable, ", sizes});
    axil_write(RegCtrl, 32'h1);
    expect_read(RegErrStatus, refused ? 32'h10 : 32'h0, {"ERR_STATUS enabled, ", sizes});
    expect_read(RegIrqStatus, refused ? 32'h2 : 32'h0, {"IRQ_STATUS enabled, ", sizes});
    expect_read(RegCtrl, 32'h1, {"CTRL enabled, ", sizes});
    axil_write(RegErrStatus, 32'h31F);
    axil_write(RegIrqStatus, 32'h7);
    expect_read(RegErrStatus, refused ? 32'h10 : 32'h0, {"ERR_STATUS after a clear, ", sizes});
    expect_read(RegIrqStatus, refused ? 32'h2 : 32'h0, {"IRQ_STATUS after a clear, ", sizes});
    axil_write(RegCtrl, 32'h0);
    expect_read(RegErrStatus, refused ? 32'h10 : 32'h0, {"ERR_STATUS disabled, ", sizes});
    axil_write(RegErrStatus, 32'h10);
    axil_write(RegIrqStatus, 32'h2);
    expect_read(RegErrStatus, 32'h0, {"ERR_STATUS cleared, ", sizes});
    expect_read(RegIrqStatus, 32'h0, {"IRQ_STATUS cleared, ", sizes});
  endtask

  task automatic pulse_unknown_rid();
    /*verilator no_inline_task*/
    @(negedge clk);
    cp_regs_status.unknown_rid = 1'b1;
    @(negedge clk);
    cp_regs_status.unknown_rid = 1'b0;
  endtask

  initial begin
    int unsigned seed;
    logic [31:0] value;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    s_axil_awvalid = 1'b0;
    s_axil_wvalid = 1'b0;
    s_axil_arvalid = 1'b0;
    s_axil_bready = 1'b0;
    s_axil_rready = 1'b0;
    s_axil_awaddr = '0;
    s_axil_araddr = '0;
    s_axil_wdata = '0;
    s_axil_wstrb = '0;
    cp_regs_status = '0;
    all_init_done = 1'b0;
    alloc_regs_stats = '0;
    level_mark = '{0, 0, 0};
    total_mark = 0;
    scrub_status = '0;
    ecc_event = '0;

    // Nothing is accepted while in reset, even with every valid high
    repeat (2) @(negedge clk);
    s_axil_awvalid = 1'b1;
    s_axil_wvalid  = 1'b1;
    s_axil_arvalid = 1'b1;
    repeat (5) begin
      @(negedge clk);
      if (s_axil_awready || s_axil_wready || s_axil_arready) fail("ready while in reset");
    end
    s_axil_awvalid = 1'b0;
    s_axil_wvalid = 1'b0;
    s_axil_arvalid = 1'b0;
    rst_n = 1'b1;

    // Fixed values and reset values
    expect_read(RegId, 32'h41524C01, "ID");
    expect_read(RegParams, {16'd0, 8'd61, 4'd3, 4'd6}, "PARAMS");
    expect_read(RegTwBudget, 32'd4, "TW_BUDGET reset");
    expect_read(RegCtrl, 32'd0, "CTRL reset");
    expect_read(RegIrqStatus, 32'd0, "IRQ_STATUS reset");
    expect_read(RegScrubInterval, 32'd0, "SCRUB_INTERVAL reset");
    expect_read(RegStatus, 32'd0, "STATUS before init");
    expect_read(16'h0100, 32'd0, "unmapped address");
    expect_read(16'h003C, 32'd0, "unmapped gap");
    if (regs_cp_config.tw_budget != 3'd4) fail("budget output after reset");

    // Plain read-write registers with random strobes
    plain = '{
        '{RegCmdBaseLo, 32'hFFFF_FFFF, 0},
        '{RegCmdBaseHi, 32'hFFFF_FFFF, 0},
        '{RegCmdSize, 32'hFFFF_FFFF, 0},
        '{RegCmdProd, 32'hFFFF_FFFF, 0},
        '{RegCplBaseLo, 32'hFFFF_FFFF, 0},
        '{RegCplBaseHi, 32'hFFFF_FFFF, 0},
        '{RegCplSize, 32'hFFFF_FFFF, 0},
        '{RegCplCons, 32'hFFFF_FFFF, 0},
        '{RegIrqEnable, 32'h7, 0},
        '{RegScrubInterval, 32'h1FF, 0}
    };
    for (int n = 0; n < 200; n++) begin
      int unsigned index;
      logic [31:0] data;
      logic [3:0] strobe;
      index  = $urandom % plain.size();
      data   = $urandom;
      strobe = 4'($urandom);
      axil_write(plain[index].addr, data, strobe);
      plain[index].value = merge(plain[index].value, data, strobe, plain[index].mask);
      index = $urandom % plain.size();
      expect_read(plain[index].addr, plain[index].value, $sformatf("register %h", plain[index].addr
                  ));
    end

    // Configuration outputs follow the registers
    foreach (plain[i]) expect_read(plain[i].addr, plain[i].value, "final value");
    if (regs_cp_config.cmd_base != {plain[1].value, plain[0].value}) fail("cmd_base output");
    if (regs_cp_config.cmd_size != plain[2].value) fail("cmd_size output");
    if (regs_cp_config.cmd_prod != plain[3].value) fail("cmd_prod output");
    if (regs_cp_config.cpl_base != {plain[5].value, plain[4].value}) fail("cpl_base output");
    if (regs_cp_config.cpl_size != plain[6].value) fail("cpl_size output");
    if (regs_cp_config.cpl_cons != plain[7].value) fail("cpl_cons output");
    if (regs_cp_config.cmd_size_ok != size_supported(plain[2].value)) fail("cmd_size_ok output");
    if (regs_cp_config.cpl_size_ok != size_supported(plain[6].value)) fail("cpl_size_ok output");
    if (regs_fe_scrub_interval != plain[9].value[7:0]) fail("scrub interval output");

    // Budget: 1..4, zero reads as one
    axil_write(RegTwBudget, 0);
    expect_read(RegTwBudget, 1, "budget 0");
    if (regs_cp_config.tw_budget != 3'd1) fail("budget output 0");
    axil_write(RegTwBudget, 3);
    expect_read(RegTwBudget, 3, "budget 3");
    if (regs_cp_config.tw_budget != 3'd3) fail("budget output 3");
    axil_write(RegTwBudget, 7);
    expect_read(RegTwBudget, 4, "budget 7");

    // Supported ring sizes, so that the enables below are not refused
    axil_write(RegCmdSize, 32'd16);
    axil_write(RegCplSize, 32'd65536);
    if (!regs_cp_config.cmd_size_ok || !regs_cp_config.cpl_size_ok) fail("supported sizes");

    // Enable and resume. Resume is one pulse and reads back as zero.
    axil_write(RegCtrl, 32'h1);
    expect_read(RegCtrl, 32'h1, "CTRL enable");
    if (!regs_cp_config.enable) fail("enable output");
    resume_pulses = 0;
    axil_write(RegCtrl, 32'h3);
    expect_read(RegCtrl, 32'h1, "CTRL after resume");
    if (resume_pulses != 1) fail($sformatf("%0d resume pulses", resume_pulses));
    axil_write(RegCtrl, 32'h0);
    if (regs_cp_config.enable) fail("enable output cleared");

    // Spare pool size during init: reset to the page count, clamped to it, low byte strobe needed,
    // and the value in effect follows the written size, with the block enabled or not
    expect_read(arl_stats_pkg::RegSparePoolSize, pool_word(SparePages, SparePages),
                "SPARE_POOL_SIZE reset");
    if (pool_size != SparePages) fail("pool size output after reset");
    axil_write(RegCtrl, 32'h1);
    axil_write(arl_stats_pkg::RegSparePoolSize, 32'h0000_0009);
    expect_read(arl_stats_pkg::RegSparePoolSize, pool_word(pool_clamp(9), pool_clamp(9)),
                "SPARE_POOL_SIZE enabled during init");
    if (pool_size != pool_clamp(9)) fail("pool size output enabled during init");
    axil_write(RegCtrl, 32'h0);
    axil_write(arl_stats_pkg::RegSparePoolSize, 32'h0000_0041);
    expect_read(arl_stats_pkg::RegSparePoolSize, pool_word(SparePages, SparePages),
                "SPARE_POOL_SIZE above 64");
    axil_write(arl_stats_pkg::RegSparePoolSize, 32'h0000_0003, 4'hE);
    expect_read(arl_stats_pkg::RegSparePoolSize, pool_word(SparePages, SparePages),
                "SPARE_POOL_SIZE without strobe");
    axil_write(arl_stats_pkg::RegSparePoolSize, 32'hFFFF_FF82);
    expect_read(arl_stats_pkg::RegSparePoolSize, pool_word(2, 2), "SPARE_POOL_SIZE 2 during init");
    if (pool_size != 2) fail("pool size output during init");
    axil_write(arl_stats_pkg::RegSparePoolSize, 32'h0000_0000);
    expect_read(arl_stats_pkg::RegSparePoolSize, 32'h0000_0000, "SPARE_POOL_SIZE 0 during init");
    axil_write(arl_stats_pkg::RegSparePoolSize, 32'h0000_0005);

    // Read-only registers ignore writes and show the inputs
    @(negedge clk);
    cp_regs_status.cmd_cons = 32'h1234_5678;
    cp_regs_status.cpl_prod = 32'h9ABC_DEF0;
    cp_regs_status.halted = 1'b1;
    cp_regs_status.idle = 1'b1;
    all_init_done = 1'b1;
    axil_write(RegCmdCons, 0);
    axil_write(RegCplProd, 0);
    axil_write(RegId, 0);
    expect_read(RegCmdCons, 32'h1234_5678, "CMD_CONS");
    expect_read(RegCplProd, 32'h9ABC_DEF0, "CPL_PROD");
    expect_read(RegId, 32'h41524C01, "ID after write");
    expect_read(RegStatus, 32'h0000_000B, "STATUS halted idle");
    cp_regs_status.quiet = 1'b1;
    expect_read(RegStatus, 32'h0000_001B, "STATUS halted idle quiet");
    cp_regs_status.quiet = 1'b0;
    cp_regs_status.halted = 1'b0;
    cp_regs_status.skipping = 1'b1;
    cp_regs_status.idle = 1'b0;
    expect_read(RegStatus, 32'h0000_0005, "STATUS skipping");

    // After init and before the first enable the value in effect still follows the size
    expect_read(arl_stats_pkg::RegSparePoolSize, pool_word(pool_clamp(5), pool_clamp(5)),
                "SPARE_POOL_SIZE at init end");
    axil_write(arl_stats_pkg::RegSparePoolSize, PoolPagesMost);
    expect_read(arl_stats_pkg::RegSparePoolSize, pool_word(PoolPagesMost, PoolPagesMost),
                "SPARE_POOL_SIZE before enable");
    if (pool_size != PoolPagesMost) fail("pool size output before enable");
    axil_write(arl_stats_pkg::RegSparePoolSize, 32'h0000_0050);
    expect_read(arl_stats_pkg::RegSparePoolSize, pool_word(SparePages, SparePages),
                "SPARE_POOL_SIZE 80 before enable");
    axil_write(arl_stats_pkg::RegSparePoolSize, PoolPagesFixed);
    expect_read(arl_stats_pkg::RegSparePoolSize, pool_word(PoolPagesFixed, PoolPagesFixed),
                "SPARE_POOL_SIZE fixed value before enable");

    // The first enable after init fixes the pool: later writes change the size only, also with
    // the block disabled again, until reset
    axil_write(RegCtrl, 32'h1);
    axil_write(arl_stats_pkg::RegSparePoolSize, PoolPagesMost);
    expect_read(arl_stats_pkg::RegSparePoolSize, pool_word(PoolPagesMost, PoolPagesFixed),
                "SPARE_POOL_SIZE after enable");
    axil_write(arl_stats_pkg::RegSparePoolSize, 32'h0000_0050);
    expect_read(arl_stats_pkg::RegSparePoolSize, pool_word(SparePages, PoolPagesFixed),
                "SPARE_POOL_SIZE 80 after enable");
    axil_write(RegCtrl, 32'h0);
    axil_write(arl_stats_pkg::RegSparePoolSize, 32'h0000_0007);
    expect_read(arl_stats_pkg::RegSparePoolSize, pool_word(pool_clamp(7), PoolPagesFixed),
                "SPARE_POOL_SIZE after the block is disabled again");
    if (pool_size != PoolPagesFixed) fail("pool size output moved after the first enable");

    // Interrupt causes, enable and write-1-to-clear
    axil_write(RegIrqEnable, 0);
    pulse_status(1'b1, 1'b0, '0, '0, '0);
    repeat (3) @(negedge clk);
    expect_read(RegIrqStatus, 32'h1, "completion cause");
    if (irq) fail("irq raised while disabled");
    axil_write(RegIrqEnable, 32'h1);
    repeat (3) @(negedge clk);
    if (!irq) fail("irq not raised for completion");
    axil_write(RegIrqStatus, 32'h6);
    expect_read(RegIrqStatus, 32'h1, "clear of other bits");
    axil_write(RegIrqStatus, 32'h1);
    expect_read(RegIrqStatus, 32'h0, "completion cleared");
    repeat (3) @(negedge clk);
    if (irq) fail("irq still high after clear");

    pulse_status(1'b0, 1'b1, 3'b010, 2'b11, 64'h0000_00AB_CDEF_0120);
    expect_read(RegIrqStatus, 32'h2, "error cause");
    expect_read(RegErrStatus, 32'h302, "ERR_STATUS list fetch");
    expect_read(RegErrAddrLo, 32'hCDEF_0120, "ERR_ADDR_LO");
    expect_read(RegErrAddrHi, 32'h0000_00AB, "ERR_ADDR_HI");
    if (irq) fail("irq for a disabled cause");
    axil_write(RegIrqEnable, 32'h2);
    repeat (3) @(negedge clk);
    if (!irq) fail("irq not raised for error");
    pulse_status(1'b0, 1'b1, 3'b100, 2'b10, 64'h40);
    expect_read(RegErrStatus, 32'h206, "ERR_STATUS two sources");
    axil_write(RegErrStatus, 32'h002);
    expect_read(RegErrStatus, 32'h204, "ERR_STATUS one cleared");
    axil_write(RegErrStatus, 32'h304);
    expect_read(RegErrStatus, 32'h0, "ERR_STATUS cleared");
    axil_write(RegIrqStatus, 32'h7);
    expect_read(RegIrqStatus, 32'h0, "IRQ_STATUS cleared");

    // Dropped R beat: its own bit and the error cause, leaving resp and ERR_ADDR alone, and a
    // new one wins over a clear in the same cycle
    pulse_unknown_rid();
    expect_read(RegErrStatus, 32'h8, "ERR_STATUS unknown RID");
    expect_read(RegErrAddrLo, 32'h40, "ERR_ADDR_LO after unknown RID");
    expect_read(RegIrqStatus, 32'h2, "IRQ_STATUS after unknown RID");
    if (!irq) fail("irq not raised for an unknown RID");
    axil_write(RegIrqStatus, 32'h2);
    expect_read(RegIrqStatus, 32'h0, "IRQ_STATUS cleared after unknown RID");
    repeat (3) @(negedge clk);
    if (irq) fail("irq still high after the unknown RID cause was cleared");
    axil_write(RegErrStatus, 32'h307);
    expect_read(RegErrStatus, 32'h8, "ERR_STATUS unknown RID kept by a clear of the others");
    fork
      axil_write(RegErrStatus, 32'h8);
      pulse_unknown_rid();
    join
    expect_read(RegErrStatus, 32'h8, "ERR_STATUS unknown RID set and cleared in one cycle");
    axil_write(RegErrStatus, 32'h8, 4'hE);
    expect_read(RegErrStatus, 32'h8, "ERR_STATUS unknown RID kept by a clear without its strobe");
    axil_write(RegErrStatus, 32'h8);
    expect_read(RegErrStatus, 32'h0, "ERR_STATUS unknown RID cleared");

    // A clear that meets a new error is ignored for the source bits and resp but still clears
    // unknown_rid, and one that meets an unknown RID report still clears the others
    pulse_unknown_rid();
    fork
      axil_write(RegErrStatus, 32'h30F);
      pulse_status(1'b0, 1'b1, 3'b001, 2'b10, 64'h80);
    join
    expect_read(RegErrStatus, 32'h201, "ERR_STATUS after a clear that met a ring fetch error");
    pulse_unknown_rid();
    expect_read(RegErrStatus, 32'h209, "ERR_STATUS ring fetch and unknown RID");
    fork
      axil_write(RegErrStatus, 32'h30F);
      pulse_unknown_rid();
    join
    expect_read(RegErrStatus, 32'h8, "ERR_STATUS after a clear that met an unknown RID report");
    axil_write(RegErrStatus, 32'h8);
    axil_write(RegIrqStatus, 32'h7);
    expect_read(RegErrStatus, 32'h0, "ERR_STATUS cleared after the meeting cases");
    expect_read(RegIrqStatus, 32'h0, "IRQ_STATUS cleared after the meeting cases");

    // Ring sizes: the reset value, sizes next to the supported range and inside it, a size that
    // a byte strobe makes unsupported, and a size broken while enabled
    axil_write(RegIrqEnable, 32'h2);
    foreach (ring_size_cases[n]) begin
      check_ring_sizes(ring_size_cases[n], 32'd8);
      check_ring_sizes(32'd8, ring_size_cases[n]);
    end
    check_ring_sizes(32'd0, 32'd0);
    axil_write(RegCmdSize, 32'h0001_0000);
    axil_write(RegCmdSize, 32'h0000_0003, 4'h1);
    expect_read(RegCmdSize, 32'h0001_0003, "CMD_SIZE after a low byte write");
    if (regs_cp_config.cmd_size_ok) fail("cmd_size_ok after a low byte write");
    check_ring_sizes(32'd65536, 32'd2);
    axil_write(RegCtrl, 32'h1);
    axil_write(RegCplSize, 32'd131072);
    repeat (3) @(negedge clk);
    if (!irq) fail("irq not raised for a size broken while enabled");
    expect_read(RegErrStatus, 32'h10, "ERR_STATUS size broken while enabled");
    axil_write(RegCplSize, 32'd4);
    axil_write(RegErrStatus, 32'h10);
    axil_write(RegIrqStatus, 32'h2);
    expect_read(RegErrStatus, 32'h0, "ERR_STATUS size mended while enabled");
    expect_read(RegIrqStatus, 32'h0, "IRQ_STATUS size mended while enabled");
    axil_write(RegCtrl, 32'h0);
    axil_write(RegIrqEnable, 32'h0);

    // ECC counters against the event model
    axil_write(RegIrqEnable, 32'h4);
    drive_ecc = 1'b1;
    repeat (300) @(negedge clk);
    drive_ecc = 1'b0;
    repeat (4) @(negedge clk);
    expect_read(RegEccCorrected, 32'(corrected_model), "ECC_CORRECTED");
    expect_read(RegEccUncorrectable, 32'(uncorrectable_model), "ECC_UNCORRECTABLE");
    expect_read(RegIrqStatus, 32'h4, "ECC cause");
    if (!irq) fail("irq not raised for ECC");
    axil_write(RegEccCorrected, 0);
    expect_read(RegEccCorrected, 0, "ECC_CORRECTED cleared");
    expect_read(RegEccUncorrectable, 32'(uncorrectable_model), "ECC_UNCORRECTABLE kept");
    axil_write(RegEccUncorrectable, 0);
    expect_read(RegEccUncorrectable, 0, "ECC_UNCORRECTABLE cleared");

    // Both counters saturate. They start from the value that 2^32 - 201 events would leave, put
    // into the flops directly, because the events would take over 4 * 10^8 cycles even at ten
    // per cycle.
    u_dut.ecc_corrected_q = CounterNearFull;
    u_dut.ecc_uncorrectable_q = CounterNearFull;
    corrected_model = longint'(CounterNearFull);
    uncorrectable_model = longint'(CounterNearFull);
    drive_ecc = 1'b1;
    repeat (300) @(negedge clk);
    drive_ecc = 1'b0;
    repeat (4) @(negedge clk);
    if (corrected_model <= CounterMax || uncorrectable_model <= CounterMax)
      fail($sformatf("counters not driven past saturation (%0d and %0d events)",
                     corrected_model, uncorrectable_model));
    expect_read(RegEccCorrected, 32'hFFFF_FFFF, "ECC_CORRECTED saturated");
    expect_read(RegEccUncorrectable, 32'hFFFF_FFFF, "ECC_UNCORRECTABLE saturated");
    axil_write(RegEccCorrected, 0);
    axil_write(RegEccUncorrectable, 0);
    expect_read(RegEccCorrected, 0, "ECC_CORRECTED cleared after saturation");
    expect_read(RegEccUncorrectable, 0, "ECC_UNCORRECTABLE cleared after saturation");
    corrected_model = 0;
    uncorrectable_model = 0;

    // Statistics: a write starts one snapshot, and the four halves are latched together
    expect_read(arl_stats_pkg::RegStatsCtrl, 32'd0, "STATS_CTRL reset");
    expect_read(arl_stats_pkg::RegStatsLookupsLo, 32'd0, "STATS_LOOKUPS_LO reset");
    expect_read(arl_stats_pkg::RegStatsDefaultHitsHi, 32'd0, "STATS_DEFAULT_HITS_HI reset");
    for (int n = 0; n < 60; n++) begin
      logic [11:0] vrf;
      logic clear;
      int unsigned requests_before;
      vrf = 12'($urandom);
      clear = ($urandom % 2) == 0;
      requests_before = stats_requests;
      axil_write(arl_stats_pkg::RegStatsCtrl,
                {$urandom} & 32'h7FFE_E000 | {15'd0, clear, 4'd0, vrf});
      if (stats_requests != requests_before + 1) fail("STATS_CTRL write gave no single request");
      if (stats_last_request.vrf != vrf || stats_last_request.clear != clear) begin
        fail($sformatf(
             "request for VRF %0d clear %0b, written %0d %0b",
             stats_last_request.vrf,
             stats_last_request.clear,
             vrf,
             clear
             ));
      end
      if (stats_waiting && stats_delay > 4) begin
        expect_read(arl_stats_pkg::RegStatsCtrl, {1'b1, 14'd0, clear, 4'd0, vrf}, "busy");
        if (stats_waiting && stats_delay > 4) begin
          axil_write(arl_stats_pkg::RegStatsCtrl, 32'h0001_0ABC);
          if (stats_requests != requests_before + 1) fail("write while busy started a request");
        end
      end
      while (stats_waiting) @(negedge clk);
      repeat (2) @(negedge clk);
      expect_read(arl_stats_pkg::RegStatsCtrl, {
                  1'b0, stats_answer.uncorrectable, 13'd0, clear, 4'd0, vrf}, "STATS_CTRL done");
      expect_read(arl_stats_pkg::RegStatsLookupsLo, stats_answer.counters.lookups[31:0],
                  "STATS_LOOKUPS_LO");
      expect_read(arl_stats_pkg::RegStatsLookupsHi, stats_answer.counters.lookups[63:32],
                  "STATS_LOOKUPS_HI");
      expect_read(arl_stats_pkg::RegStatsDefaultHitsLo, stats_answer.counters.default_hits[31:0],
                  "STATS_DEFAULT_HITS_LO");
      expect_read(arl_stats_pkg::RegStatsDefaultHitsHi, stats_answer.counters.default_hits[63:32],
                  "STATS_DEFAULT_HITS_HI");
    end
    axil_write(arl_stats_pkg::RegStatsLookupsLo, 32'hFFFF_FFFF);
    expect_read(arl_stats_pkg::RegStatsLookupsLo, stats_answer.counters.lookups[31:0],
                "STATS_LOOKUPS_LO is read-only");

    // Spare occupancy with high-water marks, each reset to the current count by a write
    for (int n = 0; n < 80; n++) begin
      int unsigned levels[3];
      int unsigned pages;
      for (int level = 0; level < 3; level++) levels[level] = $urandom_range(0, SpareBlocks / 3);
      pages = $urandom_range(0, SparePages);
      set_occupancy(levels, pages);
      case ($urandom % 5)
        0, 1, 2: begin
          int unsigned level;
          level = $urandom % 3;
          expect_read(arl_stats_pkg::RegSpareLevel1 + 16'(4 * level), {
                      2'd0, 14'(level_mark[level]), 2'd0, 14'(level_now[level])}, $sformatf(
                      "SPARE_LEVEL%0d", level + 1));
          if ($urandom % 4 == 0) begin
            axil_write(arl_stats_pkg::RegSpareLevel1 + 16'(4 * level), $urandom);
            level_mark[level] = level_now[level];
          end
        end
        3: begin
          expect_read(arl_stats_pkg::RegSpareTotal, {2'd0, 14'(total_mark), 2'd0, 14'(total_now)},
                      "SPARE_TOTAL");
          if ($urandom % 4 == 0) begin
            axil_write(arl_stats_pkg::RegSpareTotal, $urandom);
            total_mark = total_now;
          end
        end
        default: expect_read(arl_stats_pkg::RegSpareFreePages, pages, "SPARE_FREE_PAGES");
      endcase
    end
    for (int level = 0; level < 3; level++) begin
      expect_read(arl_stats_pkg::RegSpareLevel1 + 16'(4 * level), {
                  2'd0, 14'(level_mark[level]), 2'd0, 14'(level_now[level])}, "final mark");
    end
    expect_read(arl_stats_pkg::RegSpareTotal, {2'd0, 14'(total_mark), 2'd0, 14'(total_now)},
                "final total mark");
    // Error log: a clear, a few events one at a time, then bursts that overflow it
    axil_write(RegErrorLogStatus, 0);
    log_model.delete();
    log_overflow_model = 1'b0;
    check_log("cleared log");
    log_events_per_cycle = 1;
    drive_log = 1'b1;
    while (log_model.size() < 5) @(negedge clk);
    drive_log = 1'b0;
    repeat (4) @(negedge clk);
    check_log("five events");
    log_events_per_cycle = 1;
    drive_log = 1'b1;
    repeat (40) @(negedge clk);
    drive_log = 1'b0;
    repeat (4) @(negedge clk);
    check_log("full log");
    log_events_per_cycle = 4;
    drive_log = 1'b1;
    repeat (60) @(negedge clk);
    drive_log = 1'b0;
    repeat (4) @(negedge clk);
    check_log("bursts");
    if (!log_overflow_model || log_multi_cycles == 0) fail("error log stimulus never overflowed");
    axil_write(RegErrorLogStatus, 0);
    log_model.delete();
    log_overflow_model = 1'b0;
    check_log("cleared again");

    // Scrub idle bit, pass count, position and seek
    axil_write(RegScrubInterval, 32'h100, 4'h2);
    repeat (2) @(negedge clk);
    if (scrub_idle !== 1'b1) fail("idle scrubbing not enabled by SCRUB_INTERVAL[8]");
    scrub_status = '{passes: 32'h0001_2345, position: '{table_id: table_id_t'(8'h63), addr: 24'h03_0201}};
    expect_read(RegScrubPasses, 32'h0001_2345, "SCRUB_PASSES");
    expect_read(RegScrubPosition, 32'h6303_0201, "SCRUB_POSITION");
    fork
      axil_write(RegScrubPosition, 32'h8200_FFF0, 4'hB);
      begin
        int unsigned waited = 0;
        do begin
          @(negedge clk);
          #4;
          waited++;
        end while (!scrub_seek && waited < 50);
        if (!scrub_seek) fail("no seek pulse for a SCRUB_POSITION write");
        else if (scrub_seek_target !== scrub_target_t'(32'h8203_FFF0)) begin
          fail($sformatf("seek to %h, expected 8203fff0", scrub_seek_target));
        end
      end
    join

    // A reset frees the pool size again until the next first enable
    @(negedge clk);
    rst_n = 1'b0;
    all_init_done = 1'b0;
    repeat (3) @(negedge clk);
    if (pool_size != SparePages) fail("pool size output in reset");
    rst_n = 1'b1;
    expect_read(arl_stats_pkg::RegSparePoolSize, pool_word(SparePages, SparePages),
                "SPARE_POOL_SIZE after a reset");
    all_init_done = 1'b1;
    axil_write(arl_stats_pkg::RegSparePoolSize, 32'h0000_0011);
    axil_write(RegCtrl, 32'h1);
    axil_write(arl_stats_pkg::RegSparePoolSize, 32'h0000_0002);
    expect_read(arl_stats_pkg::RegSparePoolSize, pool_word(2, pool_clamp(17)),
                "SPARE_POOL_SIZE fixed again after the reset");
    if (pool_size != pool_clamp(17)) fail("pool size output after the second fix");

    // Field positions at the build size, after a reset and init with the block not enabled.
    // The expected words are written out for each size, not taken from the pool model above.
    @(negedge clk);
    rst_n = 1'b0;
    all_init_done = 1'b0;
    alloc_regs_stats = '0;
    level_mark = '{0, 0, 0};
    total_mark = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    all_init_done = 1'b1;
    expect_read(arl_stats_pkg::RegSparePoolSize, PoolSizeResetWord, "SPARE_POOL_SIZE reset word");
    foreach (pool_cases[n]) begin
      axil_write(arl_stats_pkg::RegSparePoolSize, pool_cases[n].written);
      expect_read(arl_stats_pkg::RegSparePoolSize, pool_cases[n].expected, $sformatf(
                  "SPARE_POOL_SIZE word after a write of %0d", pool_cases[n].written));
    end
    set_occupancy('{13, 0, 0}, 0);
    expect_read(arl_stats_pkg::RegSpareLevel1, 32'h000D_000D, "SPARE_LEVEL1 word, 13 blocks");
    expect_read(arl_stats_pkg::RegSpareLevel2, 32'h0000_0000, "SPARE_LEVEL2 word, no blocks");
    expect_read(arl_stats_pkg::RegSpareTotal, 32'h000D_000D, "SPARE_TOTAL word, 13 blocks");
    set_occupancy('{0, 5, 7}, 0);
    expect_read(arl_stats_pkg::RegSpareLevel1, 32'h000D_0000, "SPARE_LEVEL1 word, mark only");
    expect_read(arl_stats_pkg::RegSpareLevel2, 32'h0005_0005, "SPARE_LEVEL2 word, 5 blocks");
    expect_read(arl_stats_pkg::RegSpareLevel3, 32'h0007_0007, "SPARE_LEVEL3 word, 7 blocks");
    expect_read(arl_stats_pkg::RegSpareTotal, 32'h000D_000C, "SPARE_TOTAL word, 12 blocks");
    set_occupancy('{0, 0, SpareBlocks}, 0);
    expect_read(arl_stats_pkg::RegSpareLevel3, OccupancyFullWord, "SPARE_LEVEL3 word, every block");
    expect_read(arl_stats_pkg::RegSpareTotal, OccupancyFullWord, "SPARE_TOTAL word, every block");

    if (failures == 0) begin
      $display("TEST PASSED regs");
      $finish;
    end else begin
      $display("TEST FAILED regs: %0d mismatches", failures);
      $fatal(1);
    end
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("TEST FAILED regs: watchdog");
    $fatal(1);
  end

endmodule
