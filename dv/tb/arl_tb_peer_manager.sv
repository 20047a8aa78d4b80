// Second AXI4 manager on the host memory, checking every read and write it makes

// Testbench processes keep their own state in blocking variables.
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off MULTIDRIVEN */
/* verilator lint_off SYNCASYNCNET */

module arl_tb_peer_manager (
    input  logic         clk,
    input  logic         rst_n,
    output logic [  3:0] awid,
    output logic [ 63:0] awaddr,
    output logic [  7:0] awlen,
    output logic [  2:0] awsize,
    output logic [  1:0] awburst,
    output logic         awvalid,
    input  logic         awready,
    output logic [127:0] wdata,
    output logic [ 15:0] wstrb,
    output logic         wlast,
    output logic         wvalid,
    input  logic         wready,
    input  logic [  3:0] bid,
    input  logic [  1:0] bresp,
    input  logic         bvalid,
    output logic         bready,
    output logic [  3:0] arid,
    output logic [ 63:0] araddr,
    output logic [  7:0] arlen,
    output logic [  2:0] arsize,
    output logic [  1:0] arburst,
    output logic         arvalid,
    input  logic         arready,
    input  logic [  3:0] rid,
    input  logic [127:0] rdata,
    input  logic [  1:0] rresp,
    input  logic         rlast,
    input  logic         rvalid,
    output logic         rready
);

  import arl_tb_pkg::*;

  // Lines of its own, one 4 KB page read and one written
  localparam longint unsigned ReadBase = 64'h0000_0050_0000_0000;
  localparam longint unsigned WriteBase = 64'h0000_0050_0001_0000;
  localparam int Lines = 256;
  localparam int MaxReads = 6;
  localparam int MaxBeats = 8;
  localparam longint unsigned Timeout = 5000;

  typedef struct {
    longint unsigned addr;
    int len;
    int beat;
    longint unsigned issued;
  } burst_t;

  // Knobs and tallies read by the tests
  bit enable = 0;
  int unsigned reads_issued = 0;
  int unsigned reads_done = 0;
  int unsigned writes_issued = 0;
  int unsigned writes_done = 0;
  int unsigned beats_checked = 0;

  burst_t reads[16][$];
  int reads_open = 0;
  bit ar_pending = 0;
  bit aw_pending = 0;
  bit w_pending = 0;
  bit write_open = 0;
  logic [3:0] write_id;
  longint unsigned write_addr;
  int write_len;
  int write_beat;
  longint unsigned write_issued;
  logic [127:0] write_data[MaxBeats];
  bit timed_out = 0;
  longint unsigned local_cycle = 0;

  function automatic logic [127:0] pattern(longint unsigned addr);
    return {addr ^ 64'h5EED_0000_0000_0000, ~addr};
  endfunction

  function automatic int outstanding();
    return reads_open + (write_open ? 1 : 0);
  endfunction

  // The read page holds a fixed pattern that nothing else writes
  function automatic void fill();
    for (int n = 0; n < Lines; n++) host.write_line(ReadBase + 16 * n, pattern(ReadBase + 16 * n), '1);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arvalid <= 1'b0;
      awvalid <= 1'b0;
      wvalid <= 1'b0;
      bready <= 1'b0;
      rready <= 1'b0;
      arid <= '0;
      araddr <= '0;
      arlen <= '0;
      arsize <= 3'd4;
      arburst <= 2'd1;
      awid <= '0;
      awaddr <= '0;
      awlen <= '0;
      awsize <= 3'd4;
      awburst <= 2'd1;
      wdata <= '0;
      wstrb <= '0;
      wlast <= 1'b0;
      foreach (reads[id]) reads[id].delete();
      reads_open = 0;
      ar_pending = 0;
      aw_pending = 0;
      w_pending = 0;
      write_open = 0;
    end else begin
      local_cycle++;

      // Read address
      if (arvalid && arready) begin
        arvalid <= 1'b0;
        ar_pending = 0;
      end
      if (!ar_pending && enable && reads_open < MaxReads && $urandom_range(99) < 60) begin
        burst_t burst;
        int id;
        id = $urandom_range(3, 1);
        burst.len = $urandom_range(MaxBeats - 1);
        burst.addr = ReadBase + 16 * longint'($urandom_range(Lines - 1 - burst.len));
        burst.beat = 0;
        burst.issued = local_cycle;
        reads[id].push_back(burst);
        reads_open++;
        reads_issued++;
        arid <= 4'(id);
        araddr <= burst.addr;
        arlen <= 8'(burst.len);
        arvalid <= 1'b1;
        ar_pending = 1;
      end

      // Read data, in order per ID
      if (rvalid && rready) begin
        if (reads[rid].size() == 0) begin
          report_error($sformatf("peer manager: read beat of ID %0d with no read outstanding", rid));
        end else begin
          burst_t burst;
          longint unsigned addr;
          burst = reads[rid][0];
          addr = burst.addr + 16 * longint'(burst.beat);
          check(rdata == pattern(addr), $sformatf(
                "peer manager: read of %h returned %h, expected %h", addr, rdata, pattern(addr)));
          check(rresp == AxiOkay, $sformatf("peer manager: read of %h response %0d", addr, rresp));
          check(rlast == (burst.beat == burst.len), $sformatf(
                "peer manager: rlast %0d on beat %0d of %0d", rlast, burst.beat, burst.len + 1));
          beats_checked++;
          burst.beat++;
          if (burst.beat > burst.len) begin
            void'(reads[rid].pop_front());
            reads_open--;
            reads_done++;
          end else begin
            reads[rid][0] = burst;
          end
        end
      end
      rready <= ($urandom_range(99) < 80);

      // Write address and data, one burst at a time
      if (awvalid && awready) begin
        awvalid <= 1'b0;
        aw_pending = 0;
      end
      if (wvalid && wready) begin
        write_beat++;
        if (write_beat > write_len) begin
          wvalid <= 1'b0;
          w_pending = 0;
        end else begin
          wdata <= write_data[write_beat];
          wlast <= (write_beat == write_len);
        end
      end

      // Write response: the lines must hold the data once it arrives
      if (bvalid && bready) begin
        if (!write_open || aw_pending || w_pending) begin
          report_error($sformatf("peer manager: write response of ID %0d with no write outstanding",
                                 bid));
        end else begin
          check(bid == write_id, $sformatf("peer manager: write response ID %0d, expected %0d",
                                           bid, write_id));
          check(bresp == AxiOkay, $sformatf("peer manager: write of %h response %0d", write_addr,
                                            bresp));
          for (int n = 0; n <= write_len; n++) begin
            check(host.read_line(write_addr + 16 * n) == write_data[n], $sformatf(
                  "peer manager: line %h holds %h after its write", write_addr + 16 * n,
                  host.read_line(write_addr + 16 * n)));
          end
          write_open = 0;
          writes_done++;
        end
      end
      bready <= ($urandom_range(99) < 80);

      if (!write_open && enable && $urandom_range(99) < 30) begin
        write_id = 4'($urandom_range(7, 4));
        write_len = $urandom_range(3);
        write_addr = WriteBase + 16 * longint'($urandom_range(Lines - 1 - write_len));
        for (int n = 0; n <= write_len; n++) write_data[n] = {$urandom, $urandom, $urandom, $urandom};
        write_beat = 0;
        write_issued = local_cycle;
        write_open = 1;
        writes_issued++;
        awid <= write_id;
        awaddr <= write_addr;
        awlen <= 8'(write_len);
        awvalid <= 1'b1;
        aw_pending = 1;
        wdata <= write_data[0];
        wstrb <= '1;
        wlast <= (write_len == 0);
        wvalid <= 1'b1;
        w_pending = 1;
      end

      // Nothing may wait for ever
      if (!timed_out) begin
        if (write_open && local_cycle - write_issued > Timeout) begin
          report_error($sformatf("peer manager: write of %h open for %0d cycles", write_addr,
                                 Timeout));
          timed_out = 1;
        end
        foreach (reads[id]) begin
          if (!timed_out && reads[id].size() > 0 && local_cycle - reads[id][0].issued > Timeout)
          begin
            report_error($sformatf("peer manager: read of %h (ID %0d) open for %0d cycles",
                                   reads[id][0].addr, id, Timeout));
            timed_out = 1;
          end
        end
      end
    end
  end

endmodule
