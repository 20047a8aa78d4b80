// AXI4 manager unit test: three read clients and the write client against the host memory model,
// which now and then returns a stray R beat whose ID names no client

// Testbench code: processes drive at the falling edge with blocking assignments, share counters
// between processes and keep plain integer arithmetic, so these style checks do not apply here.
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off MULTIDRIVENPROC */
/* verilator lint_off SYNCASYNCNET */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off UNUSEDSIGNAL */

module arl_tb_axi_manager;
  import arl_ctrl_pkg::*;

  localparam int unsigned ReadClients = 3;
  localparam int unsigned MaxBurstBeats = 16;
  localparam int unsigned ReadRequests = 120;
  localparam int unsigned WriteRequests = 60;
  localparam int unsigned LostBurstBeats = 4;
  localparam int unsigned LostBurstWait = 300;
  localparam longint unsigned WriteArea = 64'h0000_0008_0000_0000;
  localparam int unsigned WatchdogCycles = 400000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // Manager ports
  logic             [  ReadClients-1:0] client_axi_rd_req_valid;
  logic             [  ReadClients-1:0] axi_client_rd_req_ready;
  host_request_t    [  ReadClients-1:0] client_axi_rd_req;
  logic             [  ReadClients-1:0] axi_client_rd_beat_valid;
  host_read_beat_t                      axi_client_rd_beat;
  logic                                 client_axi_wr_req_valid;
  logic                                 axi_client_wr_req_ready;
  host_request_t                        client_axi_wr_req;
  logic                                 client_axi_wr_data_valid;
  logic                                 axi_client_wr_data_ready;
  logic             [HostDataWidth-1:0] client_axi_wr_data;
  logic                                 axi_client_wr_done_valid;
  host_write_done_t                     axi_client_wr_done;
  logic                                 axi_client_quiet;
  logic                                 axi_regs_unknown_rid;

  logic             [              3:0] m_axi_awid;
  logic             [             63:0] m_axi_awaddr;
  logic             [              7:0] m_axi_awlen;
  logic             [              2:0] m_axi_awsize;
  logic             [              1:0] m_axi_awburst;
  logic                                 m_axi_awvalid;
  logic                                 m_axi_awready;
  logic             [            127:0] m_axi_wdata;
  logic             [             15:0] m_axi_wstrb;
  logic                                 m_axi_wlast;
  logic                                 m_axi_wvalid;
  logic                                 m_axi_wready;
  logic             [              3:0] m_axi_bid;
  logic             [              1:0] m_axi_bresp;
  logic                                 m_axi_bvalid;
  logic                                 m_axi_bready;
  logic             [              3:0] m_axi_arid;
  logic             [             63:0] m_axi_araddr;
  logic             [              7:0] m_axi_arlen;
  logic             [              2:0] m_axi_arsize;
  logic             [              1:0] m_axi_arburst;
  logic                                 m_axi_arvalid;
  logic                                 m_axi_arready;
  logic             [              3:0] m_axi_rid;
  logic             [            127:0] m_axi_rdata;
  logic             [              1:0] m_axi_rresp;
  logic                                 m_axi_rlast;
  logic                                 m_axi_rvalid;
  logic                                 m_axi_rready;

  arl_axi_manager #(
      .ReadClients   (ReadClients),
      .MaxBurstBeats (MaxBurstBeats),
      .MaxOutstanding(8)
  ) u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .client_axi_rd_req_valid (client_axi_rd_req_valid),
      .axi_client_rd_req_ready (axi_client_rd_req_ready),
      .client_axi_rd_req       (client_axi_rd_req),
      .axi_client_rd_beat_valid(axi_client_rd_beat_valid),
      .axi_client_rd_beat      (axi_client_rd_beat),
      .client_axi_wr_req_valid (client_axi_wr_req_valid),
      .axi_client_wr_req_ready (axi_client_wr_req_ready),
      .client_axi_wr_req       (client_axi_wr_req),
      .client_axi_wr_data_valid(client_axi_wr_data_valid),
      .axi_client_wr_data_ready(axi_client_wr_data_ready),
      .client_axi_wr_data      (client_axi_wr_data),
      .axi_client_wr_done_valid(axi_client_wr_done_valid),
      .axi_client_wr_done      (axi_client_wr_done),
      .axi_client_quiet        (axi_client_quiet),
      .axi_regs_unknown_rid    (axi_regs_unknown_rid),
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

  // Expected traffic
  typedef struct {
    longint unsigned addr;
    logic [127:0] data;
    logic [1:0] resp;
  } beat_t;

  typedef struct {
    logic error;
    logic [1:0] resp;
    longint unsigned addr;
  } outcome_t;

  beat_t expected_beats[ReadClients][$];
  outcome_t expected_outcomes[$];
  logic [127:0] expected_memory[longint unsigned];
  int unsigned failures = 0;
  int unsigned read_requests_done[ReadClients];
  int unsigned read_error_beats = 0;
  int unsigned write_errors = 0;
  int unsigned write_requests_sent = 0;
  int unsigned outcomes_seen = 0;

  task automatic fail(input string why);
    /*verilator no_inline_task*/
    failures++;
    if (failures <= 10) $display("error: %s", why);
  endtask

  // Quiet model: no request offered, every accepted read beat returned at the port, every accepted
  // write beat sent and every write burst answered. Reads, writes or both pause now and then, so
  // that the manager goes quiet in the middle of the traffic, and so that a write response or a
  // read burst is at times the only transfer left open.
  logic hold_reads;
  logic hold_writes = 1'b0;
  longint unsigned read_beats_accepted = 0;
  longint unsigned read_beats_returned = 0;
  longint unsigned write_beats_accepted = 0;
  longint unsigned write_beats_sent = 0;
  longint unsigned write_bursts_accepted = 0;
  longint unsigned write_bursts_answered = 0;
  int unsigned quiet_checks = 0;
  int unsigned quiet_rises = 0;
  int unsigned quiet_low_reads_only = 0;
  int unsigned quiet_low_responses_only = 0;
  logic quiet_before = 1'b1;

  initial begin
    // Writes alone first
    hold_reads = 1'b1;
    wait (rst_n);
    repeat (1200) @(negedge clk);
    hold_reads = 1'b0;
    forever begin
      int unsigned mode;
      repeat (1500 + $urandom % 2000) @(negedge clk);
      mode = $urandom % 3;
      hold_reads = (mode != 1);
      hold_writes = (mode != 2);
      repeat (500 + $urandom % 300) @(negedge clk);
      hold_reads = 1'b0;
      hold_writes = 1'b0;
    end
  end

  initial begin
    // Quiet from reset on, before any request
    repeat (2) @(negedge clk);
    if (axi_client_quiet !== 1'b1) fail("manager not quiet in reset");
    wait (rst_n);
    @(negedge clk);
    if (axi_client_quiet !== 1'b1) fail("manager not quiet after reset");
    // The first sample falls in this cycle, because a client may offer its first request at this
    // falling edge and have it taken at the next rising edge
    forever begin
      logic expected;
      logic read_request;
      logic write_request;
      #4;
      read_request = |client_axi_rd_req_valid;
      write_request = client_axi_wr_req_valid;
      expected = !read_request && !write_request && (read_beats_accepted == read_beats_returned)
          && (write_beats_accepted == write_beats_sent)
          && (write_bursts_accepted == write_bursts_answered);
      if (axi_client_quiet !== expected) begin
        fail($sformatf(
             "quiet %0b, expected %0b (read beats %0d of %0d, write beats %0d of %0d, bursts %0d of %0d)",
             axi_client_quiet, expected, read_beats_returned, read_beats_accepted, write_beats_sent,
             write_beats_accepted, write_bursts_answered, write_bursts_accepted));
      end
      quiet_checks++;
      if (expected && !quiet_before) quiet_rises++;
      if (!read_request && !write_request && (write_beats_accepted == write_beats_sent)) begin
        if ((read_beats_accepted != read_beats_returned)
            && (write_bursts_accepted == write_bursts_answered)) begin
          quiet_low_reads_only++;
        end
        if ((read_beats_accepted == read_beats_returned)
            && (write_bursts_accepted != write_bursts_answered)) begin
          quiet_low_responses_only++;
        end
      end
      quiet_before = expected;

      // This cycle's handshakes, taken at the next rising edge
      for (int c = 0; c < ReadClients; c++) begin
        if (client_axi_rd_req_valid[c] && axi_client_rd_req_ready[c]) begin
          read_beats_accepted += client_axi_rd_req[c].beats;
        end
      end
      if (m_axi_rvalid && m_axi_rready && m_axi_rid < ReadClients) read_beats_returned++;
      if (client_axi_wr_req_valid && axi_client_wr_req_ready) begin
        write_beats_accepted += client_axi_wr_req.beats;
      end
      if (m_axi_wvalid && m_axi_wready) write_beats_sent++;
      if (m_axi_awvalid && m_axi_awready) write_bursts_accepted++;
      if (m_axi_bvalid && m_axi_bready) write_bursts_answered++;
      @(negedge clk);
    end
  end

  // Stray beats: each is reported in the next cycle and in no other
  logic stray_taken_before = 1'b0;
  int unsigned unknown_rid_reports = 0;

  always @(negedge clk) begin
    if (rst_n) begin
      if (axi_regs_unknown_rid !== stray_taken_before) begin
        fail($sformatf("unknown RID report %b, expected %b", axi_regs_unknown_rid,
                       stray_taken_before));
      end
      if (axi_regs_unknown_rid) unknown_rid_reports++;
      stray_taken_before = m_axi_rvalid && m_axi_rready && (m_axi_rid >= ReadClients);
    end
  end

  // Read area per client: a random page, often starting near its end
  function automatic longint unsigned pick_read_addr(int unsigned client);
    longint unsigned page;
    longint unsigned offset;
    page   = 64'h0000_0001_0000_0000 * (client + 1) + 64'(($urandom % 64) * 4096);
    offset = ($urandom % 2) ? 64'(4096 - 16 * (1 + $urandom % 24)) : 64'(16 * ($urandom % 256));
    return page + offset;
  endfunction

  function automatic int unsigned pick_beats();
    case ($urandom % 4)
      0: return 1 + $urandom % 4;
      1: return 1 + $urandom % 40;
      2: return 1 + $urandom % 256;
      default: return 256;
    endcase
  endfunction

  // Read client stimulus
  for (genvar c = 0; c < ReadClients; c++) begin : g_reader
    initial begin
      client_axi_rd_req_valid[c] = 1'b0;
      client_axi_rd_req[c] = '0;
      read_requests_done[c] = 0;
      wait (rst_n);
      for (int n = 0; n < ReadRequests; n++) begin
        longint unsigned addr;
        int unsigned beats;
        addr  = pick_read_addr(c);
        beats = pick_beats();
        for (int b = 0; b < beats; b++) begin
          beat_t beat;
          beat.addr = addr + 16 * b;
          beat.data = u_host.peek(beat.addr);
          beat.resp = u_host.resp_at(beat.addr);
          expected_beats[c].push_back(beat);
        end
        repeat (1 + $urandom % 6) @(negedge clk);
        while (hold_reads) @(negedge clk);
        client_axi_rd_req_valid[c] = 1'b1;
        client_axi_rd_req[c].addr  = addr;
        client_axi_rd_req[c].beats = RequestBeatsWidth'(beats);
        while (!axi_client_rd_req_ready[c]) @(negedge clk);
        @(negedge clk);
        client_axi_rd_req_valid[c] = 1'b0;
        client_axi_rd_req[c] = '0;
        read_requests_done[c]++;
      end
    end

    always @(negedge clk) begin
      if (rst_n && axi_client_rd_beat_valid[c]) begin
        if (expected_beats[c].size() == 0) begin
          fail($sformatf("client %0d: unexpected beat at %h", c, axi_client_rd_beat.addr));
        end else begin
          beat_t beat;
          beat = expected_beats[c].pop_front();
          if (axi_client_rd_beat.addr != beat.addr) begin
            fail($sformatf(
                 "client %0d: beat address %h, expected %h", c, axi_client_rd_beat.addr, beat.addr
                 ));
          end
          if (axi_client_rd_beat.resp != beat.resp ||
              axi_client_rd_beat.error != (beat.resp[1] == 1'b1)) begin
            fail($sformatf(
                 "client %0d: beat %h resp %0d error %0d, expected resp %0d",
                 c,
                 beat.addr,
                 axi_client_rd_beat.resp,
                 axi_client_rd_beat.error,
                 beat.resp
                 ));
          end
          if (beat.resp == 2'b00 && axi_client_rd_beat.data != beat.data) begin
            fail($sformatf("client %0d: beat %h data mismatch", c, beat.addr));
          end
          if (beat.resp[1]) read_error_beats++;
        end
      end
    end
  end

  // Write client stimulus, with outcomes from our own burst split of each request
  logic [127:0] write_data_queue[$];

  initial begin
    client_axi_wr_req_valid = 1'b0;
    client_axi_wr_req = '0;
    wait (rst_n);
    for (int n = 0; n < WriteRequests; n++) begin
      longint unsigned addr;
      int unsigned beats;
      int unsigned done_beats;
      outcome_t outcome;
      addr = WriteArea + 64'(($urandom % 16) * 4096)
          + (($urandom % 2) ? 64'(4096 - 16 * (1 + $urandom % 20)) : 64'(16 * ($urandom % 256)));
      beats = 1 + $urandom % 64;
      outcome = '{error: 1'b0, resp: 2'b00, addr: 0};
      done_beats = 0;
      while (done_beats < beats) begin
        longint unsigned burst_addr;
        int unsigned to_page;
        int unsigned burst;
        logic [1:0] burst_resp;
        burst_addr = addr + 16 * done_beats;
        to_page = (4096 - int'(burst_addr % 4096)) / 16;
        burst = beats - done_beats;
        if (burst > to_page) burst = to_page;
        if (burst > MaxBurstBeats) burst = MaxBurstBeats;
        burst_resp = 2'b00;
        for (int b = 0; b < burst; b++) begin
          if (burst_resp == 2'b00) burst_resp = u_host.resp_at(burst_addr + 16 * b);
        end
        for (int b = 0; b < burst; b++) begin
          logic [127:0] data;
          data = {$urandom, $urandom, $urandom, $urandom};
          write_data_queue.push_back(data);
          if (burst_resp == 2'b00) expected_memory[burst_addr+16*b] = data;
        end
        if (burst_resp != 2'b00 && !outcome.error) begin
          outcome = '{error: 1'b1, resp: burst_resp, addr: burst_addr};
        end
        done_beats += burst;
      end
      expected_outcomes.push_back(outcome);
      repeat (1 + $urandom % 8) @(negedge clk);
      // Now and then the previous request is answered first, which leaves its last write
      // response as the only thing open
      if ($urandom % 3 == 0) while (outcomes_seen != write_requests_sent) @(negedge clk);
      while (hold_writes) @(negedge clk);
      client_axi_wr_req_valid = 1'b1;
      client_axi_wr_req.addr  = addr;
      client_axi_wr_req.beats = RequestBeatsWidth'(beats);
      while (!axi_client_wr_req_ready) @(negedge clk);
      @(negedge clk);
      client_axi_wr_req_valid = 1'b0;
      write_requests_sent++;
    end
  end

  // Write data with random gaps. Offers change at the falling edge and the handshake is sampled
  // just before the rising edge, when ready has settled.
  initial begin
    logic taken;
    taken = 1'b0;
    client_axi_wr_data_valid = 1'b0;
    client_axi_wr_data = '0;
    wait (rst_n);
    forever begin
      @(negedge clk);
      if (taken) begin
        void'(write_data_queue.pop_front());
        client_axi_wr_data_valid = 1'b0;
      end
      if (!client_axi_wr_data_valid && write_data_queue.size() > 0 && ($urandom % 4) != 0) begin
        client_axi_wr_data_valid = 1'b1;
        client_axi_wr_data = write_data_queue[0];
      end
      #4;
      taken = client_axi_wr_data_valid && axi_client_wr_data_ready;
    end
  end

  always @(negedge clk) begin
    if (rst_n && axi_client_wr_done_valid) begin
      outcomes_seen++;
      if (expected_outcomes.size() == 0) begin
        fail("unexpected write outcome");
      end else begin
        outcome_t outcome;
        outcome = expected_outcomes.pop_front();
        if (axi_client_wr_done.error != outcome.error ||
            (outcome.error && (axi_client_wr_done.resp != outcome.resp ||
                               axi_client_wr_done.addr != outcome.addr))) begin
          fail($sformatf(
               "write outcome error %0d resp %0d addr %h, expected %0d %0d %h",
               axi_client_wr_done.error,
               axi_client_wr_done.resp,
               axi_client_wr_done.addr,
               outcome.error,
               outcome.resp,
               outcome.addr
               ));
        end
        if (outcome.error) write_errors++;
      end
    end
  end

  // Sequence, watchdog and verdict
  initial begin
    int unsigned seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    u_host.stall_percent = 30;
    u_host.min_latency   = 1;
    u_host.max_latency   = 60;
    u_host.stray_percent = 2;
    u_host.stray_first_id = ReadClients;
    // Error regions: one small range in each read area and two in the write area
    for (int c = 0; c < ReadClients; c++) begin
      for (int page = 0; page < 64; page += 9) begin
        longint unsigned base;
        base = 64'h0000_0001_0000_0000 * (c + 1) + 64'(page * 4096) + 64'h7C0;
        u_host.add_region(base, base + 64'h40, (page % 2) ? 2'b10 : 2'b11);
      end
    end
    for (int page = 0; page < 16; page += 5) begin
      u_host.add_region(WriteArea + 64'(page * 4096) + 64'hFE0,
                        WriteArea + 64'(page * 4096) + 64'h1010, 2'b10);
      u_host.add_region(WriteArea + 64'(page * 4096) + 64'h400,
                        WriteArea + 64'(page * 4096) + 64'h410, 2'b11);
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
  end

  initial begin
    int unsigned cycles;
    cycles = 0;
    wait (rst_n);
    while (cycles < WatchdogCycles) begin
      @(posedge clk);
      cycles++;
      begin
        logic reads_done;
        reads_done = 1'b1;
        for (int c = 0; c < ReadClients; c++) begin
          if (read_requests_done[c] != ReadRequests || expected_beats[c].size() != 0) begin
            reads_done = 1'b0;
          end
        end
        if (reads_done && write_requests_sent == WriteRequests && expected_outcomes.size() == 0
            && write_data_queue.size() == 0) begin
          break;
        end
      end
    end
    repeat (10) @(posedge clk);
    if (cycles >= WatchdogCycles) fail("watchdog: traffic did not finish");
    foreach (expected_memory[addr]) begin
      if (u_host.peek(addr) != expected_memory[addr]) begin
        fail($sformatf("memory at %h not written as expected", addr));
      end
    end
    if (u_host.protocol_errors != 0) fail("host memory saw protocol errors");
    if (u_host.max_reads_outstanding < 4) begin
      fail($sformatf("only %0d reads outstanding at most", u_host.max_reads_outstanding));
    end
    if (u_host.read_bursts <= 2 * ReadRequests) fail("requests were not split into bursts");
    if (read_error_beats == 0 || write_errors == 0) fail("error responses were not exercised");
    if (outcomes_seen != WriteRequests) fail("write outcome count wrong");
    if (unknown_rid_reports != u_host.stray_beats) begin
      fail($sformatf("%0d unknown RID reports for %0d stray beats", unknown_rid_reports,
                     u_host.stray_beats));
    end
    if (u_host.stray_beats < 50 || u_host.stray_last_beats < 20
        || u_host.stray_inside_bursts < 20) begin
      fail($sformatf("too few stray beats: %0d, %0d with RLAST, %0d inside a burst",
                     u_host.stray_beats, u_host.stray_last_beats, u_host.stray_inside_bursts));
    end
    if (!axi_client_quiet) fail("manager not quiet after the traffic");
    if (quiet_rises < 3 || quiet_low_reads_only == 0 || quiet_low_responses_only == 0) begin
      fail($sformatf(
           "quiet rose %0d times, low with only reads open %0d, with only write responses due %0d cycles",
           quiet_rises, quiet_low_reads_only, quiet_low_responses_only));
    end
    $display("quiet checked in %0d cycles, rose %0d times, low with only reads open %0d cycles, with only write responses due %0d cycles",
             quiet_checks, quiet_rises, quiet_low_reads_only, quiet_low_responses_only);
    $display("%0d read bursts, %0d write bursts, at most %0d reads outstanding",
             u_host.read_bursts, u_host.write_bursts, u_host.max_reads_outstanding);
    $display("%0d stray R beats dropped and reported, %0d with RLAST, %0d inside a burst",
             u_host.stray_beats, u_host.stray_last_beats, u_host.stray_inside_bursts);

    // A last beat that comes back with RID 4, whose client bits name client 0. It is dropped and
    // reported once, client 0 gets the beats before it, and the burst stays open, so the manager
    // never goes quiet again.
    begin
      longint unsigned addr;
      int unsigned reports_before;
      u_host.stray_percent = 0;
      repeat (20) @(negedge clk);
      reports_before = unknown_rid_reports;
      addr = 64'h0000_0001_0000_0000;
      for (int b = 0; b < LostBurstBeats - 1; b++) begin
        beat_t beat;
        beat.addr = addr + 16 * b;
        beat.data = u_host.peek(beat.addr);
        beat.resp = u_host.resp_at(beat.addr);
        expected_beats[0].push_back(beat);
      end
      u_host.last_id_flip = 4;
      client_axi_rd_req_valid[0] = 1'b1;
      client_axi_rd_req[0].addr = addr;
      client_axi_rd_req[0].beats = RequestBeatsWidth'(LostBurstBeats);
      while (!axi_client_rd_req_ready[0]) @(negedge clk);
      @(negedge clk);
      client_axi_rd_req_valid[0] = 1'b0;
      client_axi_rd_req[0] = '0;
      repeat (LostBurstWait) @(negedge clk);
      if (u_host.last_id_flip != 0) fail("lost beat case: no last beat was sent");
      if (unknown_rid_reports != reports_before + 1) begin
        fail($sformatf("lost beat case: %0d unknown RID reports, expected 1",
                       unknown_rid_reports - reports_before));
      end
      if (expected_beats[0].size() != 0) begin
        fail($sformatf("lost beat case: client 0 still expects %0d beats",
                       expected_beats[0].size()));
      end
      if (axi_client_quiet) fail("lost beat case: quiet with the burst of the lost beat open");
      $display("beat %0d of a %0d-beat read returned with RID 4: dropped, reported once, quiet low for %0d cycles",
               LostBurstBeats, LostBurstBeats, LostBurstWait);
    end
    if (failures == 0) begin
      $display("TEST PASSED axi_manager");
      $finish;
    end else begin
      $display("TEST FAILED axi_manager: %0d mismatches", failures);
      $fatal(1);
    end
  end

endmodule

bind arl_axi_manager arl_axi_manager_checker #(
    .ReadClients   (ReadClients),
    .MaxBurstBeats (MaxBurstBeats),
    .MaxOutstanding(MaxOutstanding),
    .StrayReads    (1'b1)
) u_checker (.*);
