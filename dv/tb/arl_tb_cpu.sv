// Control CPU model: AXI4-Lite register manager, command and completion rings

// Testbench processes keep their own state in blocking variables.
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off MULTIDRIVEN */
/* verilator lint_off SYNCASYNCNET */

module arl_tb_cpu (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        irq,
    output logic [15:0] awaddr,
    output logic        awvalid,
    input  logic        awready,
    output logic [31:0] wdata,
    output logic [ 3:0] wstrb,
    output logic        wvalid,
    input  logic        wready,
    input  logic [ 1:0] bresp,
    input  logic        bvalid,
    output logic        bready,
    output logic [15:0] araddr,
    output logic        arvalid,
    input  logic        arready,
    input  logic [31:0] rdata,
    input  logic [ 1:0] rresp,
    input  logic        rvalid,
    output logic        rready
);

  import arl_pkg::*;
  import arl_tb_pkg::*;

  int unsigned cmd_prod;
  int unsigned cpl_seen;
  int unsigned cpl_cons;
  bit rings_ready = 0;
  longint unsigned init_low_cycle = 0;
  bit bus_busy = 0;
  logic [7:0] sent_opcode[int unsigned];
  completion_t completions[int unsigned];

  // Ring entries and commands: a completion is followed by its block reports
  int unsigned cpl_next_seq;
  int unsigned cmd_consumed;
  int reports_left = 0;
  arl_tb_command_record records[int unsigned];
  arl_tb_command_record reporting;
  bit expect_reports = 1;

  // Set before submit: the next command is an update that lookups may see
  int armed_slot[$];
  logic [7:0] armed_op[$];
  route_t armed_route[$];

  // Command window for the scoreboard: opened before the doorbell, closed
  // when the completion lands in host memory
  bit window_armed = 0;
  int unsigned window_seq;
  int window_grace = 0;

  initial begin
    awvalid = 1'b0;
    wvalid  = 1'b0;
    bready  = 1'b0;
    arvalid = 1'b0;
    rready  = 1'b0;
    awaddr  = '0;
    wdata   = '0;
    wstrb   = '0;
    araddr  = '0;
  end

  // Register access
  task automatic acquire_bus();
    /*verilator no_inline_task*/
    while (bus_busy) @(posedge clk);
    bus_busy = 1;
  endtask

  task automatic reg_write(logic [15:0] addr, logic [31:0] data);
    /*verilator no_inline_task*/
    bit address_done = 0;
    bit data_done = 0;
    int order = $urandom_range(2);
    acquire_bus();
    @(posedge clk);
    // Address first, data first, or both together
    if (order != 1) begin
      awaddr  <= addr;
      awvalid <= 1'b1;
    end
    if (order != 0) begin
      wdata  <= data;
      wstrb  <= 4'hF;
      wvalid <= 1'b1;
    end
    if (order != 2) begin
      @(posedge clk);
      if (awvalid && awready) address_done = 1;
      if (wvalid && wready) data_done = 1;
      if (address_done) awvalid <= 1'b0;
      if (data_done) wvalid <= 1'b0;
      if (order == 0) begin
        wdata  <= data;
        wstrb  <= 4'hF;
        wvalid <= 1'b1;
      end else begin
        awaddr  <= addr;
        awvalid <= 1'b1;
      end
    end
    while (!(address_done && data_done)) begin
      @(posedge clk);
      if (awvalid && awready) begin
        address_done = 1;
        awvalid <= 1'b0;
      end
      if (wvalid && wready) begin
        data_done = 1;
        wvalid <= 1'b0;
      end
    end
    bready <= 1'b1;
    do @(posedge clk); while (!bvalid);
    check(bresp == AxiOkay, $sformatf("register write %h: response %0d", addr, bresp));
    bready <= 1'b0;
    bus_busy = 0;
  endtask

  task automatic reg_read(logic [15:0] addr, output logic [31:0] data);
    /*verilator no_inline_task*/
    acquire_bus();
    araddr  <= addr;
    arvalid <= 1'b1;
    do @(posedge clk); while (!arready);
    arvalid <= 1'b0;
    rready  <= 1'b1;
    do @(posedge clk); while (!rvalid);
    data = rdata;
    check(rresp == AxiOkay, $sformatf("register read %h: response %0d", addr, rresp));
    rready <= 1'b0;
    bus_busy = 0;
  endtask

  // Read issued with arvalid already high at the moment reset is released
  task automatic reg_read_at_reset_release(logic [15:0] addr, output logic [31:0] data);
    acquire_bus();
    araddr  = addr;
    arvalid = 1'b1;
    do @(posedge clk); while (!arready);
    arvalid <= 1'b0;
    rready  <= 1'b1;
    do @(posedge clk); while (!rvalid);
    data = rdata;
    check(rresp == AxiOkay, $sformatf("register read %h: response %0d", addr, rresp));
    rready <= 1'b0;
    bus_busy = 0;
  endtask

  task automatic wait_init_done(int limit);
    /*verilator no_inline_task*/
    logic [31:0] status;
    int polls = 0;
    do begin
      longint unsigned started = cycle;
      reg_read(RegStatus, status);
      if (!status[0]) init_low_cycle = started;
      polls++;
      if (!status[0]) repeat (50) @(posedge clk);
    end while (!status[0] && polls < limit);
    if (!status[0]) begin
      report_error("STATUS.init_done never set");
      finish_test();
    end
  endtask

  // Ring setup after reset
  task automatic setup_rings();
    /*verilator no_inline_task*/
    logic [31:0] value;
    cmd_prod = 0;
    cmd_ring_base = CmdBase;
    cmd_ring_size = CmdSize;
    cpl_seen = 0;
    cpl_cons = 0;
    cpl_next_seq = 0;
    cmd_consumed = 0;
    reports_left = 0;
    records.delete();
    flight_seq.delete();
    flight_number.delete();
    flight_slot.delete();
    flight_op.delete();
    flight_route.delete();
    applied_number = update_number;
    sent_opcode.delete();
    completions.delete();
    for (int n = 0; n < CplSize; n++) host.write_line(CplBase + 16 * n, CplEmpty, '1);
    reg_write(RegCtrl, 32'h0);
    reg_write(RegCmdBaseLo, CmdBase[31:0]);
    reg_write(RegCmdBaseHi, CmdBase[63:32]);
    reg_write(RegCmdSize, CmdSize);
    reg_write(RegCmdProd, 0);
    reg_write(RegCplBaseLo, CplBase[31:0]);
    reg_write(RegCplBaseHi, CplBase[63:32]);
    reg_write(RegCplSize, CplSize);
    reg_write(RegCplCons, 0);
    reg_write(RegIrqEnable, 32'h7);
    reg_read(RegCmdBaseHi, value);
    check(value == CmdBase[63:32], $sformatf("CMD_BASE_HI reads %h", value));
    reg_read(RegCmdCons, value);
    check(value == 0, $sformatf("CMD_CONS after reset reads %0d", value));
    reg_read(RegCplProd, value);
    check(value == 0, $sformatf("CPL_PROD after reset reads %0d", value));
    reg_write(RegCtrl, 32'h1);
    rings_ready = 1;
  endtask

  // Command submission; the ring never holds more than it can
  task automatic submit(logic [511:0] entry, bit open_window, output int unsigned seq);
    /*verilator no_inline_task*/
    arl_tb_command_record record = new();
    while (cmd_prod - cmd_consumed >= cmd_ring_size) service(200);
    seq = cmd_prod;
    host.write_bytes64(cmd_entry_addr(seq), entry);
    sent_opcode[seq] = entry[7:0];
    record.seq = seq;
    record.opcode = entry[7:0];
    record.submit_cycle = cycle;
    records[seq] = record;
    foreach (armed_slot[n]) begin
      update_number++;
      flight_seq.push_back(seq);
      flight_number.push_back(update_number);
      flight_slot.push_back(armed_slot[n]);
      flight_op.push_back(armed_op[n]);
      flight_route.push_back(armed_route[n]);
    end
    armed_slot.delete();
    armed_op.delete();
    armed_route.delete();
    if (open_window) begin
      window_seq   = seq;
      window_armed = 1;
      window_open  = 1;
    end
    cmd_prod++;
    reg_write(RegCmdProd, cmd_prod);
  endtask

  // A command is finished once its completion and every report are in memory
  function automatic void finish_command(arl_tb_command_record record);
    completion_t completion;
    int unsigned seq = record.seq;
    record.complete = 1;
    record.complete_cycle = cycle;
    record.last_entry = cpl_seen;
    completion.seq = seq;
    completion.status = record.status;
    completion.opcode = record.opcode;
    completion.cycle = cycle;
    completions[seq] = completion;
    ledger.apply(record);
    while (flight_seq.size() > 0 && flight_seq[0] <= seq) begin
      if (flight_seq[0] == seq && record.status == CplDone) begin
        if (model_now != null) begin
          model_now.routes.apply_update(flight_slot[0], flight_op[0], flight_route[0]);
        end
      end
      applied_number = flight_number[0];
      void'(flight_seq.pop_front());
      void'(flight_number.pop_front());
      void'(flight_slot.pop_front());
      void'(flight_op.pop_front());
      void'(flight_route.pop_front());
    end
    if (window_armed && window_seq == seq) begin
      window_armed = 0;
      if (model_next != null) model_now = model_next;
      window_grace = 3;
    end
  endfunction

  function automatic void parse_entry(logic [127:0] entry);
    if (reports_left > 0) begin
      block_entry_t report = decode_block_entry(entry);
      check(entry[127:104] == '0 && entry[63:58] == '0 && entry[55:52] == '0 &&
            entry[31:18] == '0 && entry[15:13] == '0, $sformatf(
            "report %0d of command %0d reserved bits %h", reporting.reports.size(),
            reporting.seq, entry));
      reporting.reports.push_back(report);
      reports_left--;
      if (reports_left == 0) finish_command(reporting);
    end else begin
      int unsigned seq = cpl_next_seq;
      arl_tb_command_record record;
      check(entry[31:0] == seq, $sformatf("completion %0d carries seq %0d", seq, entry[31:0]));
      check(entry[127:65] == '0, $sformatf("completion %0d reserved bits %h", seq, entry));
      if (!expect_reports) begin
        check(entry[63:48] == '0, $sformatf("completion %0d reserved bits %h", seq, entry));
      end
      if (records.exists(seq)) begin
        record = records[seq];
        check(entry[47:40] == record.opcode, $sformatf(
              "completion %0d opcode %h, sent %h", seq, entry[47:40], record.opcode));
      end else begin
        report_error($sformatf("completion %0d for a command never sent", seq));
        record = new();
        record.seq = seq;
        record.opcode = entry[47:40];
        records[seq] = record;
    foreach (armed_slot[n]) begin
      update_number++;
      flight_seq.push_back(seq);
      flight_number.push_back(update_number);
      flight_slot.push_back(armed_slot[n]);
      flight_op.push_back(armed_op[n]);
      flight_route.push_back(armed_route[n]);
    end
    armed_slot.delete();
    armed_op.delete();
    armed_route.delete();
      end
      record.status = entry[39:32];
      record.report_count = int'(entry[63:48]);
      record.reports_lost = entry[64];
      cpl_next_seq++;
      if (record.report_count == 0) begin
        finish_command(record);
      end else begin
        reporting = record;
        reports_left = record.report_count;
      end
    end
    cpl_seen++;
  endfunction

  // Watch the completion ring every cycle
  always @(posedge clk) begin
    if (window_grace > 0) begin
      window_grace--;
      if (window_grace == 0) begin
        window_open = 0;
        model_next  = null;
      end
    end
    while (rst_n && rings_ready && cpl_seen - cpl_cons < CplSize &&
           host.read_line(cpl_entry_addr(cpl_seen)) != CplEmpty) begin
      parse_entry(host.read_line(cpl_entry_addr(cpl_seen)));
    end
  end

  // Interrupt service: acknowledge, consume completions, return ring space
  task automatic service(int wait_cycles);
    /*verilator no_inline_task*/
    logic [31:0] cause;
    logic [31:0] produced;
    for (int n = 0; n < wait_cycles && !irq; n++) @(posedge clk);
    if (!irq) return;
    reg_read(RegIrqStatus, cause);
    reg_write(RegIrqStatus, cause);
    if (cause[0]) begin
      reg_read(RegCplProd, produced);
      check(produced <= cpl_seen + 1, $sformatf(
            "CPL_PROD %0d ahead of completions seen %0d", produced, cpl_seen));
      while (cpl_cons < produced && cpl_cons < cpl_seen) begin
        host.write_line(cpl_entry_addr(cpl_cons), CplEmpty, '1);
        cpl_cons++;
      end
      while (records.exists(cmd_consumed) && records[cmd_consumed].complete &&
             records[cmd_consumed].last_entry < cpl_cons)
        cmd_consumed++;
      reg_write(RegCplCons, cpl_cons);
    end
  endtask

  task automatic wait_completion(int unsigned seq, int limit, output logic [7:0] status);
    /*verilator no_inline_task*/
    int waited = 0;
    status = 8'hFF;
    while (!completions.exists(
        seq
    ) && waited < limit) begin
      service(20);
      waited += 20;
    end
    // Nothing later can complete either, so stop here
    if (!completions.exists(seq)) begin
      report_error($sformatf("command %0d (opcode %h) never completed", seq, sent_opcode[seq]));
      finish_test();
    end
    status = completions[seq].status;
    // The completion interrupt must follow the entry
    for (int n = 0; n < 100 && cmd_consumed <= seq; n++) service(1);
    check(cmd_consumed > seq, $sformatf("no completion interrupt for command %0d", seq));
  endtask

  task automatic expect_completion(int unsigned seq, logic [7:0] expected, string what);
    /*verilator no_inline_task*/
    logic [7:0] status;
    wait_completion(seq, 60000, status);
    check(status == expected, $sformatf(
          "%s: command %0d completed with status %h, expected %h", what, seq, status, expected));
  endtask

  // Table-write list in host memory
  task automatic write_list(ref list_entry_t list[$], input int first, input int count,
                            output longint unsigned addr);
    /*verilator no_inline_task*/
    addr = host.allocate(80 * count);
    for (int n = 0; n < count; n++) host.write_list_entry(addr + 80 * n, list[first+n]);
  endtask

  task automatic bulk_load(ref list_entry_t list[$], input int chunk, input string what);
    /*verilator no_inline_task*/
    int unsigned seq;
    int unsigned sent[$];
    int first = 0;
    while (first < list.size()) begin
      int count = (list.size() - first < chunk) ? list.size() - first : chunk;
      longint unsigned addr;
      write_list(list, first, count, addr);
      submit(command_bulk_load(addr, count), 0, seq);
      sent.push_back(seq);
      first += count;
    end
    foreach (sent[n]) expect_completion(sent[n], CplDone, what);
  endtask

  // Reset drops every transfer in flight
  always @(negedge rst_n) begin
    rings_ready = 0;
    window_armed = 0;
    window_grace = 0;
    bus_busy = 0;
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    bready  <= 1'b0;
    arvalid <= 1'b0;
    rready  <= 1'b0;
  end

endmodule
