// Read and write fault cases of the command processor unit test, included in arl_tb_cmd_proc

  localparam int unsigned ListReadId = 1;
  // RID 4 names no read of the block, and XORed into RID 0 or 1 it names none either
  localparam int unsigned FaultIdFlip = 4;

  // Set while the host model breaks AXI4 on purpose. It picks the instance of the AXI manager
  // checker that runs (see the binds below the module), and it changes only during a reset.
  logic host_breaks_axi = 1'b0;

  // Read address cycles, and the list burst whose last beat is sent with a wrong ID
  int unsigned read_address_cycles = 0;
  logic flip_next_list_burst = 1'b0;
  longint unsigned flipped_beat_addr = 0;
  int unsigned reports_at_reset = 0;

  always @(negedge clk) begin
    if (rst_n && m_axi_arvalid) read_address_cycles++;
    if (rst_n && flip_next_list_burst && m_axi_arvalid && m_axi_arready
        && m_axi_arid == 4'(ListReadId)) begin
      flipped_beat_addr = m_axi_araddr + 16 * m_axi_arlen;
      u_host.last_id_flip = FaultIdFlip;
      flip_next_list_burst = 1'b0;
    end
  end

  // Reset of the block and of the host interconnect, after which the registers are set up again
  // and every model starts empty. We hold the register bus so that no access spans the reset,
  // and stop the completion consumer first so that it writes no stale CPL_CONS afterwards.
  task automatic reset_block(input logic breaks_axi);
    /*verilator no_inline_task*/
    longint unsigned start;
    start = cycle;
    while ((done_line.size() != 0 || outstanding != 0 || walker_busy
            || release_answers.size() != 0 || pending_reports.size() != 0)
           && cycle - start < 2000) begin
      @(negedge clk);
    end
    if (done_line.size() != 0 || outstanding != 0 || walker_busy
        || release_answers.size() != 0) begin
      fail("slot, update or release still in flight at the reset");
    end
    consume = 1'b0;
    repeat (200) @(negedge clk);
    bus.get(1);
    rst_n = 1'b0;
    all_init_done = 1'b0;
    repeat (4) @(negedge clk);
    host_breaks_axi = breaks_axi;
    expected_completions.delete();
    expected_slots.delete();
    expected_updates.delete();
    expected_releases.delete();
    slots_needed.delete();
    report_log.delete();
    group_reports.delete();
    pending_reports.delete();
    release_answers.delete();
    done_line.delete();
    u_host.clear_regions();
    u_host.last_id_flip = 0;
    u_host.bid_flip = 0;
    flip_next_list_burst = 1'b0;
    cmd_prod = 0;
    cpl_cons = 0;
    grants_seen = 0;
    dones_seen = 0;
    outstanding = 0;
    posted_in_group = 0;
    slots_expected_total = 0;
    reports_at_reset = reports_checked;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    bus.put(1);
    expect_read(RegStatus, 32'h0000_0018, "STATUS idle and quiet after the reset");
    expect_read(RegErrStatus, 32'h0, "ERR_STATUS after the reset");
    reg_write(RegCmdBaseLo, CmdBase[31:0]);
    reg_write(RegCmdBaseHi, CmdBase[63:32]);
    reg_write(RegCmdSize, CmdSize);
    reg_write(RegCplBaseLo, CplBase[31:0]);
    reg_write(RegCplBaseHi, CplBase[63:32]);
    reg_write(RegCplSize, CplSize);
    reg_write(RegIrqEnable, 32'h3);
    reg_write(arl_stats_pkg::RegSparePoolSize, PoolPages);
    reg_write(RegCtrl, 32'h1);
    repeat (20) @(negedge clk);
    all_init_done = 1'b1;
    consume = 1'b1;
  endtask

  // Ordinary commands, all completing
  task automatic normal_stream(input string what);
    /*verilator no_inline_task*/
    for (int n = 0; n < 10; n++) begin
      case ($urandom % 5)
        0: bulk(1 + $urandom % 8);
        1: commit(1'b0, 1 + $urandom % 3);
        2: update(CplDone);
        3: simple(OpCommit, CplDone);
        default: simple(OpFence, CplDone);
      endcase
    end
    wait_drained(what);
    expect_read(RegStatus, 32'h0000_0009, {what, ": STATUS"});
    expect_read(RegCmdCons, cmd_prod, {what, ": CMD_CONS"});
    expect_read(RegErrStatus, 32'h0, {what, ": ERR_STATUS"});
  endtask

  // Checks of a halt on the manager's own SLVERR beats: the command at CMD_CONS has not run, and
  // nothing was written to the host since the command before it completed
  task automatic expect_fault_halt(input string what, input logic [31:0] err_status,
                                   input longint unsigned err_addr, input logic [31:0] prod,
                                   input int unsigned writes);
    /*verilator no_inline_task*/
    logic [31:0] value;
    wait_halted(what);
    expect_read(RegErrStatus, err_status, {what, ": ERR_STATUS"});
    expect_read(RegErrAddrLo, err_addr[31:0], {what, ": ERR_ADDR_LO"});
    expect_read(RegErrAddrHi, err_addr[63:32], {what, ": ERR_ADDR_HI"});
    expect_read(RegCmdCons, cmd_prod - 1, {what, ": CMD_CONS"});
    reg_read(RegIrqStatus, value);
    if (!value[1]) fail({what, ": IRQ_STATUS.error clear"});
    if (!irq) fail({what, ": irq low"});
    repeat (300) @(negedge clk);
    expect_read(RegCplProd, prod, {what, ": CPL_PROD"});
    if (u_host.write_bursts != writes) fail({what, ": host memory written"});
    expect_read(RegStatus, 32'h0000_0003, {what, ": STATUS"});
  endtask

  // CTRL.resume after a read fault: the command is fetched again, every beat of it is the
  // manager's own, and no read address reaches the host
  task automatic resume_into_fault(input string what, input longint unsigned entry_addr,
                                   input logic [31:0] prod, input int unsigned writes);
    /*verilator no_inline_task*/
    int unsigned addresses_before;
    addresses_before = read_address_cycles;
    resume();
    expect_fault_halt({what, ", resumed"}, 32'h201, entry_addr, prod, writes);
    if (read_address_cycles != addresses_before) begin
      fail($sformatf(
           "%s, resumed: read address valid in %0d cycles",
           what,
           read_address_cycles - addresses_before
           ));
    end
  endtask

  // A beat with an ID that names no read, sent while no read is open, is reported and changes
  // nothing else
  task automatic stray_beat_while_idle();
    /*verilator no_inline_task*/
    logic [31:0] value;
    int unsigned strays_before;
    simple(OpFence, CplDone);
    wait_drained("before the stray beats");
    reg_write(RegIrqStatus, 32'h3);
    strays_before = u_host.stray_beats;
    u_host.inject_ids.push_back(9);
    u_host.inject_lasts.push_back(1'b1);
    u_host.inject_ids.push_back(0);
    u_host.inject_lasts.push_back(1'b0);
    repeat (200) begin
      if (u_host.stray_beats != strays_before + 2) @(negedge clk);
    end
    if (u_host.stray_beats != strays_before + 2) fail("stray beats not sent");
    if (axi_reads_open != 0) fail("stray beats sent with a read open");
    repeat (20) @(negedge clk);
    expect_read(RegErrStatus, 32'h8, "ERR_STATUS after stray beats with no read open");
    reg_read(RegIrqStatus, value);
    if (!value[1]) fail("stray beats with no read open: IRQ_STATUS.error clear");
    if (!irq) fail("stray beats with no read open: irq low");
    expect_read(RegStatus, 32'h0000_0009, "STATUS after stray beats with no read open");
    reg_write(RegErrStatus, 32'h8);
    reg_write(RegIrqStatus, 32'h2);
    normal_stream("commands after stray beats with no read open");
  endtask

  // The last beat of the ring read of a bulk load comes back with RID 4
  task automatic ring_read_fault();
    /*verilator no_inline_task*/
    longint unsigned entry_addr;
    logic [31:0] prod;
    int unsigned writes;
    simple(OpFence, CplDone);
    wait_drained("before the ring read fault");
    reg_read(RegCplProd, prod);
    writes = u_host.write_bursts;
    entry_addr = CmdBase + 64 * (cmd_prod % CmdSize);
    u_host.last_id_flip = FaultIdFlip;
    bulk(3);
    expect_fault_halt("ring read fault", 32'h209, entry_addr + 48, prod, writes);
    if (expected_slots.size() != 3) fail("ring read fault: the bulk load posted words");
    resume_into_fault("ring read fault", entry_addr, prod, writes);
  endtask

  // The last beat of the first list burst of a bulk load or a commit comes back with its RID
  // XORed with 4. A bulk load posts the entries before the one that holds that beat, and a
  // commit posts nothing.
  task automatic list_read_fault(input logic is_commit);
    /*verilator no_inline_task*/
    longint unsigned entry_addr;
    longint unsigned list_addr;
    logic [511:0] entry;
    logic [31:0] prod;
    int unsigned writes;
    int unsigned count;
    int unsigned kept;
    string what;
    what = is_commit ? "commit list read fault" : "bulk load list read fault";
    simple(OpFence, CplDone);
    wait_drained({"before the ", what});
    reg_read(RegCplProd, prod);
    writes = u_host.write_bursts;
    entry_addr = CmdBase + 64 * (cmd_prod % CmdSize);
    count = is_commit ? 3 : 6;
    list_addr = alloc_list(count);
    if (is_commit) begin
      for (int i = 0; i < count; i++) begin
        write_t write;
        write.table_id = 8'(16 * 3 + i);
        write.addr = 24'd555;
        write.data = random_word();
        put_list_entry(list_addr + 80 * i, write);
      end
      entry = command(OpCommit);
      entry[463:448] = '0;
    end else begin
      for (int i = 0; i < count; i++) begin
        write_t writes_one[$];
        writes_one.push_back(random_write());
        put_list_entry(list_addr + 80 * i, writes_one[0]);
        expect_slot(writes_one);
      end
      entry = command(OpBulkLoad);
    end
    entry[319:256] = list_addr;
    entry[351:320] = count;
    flip_next_list_burst = 1'b1;
    submit(entry, CplDone);
    repeat (20000) begin
      if (flip_next_list_burst) @(negedge clk);
    end
    expect_fault_halt(what, 32'h20A, flipped_beat_addr, prod, writes);
    if (flip_next_list_burst) fail({what, ": no list read seen"});
    // Entries before the one that holds the dropped beat came only from beats that fitted
    kept = int'((flipped_beat_addr - list_addr) / 80);
    if (!is_commit && expected_slots.size() != count - kept) begin
      fail($sformatf(
           "%s: %0d of %0d entries posted, expected %0d",
           what,
           count - expected_slots.size(),
           count,
           kept
           ));
    end
    $display("%s: beat %0d of the list dropped, %0d entries kept", what,
             (flipped_beat_addr - list_addr) / 16, is_commit ? 0 : kept);
    resume_into_fault(what, entry_addr, prod, writes);
  endtask

  // The response of a completion write comes back with BID 2. The manager's write fault answers
  // it with SLVERR, so the block halts as on a completion write error, with unknown_rid beside
  // it. A resume retries the write, which ends the same way without a write address, and quiet
  // stays clear with the enable at 0.
  task automatic completion_write_fault();
    /*verilator no_inline_task*/
    longint unsigned slot_addr;
    logic [31:0] prod;
    logic [31:0] value;
    int unsigned writes;
    simple(OpFence, CplDone);
    wait_drained("before the completion write fault");
    reg_read(RegCplProd, prod);
    slot_addr = CplBase + 16 * (prod % CplSize);
    writes = u_host.write_bursts;
    u_host.bid_flip = 2;
    simple(OpFence, CplDone);
    wait_halted("completion write fault");
    repeat (300) @(negedge clk);
    if (u_host.bid_flip != 0) fail("completion write fault: no response was sent");
    expect_read(RegErrStatus, 32'h20C, "completion write fault: ERR_STATUS");
    expect_read(RegErrAddrLo, slot_addr[31:0], "completion write fault: ERR_ADDR_LO");
    expect_read(RegErrAddrHi, slot_addr[63:32], "completion write fault: ERR_ADDR_HI");
    expect_read(RegCplProd, prod, "completion write fault: CPL_PROD");
    expect_read(RegStatus, 32'h0000_0003, "completion write fault: STATUS");
    reg_read(RegIrqStatus, value);
    if (!value[1]) fail("completion write fault: IRQ_STATUS.error clear");
    if (!irq) fail("completion write fault: irq low");
    writes = u_host.write_bursts;
    resume();
    repeat (300) @(negedge clk);
    wait_halted("completion write fault, resumed");
    expect_read(RegErrStatus, 32'h204, "completion write fault, resumed: ERR_STATUS");
    expect_read(RegErrAddrLo, slot_addr[31:0], "completion write fault, resumed: ERR_ADDR_LO");
    expect_read(RegCplProd, prod, "completion write fault, resumed: CPL_PROD");
    if (u_host.write_bursts != writes) fail("completion write fault, resumed: write address sent");
    reg_write(RegCtrl, 32'h0);
    repeat (300) @(negedge clk);
    reg_read(RegStatus, value);
    if (value[4]) fail("completion write fault: quiet with the enable at 0");
    reg_write(RegCtrl, 32'h1);
    $display("completion write fault: halted with ERR_STATUS 0x20C, halted again after the resume");
  endtask

  // Ring slots 3 and 4 lie on both sides of the 4 KB boundary at CplBase + 0x40, so a batch of
  // the two goes out as two one-beat bursts. The host answers the first with DECERR, and the
  // response of the second comes back with BID 2. The write fault answers the second with SLVERR,
  // but the completion write keeps its first error, so the block halts with ERR_STATUS 0x30C and
  // ERR_ADDR at slot 3.
  task automatic completion_write_fault_split();
    /*verilator no_inline_task*/
    longint unsigned slot_addr;
    logic [31:0] prod;
    logic [31:0] value;
    longint unsigned start;
    do begin
      simple(OpFence, CplDone);
      wait_drained("before the split completion write fault");
      reg_read(RegCplProd, prod);
    end while (prod % CplSize != 2);
    slot_addr = CplBase + 16 * 3;
    u_host.add_region(slot_addr, slot_addr + 16, 2'b11);

    // The write of slot 2 waits at AWREADY while the next two completions become ready
    u_host.hold_awready = 1'b1;
    simple(OpFence, CplDone);
    start = cycle;
    while (!m_axi_awvalid && cycle - start < 2000) @(negedge clk);
    if (!m_axi_awvalid) fail("split completion write fault: no write of slot 2");
    simple(OpFence, CplDone, 1'b1);
    simple(OpFence, CplDone);
    repeat (300) @(negedge clk);
    u_host.hold_awready = 1'b0;

    start = cycle;
    while (!(m_axi_bvalid && !u_host.b_stray_q && m_axi_bresp == 2'b11) && cycle - start < 2000) begin
      @(negedge clk);
    end
    if (m_axi_bresp != 2'b11) fail("split completion write fault: no DECERR response");
    u_host.bid_flip = 2;
    wait_halted("split completion write fault");
    repeat (300) @(negedge clk);
    if (u_host.bid_flip != 0) fail("split completion write fault: no second response was sent");
    expect_read(RegErrStatus, 32'h30C, "split completion write fault: ERR_STATUS");
    expect_read(RegErrAddrLo, slot_addr[31:0], "split completion write fault: ERR_ADDR_LO");
    expect_read(RegErrAddrHi, slot_addr[63:32], "split completion write fault: ERR_ADDR_HI");
    expect_read(RegCplProd, prod + 1, "split completion write fault: CPL_PROD");
    reg_read(RegStatus, value);
    if (value[4]) fail("split completion write fault: quiet");
    $display("split completion write fault: DECERR kept, ERR_STATUS 0x30C with ERR_ADDR at slot 3");
  endtask

  task automatic read_fault_cases();
    /*verilator no_inline_task*/
    reset_block(1'b1);
    stray_beat_while_idle();
    ring_read_fault();
    reset_block(1'b1);
    normal_stream("commands after the reset that ends the ring read fault");
    list_read_fault(1'b0);
    reset_block(1'b1);
    normal_stream("commands after the reset that ends the bulk load read fault");
    list_read_fault(1'b1);
    reset_block(1'b1);
    normal_stream("commands after the reset that ends the commit read fault");
    completion_write_fault();
    reset_block(1'b1);
    completion_write_fault_split();
    reset_block(1'b0);
    normal_stream("commands after the reset that ends the completion write fault");
    expect_read(RegCplProd, cmd_prod + reports_checked - reports_at_reset,
                "CPL_PROD after the read fault cases");
  endtask
