// AXI4 manager unit test: three read clients and the write client against the host memory model,
// which now and then returns a stray R beat while no read is open, then one directed case for each
// way in which a host can break AXI4 towards the manager, and cases of the read and write faults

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
  localparam int unsigned CaseWait = 300;
  localparam longint unsigned CaseArea = 64'h0000_0001_0000_0000;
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
  // +case=<name> runs that directed case alone, without the random traffic
  string only_case = "";

  task automatic fail(input string why);
    /*verilator no_inline_task*/
    failures++;
    if (failures <= 10) $display("error: %s", why);
  endtask

  // While rst_n is low every AXI4 output but wdata holds its reset value, from the first rising
  // edge of a reset on. The first reset starts with flops at random values that only its first
  // edge reaches, so there the comparison starts at the second edge. Every reset must be compared
  // at one edge at least.
  int unsigned reset_checks = 0;
  logic reset_seen_q = 1'b0;
  logic released_q = 1'b0;
  int unsigned reset_edges_q = 0;

  always @(posedge clk) begin
    reset_seen_q <= !rst_n;
    if (rst_n && reset_seen_q) begin
      released_q <= 1'b1;
      if (reset_edges_q == 0) fail("reset released with no output compared");
      reset_edges_q <= 0;
    end
    if (!rst_n && (reset_seen_q || released_q)) begin
      reset_edges_q <= reset_edges_q + 1;
      reset_checks++;
      if ({m_axi_arvalid, m_axi_awvalid, m_axi_wvalid} !== 3'b000) begin
        fail($sformatf("arvalid, awvalid, wvalid %b %b %b during reset", m_axi_arvalid,
                       m_axi_awvalid, m_axi_wvalid));
      end
      if ({m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst}
          !== {4'd0, 64'd0, 8'd0, 3'd4, 2'd1}) begin
        fail($sformatf("arid, araddr, arlen, arsize, arburst %h %h %h %h %h during reset",
                       m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst));
      end
      if ({m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst}
          !== {4'd0, 64'd0, 8'd0, 3'd4, 2'd1}) begin
        fail($sformatf("awid, awaddr, awlen, awsize, awburst %h %h %h %h %h during reset",
                       m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst));
      end
      if ({m_axi_wstrb, m_axi_wlast, m_axi_bready, m_axi_rready} !== {16'hFFFF, 3'b011}) begin
        fail($sformatf("wstrb, wlast, bready, rready %h %b %b %b during reset", m_axi_wstrb,
                       m_axi_wlast, m_axi_bready, m_axi_rready));
      end
    end
  end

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
  // Set by a directed case once the manager is to have a read fault, which keeps quiet low
  logic fault_expected = 1'b0;
  // Set by a directed case whose host owes a response that the manager cannot know of
  logic quiet_unchecked = 1'b0;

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
          && (write_bursts_accepted == write_bursts_answered) && !fault_expected;
      if (axi_client_quiet !== expected && !quiet_unchecked) begin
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
      if (m_axi_rvalid && m_axi_rready && !u_host.stray_q) read_beats_returned++;
      if (client_axi_wr_req_valid && axi_client_wr_req_ready) begin
        write_beats_accepted += client_axi_wr_req.beats;
      end
      if (m_axi_wvalid && m_axi_wready) write_beats_sent++;
      if (m_axi_awvalid && m_axi_awready) write_bursts_accepted++;
      if (m_axi_bvalid && m_axi_bready && !u_host.b_stray_q && m_axi_bid == '0) begin
        write_bursts_answered++;
      end
      @(negedge clk);
    end
  end

  // Stray beats and responses that the host model marks as such: each is reported in the next
  // cycle and in no other. Cases whose host breaks a burst turn this off and count the reports.
  logic stray_taken_before = 1'b0;
  logic reports_exact = 1'b1;
  int unsigned unknown_rid_reports = 0;
  int unsigned stray_client_ids = 0;
  // Cycles in which a burst of one ID ends and the next address of that ID is accepted, and in
  // which a write response comes with the last beat of the next write burst
  int unsigned read_close_and_open = 0;
  int unsigned response_and_last_beat = 0;

  always @(negedge clk) begin
    if (rst_n) begin
      if (reports_exact && axi_regs_unknown_rid !== stray_taken_before) begin
        fail($sformatf("unknown RID report %b, expected %b", axi_regs_unknown_rid,
                       stray_taken_before));
      end
      if (axi_regs_unknown_rid) unknown_rid_reports++;
      stray_taken_before = (m_axi_rvalid && m_axi_rready && u_host.stray_q)
          || (m_axi_bvalid && m_axi_bready && u_host.b_stray_q);
      if (m_axi_rvalid && m_axi_rready && u_host.stray_q && m_axi_rid < ReadClients) begin
        stray_client_ids++;
      end
      if (m_axi_rvalid && m_axi_rready && !u_host.stray_q && m_axi_rlast && m_axi_arvalid
          && m_axi_arready && m_axi_arid == m_axi_rid) begin
        read_close_and_open++;
      end
      if (m_axi_bvalid && m_axi_bready && !u_host.b_stray_q && m_axi_wvalid && m_axi_wready
          && m_axi_wlast) begin
        response_and_last_beat++;
      end
    end else begin
      stray_taken_before = 1'b0;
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
      for (int n = 0; n < ReadRequests && only_case == ""; n++) begin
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
    for (int n = 0; n < WriteRequests && only_case == ""; n++) begin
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

  // ---------------------------------------------------------------------------------------------
  // Directed cases. Each starts from a quiet manager. A case whose host leaves the manager with a
  // read fault or a write that never ends resets the manager and the host together at its end.

  function automatic longint unsigned case_addr(int unsigned client, int unsigned offset);
    return CaseArea * (client + 1) + 64'h1000 + 64'(offset);
  endfunction

  // Beats from error_from on are the manager's own SLVERR beats, whose data is not checked
  function automatic void expect_read(int unsigned client, longint unsigned addr,
                                      int unsigned beats, int unsigned error_from);
    for (int b = 0; b < beats; b++) begin
      beat_t beat;
      beat.addr = addr + 16 * b;
      beat.data = u_host.peek(beat.addr);
      beat.resp = (b >= error_from) ? 2'b10 : u_host.resp_at(beat.addr);
      expected_beats[client].push_back(beat);
    end
  endfunction

  task automatic read_request(input int unsigned client, input longint unsigned addr,
                              input int unsigned beats);
    /*verilator no_inline_task*/
    client_axi_rd_req_valid[client] = 1'b1;
    client_axi_rd_req[client].addr  = addr;
    client_axi_rd_req[client].beats = RequestBeatsWidth'(beats);
    while (!axi_client_rd_req_ready[client]) @(negedge clk);
    @(negedge clk);
    client_axi_rd_req_valid[client] = 1'b0;
    client_axi_rd_req[client] = '0;
  endtask

  // A request that fails expects the manager's own SLVERR outcome at its first burst, or the
  // response given as fail_resp when the host answers that burst with an error first
  task automatic write_request(input longint unsigned addr, input int unsigned beats,
                               input logic fails = 1'b0, input logic [1:0] fail_resp = 2'b10);
    /*verilator no_inline_task*/
    for (int b = 0; b < beats; b++) begin
      write_data_queue.push_back({$urandom, $urandom, $urandom, $urandom});
    end
    if (fails) expected_outcomes.push_back('{error: 1'b1, resp: fail_resp, addr: addr});
    else expected_outcomes.push_back('{error: 1'b0, resp: 2'b00, addr: 0});
    client_axi_wr_req_valid = 1'b1;
    client_axi_wr_req.addr  = addr;
    client_axi_wr_req.beats = RequestBeatsWidth'(beats);
    while (!axi_client_wr_req_ready) @(negedge clk);
    @(negedge clk);
    client_axi_wr_req_valid = 1'b0;
    client_axi_wr_req = '0;
    write_requests_sent++;
  endtask

  // Waits for every expected beat, then a while longer for beats that should not come
  task automatic wait_reads(input string name);
    /*verilator no_inline_task*/
    int unsigned cycles;
    logic open;
    cycles = 0;
    open   = 1'b1;
    while (open && cycles < CaseWait) begin
      open = 1'b0;
      for (int c = 0; c < ReadClients; c++) if (expected_beats[c].size() != 0) open = 1'b1;
      @(negedge clk);
      cycles++;
    end
    repeat (50) @(negedge clk);
    for (int c = 0; c < ReadClients; c++) begin
      if (expected_beats[c].size() != 0) begin
        fail($sformatf("%s: client %0d still expects %0d beats", name, c,
                       expected_beats[c].size()));
      end
    end
  endtask

  task automatic wait_outcomes(input string name, input int unsigned count);
    /*verilator no_inline_task*/
    int unsigned cycles;
    cycles = 0;
    while (outcomes_seen < count && cycles < CaseWait) begin
      @(negedge clk);
      cycles++;
    end
    repeat (50) @(negedge clk);
    if (outcomes_seen != count) begin
      fail($sformatf("%s: %0d write outcomes, expected %0d", name, outcomes_seen, count));
    end
  endtask

  // Waits until the host has sent every write response it owes
  task automatic wait_host_responses(input string name);
    /*verilator no_inline_task*/
    int unsigned cycles;
    cycles = 0;
    while ((u_host.response_queue.size() != 0 || u_host.write_queue.size() != 0)
           && cycles < CaseWait) begin
      @(negedge clk);
      cycles++;
    end
    repeat (5) @(negedge clk);
    if (u_host.response_queue.size() != 0 || u_host.write_queue.size() != 0) begin
      fail($sformatf("%s: the host still owes write responses", name));
    end
  endtask

  task automatic check_reports(input string name, input int unsigned reports_before,
                               input int unsigned count);
    /*verilator no_inline_task*/
    if (unknown_rid_reports != reports_before + count) begin
      fail($sformatf("%s: %0d unknown RID reports, expected %0d", name,
                     unknown_rid_reports - reports_before, count));
    end
  endtask

  // Resets the manager and the host memory together, as software must after a fault
  task automatic reset_all();
    /*verilator no_inline_task*/
    rst_n = 1'b0;
    fault_expected = 1'b0;
    read_beats_accepted = 0;
    read_beats_returned = 0;
    write_beats_accepted = 0;
    write_beats_sent = 0;
    write_bursts_accepted = 0;
    write_bursts_answered = 0;
    for (int c = 0; c < ReadClients; c++) expected_beats[c].delete();
    expected_outcomes.delete();
    outcomes_seen = write_requests_sent;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);
    reports_exact = 1'b1;
  endtask

  // A beat with the ID of a client that has no burst open, once with RLAST and once without
  task automatic case_no_burst();
    /*verilator no_inline_task*/
    int unsigned reports_before;
    longint unsigned addr;
    reports_before = unknown_rid_reports;
    addr = case_addr(1, 'h100);
    u_host.inject_ids.push_back(1);
    u_host.inject_lasts.push_back(1'b1);
    u_host.inject_ids.push_back(1);
    u_host.inject_lasts.push_back(1'b0);
    repeat (20) @(negedge clk);
    check_reports("no burst", reports_before, 2);
    expect_read(1, addr, 3, 3);
    read_request(1, addr, 3);
    wait_reads("no burst");
    $display("two beats with the ID of an idle client dropped and reported, its next read clean");
  endtask

  // Two more beats with the ID of the last burst, after its RLAST
  task automatic case_after_last();
    /*verilator no_inline_task*/
    int unsigned reports_before;
    longint unsigned addr;
    reports_before = unknown_rid_reports;
    addr = case_addr(0, 'h200);
    u_host.beats_after_last = 2;
    expect_read(0, addr, 2, 2);
    read_request(0, addr, 2);
    wait_reads("after last");
    check_reports("after last", reports_before, 2);
    expect_read(0, addr + 'h40, 3, 3);
    read_request(0, addr + 'h40, 3);
    wait_reads("after last");
    $display("two beats after the RLAST of the only burst dropped and reported, next read clean");
  endtask

  // A B response with no write outstanding
  task automatic case_stray_response();
    /*verilator no_inline_task*/
    int unsigned reports_before;
    int unsigned outcomes_before;
    reports_before  = unknown_rid_reports;
    outcomes_before = outcomes_seen;
    u_host.inject_bids.push_back(0);
    repeat (20) @(negedge clk);
    check_reports("stray response", reports_before, 1);
    if (outcomes_seen != outcomes_before) fail("stray response: it gave a write outcome");
    write_request(WriteArea + 64'h1100, 3);
    wait_outcomes("stray response", outcomes_before + 1);
    $display("a B response with no write open dropped and reported, the next write answered");
  endtask

  // A B response after the write address but before the last write beat. The write is open, so
  // the manager enters the write fault. Its beats still go to the host, which accepted the
  // address, and the manager answers it with SLVERR. The host's own response is dropped too.
  task automatic case_early_response();
    /*verilator no_inline_task*/
    int unsigned reports_before;
    int unsigned outcomes_before;
    int unsigned bursts_before;
    int unsigned beats_before;
    int unsigned cycles;
    reports_before  = unknown_rid_reports;
    outcomes_before = outcomes_seen;
    bursts_before   = u_host.write_bursts;
    beats_before    = write_beats_sent;
    reports_exact   = 1'b0;
    u_host.hold_wready = 1'b1;
    write_request(WriteArea + 64'h1200, 3, 1'b1);
    cycles = 0;
    while (u_host.write_bursts == bursts_before && cycles < CaseWait) begin
      @(negedge clk);
      cycles++;
    end
    if (u_host.write_bursts == bursts_before) fail("early response: write address not accepted");
    u_host.inject_bids.push_back(0);
    fault_expected = 1'b1;
    repeat (20) @(negedge clk);
    check_reports("early response", reports_before, 1);
    if (outcomes_seen != outcomes_before) fail("early response: outcome before the write data");
    u_host.hold_wready = 1'b0;
    wait_outcomes("early response", outcomes_before + 1);
    wait_host_responses("early response");
    check_reports("early response", reports_before, 2);
    if (write_beats_sent - beats_before != 3) fail("early response: write beats not sent");
    reset_all();
    $display("a B response before the last write beat: write fault, the write ended with SLVERR");
  endtask

  // A B response while the only write address waits for AWREADY. The address still goes out with
  // its beats, and the write ends with SLVERR.
  task automatic case_response_before_address();
    /*verilator no_inline_task*/
    int unsigned reports_before;
    int unsigned outcomes_before;
    int unsigned bursts_before;
    reports_before  = unknown_rid_reports;
    outcomes_before = outcomes_seen;
    bursts_before   = u_host.write_bursts;
    reports_exact   = 1'b0;
    u_host.hold_awready = 1'b1;
    write_request(WriteArea + 64'h1280, 2, 1'b1);
    repeat (5) @(negedge clk);
    if (!m_axi_awvalid) fail("response before address: no write address waiting");
    u_host.inject_bids.push_back(0);
    fault_expected = 1'b1;
    repeat (20) @(negedge clk);
    check_reports("response before address", reports_before, 1);
    u_host.hold_awready = 1'b0;
    wait_outcomes("response before address", outcomes_before + 1);
    if (u_host.write_bursts != bursts_before + 1) fail("response before address: AW not sent");
    wait_host_responses("response before address");
    check_reports("response before address", reports_before, 2);
    reset_all();
    $display("a B response before the write's address handshake: write fault, SLVERR outcome");
  endtask

  // RLAST on the third beat of a six-beat burst. The manager reports the beat, takes no more host
  // data and gives client 0 the last four beats as SLVERR. A later read never reaches the host.
  task automatic case_early_last();
    /*verilator no_inline_task*/
    int unsigned reports_before;
    int unsigned bursts_before;
    longint unsigned addr;
    reports_before = unknown_rid_reports;
    reports_exact = 1'b0;
    addr = case_addr(0, 'h300);
    u_host.cut_next_burst = 3;
    expect_read(0, addr, 6, 2);
    read_request(0, addr, 6);
    fault_expected = 1'b1;
    wait_reads("early last");
    check_reports("early last", reports_before, 1);
    bursts_before = u_host.read_bursts;
    expect_read(1, case_addr(1, 'h300), 2, 0);
    read_request(1, case_addr(1, 'h300), 2);
    wait_reads("early last");
    if (u_host.read_bursts != bursts_before) fail("early last: a read went out after the fault");
    reset_all();
    $display("RLAST on beat 3 of 6: reported, beats 3 to 6 and the next read ended with SLVERR");
  endtask

  // No RLAST on the last of four beats, then a fifth beat with it
  task automatic case_late_last();
    /*verilator no_inline_task*/
    int unsigned reports_before;
    longint unsigned addr;
    reports_before = unknown_rid_reports;
    reports_exact = 1'b0;
    addr = case_addr(2, 'h100);
    u_host.late_last = 1'b1;
    expect_read(2, addr, 4, 3);
    read_request(2, addr, 4);
    fault_expected = 1'b1;
    wait_reads("late last");
    check_reports("late last", reports_before, 2);
    reset_all();
    $display("no RLAST on beat 4 of 4: beats 4 and 5 reported, beat 4 ended with SLVERR");
  endtask

  // The last of four beats comes back with RID 4, whose client bits name client 0
  task automatic case_unknown_last();
    /*verilator no_inline_task*/
    int unsigned reports_before;
    longint unsigned addr;
    reports_before = unknown_rid_reports;
    reports_exact = 1'b0;
    addr = case_addr(0, 'h400);
    u_host.last_id_flip = 4;
    expect_read(0, addr, 4, 3);
    read_request(0, addr, 4);
    fault_expected = 1'b1;
    wait_reads("unknown last");
    if (u_host.last_id_flip != 0) fail("unknown last: no last beat was sent");
    check_reports("unknown last", reports_before, 1);
    repeat (CaseWait) @(negedge clk);
    reset_all();
    $display("beat 4 of 4 returned with RID 4: reported, ended with SLVERR, quiet low %0d cycles",
             CaseWait);
  endtask

  // Client 1 has a burst open whose beats the host holds back, and beat beat_index of a four-beat
  // read of client 0 comes back with RID 1. Returns once client 1's burst is open.
  task automatic open_held_read(input longint unsigned addr, input int unsigned beats);
    /*verilator no_inline_task*/
    int unsigned cycles;
    u_host.hold_read_id = 1;
    read_request(1, addr, beats);
    cycles = 0;
    while (u_host.read_queue[1].size() == 0 && cycles < CaseWait) begin
      @(negedge clk);
      cycles++;
    end
    if (u_host.read_queue[1].size() == 0) fail("held read: address not accepted");
  endtask

  task automatic flip_into_client_1(input longint unsigned addr, input int unsigned beat_index);
    /*verilator no_inline_task*/
    u_host.beat_flip = 1;
    u_host.beat_flip_id = 0;
    u_host.beat_flip_index = beat_index;
    read_request(0, addr, 4);
  endtask

  // The last beat of client 0 comes with RLAST where client 1's four-beat burst expects its first
  // beat, so it fits nothing. Both reads end with the manager's SLVERR beats, and the four beats
  // of client 1 are dropped once the host sends them.
  task automatic case_lost_last();
    /*verilator no_inline_task*/
    int unsigned reports_before;
    longint unsigned addr;
    reports_before = unknown_rid_reports;
    reports_exact = 1'b0;
    addr = case_addr(0, 'h480);
    expect_read(1, case_addr(1, 'h480), 4, 0);
    expect_read(0, addr, 4, 3);
    open_held_read(case_addr(1, 'h480), 4);
    flip_into_client_1(addr, 3);
    fault_expected = 1'b1;
    wait_reads("lost last");
    if (u_host.beat_flip != 0) fail("lost last: no beat was sent with RID 1");
    check_reports("lost last", reports_before, 1);
    u_host.hold_read_id = 16;
    repeat (100) @(negedge clk);
    check_reports("lost last", reports_before, 5);
    reset_all();
    $display("beat 4 of 4 returned with the RID of an open four-beat burst: read fault, SLVERR");
  endtask

  // Beat 2 of client 0, without RLAST, comes where client 1's one-beat burst expects RLAST
  task automatic case_other_no_last();
    /*verilator no_inline_task*/
    int unsigned reports_before;
    longint unsigned addr;
    reports_before = unknown_rid_reports;
    reports_exact = 1'b0;
    addr = case_addr(0, 'h500);
    expect_read(1, case_addr(1, 'h500), 1, 0);
    expect_read(0, addr, 4, 1);
    open_held_read(case_addr(1, 'h500), 1);
    flip_into_client_1(addr, 1);
    fault_expected = 1'b1;
    wait_reads("other no last");
    if (u_host.beat_flip != 0) fail("other no last: no beat was sent with RID 1");
    check_reports("other no last", reports_before, 3);
    u_host.hold_read_id = 16;
    repeat (100) @(negedge clk);
    check_reports("other no last", reports_before, 4);
    reset_all();
    $display("beat 2 of 4 returned where a one-beat burst expects RLAST: read fault, SLVERR");
  endtask

  // The limit: the last beat of client 0 comes with RLAST where client 1's one-beat burst expects
  // it. It fits, and client 1 takes client 0's data as its own. Client 0 still waits for its last
  // beat, so client 1's own beat, which then fits nothing, ends in a read fault.
  task automatic case_other_fits();
    /*verilator no_inline_task*/
    int unsigned reports_before;
    longint unsigned addr;
    beat_t beat;
    reports_before = unknown_rid_reports;
    reports_exact = 1'b0;
    addr = case_addr(0, 'h580);
    beat.addr = case_addr(1, 'h580);
    beat.data = u_host.peek(addr + 48);
    beat.resp = u_host.resp_at(addr + 48);
    expected_beats[1].push_back(beat);
    expect_read(0, addr, 3, 3);
    open_held_read(case_addr(1, 'h580), 1);
    flip_into_client_1(addr, 3);
    wait_reads("other fits");
    if (u_host.beat_flip != 0) fail("other fits: no beat was sent with RID 1");
    check_reports("other fits", reports_before, 0);
    if (axi_client_quiet) fail("other fits: quiet with client 0's read open");
    expect_read(0, addr + 48, 1, 0);
    u_host.hold_read_id = 16;
    fault_expected = 1'b1;
    wait_reads("other fits");
    check_reports("other fits", reports_before, 1);
    reset_all();
    $display("beat 4 of 4 taken by a one-beat burst of another ID, the fault at that burst's beat");
  endtask

  // The only write response comes back with BID 2. The manager enters the write fault and ends
  // the write with SLVERR. A later write sends no address and ends the same way.
  task automatic case_wrong_bid();
    /*verilator no_inline_task*/
    int unsigned reports_before;
    int unsigned outcomes_before;
    int unsigned bursts_before;
    int unsigned beats_before;
    reports_before  = unknown_rid_reports;
    outcomes_before = outcomes_seen;
    reports_exact = 1'b0;
    u_host.bid_flip = 2;
    write_request(WriteArea + 64'h1300, 2, 1'b1);
    fault_expected = 1'b1;
    wait_outcomes("wrong BID", outcomes_before + 1);
    wait_host_responses("wrong BID");
    if (u_host.bid_flip != 0) fail("wrong BID: no response was sent");
    check_reports("wrong BID", reports_before, 1);
    bursts_before = u_host.write_bursts;
    beats_before = write_beats_sent;
    write_request(WriteArea + 64'h1340, 3, 1'b1);
    wait_outcomes("wrong BID", outcomes_before + 2);
    if (u_host.write_bursts != bursts_before || write_beats_sent != beats_before) begin
      fail("wrong BID: a write reached the host after the fault");
    end
    if (write_data_queue.size() != 0) fail("wrong BID: write data left with the client");
    check_reports("wrong BID", reports_before, 1);
    reset_all();
    $display("a write response with BID 2: write fault, that write and the next one SLVERR");
  endtask

  // A 40-beat write in bursts of 16, 16 and 8 beats, whose first response comes back with BID 1.
  // Bursts whose address the host accepted still send their beats, and later ones send none. The
  // request ends with one SLVERR outcome at its first burst, and the host's other responses are
  // dropped.
  task automatic case_wrong_bid_bursts();
    /*verilator no_inline_task*/
    int unsigned reports_before;
    int unsigned outcomes_before;
    int unsigned bursts_before;
    int unsigned beats_before;
    int unsigned bursts_sent;
    reports_before  = unknown_rid_reports;
    outcomes_before = outcomes_seen;
    bursts_before   = u_host.write_bursts;
    beats_before    = write_beats_sent;
    reports_exact = 1'b0;
    u_host.bid_flip = 1;
    write_request(WriteArea + 64'h2000, 40, 1'b1);
    fault_expected = 1'b1;
    wait_outcomes("wrong BID bursts", outcomes_before + 1);
    wait_host_responses("wrong BID bursts");
    bursts_sent = u_host.write_bursts - bursts_before;
    if (bursts_sent == 0) fail("wrong BID bursts: no burst sent");
    if (write_beats_sent - beats_before != 16 * bursts_sent - ((bursts_sent == 3) ? 8 : 0)) begin
      fail($sformatf("wrong BID bursts: %0d beats for %0d bursts", write_beats_sent - beats_before,
                     bursts_sent));
    end
    if (write_data_queue.size() != 0) fail("wrong BID bursts: write data left with the client");
    check_reports("wrong BID bursts", reports_before, bursts_sent);
    reset_all();
    $display("the first of three write responses with BID 1: %0d bursts sent, one SLVERR outcome",
             bursts_sent);
  endtask

  // A host without stalls that answers at once: the first beat of a burst and a write response
  // each come in the cycle right after their handshake, which is legal and must fit
  task automatic case_zero_latency();
    /*verilator no_inline_task*/
    int unsigned reports_before;
    int unsigned outcomes_before;
    int unsigned beats_before;
    int unsigned responses_before;
    int unsigned stall_before;
    reports_before = unknown_rid_reports;
    outcomes_before = outcomes_seen;
    beats_before = u_host.first_cycle_beats;
    responses_before = u_host.first_cycle_responses;
    stall_before = u_host.stall_percent;
    u_host.stall_percent = 0;
    u_host.zero_latency_percent = 100;
    for (int c = 0; c < ReadClients; c++) begin
      expect_read(c, case_addr(c, 'h500), 1, 1);
      read_request(c, case_addr(c, 'h500), 1);
      wait_reads("zero latency");
      expect_read(c, case_addr(c, 'h600), MaxBurstBeats, MaxBurstBeats);
      read_request(c, case_addr(c, 'h600), MaxBurstBeats);
      wait_reads("zero latency");
    end
    write_request(WriteArea + 64'h1400, 1);
    wait_outcomes("zero latency", outcomes_before + 1);
    write_request(WriteArea + 64'h1500, MaxBurstBeats);
    wait_outcomes("zero latency", outcomes_before + 2);
    check_reports("zero latency", reports_before, 0);
    if (u_host.first_cycle_beats - beats_before < 2 * ReadClients
        || u_host.first_cycle_responses - responses_before < 2) begin
      fail($sformatf(
           "zero latency: %0d first beats and %0d responses at once",
           u_host.first_cycle_beats - beats_before,
           u_host.first_cycle_responses - responses_before
           ));
    end
    u_host.stall_percent = stall_before;
    u_host.zero_latency_percent = 0;
    $display("%0d first beats and %0d responses in the cycle after their handshake, none reported",
             u_host.first_cycle_beats - beats_before,
             u_host.first_cycle_responses - responses_before);
  endtask

  // One falling edge of a wait that the caller ends, which fails once it has taken CaseWait cycles
  task automatic step_or_fail(input string name, input string what, inout int unsigned cycles);
    /*verilator no_inline_task*/
    @(negedge clk);
    cycles++;
    if (cycles == CaseWait) fail($sformatf("%s: %s did not happen", name, what));
  endtask

  // A legal host that answers at once. The response of a one-beat write comes in the cycle after
  // its WLAST, in which the next write's first burst is loaded. Then two writes wait for their
  // responses together, and the second, which the host answers with DECERR, must get the error.
  task automatic case_legal_overlap();
    /*verilator no_inline_task*/
    int unsigned reports_before;
    int unsigned outcomes_before;
    int unsigned stall_before;
    int unsigned cycles;
    int unsigned due_most;
    string name;
    name = "legal overlap";
    reports_before = unknown_rid_reports;
    outcomes_before = outcomes_seen;
    stall_before = u_host.stall_percent;
    u_host.stall_percent = 0;
    u_host.zero_latency_percent = 100;
    write_request(WriteArea + 64'h1700, 1);
    cycles = 0;
    while (!(m_axi_wvalid && m_axi_wready && m_axi_wlast) && cycles < CaseWait) begin
      step_or_fail(name, "the WLAST handshake", cycles);
    end
    write_request(WriteArea + 64'h1740, 2);
    #1;
    if (!(m_axi_bvalid && !u_host.b_stray_q && u_dut.aw_load)) begin
      fail($sformatf("%s: response %b, load %b, not in one cycle", name, m_axi_bvalid,
                     u_dut.aw_load));
    end
    wait_outcomes(name, outcomes_before + 2);

    u_host.zero_latency_percent = 0;
    u_host.min_latency = 40;
    u_host.max_latency = 40;
    due_most = 0;
    write_request(WriteArea + 64'h1780, 1);
    write_request(WriteArea + 64'h400, 1, 1'b1, 2'b11);
    cycles = 0;
    while (outcomes_seen < outcomes_before + 4 && cycles < CaseWait) begin
      if (u_dut.b_due_q > due_most) due_most = u_dut.b_due_q;
      step_or_fail(name, "the last outcome", cycles);
    end
    wait_outcomes(name, outcomes_before + 4);
    if (due_most < 2) fail($sformatf("%s: at most %0d writes waited together", name, due_most));
    check_reports(name, reports_before, 0);
    if (u_dut.wr_fault_q) fail($sformatf("%s: write fault with a legal host", name));
    u_host.stall_percent = stall_before;
    u_host.min_latency = 1;
    u_host.max_latency = 60;
    $display("%s: a response and a burst load in one cycle, %0d writes due together, none reported",
             name, due_most);
  endtask

  // Write 1 waits for its response while write 2, of one beat, is held at the host. A response
  // with BID 2 then comes in the cycle of write 2's address handshake, or of its WLAST. Write 2
  // still goes out with its beat, both end with SLVERR in order, the host's own two responses are
  // dropped, and a third write sends nothing.
  task automatic case_bid_second_write(input logic at_last_beat);
    /*verilator no_inline_task*/
    int unsigned reports_before;
    int unsigned outcomes_before;
    int unsigned bursts_before;
    int unsigned beats_before;
    int unsigned stall_before;
    int unsigned cycles;
    logic together;
    string name;
    name = at_last_beat ? "BID at the last beat" : "BID at the handshake";
    reports_before = unknown_rid_reports;
    outcomes_before = outcomes_seen;
    bursts_before = u_host.write_bursts;
    beats_before = write_beats_sent;
    stall_before = u_host.stall_percent;
    u_host.stall_percent = 0;
    u_host.min_latency = 150;
    u_host.max_latency = 150;
    reports_exact = 1'b0;
    write_request(WriteArea + 64'h1800, 2, 1'b1);
    cycles = 0;
    while (u_host.response_queue.size() == 0 && cycles < CaseWait) begin
      step_or_fail(name, "write 1's last beat", cycles);
    end
    if (at_last_beat) u_host.hold_wready = 1'b1;
    else u_host.hold_awready = 1'b1;
    write_request(WriteArea + 64'h1840, 1, 1'b1);
    cycles = 0;
    while (!(at_last_beat ? (m_axi_wvalid && m_axi_wlast) : m_axi_awvalid) && cycles < CaseWait)
    begin
      step_or_fail(name, "write 2 waiting", cycles);
    end
    u_host.hold_wready = 1'b0;
    u_host.hold_awready = 1'b0;
    u_host.inject_bids.push_back(2);
    fault_expected = 1'b1;
    @(negedge clk);
    #1;
    together = m_axi_bvalid && u_host.b_stray_q && (at_last_beat ?
        (m_axi_wvalid && m_axi_wready && m_axi_wlast) : (m_axi_awvalid && m_axi_awready));
    if (!together) fail($sformatf("%s: the response missed its cycle", name));
    u_host.stall_percent = stall_before;
    u_host.min_latency = 1;
    u_host.max_latency = 60;
    wait_outcomes(name, outcomes_before + 2);
    wait_host_responses(name);
    if (u_host.write_bursts != bursts_before + 2 || write_beats_sent != beats_before + 3) begin
      fail($sformatf("%s: %0d bursts and %0d beats reached the host", name,
                     u_host.write_bursts - bursts_before, write_beats_sent - beats_before));
    end
    check_reports(name, reports_before, 3);
    bursts_before = u_host.write_bursts;
    write_request(WriteArea + 64'h1880, 2, 1'b1);
    wait_outcomes(name, outcomes_before + 3);
    if (u_host.write_bursts != bursts_before) fail($sformatf("%s: write 3 reached the host", name));
    if (write_data_queue.size() != 0) fail($sformatf("%s: write data left with the client", name));
    check_reports(name, reports_before, 3);
    reset_all();
    $display("%s: both writes SLVERR in order, write 2 sent, write 3 silent", name);
  endtask

  // A stray response comes in the cycle in which the first burst of a 40-beat write is loaded. With
  // write 1 waiting for its response, a response with BID 2 is a write fault, and the burst loaded
  // in that cycle still goes out, while the two later ones stay silent. With no write open a
  // response with BID 0 is only dropped and reported, and the write goes on as usual.
  task automatic case_bid_at_load(input logic write_open);
    /*verilator no_inline_task*/
    int unsigned reports_before;
    int unsigned outcomes_before;
    int unsigned bursts_before;
    int unsigned beats_before;
    int unsigned stall_before;
    int unsigned cycles;
    int unsigned writes;
    string name;
    name = write_open ? "BID at a load, write open" : "BID at a load, no write open";
    reports_before = unknown_rid_reports;
    outcomes_before = outcomes_seen;
    bursts_before = u_host.write_bursts;
    beats_before = write_beats_sent;
    stall_before = u_host.stall_percent;
    u_host.stall_percent = 0;
    writes = 1;
    if (write_open) begin
      u_host.min_latency = 150;
      u_host.max_latency = 150;
      reports_exact = 1'b0;
      write_request(WriteArea + 64'h1900, 1, 1'b1);
      cycles = 0;
      while (u_host.response_queue.size() == 0 && cycles < CaseWait) begin
        step_or_fail(name, "write 1's last beat", cycles);
      end
      writes = 2;
    end
    u_host.inject_bids.push_back(write_open ? 2 : 0);
    fault_expected = write_open;
    write_request(WriteArea + 64'h1A00, 40, write_open);
    #1;
    if (!(u_dut.aw_load && m_axi_bvalid && u_host.b_stray_q)) begin
      fail($sformatf("%s: the response missed the load cycle", name));
    end
    u_host.stall_percent = stall_before;
    u_host.min_latency = 1;
    u_host.max_latency = 60;
    wait_outcomes(name, outcomes_before + writes);
    wait_host_responses(name);
    if (u_dut.wr_fault_q != write_open) fail($sformatf("%s: write fault %b", name, u_dut.wr_fault_q));
    if (write_open) begin
      if (u_host.write_bursts != bursts_before + 2 || write_beats_sent != beats_before + 17) begin
        fail($sformatf("%s: %0d bursts and %0d beats reached the host", name,
                       u_host.write_bursts - bursts_before, write_beats_sent - beats_before));
      end
      check_reports(name, reports_before, 3);
      if (write_data_queue.size() != 0) fail($sformatf("%s: data left with the client", name));
      reset_all();
    end else begin
      if (u_host.write_bursts != bursts_before + 3 || write_beats_sent != beats_before + 40) begin
        fail($sformatf("%s: %0d bursts and %0d beats reached the host", name,
                       u_host.write_bursts - bursts_before, write_beats_sent - beats_before));
      end
      check_reports(name, reports_before, 1);
    end
    $display("%s: %0d bursts sent, write fault %0b", name, u_host.write_bursts - bursts_before,
             write_open);
  endtask

  // A response with BID 0 while the first 16-beat burst of a 40-beat write is half sent. With
  // AWREADY held low from that burst's handshake on, the second burst waits in the address register
  // at the fault and still goes out with its beats, and the third stays silent. With AWREADY high
  // all three addresses are out before the fault and every beat is sent. Either way the write ends
  // with SLVERR at its first burst, and every host response is dropped.
  task automatic case_bid_half_sent(input logic awready_low);
    /*verilator no_inline_task*/
    int unsigned reports_before;
    int unsigned outcomes_before;
    int unsigned bursts_before;
    int unsigned beats_before;
    int unsigned stall_before;
    int unsigned cycles;
    int unsigned bursts;
    string name;
    name = awready_low ? "BID at half a burst, AWREADY low" : "BID at half a burst, AWREADY high";
    reports_before = unknown_rid_reports;
    outcomes_before = outcomes_seen;
    bursts_before = u_host.write_bursts;
    beats_before = write_beats_sent;
    stall_before = u_host.stall_percent;
    u_host.stall_percent = 0;
    reports_exact = 1'b0;
    bursts = awready_low ? 2 : 3;
    write_request(WriteArea + 64'h1D00, 40, 1'b1);
    if (awready_low) begin
      cycles = 0;
      while (!(m_axi_awvalid && m_axi_awready) && cycles < CaseWait) begin
        step_or_fail(name, "the first address handshake", cycles);
      end
      u_host.hold_awready = 1'b1;
    end
    cycles = 0;
    while (write_beats_sent - beats_before < 8 && cycles < CaseWait) begin
      step_or_fail(name, "eight beats", cycles);
    end
    if (u_host.write_bursts - bursts_before != (awready_low ? 1 : 3)) begin
      fail($sformatf("%s: %0d addresses out at the fault", name, u_host.write_bursts - bursts_before));
    end
    u_host.inject_bids.push_back(0);
    fault_expected = 1'b1;
    if (awready_low) begin
      repeat (20) @(negedge clk);
      if (!m_axi_awvalid) fail($sformatf("%s: second address not waiting", name));
      u_host.hold_awready = 1'b0;
    end
    u_host.stall_percent = stall_before;
    wait_outcomes(name, outcomes_before + 1);
    wait_host_responses(name);
    if (u_host.write_bursts != bursts_before + bursts
        || write_beats_sent != beats_before + (awready_low ? 32 : 40)) begin
      fail($sformatf("%s: %0d bursts and %0d beats reached the host", name,
                     u_host.write_bursts - bursts_before, write_beats_sent - beats_before));
    end
    check_reports(name, reports_before, 1 + bursts);
    if (write_data_queue.size() != 0) fail($sformatf("%s: data left with the client", name));
    reset_all();
    $display("%s: %0d bursts sent, one SLVERR outcome", name, bursts);
  endtask

  // A 32-beat write that the host answers with DECERR for its first burst. That response is taken,
  // and a response with BID 0 comes while the second burst's beats are held. The fault answers the
  // second burst with SLVERR, but the outcome keeps the first error, DECERR at the write's start,
  // which is not the oldest burst waiting at the fault.
  task automatic case_bid_after_error();
    /*verilator no_inline_task*/
    int unsigned reports_before;
    int unsigned outcomes_before;
    int unsigned bursts_before;
    int unsigned beats_before;
    int unsigned stall_before;
    int unsigned cycles;
    string name;
    name = "BID after an error response";
    reports_before = unknown_rid_reports;
    outcomes_before = outcomes_seen;
    bursts_before = u_host.write_bursts;
    beats_before = write_beats_sent;
    stall_before = u_host.stall_percent;
    u_host.stall_percent = 0;
    reports_exact = 1'b0;
    write_request(WriteArea + 64'h400, 32, 1'b1, 2'b11);
    cycles = 0;
    while (u_host.response_queue.size() == 0 && cycles < CaseWait) begin
      step_or_fail(name, "the first burst's last beat", cycles);
    end
    u_host.hold_wready = 1'b1;
    cycles = 0;
    while (!(m_axi_bvalid && !u_host.b_stray_q) && cycles < CaseWait) begin
      step_or_fail(name, "the DECERR response", cycles);
    end
    @(negedge clk);
    if (u_dut.b_count_q != 1) fail($sformatf("%s: %0d bursts open", name, u_dut.b_count_q));
    u_host.inject_bids.push_back(0);
    fault_expected = 1'b1;
    repeat (5) @(negedge clk);
    u_host.hold_wready = 1'b0;
    u_host.stall_percent = stall_before;
    wait_outcomes(name, outcomes_before + 1);
    wait_host_responses(name);
    if (u_host.write_bursts != bursts_before + 2 || write_beats_sent != beats_before + 32) begin
      fail($sformatf("%s: %0d bursts and %0d beats reached the host", name,
                     u_host.write_bursts - bursts_before, write_beats_sent - beats_before));
    end
    check_reports(name, reports_before, 2);
    reset_all();
    $display("%s: the outcome keeps DECERR at the first burst", name);
  endtask

  // The limit: a second response with BID 0 while write 1's burst waits for its own is taken as
  // that burst's, so write 1 ends with the made-up OKAY and the manager is quiet while the host
  // still owes its real response. That one then comes with no write open and is only dropped and
  // reported, with no write fault.
  task automatic case_duplicate_response();
    /*verilator no_inline_task*/
    int unsigned reports_before;
    int unsigned outcomes_before;
    int unsigned cycles;
    string name;
    name = "duplicate response";
    reports_before = unknown_rid_reports;
    outcomes_before = outcomes_seen;
    u_host.min_latency = 150;
    u_host.max_latency = 150;
    reports_exact = 1'b0;
    write_request(WriteArea + 64'h400, 1);
    cycles = 0;
    while (u_host.response_queue.size() == 0 && cycles < CaseWait) begin
      step_or_fail(name, "the last beat", cycles);
    end
    u_host.inject_bids.push_back(0);
    quiet_unchecked = 1'b1;
    u_host.min_latency = 1;
    u_host.max_latency = 60;
    wait_outcomes(name, outcomes_before + 1);
    check_reports(name, reports_before, 0);
    if (!axi_client_quiet || u_host.response_queue.size() == 0) begin
      fail($sformatf("%s: quiet %b with %0d responses owed", name, axi_client_quiet,
                     u_host.response_queue.size()));
    end
    wait_host_responses(name);
    quiet_unchecked = 1'b0;
    check_reports(name, reports_before, 1);
    if (u_dut.wr_fault_q) fail($sformatf("%s: write fault", name));
    reset_all();
    $display("%s: taken as the write's own, the host's DECERR response dropped later", name);
  endtask

  // Sequence, watchdog and verdict
  initial begin
    int unsigned seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    void'($value$plusargs("case=%s", only_case));
    u_host.stall_percent = 30;
    u_host.min_latency   = 1;
    u_host.max_latency   = 60;
    u_host.zero_latency_percent = 10;
    u_host.interleave_percent = 25;
    u_host.stray_percent = (only_case == "") ? 8 : 0;
    u_host.stray_first_id = 0;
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
    if (only_case != "") cycles = WatchdogCycles + 1;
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
    // Random traffic
    if (only_case == "") begin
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
      if (u_host.stray_beats < 50 || u_host.stray_last_beats < 20 || stray_client_ids < 20) begin
        fail($sformatf("too few stray beats: %0d, %0d with RLAST, %0d with the ID of a client",
                       u_host.stray_beats, u_host.stray_last_beats, stray_client_ids));
      end
      if (!axi_client_quiet) fail("manager not quiet after the traffic");
      if (u_host.interleaved_beats < 20 || read_close_and_open < 10
          || response_and_last_beat == 0) begin
        fail($sformatf(
             "too rare: %0d interleaved beats, %0d bursts ending at an address of their ID, %0d B with a WLAST",
             u_host.interleaved_beats,
             read_close_and_open,
             response_and_last_beat
             ));
      end
      if (quiet_rises < 3 || quiet_low_reads_only == 0 || quiet_low_responses_only == 0) begin
        fail($sformatf(
             "quiet rose %0d times, low with only reads open %0d, with only write responses due %0d cycles",
             quiet_rises, quiet_low_reads_only, quiet_low_responses_only));
      end
      $display("quiet checked in %0d cycles, rose %0d times, low with only reads open %0d cycles, with only write responses due %0d cycles",
               quiet_checks, quiet_rises, quiet_low_reads_only, quiet_low_responses_only);
      $display("%0d read bursts, %0d write bursts, at most %0d reads outstanding",
               u_host.read_bursts, u_host.write_bursts, u_host.max_reads_outstanding);
      $display("%0d stray R beats dropped and reported, %0d with RLAST, %0d with a client's ID",
               u_host.stray_beats, u_host.stray_last_beats, stray_client_ids);
      $display(
          "%0d interleaved beats, %0d first beats and %0d B at once, %0d bursts ending at an address of their ID, %0d B with a WLAST",
          u_host.interleaved_beats, u_host.first_cycle_beats, u_host.first_cycle_responses,
          read_close_and_open, response_and_last_beat);
    end

    // Directed cases, each from a quiet manager with no random strays
    u_host.stray_percent = 0;
    u_host.interleave_percent = 0;
    u_host.zero_latency_percent = 0;
    repeat (20) @(negedge clk);
    if (only_case inside {"", "zero_latency"}) case_zero_latency();
    if (only_case inside {"", "no_burst"}) case_no_burst();
    if (only_case inside {"", "after_last"}) case_after_last();
    if (only_case inside {"", "stray_response"}) case_stray_response();
    if (only_case inside {"", "early_response"}) case_early_response();
    if (only_case inside {"", "early_last"}) case_early_last();
    if (only_case inside {"", "late_last"}) case_late_last();
    if (only_case inside {"", "response_before_address"}) case_response_before_address();
    if (only_case inside {"", "unknown_last"}) case_unknown_last();
    if (only_case inside {"", "lost_last"}) case_lost_last();
    if (only_case inside {"", "other_no_last"}) case_other_no_last();
    if (only_case inside {"", "other_fits"}) case_other_fits();
    if (only_case inside {"", "wrong_bid"}) case_wrong_bid();
    if (only_case inside {"", "wrong_bid_bursts"}) case_wrong_bid_bursts();
    if (only_case inside {"", "legal_overlap"}) case_legal_overlap();
    if (only_case inside {"", "bid_at_handshake"}) case_bid_second_write(1'b0);
    if (only_case inside {"", "bid_at_last_beat"}) case_bid_second_write(1'b1);
    if (only_case inside {"", "bid_at_load_open"}) case_bid_at_load(1'b1);
    if (only_case inside {"", "bid_at_load_idle"}) case_bid_at_load(1'b0);
    if (only_case inside {"", "bid_half_sent_held"}) case_bid_half_sent(1'b1);
    if (only_case inside {"", "bid_half_sent"}) case_bid_half_sent(1'b0);
    if (only_case inside {"", "bid_after_error"}) case_bid_after_error();
    if (only_case inside {"", "duplicate_response"}) case_duplicate_response();
    $display("outputs compared with their reset values at %0d edges", reset_checks);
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
    .StrayReads    (1'b1),
    .StrayResponses(1'b1)
) u_checker (.*);
