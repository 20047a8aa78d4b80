// Host memory behind an AXI4 subordinate with random latency, ready stalls and error regions, and
// knobs that break AXI4 on purpose: stray R beats and B responses, and bursts cut short, run long
// or returned with a wrong ID, or with a beat of another ID's burst

// Testbench code: processes drive at the falling edge with blocking assignments, share counters
// between processes and keep plain integer arithmetic, so these style checks do not apply here.
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off MULTIDRIVENPROC */
/* verilator lint_off SYNCASYNCNET */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off UNUSEDSIGNAL */

module arl_tb_host_memory (
    input logic clk,
    input logic rst_n,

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

  // Knobs, set by the testbench. Stray R beats come only while no read burst is open, with an ID
  // from stray_first_id up.
  int unsigned stall_percent = 30;
  int unsigned min_latency = 1;
  int unsigned max_latency = 40;
  // Chance in percent that a beat comes from any ID with a burst due rather than from the burst
  // in progress, so that bursts of different IDs interleave beat by beat
  int unsigned interleave_percent = 0;
  // Chance in percent that a burst or a write response has latency 0
  int unsigned zero_latency_percent = 0;
  int unsigned stray_percent = 0;
  int unsigned stray_first_id = 16;
  // When nonzero, the next last beat of a burst goes out with its RID XORed with this value
  int unsigned last_id_flip = 0;
  // When beat_flip is nonzero, beat beat_flip_index of the next burst of ID beat_flip_id goes out
  // with its RID XORed with beat_flip
  int unsigned beat_flip = 0;
  int unsigned beat_flip_id = 0;
  int unsigned beat_flip_index = 0;
  // Bursts of this ID wait while it is below 16
  int unsigned hold_read_id = 16;
  // When nonzero, the next burst that starts ends after this many beats, RLAST on the last of them
  int unsigned cut_next_burst = 0;
  // When set, the next burst that starts sends its last beat without RLAST, then one more with it
  logic late_last = 1'b0;
  // Stray beats with the ID of the next burst that ends, sent right after its last beat
  int unsigned beats_after_last = 0;
  // Stray beats sent as soon as the R channel is free, each an ID and an RLAST
  int unsigned inject_ids[$];
  logic inject_lasts[$];
  // Stray B responses sent as soon as the B channel is free, each an ID
  int unsigned inject_bids[$];
  // When nonzero, the next B response goes out with its BID XORed with this value
  int unsigned bid_flip = 0;
  // Hold WREADY and AWREADY low
  logic hold_wready = 1'b0;
  logic hold_awready = 1'b0;

  // Observations
  int unsigned protocol_errors = 0;
  int unsigned read_bursts = 0;
  int unsigned write_bursts = 0;
  int unsigned reads_outstanding = 0;
  int unsigned max_reads_outstanding = 0;
  int unsigned stray_beats = 0;
  int unsigned stray_last_beats = 0;
  int unsigned interleaved_beats = 0;
  int unsigned first_cycle_beats = 0;
  int unsigned first_cycle_responses = 0;

  typedef struct {
    longint unsigned addr;
    int unsigned beats;
    int unsigned id;
    longint unsigned accept_cycle;
    longint unsigned ready_cycle;
  } burst_t;

  typedef struct {
    longint unsigned low;
    longint unsigned high;
    logic [1:0] resp;
  } region_t;

  typedef struct {
    longint unsigned addr;
    logic [127:0] data;
    longint unsigned cycle;
  } write_record_t;

  typedef struct {
    int unsigned id;
    logic [1:0] resp;
    longint unsigned accept_cycle;
    longint unsigned ready_cycle;
  } response_t;

  logic [127:0] memory[longint unsigned];
  region_t regions[$];
  write_record_t write_log[$];
  burst_t read_queue[16][$];
  burst_t write_queue[$];
  response_t response_queue[$];
  longint unsigned cycle = 0;

  // Unwritten memory reads as a pattern of its address
  function automatic logic [127:0] pattern(longint unsigned addr);
    longint unsigned beat;
    beat = addr >> 4;
    return {beat ^ 64'h5A5A_0F0F_C3C3_9696, beat * 64'd2654435761};
  endfunction

  function automatic logic [127:0] peek(longint unsigned addr);
    if (memory.exists(addr >> 4)) return memory[addr>>4];
    return pattern(addr);
  endfunction

  function automatic void poke(longint unsigned addr, logic [127:0] data);
    memory[addr>>4] = data;
  endfunction

  function automatic void add_region(longint unsigned low, longint unsigned high, logic [1:0] resp);
    region_t region;
    region.low  = low;
    region.high = high;
    region.resp = resp;
    regions.push_back(region);
  endfunction

  function automatic void clear_regions();
    regions.delete();
  endfunction

  function automatic logic [1:0] resp_at(longint unsigned addr);
    foreach (regions[i]) begin
      if ((addr >= regions[i].low) && (addr < regions[i].high)) return regions[i].resp;
    end
    return 2'b00;
  endfunction

  function automatic int unsigned latency();
    if (zero_latency_percent != 0 && ($urandom % 100) < zero_latency_percent) return 0;
    return min_latency + ($urandom % (max_latency - min_latency + 1));
  endfunction

  function automatic logic stall();
    return ($urandom % 100) < stall_percent;
  endfunction

  function automatic void check_burst(longint unsigned addr, int unsigned len, logic [2:0] size,
                                      logic [1:0] burst);
    if (size != 3'd4 || burst != 2'b01 || addr[3:0] != 0) begin
      protocol_errors++;
      $display("host memory: bad burst attributes at %h", addr);
    end
    if ((addr & 64'hFFF) + (len + 1) * 16 > 4096) begin
      protocol_errors++;
      $display("host memory: burst at %h of %0d beats crosses 4 KB", addr, len + 1);
    end
  endfunction

  // Read address ready. The bursts are queued by the read data process below, so that a burst
  // with latency 0 sends its first beat in the cycle right after its address handshake.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arready <= 1'b0;
    end else begin
      arready <= !stall();
    end
  end

  // Read data. Bursts of different IDs return in any order, and with interleave_percent set their
  // beats interleave. The beats of one ID stay in order. Stray beats change nothing of the bursts.
  // A reset is also the interconnect's, so every burst in flight is forgotten.
  logic active_q;
  int unsigned active_id_q;
  int unsigned id_beat[16];
  logic stray_q;
  int unsigned reads_open;
  int unsigned after_last_left;
  int unsigned after_last_id;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rvalid   <= 1'b0;
      active_q <= 1'b0;
      stray_q  <= 1'b0;
      rid      <= '0;
      rdata    <= '0;
      rresp    <= '0;
      rlast    <= 1'b0;
      for (int id = 0; id < 16; id++) begin
        read_queue[id].delete();
        id_beat[id] = 0;
      end
      reads_outstanding = 0;
      reads_open = 0;
      after_last_left = 0;
    end else begin
      logic busy;
      logic real_taken;
      logic fresh;
      int unsigned fresh_id;
      busy = rvalid && !rready;
      fresh = 1'b0;
      real_taken = rvalid && rready && !stray_q;
      if (arvalid && arready) begin
        burst_t burst;
        check_burst(araddr, int'(arlen), arsize, arburst);
        burst.addr = araddr;
        burst.beats = int'(arlen) + 1;
        burst.id = int'(arid);
        burst.accept_cycle = cycle;
        burst.ready_cycle = cycle + latency();
        read_queue[arid].push_back(burst);
        read_bursts++;
        reads_outstanding++;
        if (reads_outstanding > max_reads_outstanding) max_reads_outstanding = reads_outstanding;
        reads_open++;
        fresh = (burst.ready_cycle == cycle) && (read_queue[arid].size() == 1);
        fresh_id = int'(arid);
      end
      if (real_taken) begin
        if (rlast) begin
          void'(read_queue[active_id_q].pop_front());
          active_q <= 1'b0;
          reads_outstanding--;
          reads_open--;
          id_beat[active_id_q] = 0;
          if (beats_after_last != 0) begin
            after_last_left = beats_after_last;
            after_last_id = active_id_q;
            beats_after_last = 0;
          end
        end else begin
          id_beat[active_id_q]++;
        end
      end
      if (!busy) begin
        rvalid  <= 1'b0;
        stray_q <= 1'b0;
        if (after_last_left != 0) begin
          rvalid  <= 1'b1;
          stray_q <= 1'b1;
          rid     <= 4'(after_last_id);
          rdata   <= '0;
          rresp   <= 2'b00;
          rlast   <= (after_last_left == 1);
          after_last_left--;
        end else if (inject_ids.size() != 0 && !(active_q && !(real_taken && rlast))) begin
          rvalid  <= 1'b1;
          stray_q <= 1'b1;
          rid     <= 4'(inject_ids.pop_front());
          rdata   <= '0;
          rresp   <= 2'b00;
          rlast   <= inject_lasts.pop_front();
        end else if (stray_first_id < 16 && reads_open == 0
                     && ($urandom % 100) < stray_percent) begin
          // Any ID from stray_first_id up, the first of them most often, with random payload and
          // RLAST
          rvalid  <= 1'b1;
          stray_q <= 1'b1;
          rid <= 4'(($urandom % 2) ? stray_first_id
                                   : stray_first_id + $urandom % (16 - stray_first_id));
          rdata <= {$urandom, $urandom, $urandom, $urandom};
          rresp <= 2'($urandom);
          rlast <= 1'($urandom);
        end else if (!stall()) begin
          int unsigned id;
          logic found;
          int unsigned beat;
          found = 1'b0;
          id = active_id_q;
          // A burst of latency 0 just accepted goes first where the channel allows it
          if (fresh && fresh_id != hold_read_id
              && (!active_q || (real_taken && rlast) || interleave_percent != 0)) begin
            found = 1'b1;
            id = fresh_id;
          end else if (active_q && !(real_taken && rlast)
                       && ($urandom % 100) >= interleave_percent) begin
            found = 1'b1;
          end else begin
            int unsigned start;
            start = $urandom % 16;
            for (int k = 0; k < 16; k++) begin
              int unsigned candidate;
              candidate = (start + k) % 16;
              if (!found && read_queue[candidate].size() != 0 && candidate != hold_read_id) begin
                if (read_queue[candidate][0].ready_cycle <= cycle) begin
                  found = 1'b1;
                  id = candidate;
                end
              end
            end
          end
          if (found) begin
            longint unsigned addr;
            beat = id_beat[id];
            if (active_q && !(real_taken && rlast) && id != active_id_q) interleaved_beats++;
            if (beat == 0 && read_queue[id][0].accept_cycle == cycle) first_cycle_beats++;
            if (beat == 0 && cut_next_burst != 0 && cut_next_burst < read_queue[id][0].beats) begin
              read_queue[id][0].beats = cut_next_burst;
              cut_next_burst = 0;
            end
            if (beat == 0 && late_last) begin
              read_queue[id][0].beats++;
              late_last = 1'b0;
            end
            addr = read_queue[id][0].addr + 16 * beat;
            active_q <= 1'b1;
            active_id_q <= id;
            rvalid <= 1'b1;
            rid <= 4'(id);
            rdata <= peek(addr);
            rresp <= resp_at(addr);
            rlast <= (beat == read_queue[id][0].beats - 1);
            if (last_id_flip != 0 && beat == read_queue[id][0].beats - 1) begin
              rid <= 4'(id ^ last_id_flip);
              last_id_flip = 0;
            end
            if (beat_flip != 0 && id == beat_flip_id && beat == beat_flip_index) begin
              rid <= 4'(id ^ beat_flip);
              beat_flip = 0;
            end
          end
        end
      end
    end
  end

  // Stray beats as they are taken
  always @(posedge clk) begin
    if (rst_n && rvalid && rready && stray_q) begin
      stray_beats++;
      if (rlast) stray_last_beats++;
    end
  end

  // Write address and data, with data taken only for an accepted address, and the write response
  // or a stray one. The response is queued and sent by the same process, so that a response with
  // latency 0 comes in the cycle right after the last write beat.
  logic [1:0] write_resp_q;
  int unsigned write_beat_q;
  write_record_t pending_writes[$];
  logic b_stray_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awready <= 1'b0;
      wready <= 1'b0;
      write_beat_q <= 0;
      write_resp_q <= 2'b00;
      write_queue.delete();
      pending_writes.delete();
      bvalid <= 1'b0;
      bid <= '0;
      bresp <= '0;
      b_stray_q <= 1'b0;
      response_queue.delete();
    end else begin
      if (awvalid && awready) begin
        burst_t burst;
        check_burst(awaddr, int'(awlen), awsize, awburst);
        burst.addr = awaddr;
        burst.beats = int'(awlen) + 1;
        burst.id = int'(awid);
        burst.accept_cycle = cycle;
        burst.ready_cycle = 0;
        write_queue.push_back(burst);
        write_bursts++;
      end
      if (wvalid && wready) begin
        longint unsigned addr;
        write_record_t record;
        logic [1:0] resp;
        addr = write_queue[0].addr + 16 * write_beat_q;
        if (wstrb != '1) begin
          protocol_errors++;
          $display("host memory: partial strobe at %h", addr);
        end
        record.addr  = addr;
        record.data  = wdata;
        record.cycle = cycle;
        pending_writes.push_back(record);
        resp = write_resp_q;
        if (resp_at(addr) != 2'b00 && resp == 2'b00) resp = resp_at(addr);
        if (wlast != (write_beat_q == write_queue[0].beats - 1)) begin
          protocol_errors++;
          $display("host memory: wlast %b on beat %0d of %0d", wlast, write_beat_q,
                   write_queue[0].beats);
        end
        if (wlast) begin
          response_t response;
          // A burst that touches an error region writes nothing
          if (resp == 2'b00) begin
            foreach (pending_writes[i]) begin
              poke(pending_writes[i].addr, pending_writes[i].data);
              write_log.push_back(pending_writes[i]);
            end
          end
          pending_writes.delete();
          response.id = write_queue[0].id;
          response.resp = resp;
          response.accept_cycle = cycle;
          response.ready_cycle = cycle + latency();
          response_queue.push_back(response);
          void'(write_queue.pop_front());
          write_beat_q <= 0;
          write_resp_q <= 2'b00;
        end else begin
          write_beat_q <= write_beat_q + 1;
          write_resp_q <= resp;
        end
      end
      awready <= !hold_awready && !stall();
      wready  <= !hold_wready && !stall() && (write_queue.size() != 0 || (awvalid && awready));

      if (bvalid && bready && !b_stray_q) begin
        void'(response_queue.pop_front());
      end
      if (!(bvalid && !bready)) begin
        bvalid <= 1'b0;
        b_stray_q <= 1'b0;
        if (inject_bids.size() != 0) begin
          bvalid <= 1'b1;
          b_stray_q <= 1'b1;
          bid <= 4'(inject_bids.pop_front());
          bresp <= 2'b00;
        end else if ((response_queue.size() != 0) && !stall()) begin
          if (response_queue[0].ready_cycle <= cycle) begin
            bvalid <= 1'b1;
            bid <= 4'(response_queue[0].id ^ bid_flip);
            bresp <= response_queue[0].resp;
            bid_flip = 0;
            if (response_queue[0].accept_cycle == cycle) first_cycle_responses++;
          end
        end
      end
    end
  end

  always @(posedge clk) cycle <= cycle + 1;

endmodule
