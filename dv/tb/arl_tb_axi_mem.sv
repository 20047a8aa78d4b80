// Host-memory AXI4 subordinate with random latency, ready stalls and injectable errors

// Testbench processes keep their own state in blocking variables.
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off MULTIDRIVEN */
/* verilator lint_off SYNCASYNCNET */

module arl_tb_axi_mem (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [  3:0] awid,
    input  logic [ 63:0] awaddr,
    input  logic [  7:0] awlen,
    input  logic [  2:0] awsize,
    input  logic [  1:0] awburst,
    input  logic         awvalid,
    output logic         awready,
    input  logic [127:0] wdata,
    input  logic [ 15:0] wstrb,
    input  logic         wlast,
    input  logic         wvalid,
    output logic         wready,
    output logic [  3:0] bid,
    output logic [  1:0] bresp,
    output logic         bvalid,
    input  logic         bready,
    input  logic [  3:0] arid,
    input  logic [ 63:0] araddr,
    input  logic [  7:0] arlen,
    input  logic [  2:0] arsize,
    input  logic [  1:0] arburst,
    input  logic         arvalid,
    output logic         arready,
    output logic [  3:0] rid,
    output logic [127:0] rdata,
    output logic [  1:0] rresp,
    output logic         rlast,
    output logic         rvalid,
    input  logic         rready
);

  import arl_tb_pkg::*;

  typedef struct packed {
    logic [3:0] id;
    logic [63:0] addr;
    logic [7:0] len;
    longint unsigned ready_cycle;
  } burst_t;

  typedef struct packed {
    logic [127:0] data;
    logic [15:0] strobe;
    logic last;
  } beat_t;

  typedef struct packed {
    logic [3:0] id;
    logic [1:0] resp;
    longint unsigned ready_cycle;
  } response_t;

  // Knobs set by the tests
  int ready_percent = 70;
  int delay_min = 2;
  int delay_max = 40;
  longint unsigned error_low = 0;
  longint unsigned error_high = 0;
  logic [1:0] error_resp = AxiSlvErr;
  bit error_on_read = 0;
  bit error_on_write = 0;
  int unsigned read_errors = 0;
  int unsigned error_reads_passed = 0;
  int unsigned write_errors = 0;

  burst_t read_queue[$];
  burst_t write_queue[$];
  beat_t write_beats[$];
  response_t response_queue[$];
  int read_beat;
  int read_active;
  longint unsigned local_cycle;

  function automatic bit in_error_range(longint unsigned addr);
    return addr >= error_low && addr < error_high;
  endfunction

  task automatic set_error(longint unsigned low, longint unsigned high, logic [1:0] resp,
                           bit on_read, bit on_write);
    error_low = low;
    error_high = high;
    error_resp = resp;
    error_on_read = on_read;
    error_on_write = on_write;
  endtask

  function automatic void check_burst(string channel, logic [63:0] addr, logic [7:0] len,
                                      logic [2:0] size, logic [1:0] burst);
    longint unsigned last_byte = addr + 16 * (longint'(len) + 1) - 1;
    check(size == 3'd4, $sformatf("%s size %0d, expected 16-byte beats", channel, size));
    check(burst == 2'd1, $sformatf("%s burst type %0d, expected INCR", channel, burst));
    check(addr[3:0] == 4'd0, $sformatf("%s address %h not 16-byte aligned", channel, addr));
    check((addr >> 12) == (last_byte >> 12), $sformatf(
          "%s burst at %h, %0d beats crosses 4 KB", channel, addr, len + 1));
  endfunction

  // Read channel
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arready <= 1'b0;
      rvalid <= 1'b0;
      rid <= '0;
      rdata <= '0;
      rresp <= '0;
      rlast <= 1'b0;
      read_queue.delete();
      read_active = -1;
      read_beat   = 0;
      local_cycle = 0;
    end else begin
      local_cycle++;

      if (arvalid && arready) begin
        burst_t burst;
        check_burst("read", araddr, arlen, arsize, arburst);
        burst.id = arid;
        burst.addr = araddr;
        burst.len = arlen;
        burst.ready_cycle = local_cycle + longint'($urandom_range(delay_max, delay_min));
        read_queue.push_back(burst);
      end
      arready <= ($urandom_range(99) < ready_percent);

      if (rvalid && rready) begin
        if (read_beat == int'(read_queue[read_active].len)) begin
          read_queue.delete(read_active);
          read_active = -1;
          read_beat   = 0;
        end else begin
          read_beat++;
        end
      end

      // Bursts of different IDs may overtake one another; one ID stays in order
      if (read_active < 0 && read_queue.size() > 0) begin
        int candidates[$];
        bit [15:0] seen_ids;
        // Block variables are static here, so the list of the last pick is cleared first
        candidates.delete();
        seen_ids = '0;
        foreach (read_queue[n]) begin
          if (!seen_ids[read_queue[n].id] && read_queue[n].ready_cycle <= local_cycle)
            candidates.push_back(n);
          seen_ids[read_queue[n].id] = 1'b1;
        end
        if (candidates.size() > 0) read_active = candidates[$urandom_range(candidates.size()-1)];
      end

      if (!rvalid || rready) begin
        if (read_active >= 0 && $urandom_range(99) < ready_percent) begin
          longint unsigned addr;
          bit failed;
          addr   = read_queue[read_active].addr + 16 * read_beat;
          failed = error_on_read && in_error_range(addr);
          // The first error_reads_passed beats of the range still read clean
          if (failed && error_reads_passed > 0) begin
            error_reads_passed--;
            failed = 1'b0;
          end
          if (failed) read_errors++;
          rvalid <= 1'b1;
          rid <= read_queue[read_active].id;
          rdata <= host.read_line(addr);
          rresp <= failed ? error_resp : AxiOkay;
          rlast <= (read_beat == int'(read_queue[read_active].len));
        end else begin
          rvalid <= 1'b0;
        end
      end
    end
  end

  // Write address and data; a burst lands in memory when its last beat arrives
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awready <= 1'b0;
      wready <= 1'b0;
      bvalid <= 1'b0;
      bid <= '0;
      bresp <= '0;
      write_queue.delete();
      write_beats.delete();
      response_queue.delete();
    end else begin
      if (awvalid && awready) begin
        burst_t burst;
        check_burst("write", awaddr, awlen, awsize, awburst);
        burst.id = awid;
        burst.addr = awaddr;
        burst.len = awlen;
        burst.ready_cycle = 0;
        write_queue.push_back(burst);
      end
      if (wvalid && wready) begin
        beat_t beat;
        beat.data   = wdata;
        beat.strobe = wstrb;
        beat.last   = wlast;
        write_beats.push_back(beat);
      end
      awready <= ($urandom_range(99) < ready_percent);
      wready  <= ($urandom_range(99) < ready_percent);

      if (write_queue.size() > 0 && write_beats.size() > int'(write_queue[0].len)) begin
        burst_t burst;
        bit failed;
        response_t response;
        burst  = write_queue.pop_front();
        failed = 1'b0;
        for (int n = 0; n <= int'(burst.len); n++) begin
          if (error_on_write && in_error_range(burst.addr + 16 * n)) failed = 1'b1;
        end
        for (int n = 0; n <= int'(burst.len); n++) begin
          beat_t beat;
          beat = write_beats.pop_front();
          check(beat.last == (n == int'(burst.len)), $sformatf(
                "write burst at %h: wlast on beat %0d of %0d", burst.addr, n, burst.len + 1));
          if (!failed) host.write_line(burst.addr + 16 * n, beat.data, beat.strobe);
        end
        if (failed) write_errors++;
        response.id = burst.id;
        response.resp = failed ? error_resp : AxiOkay;
        response.ready_cycle = local_cycle + longint'($urandom_range(delay_max / 2, 1));
        response_queue.push_back(response);
      end

      if (bvalid && bready) void'(response_queue.pop_front());
      if (!bvalid || bready) begin
        if (response_queue.size() > 0 && response_queue[0].ready_cycle <= local_cycle &&
            $urandom_range(
                99
            ) < ready_percent) begin
          bvalid <= 1'b1;
          bid <= response_queue[0].id;
          bresp <= response_queue[0].resp;
        end else begin
          bvalid <= 1'b0;
        end
      end
    end
  end

endmodule
