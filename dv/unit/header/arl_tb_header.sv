// Register offsets and fields of sw/arl_lpm.h against the register block's own decode

// Testbench code: processes drive at the falling edge with blocking assignments and keep plain
// integer arithmetic, so these style checks do not apply here.
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off MULTIDRIVENPROC */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off UNUSEDSIGNAL */

module arl_tb_header;
  import arl_pkg::*;
  import arl_ctrl_pkg::*;

  localparam int unsigned EccSources = 10;
  localparam int unsigned WatchdogCycles = 400000;
  localparam int unsigned RegSpaceWords = 1 << (RegAddrWidth - 2);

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
      .clk                      (clk),
      .rst_n                    (rst_n),
      .s_axil_awaddr            (s_axil_awaddr),
      .s_axil_awvalid           (s_axil_awvalid),
      .s_axil_awready           (s_axil_awready),
      .s_axil_wdata             (s_axil_wdata),
      .s_axil_wstrb             (s_axil_wstrb),
      .s_axil_wvalid            (s_axil_wvalid),
      .s_axil_wready            (s_axil_wready),
      .s_axil_bresp             (s_axil_bresp),
      .s_axil_bvalid            (s_axil_bvalid),
      .s_axil_bready            (s_axil_bready),
      .s_axil_araddr            (s_axil_araddr),
      .s_axil_arvalid           (s_axil_arvalid),
      .s_axil_arready           (s_axil_arready),
      .s_axil_rdata             (s_axil_rdata),
      .s_axil_rresp             (s_axil_rresp),
      .s_axil_rvalid            (s_axil_rvalid),
      .s_axil_rready            (s_axil_rready),
      .regs_cp_config           (regs_cp_config),
      .regs_cp_resume           (regs_cp_resume),
      .cp_regs_status           (cp_regs_status),
      .all_init_done            (all_init_done),
      .regs_fe_scrub_interval   (regs_fe_scrub_interval),
      .regs_fe_scrub_idle       (scrub_idle),
      .scrubber_regs_status     (scrub_status),
      .regs_scrubber_seek       (scrub_seek),
      .regs_scrubber_seek_target(scrub_seek_target),
      .regs_stats_request       (regs_stats_request),
      .stats_regs_snapshot      (stats_regs_snapshot),
      .alloc_regs_stats         (alloc_regs_stats),
      .regs_pool_size           (pool_size),
      .ecc_event                (ecc_event),
      .irq                      (irq)
  );

  int unsigned failures = 0;
  int unsigned checks = 0;

  function automatic void fail(input string why);
    failures++;
    if (failures <= 20) $display("error: %s", why);
  endfunction

  function automatic void expect_equal(input logic [63:0] value, input logic [63:0] expected,
                                       input string what);
    checks++;
    if (value !== expected) fail($sformatf("%s: %h, expected %h", what, value, expected));
  endfunction

  // Header values by macro name, as the C compiler sees them
  longint unsigned header_values[string];
  bit header_used[string];

  function automatic void read_header();
    `include "arl_lpm_values.svh"
  endfunction

  function automatic logic [31:0] header(input string name);
    header_used[name] = 1'b1;
    if (!header_values.exists(name)) begin
      fail($sformatf("sw/arl_lpm.h does not define %s", name));
      return '0;
    end
    if (header_values[name] > 64'hFFFF_FFFF) fail($sformatf("%s is wider than 32 bits", name));
    return 32'(header_values[name]);
  endfunction

  function automatic logic [31:0] header_at(input string name, input int unsigned index);
    return header($sformatf("%s(%0d)", name, index));
  endfunction

  // A mask must be one run of ones that starts at its shift
  function automatic logic [31:0] field(input logic [31:0] value, input string mask_name,
                                        input string shift_name = "");
    logic [31:0] mask;
    int unsigned shift;
    logic [31:0] run;
    mask  = header(mask_name);
    shift = (shift_name == "") ? 0 : header(shift_name);
    run   = mask >> shift;
    checks++;
    if (shift > 31 || run == '0 || run[0] !== 1'b1 || (run & (run + 1)) != '0
        || (shift != 0 && (mask & ((32'd1 << shift) - 1)) != '0)) begin
      fail($sformatf("%s %h is not one run of ones from bit %0d", mask_name, mask, shift));
    end
    return (value & mask) >> shift;
  endfunction

  // Header groups that describe registers. Every entry of these groups must be used by a check
  // below, so an entry added to the header fails the test until a check covers it.
  string register_groups[$] = '{
      "ARL_REG_",
      "ARL_ID_",
      "ARL_PARAMS_",
      "ARL_CTRL_",
      "ARL_STATUS_",
      "ARL_IRQ_",
      "ARL_TW_BUDGET_",
      "ARL_SCRUB_INTERVAL_",
      "ARL_ERR_",
      "ARL_AXI_RESP_",
      "ARL_STATS_CTRL_",
      "ARL_SPARE_BLOCKS_",
      "ARL_SPARE_HIGH_WATER_",
      "ARL_SPARE_FREE_PAGES_",
      "ARL_SPARE_POOL_",
      "ARL_SCRUB_POSITION_",
      "ARL_ELOG_"
  };

  function automatic bit in_register_group(input string name);
    foreach (register_groups[g]) begin
      if (name.len() >= register_groups[g].len()
          && name.substr(0, register_groups[g].len() - 1) == register_groups[g]) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // AXI4-Lite accesses: drive at the falling edge, sample ready just before the rising edge
  `include "arl_tb_axil_tasks.svh"

  // Header offsets are 32-bit values, so each is checked against the port's width before use
  task automatic reg_write(input logic [31:0] addr, input logic [31:0] data,
                           input logic [3:0] strobe = 4'hF);
    /*verilator no_inline_task*/
    if (addr >= 32'(1 << RegAddrWidth)) fail($sformatf("write offset %h past the port", addr));
    axil_write(16'(addr), data, strobe);
  endtask

  task automatic reg_read(input logic [31:0] addr, output logic [31:0] data);
    /*verilator no_inline_task*/
    if (addr >= 32'(1 << RegAddrWidth)) fail($sformatf("read offset %h past the port", addr));
    axil_read(16'(addr), data);
  endtask

  task automatic expect_read(input string register, input logic [31:0] expected);
    /*verilator no_inline_task*/
    logic [31:0] value;
    reg_read(header(register), value);
    expect_equal(value, expected, register);
  endtask

  // One-cycle pulses of command processor events
  task automatic pulse_error(input int unsigned source, input logic [1:0] resp,
                             input logic [63:0] addr);
    /*verilator no_inline_task*/
    @(negedge clk);
    cp_regs_status.error = '{valid: 1'b1, source: ErrSources'(1) << source, resp: resp, addr: addr};
    @(negedge clk);
    cp_regs_status.error = '0;
    repeat (2) @(negedge clk);
  endtask

  task automatic pulse_unknown_rid();
    /*verilator no_inline_task*/
    @(negedge clk);
    cp_regs_status.unknown_rid = 1'b1;
    @(negedge clk);
    cp_regs_status.unknown_rid = 1'b0;
    repeat (2) @(negedge clk);
  endtask

  task automatic pulse_completion();
    /*verilator no_inline_task*/
    @(negedge clk);
    cp_regs_status.completion_written = 1'b1;
    @(negedge clk);
    cp_regs_status.completion_written = 1'b0;
    repeat (2) @(negedge clk);
  endtask

  // ECC events held for the given cycles, then cleared and given time to be counted
  task automatic drive_events(input ecc_event_t [EccSources-1:0] events, input int unsigned cycles);
    /*verilator no_inline_task*/
    @(negedge clk);
    ecc_event = events;
    repeat (cycles) @(negedge clk);
    ecc_event = '0;
    repeat (3) @(negedge clk);
  endtask

  task automatic log_event(input logic uncorrectable, input ecc_source_e source,
                           input logic [7:0] table_id, input logic [23:0] addr);
    /*verilator no_inline_task*/
    ecc_event_t [EccSources-1:0] events;
    events = '0;
    events[3] = '{
        corrected: !uncorrectable,
        uncorrectable: uncorrectable,
        source: source,
        table_id: table_id_t'(table_id),
        addr: addr
    };
    drive_events(events, 1);
  endtask

  task automatic answer_snapshot(input logic [63:0] lookups, input logic [63:0] default_hits,
                                 input logic uncorrectable);
    /*verilator no_inline_task*/
    @(negedge clk);
    stats_regs_snapshot = '{
        valid: 1'b1,
        counters: '{default_hits: default_hits, lookups: lookups},
        uncorrectable: uncorrectable
    };
    @(negedge clk);
    stats_regs_snapshot = '0;
    @(negedge clk);
  endtask

  logic [RegAddrWidth-1:0] last_request_vrf;
  logic last_request_clear;
  int unsigned snapshot_requests = 0;
  int unsigned resume_pulses = 0;

  always @(negedge clk) begin
    if (regs_stats_request.valid) begin
      snapshot_requests++;
      last_request_vrf   = RegAddrWidth'(regs_stats_request.vrf);
      last_request_clear = regs_stats_request.clear;
    end
    if (regs_cp_resume) resume_pulses++;
  end

  // Register offsets of the header and whether the decode sweep found them
  logic [31:0] register_offset[string];

  initial begin
    int unsigned seed;
    logic [31:0] value;
    logic [31:0] expected;
    logic [31:0] readback[string];
    string name;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    read_header();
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
    stats_regs_snapshot = '0;
    scrub_status = '0;
    ecc_event = '0;

    // Register offsets: word aligned, inside the port, each named once
    if (header_values.first(name)) begin
      do begin
        if (name.len() > 8 && name.substr(0, 7) == "ARL_REG_") begin
          value = 32'(header_values[name]);
          checks++;
          if (header_values[name] >= 64'(1 << RegAddrWidth)) begin
            fail($sformatf("%s = %h is past the %0d-bit register port", name, header_values[name],
                           RegAddrWidth));
          end
          if (value[1:0] != 2'b00) fail($sformatf("%s = %h is not word aligned", name, value));
          foreach (register_offset[other]) begin
            if (register_offset[other] == value) begin
              fail($sformatf("%s and %s both name offset %h", name, other, value));
            end
          end
          register_offset[name] = value;
        end
      end while (header_values.next(name));
    end
    if (register_offset.size() < 20) begin
      fail($sformatf("only %0d register offsets read from the header", register_offset.size()));
    end

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // Identity and build figures
    expect_read("ARL_REG_ID", header("ARL_ID_VALUE"));
    expect_equal(header("ARL_ID_VALUE"), IdValue, "ARL_ID_VALUE against the RTL's IdValue");
    reg_read(header("ARL_REG_PARAMS"), value);
    expect_equal(value, header("ARL_PARAMS_VALUE"), "PARAMS against ARL_PARAMS_VALUE");
    expect_equal(field(value, "ARL_PARAMS_FIXED_LEVELS_MASK", "ARL_PARAMS_FIXED_LEVELS_SHIFT"),
                 header("ARL_FIXED_LEVELS"), "PARAMS fixed levels");
    expect_equal(field(value, "ARL_PARAMS_SPARE_LEVELS_MASK", "ARL_PARAMS_SPARE_LEVELS_SHIFT"),
                 header("ARL_SPARE_LEVELS"), "PARAMS spare levels");
    expect_equal(field(value, "ARL_PARAMS_LOOKUP_LATENCY_MASK", "ARL_PARAMS_LOOKUP_LATENCY_SHIFT"),
                 header("ARL_LOOKUP_LATENCY"), "PARAMS lookup latency");
    expect_equal(value & ~(header("ARL_PARAMS_FIXED_LEVELS_MASK") | header(
                 "ARL_PARAMS_SPARE_LEVELS_MASK") | header("ARL_PARAMS_LOOKUP_LATENCY_MASK")), 0,
                 "PARAMS bits outside its fields");

    // Spare pool size, while the pool can still change
    expect_read("ARL_REG_SPARE_POOL_SIZE", header("ARL_SPARE_POOL_SIZE_RESET"));
    reg_write(header("ARL_REG_SPARE_POOL_SIZE"), 32'hFFFF_FF11);
    reg_read(header("ARL_REG_SPARE_POOL_SIZE"), value);
    expect_equal(field(value, "ARL_SPARE_POOL_SIZE_MASK"), 7'h11, "SPARE_POOL_SIZE size");
    expect_equal(field(value, "ARL_SPARE_POOL_IN_EFFECT_MASK", "ARL_SPARE_POOL_IN_EFFECT_SHIFT"),
                 7'h11, "SPARE_POOL_SIZE in effect before the first enable");
    expect_equal(value & ~(header("ARL_SPARE_POOL_SIZE_MASK") | header(
                 "ARL_SPARE_POOL_IN_EFFECT_MASK")), 0, "SPARE_POOL_SIZE bits outside its fields");
    expect_equal(pool_size, 7'h11, "pool size output");

    // Control: enable and the resume pulse. The reset ring sizes are unsupported, so the enable
    // is refused and reported until supported sizes are written.
    all_init_done = 1'b1;
    reg_write(header("ARL_REG_CTRL"), header("ARL_CTRL_ENABLE"));
    expect_read("ARL_REG_CTRL", header("ARL_CTRL_ENABLE"));
    expect_equal(regs_cp_config.enable, 1'b1, "enable output after CTRL_ENABLE");
    expect_read("ARL_REG_ERR_STATUS", header("ARL_ERR_RING_SIZE"));
    expect_read("ARL_REG_IRQ_STATUS", header("ARL_IRQ_ERROR"));
    expect_equal(header("ARL_RING_SIZE_MIN"), RingSizeMin, "ARL_RING_SIZE_MIN against RingSizeMin");
    expect_equal(header("ARL_RING_SIZE_MAX"), RingSizeMax, "ARL_RING_SIZE_MAX against RingSizeMax");
    reg_write(header("ARL_REG_CMD_SIZE"), header("ARL_RING_SIZE_MIN") - 1);
    reg_write(header("ARL_REG_CPL_SIZE"), header("ARL_RING_SIZE_MAX") * 2);
    expect_equal(regs_cp_config.cmd_size_ok, 1'b0, "cmd_size_ok below ARL_RING_SIZE_MIN");
    expect_equal(regs_cp_config.cpl_size_ok, 1'b0, "cpl_size_ok above ARL_RING_SIZE_MAX");
    reg_write(header("ARL_REG_CMD_SIZE"), header("ARL_RING_SIZE_MIN"));
    reg_write(header("ARL_REG_CPL_SIZE"), header("ARL_RING_SIZE_MAX"));
    expect_equal(regs_cp_config.cmd_size_ok, 1'b1, "cmd_size_ok at ARL_RING_SIZE_MIN");
    expect_equal(regs_cp_config.cpl_size_ok, 1'b1, "cpl_size_ok at ARL_RING_SIZE_MAX");
    reg_write(header("ARL_REG_ERR_STATUS"), header("ARL_ERR_RING_SIZE"));
    reg_write(header("ARL_REG_IRQ_STATUS"), header("ARL_IRQ_ERROR"));
    expect_read("ARL_REG_ERR_STATUS", 0);
    expect_read("ARL_REG_IRQ_STATUS", 0);
    reg_write(header("ARL_REG_SPARE_POOL_SIZE"), 32'h0000_0005);
    reg_read(header("ARL_REG_SPARE_POOL_SIZE"), value);
    expect_equal(field(value, "ARL_SPARE_POOL_SIZE_MASK"), 7'h05, "SPARE_POOL_SIZE size after enable");
    expect_equal(field(value, "ARL_SPARE_POOL_IN_EFFECT_MASK", "ARL_SPARE_POOL_IN_EFFECT_SHIFT"),
                 7'h11, "SPARE_POOL_SIZE in effect after enable");
    reg_write(header("ARL_REG_CTRL"), header("ARL_CTRL_RESUME") | header("ARL_CTRL_ENABLE"));
    repeat (2) @(negedge clk);
    expect_equal(resume_pulses, 1, "resume pulses after CTRL_RESUME");
    expect_read("ARL_REG_CTRL", header("ARL_CTRL_ENABLE"));

    // Status flags, one at a time
    all_init_done = 1'b0;
    expect_read("ARL_REG_STATUS", 0);
    all_init_done = 1'b1;
    expect_read("ARL_REG_STATUS", header("ARL_STATUS_INIT_DONE"));
    all_init_done = 1'b0;
    cp_regs_status.halted = 1'b1;
    expect_read("ARL_REG_STATUS", header("ARL_STATUS_HALTED"));
    cp_regs_status.halted = 1'b0;
    cp_regs_status.skipping = 1'b1;
    expect_read("ARL_REG_STATUS", header("ARL_STATUS_SKIPPING"));
    cp_regs_status.skipping = 1'b0;
    cp_regs_status.idle = 1'b1;
    expect_read("ARL_REG_STATUS", header("ARL_STATUS_IDLE"));
    cp_regs_status.idle = 1'b0;
    cp_regs_status.quiet = 1'b1;
    expect_read("ARL_REG_STATUS", header("ARL_STATUS_QUIET"));
    cp_regs_status.quiet = 1'b0;
    all_init_done = 1'b1;

    // Interrupt causes, each raised alone and cleared by writing its bit
    reg_write(header("ARL_REG_IRQ_ENABLE"), 32'hFFFF_FFFF);
    expect_read("ARL_REG_IRQ_ENABLE", header("ARL_IRQ_COMPLETION") | header("ARL_IRQ_ERROR") | header(
                "ARL_IRQ_ECC"));
    pulse_completion();
    expect_read("ARL_REG_IRQ_STATUS", header("ARL_IRQ_COMPLETION"));
    expect_equal(irq, 1'b1, "irq with the completion cause enabled");
    reg_write(header("ARL_REG_IRQ_STATUS"), header("ARL_IRQ_COMPLETION"));
    expect_read("ARL_REG_IRQ_STATUS", 0);
    pulse_error(ErrListFetch, AxiRespSlvErr, 64'h0);
    expect_read("ARL_REG_IRQ_STATUS", header("ARL_IRQ_ERROR"));
    reg_write(header("ARL_REG_IRQ_STATUS"), header("ARL_IRQ_ERROR"));
    log_event(1'b1, EccSourceLookup, 8'h00, 24'h0);
    expect_read("ARL_REG_IRQ_STATUS", header("ARL_IRQ_ECC"));
    reg_write(header("ARL_REG_IRQ_STATUS"), header("ARL_IRQ_ECC"));
    expect_read("ARL_REG_IRQ_STATUS", 0);
    reg_write(header("ARL_REG_IRQ_ENABLE"), 0);
    reg_write(header("ARL_REG_ERR_STATUS"), 32'hFFFF_FFFF);
    reg_write(header("ARL_REG_ECC_UNCORRECTABLE"), 0);
    reg_write(header("ARL_REG_ELOG_STATUS"), 0);

    // Table-write budget and scrub interval
    reg_write(header("ARL_REG_TW_BUDGET"), header("ARL_TW_BUDGET_MIN"));
    expect_read("ARL_REG_TW_BUDGET", header("ARL_TW_BUDGET_MIN"));
    expect_equal(regs_cp_config.tw_budget, header("ARL_TW_BUDGET_MIN"), "budget output at MIN");
    reg_write(header("ARL_REG_TW_BUDGET"), header("ARL_TW_BUDGET_MIN") - 1);
    expect_read("ARL_REG_TW_BUDGET", header("ARL_TW_BUDGET_MIN"));
    reg_write(header("ARL_REG_TW_BUDGET"), header("ARL_TW_BUDGET_MAX"));
    expect_read("ARL_REG_TW_BUDGET", header("ARL_TW_BUDGET_MAX"));
    reg_write(header("ARL_REG_TW_BUDGET"), header("ARL_TW_BUDGET_MASK"));
    expect_read("ARL_REG_TW_BUDGET", header("ARL_TW_BUDGET_MAX"));
    for (int budget = 0; budget < 8; budget++) begin
      reg_write(header("ARL_REG_TW_BUDGET"), 32'hFFFF_FFF8 | 32'(budget));
      reg_read(header("ARL_REG_TW_BUDGET"), value);
      expect_equal(value & ~header("ARL_TW_BUDGET_MASK"), 0, "TW_BUDGET bits outside its mask");
      expect_equal(field(value, "ARL_TW_BUDGET_MASK"), regs_cp_config.tw_budget, "budget output");
    end
    reg_write(header("ARL_REG_SCRUB_INTERVAL"), header("ARL_SCRUB_INTERVAL_MASK"));
    expect_read("ARL_REG_SCRUB_INTERVAL", header("ARL_SCRUB_INTERVAL_MASK"));
    expect_equal(regs_fe_scrub_interval, 8'hFF, "scrub interval output at its mask");
    expect_equal(scrub_idle, 1'b0, "idle scrubbing with SCRUB_INTERVAL_IDLE clear");
    reg_write(header("ARL_REG_SCRUB_INTERVAL"), 32'hFFFF_FFFF);
    expect_read("ARL_REG_SCRUB_INTERVAL", header("ARL_SCRUB_INTERVAL_MASK") | header(
                "ARL_SCRUB_INTERVAL_IDLE"));
    reg_write(header("ARL_REG_SCRUB_INTERVAL"), header("ARL_SCRUB_INTERVAL_IDLE"));
    expect_read("ARL_REG_SCRUB_INTERVAL", header("ARL_SCRUB_INTERVAL_IDLE"));
    expect_equal(scrub_idle, 1'b1, "idle scrubbing with SCRUB_INTERVAL_IDLE set");
    expect_equal(regs_fe_scrub_interval, 8'h00, "scrub interval output with only the idle bit");

    // Ring registers, each with its own value, against the configuration outputs. The block is
    // disabled first, so that the unsupported sizes written here are not reported.
    reg_write(header("ARL_REG_CTRL"), 0);
    reg_write(header("ARL_REG_CMD_BASE_LO"), 32'h1111_1040);
    reg_write(header("ARL_REG_CMD_BASE_HI"), 32'h2222_2202);
    reg_write(header("ARL_REG_CMD_SIZE"), 32'h0000_0333);
    reg_write(header("ARL_REG_CMD_PROD"), 32'h0000_0044);
    reg_write(header("ARL_REG_CPL_BASE_LO"), 32'h5555_5550);
    reg_write(header("ARL_REG_CPL_BASE_HI"), 32'h6666_6606);
    reg_write(header("ARL_REG_CPL_SIZE"), 32'h0000_0777);
    reg_write(header("ARL_REG_CPL_CONS"), 32'h0000_0088);
    cp_regs_status.cmd_cons = 32'h0000_0099;
    cp_regs_status.cpl_prod = 32'h0000_00AA;
    expect_equal(regs_cp_config.cmd_base, 64'h2222_2202_1111_1040, "cmd_base output");
    expect_equal(regs_cp_config.cmd_size, 32'h0000_0333, "cmd_size output");
    expect_equal(regs_cp_config.cmd_prod, 32'h0000_0044, "cmd_prod output");
    expect_equal(regs_cp_config.cpl_base, 64'h6666_6606_5555_5550, "cpl_base output");
    expect_equal(regs_cp_config.cpl_size, 32'h0000_0777, "cpl_size output");
    expect_equal(regs_cp_config.cpl_cons, 32'h0000_0088, "cpl_cons output");
    expect_read("ARL_REG_CMD_BASE_LO", 32'h1111_1040);
    expect_read("ARL_REG_CMD_BASE_HI", 32'h2222_2202);
    expect_read("ARL_REG_CMD_SIZE", 32'h0000_0333);
    expect_read("ARL_REG_CMD_PROD", 32'h0000_0044);
    expect_read("ARL_REG_CMD_CONS", 32'h0000_0099);
    expect_read("ARL_REG_CPL_BASE_LO", 32'h5555_5550);
    expect_read("ARL_REG_CPL_BASE_HI", 32'h6666_6606);
    expect_read("ARL_REG_CPL_SIZE", 32'h0000_0777);
    expect_read("ARL_REG_CPL_PROD", 32'h0000_00AA);
    expect_read("ARL_REG_CPL_CONS", 32'h0000_0088);

    // Host error sources, response codes and address
    expect_equal(header("ARL_AXI_RESP_SLVERR"), AxiRespSlvErr, "ARL_AXI_RESP_SLVERR");
    expect_equal(header("ARL_AXI_RESP_DECERR"), AxiRespDecErr, "ARL_AXI_RESP_DECERR");
    pulse_error(ErrRingFetch, AxiRespSlvErr, 64'h0123_4567_89AB_CDE0);
    reg_read(header("ARL_REG_ERR_STATUS"), value);
    expect_equal(value, header("ARL_ERR_RING_FETCH") | (header("ARL_AXI_RESP_SLVERR") << header(
                 "ARL_ERR_RESP_SHIFT")), "ERR_STATUS after a ring fetch error");
    expect_equal(field(value, "ARL_ERR_RESP_MASK", "ARL_ERR_RESP_SHIFT"), AxiRespSlvErr,
                 "ERR_STATUS response");
    expect_read("ARL_REG_ERR_ADDR_LO", 32'h89AB_CDE0);
    expect_read("ARL_REG_ERR_ADDR_HI", 32'h0123_4567);
    reg_write(header("ARL_REG_ERR_STATUS"), 32'hFFFF_FFFF);
    expect_read("ARL_REG_ERR_STATUS", 0);
    pulse_error(ErrListFetch, AxiRespDecErr, 64'h0000_0010_0000_0100);
    reg_read(header("ARL_REG_ERR_STATUS"), value);
    expect_equal(value, header("ARL_ERR_LIST_FETCH") | header("ARL_ERR_RESP_MASK"),
                 "ERR_STATUS after a list fetch error with DECERR");
    reg_write(header("ARL_REG_ERR_STATUS"), 32'hFFFF_FFFF);
    pulse_error(ErrCompletionWrite, AxiRespSlvErr, 64'h0);
    reg_read(header("ARL_REG_ERR_STATUS"), value);
    expect_equal(value & ~header("ARL_ERR_RESP_MASK"), header("ARL_ERR_CPL_WRITE"),
                 "ERR_STATUS after a completion write error");
    reg_write(header("ARL_REG_ERR_STATUS"), 32'hFFFF_FFFF);
    reg_write(header("ARL_REG_IRQ_STATUS"), 32'hFFFF_FFFF);

    // Read beat with an unknown ID
    pulse_unknown_rid();
    expect_read("ARL_REG_ERR_STATUS", header("ARL_ERR_UNKNOWN_RID"));
    expect_read("ARL_REG_IRQ_STATUS", header("ARL_IRQ_ERROR"));
    reg_write(header("ARL_REG_ERR_STATUS"), 32'hFFFF_FFFF);
    reg_write(header("ARL_REG_IRQ_STATUS"), 32'hFFFF_FFFF);
    expect_read("ARL_REG_ERR_STATUS", 0);

    // ECC counters with different counts
    begin
      ecc_event_t [EccSources-1:0] events;
      events = '0;
      events[0].corrected = 1'b1;
      events[4].corrected = 1'b1;
      events[7].corrected = 1'b1;
      events[9].uncorrectable = 1'b1;
      reg_write(header("ARL_REG_ECC_CORRECTED"), 0);
      reg_write(header("ARL_REG_ECC_UNCORRECTABLE"), 0);
      drive_events(events, 5);
      expect_read("ARL_REG_ECC_CORRECTED", 15);
      expect_read("ARL_REG_ECC_UNCORRECTABLE", 5);
    end

    // Statistics snapshot
    reg_write(header("ARL_REG_STATS_CTRL"), 32'h0001_FFFF);
    expect_equal(snapshot_requests, 1, "snapshot requests after a STATS_CTRL write");
    expect_equal(last_request_vrf, header("ARL_STATS_CTRL_VRF_MASK"), "snapshot request VRF");
    expect_equal(last_request_clear, 1'b1, "snapshot request clear");
    expect_read("ARL_REG_STATS_CTRL", header("ARL_STATS_CTRL_BUSY") | header("ARL_STATS_CTRL_CLEAR")
                | header("ARL_STATS_CTRL_VRF_MASK"));
    answer_snapshot(64'h0102_0304_0506_0708, 64'h1112_1314_1516_1718, 1'b1);
    expect_read("ARL_REG_STATS_CTRL", header("ARL_STATS_CTRL_ERROR") | header("ARL_STATS_CTRL_CLEAR")
                | header("ARL_STATS_CTRL_VRF_MASK"));
    expect_read("ARL_REG_STATS_LOOKUPS_LO", 32'h0506_0708);
    expect_read("ARL_REG_STATS_LOOKUPS_HI", 32'h0102_0304);
    expect_read("ARL_REG_STATS_DEFAULT_LO", 32'h1516_1718);
    expect_read("ARL_REG_STATS_DEFAULT_HI", 32'h1112_1314);
    reg_write(header("ARL_REG_STATS_CTRL"), 32'h0000_0ABC);
    expect_equal(last_request_vrf, 12'hABC, "snapshot request VRF of a second read");
    expect_equal(last_request_clear, 1'b0, "snapshot request clear of a second read");
    answer_snapshot(64'h2, 64'h1, 1'b0);
    expect_read("ARL_REG_STATS_CTRL", 32'h0000_0ABC & header("ARL_STATS_CTRL_VRF_MASK"));

    // Spare occupancy, each level with its own count, then every bit of the counts set
    @(negedge clk);
    alloc_regs_stats.level_blocks[0] = 14'd101;
    alloc_regs_stats.level_blocks[1] = 14'd202;
    alloc_regs_stats.level_blocks[2] = 14'd303;
    alloc_regs_stats.total_blocks = 14'd606;
    alloc_regs_stats.free_pages = 7'd9;
    repeat (3) @(negedge clk);
    alloc_regs_stats.level_blocks[0] = 14'd11;
    alloc_regs_stats.level_blocks[1] = 14'd22;
    alloc_regs_stats.level_blocks[2] = 14'd33;
    alloc_regs_stats.total_blocks = 14'd66;
    repeat (3) @(negedge clk);
    for (int level = 1; level <= 3; level++) begin
      reg_read(header_at("ARL_REG_SPARE_LEVEL", level), value);
      expect_equal(field(value, "ARL_SPARE_BLOCKS_MASK"), 11 * level, $sformatf(
                   "SPARE_LEVEL(%0d) blocks", level));
      expect_equal(field(value, "ARL_SPARE_HIGH_WATER_MASK", "ARL_SPARE_HIGH_WATER_SHIFT"),
                   101 * level, $sformatf("SPARE_LEVEL(%0d) high-water mark", level));
    end
    reg_read(header("ARL_REG_SPARE_TOTAL"), value);
    expect_equal(field(value, "ARL_SPARE_BLOCKS_MASK"), 66, "SPARE_TOTAL blocks");
    expect_equal(field(value, "ARL_SPARE_HIGH_WATER_MASK", "ARL_SPARE_HIGH_WATER_SHIFT"), 606,
                 "SPARE_TOTAL high-water mark");
    expect_read("ARL_REG_SPARE_FREE_PAGES", 9);
    reg_write(header_at("ARL_REG_SPARE_LEVEL", 2), 0);
    reg_read(header_at("ARL_REG_SPARE_LEVEL", 2), value);
    expect_equal(field(value, "ARL_SPARE_HIGH_WATER_MASK", "ARL_SPARE_HIGH_WATER_SHIFT"), 22,
                 "SPARE_LEVEL(2) high-water mark after its write");
    reg_read(header_at("ARL_REG_SPARE_LEVEL", 1), value);
    expect_equal(field(value, "ARL_SPARE_HIGH_WATER_MASK", "ARL_SPARE_HIGH_WATER_SHIFT"), 101,
                 "SPARE_LEVEL(1) high-water mark after a write to level 2");
    @(negedge clk);
    alloc_regs_stats.level_blocks = '1;
    alloc_regs_stats.total_blocks = '1;
    alloc_regs_stats.free_pages = '1;
    repeat (3) @(negedge clk);
    for (int level = 1; level <= 3; level++) begin
      expect_read($sformatf("ARL_REG_SPARE_LEVEL(%0d)", level), header("ARL_SPARE_BLOCKS_MASK") | header(
                  "ARL_SPARE_HIGH_WATER_MASK"));
    end
    expect_read("ARL_REG_SPARE_TOTAL", header("ARL_SPARE_BLOCKS_MASK") | header(
                "ARL_SPARE_HIGH_WATER_MASK"));
    expect_read("ARL_REG_SPARE_FREE_PAGES", header("ARL_SPARE_FREE_PAGES_MASK"));

    // Scrubber pass count, position and seek
    scrub_status = '{passes: 32'h0000_0321, position: '{table_id: table_id_t'(8'h93), addr: 24'h00_1234}};
    expect_read("ARL_REG_SCRUB_PASSES", 32'h0000_0321);
    reg_read(header("ARL_REG_SCRUB_POSITION"), value);
    expect_equal(field(value, "ARL_SCRUB_POSITION_TABLE_MASK", "ARL_SCRUB_POSITION_TABLE_SHIFT"),
                 8'h93, "SCRUB_POSITION table");
    expect_equal(field(value, "ARL_SCRUB_POSITION_ADDR_MASK"), 24'h00_1234, "SCRUB_POSITION address");
    scrub_status.position = '1;
    expect_read("ARL_REG_SCRUB_POSITION", header("ARL_SCRUB_POSITION_TABLE_MASK") | header(
                "ARL_SCRUB_POSITION_ADDR_MASK"));
    scrub_status.position = '{table_id: table_id_t'(8'h82), addr: 24'h00_0000};
    fork
      reg_write(header("ARL_REG_SCRUB_POSITION"), (32'h80 << header(
                "ARL_SCRUB_POSITION_TABLE_SHIFT")) | 32'h00_0040);
      begin
        int unsigned waited = 0;
        do begin
          @(negedge clk);
          #4;
          waited++;
        end while (!scrub_seek && waited < 50);
        checks++;
        if (!scrub_seek) fail("no seek pulse for a SCRUB_POSITION write");
        else expect_equal(scrub_seek_target, 32'h8000_0040, "seek target");
      end
    join

    // Error log: one entry more than it holds, each source, then every field bit set
    reg_write(header("ARL_REG_ELOG_STATUS"), 0);
    for (int n = 0; n <= header("ARL_ELOG_ENTRIES"); n++) begin
      log_event(n % 2 == 1, ecc_source_e'(n % 3), 8'(8'h20 + n), 24'(24'h10_0000 + n));
    end
    reg_read(header("ARL_REG_ELOG_STATUS"), value);
    expect_equal(field(value, "ARL_ELOG_STATUS_COUNT_MASK"), ErrorLogEntries, "ELOG_STATUS count");
    expect_equal(value & header("ARL_ELOG_STATUS_OVERFLOW"), header("ARL_ELOG_STATUS_OVERFLOW"),
                 "ELOG_STATUS overflow");
    expect_equal(value & ~(header("ARL_ELOG_STATUS_COUNT_MASK") | header("ARL_ELOG_STATUS_OVERFLOW")), 0,
                 "ELOG_STATUS bits outside its fields");
    expect_equal(header("ARL_ELOG_ENTRIES"), ErrorLogEntries, "ARL_ELOG_ENTRIES against the RTL");
    expect_equal(header("ARL_ELOG_SOURCE_LOOKUP"), EccSourceLookup, "ARL_ELOG_SOURCE_LOOKUP");
    expect_equal(header("ARL_ELOG_SOURCE_UPDATE"), EccSourceUpdate, "ARL_ELOG_SOURCE_UPDATE");
    expect_equal(header("ARL_ELOG_SOURCE_SCRUB"), EccSourceScrub, "ARL_ELOG_SOURCE_SCRUB");
    for (int entry = 0; entry < header("ARL_ELOG_ENTRIES"); entry++) begin
      int unsigned n;
      n = header("ARL_ELOG_ENTRIES") - entry;
      reg_read(header_at("ARL_REG_ELOG_INFO", entry), value);
      expected = header("ARL_ELOG_INFO_VALID") | ((n % 2 == 1) ? header(
          "ARL_ELOG_INFO_UNCORRECTABLE") : 0) | ((32'(n % 3) << header("ARL_ELOG_INFO_SOURCE_SHIFT"))
          & header("ARL_ELOG_INFO_SOURCE_MASK")) | ((32'(8'h20 + n) << header(
          "ARL_ELOG_INFO_TABLE_SHIFT")) & header("ARL_ELOG_INFO_TABLE_MASK"));
      expect_equal(value, expected, $sformatf("ELOG_INFO(%0d)", entry));
      reg_read(header_at("ARL_REG_ELOG_ADDR", entry), value);
      expect_equal(value, 32'(24'h10_0000 + n) & header("ARL_ELOG_ADDR_MASK"), $sformatf(
                   "ELOG_ADDR(%0d)", entry));
    end
    reg_write(header("ARL_REG_ELOG_STATUS"), 0);
    expect_read("ARL_REG_ELOG_STATUS", 0);
    log_event(1'b1, ecc_source_e'(2'd3), 8'hFF, 24'hFF_FFFF);
    expect_read("ARL_REG_ELOG_INFO(0)", header("ARL_ELOG_INFO_VALID") | header(
                "ARL_ELOG_INFO_UNCORRECTABLE") | header("ARL_ELOG_INFO_SOURCE_MASK") | header(
                "ARL_ELOG_INFO_TABLE_MASK"));
    expect_read("ARL_REG_ELOG_ADDR(0)", header("ARL_ELOG_ADDR_MASK"));

    // Every register holds something that is not zero, then the whole port is read. Every
    // offset of the header must read that value again, and no other offset may read anything.
    reg_write(header("ARL_REG_STATS_CTRL"), 32'h0000_0123);
    answer_snapshot(64'h0A0B_0C0D_0E0F_1011, 64'h1213_1415_1617_1819, 1'b0);
    pulse_completion();
    pulse_error(ErrRingFetch, AxiRespSlvErr, 64'h0000_0001_0000_0001);
    reg_write(header("ARL_REG_IRQ_ENABLE"), header("ARL_IRQ_COMPLETION"));
    reg_write(header("ARL_REG_CTRL"), header("ARL_CTRL_ENABLE"));
    cp_regs_status.halted = 1'b1;
    for (int n = 0; n < header("ARL_ELOG_ENTRIES"); n++) begin
      log_event(1'b0, EccSourceScrub, 8'(8'h40 + n), 24'(n + 1));
    end
    foreach (register_offset[register]) begin
      reg_read(register_offset[register], value);
      readback[register] = value;
      checks++;
      if (value == '0) fail($sformatf("%s at %h reads zero with every input driven", register,
                                      register_offset[register]));
    end
    for (int word = 0; word < RegSpaceWords; word++) begin
      logic named;
      reg_read(32'(4 * word), value);
      named = 1'b0;
      foreach (register_offset[register]) begin
        if (register_offset[register] == 32'(4 * word)) begin
          named = 1'b1;
          expect_equal(value, readback[register], $sformatf("%s read again in the sweep", register));
        end
      end
      checks++;
      if (!named && value != '0) begin
        fail($sformatf("offset %h reads %h but the header names no register there", 4 * word, value));
      end
    end

    // Every register entry of the header was used by a check above
    if (header_values.first(name)) begin
      do begin
        checks++;
        if (in_register_group(name) && !header_used.exists(name)) begin
          fail($sformatf("%s of sw/arl_lpm.h is not checked against the RTL", name));
        end
      end while (header_values.next(name));
    end

    $display("%0d header values, %0d register offsets, %0d checks, %0d word offsets swept",
             header_values.size(), register_offset.size(), checks, RegSpaceWords);
    if (failures == 0) begin
      $display("TEST PASSED header");
      $finish;
    end else begin
      $display("TEST FAILED header: %0d mismatches", failures);
      $fatal(1);
    end
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("TEST FAILED header: watchdog");
    $fatal(1);
  end

endmodule
