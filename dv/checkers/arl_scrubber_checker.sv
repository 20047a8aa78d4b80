// Assertions for the scrub write-back of arl_scrub_port
// The shadow of read words is testbench state, updated in place at the clock
/* verilator lint_off BLKSEQ */
/* verilator lint_off UNUSEDSIGNAL */
module arl_scrubber_checker
  import arl_pkg::*;
#(
    parameter int unsigned Depth = 1024,
    parameter logic [7:0] TableId = 8'h00,
    parameter int unsigned Touches = 1,
    parameter bit WaitForWriteBack = 1'b0,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input access_slot_t                                access,
    input logic                                        read_allowed,
    input logic                                        write_allowed,
    input logic         [  Touches-1:0]                touch_valid,
    input logic         [  Touches-1:0][AddrWidth-1:0] touch_addr,
    input logic                                        port_mem_read,
    input logic                                        port_mem_write,
    input logic         [AddrWidth-1:0]                port_mem_addr,
    // Accesses that took effect, which a late block can cancel after the port issued them
    input logic                                        read_done,
    input logic                                        write_done,
    input logic                                        held_valid,
    input ecc_event_t                                  scrub_event
);

  // Access rules
  read_done_issued_a :
  assert property (@(posedge clk) disable iff (!rst_n) read_done |-> port_mem_read)
  else $error("scrub read took effect without being issued");

  write_done_issued_a :
  assert property (@(posedge clk) disable iff (!rst_n) write_done |-> port_mem_write)
  else $error("scrub write-back took effect without being issued");

  one_access_a :
  assert property (@(posedge clk) disable iff (!rst_n) !(port_mem_read && port_mem_write))
  else $error("scrub read and write-back in one cycle");

  read_in_free_slot_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      port_mem_read |-> access.free && access.target.table_id == table_id_t'(TableId)
      && read_allowed)
  else $error("scrub read outside a scrub slot for this table");

  read_in_range_a :
  assert property (@(posedge clk) disable iff (!rst_n) port_mem_read |-> 32'(port_mem_addr) < Depth)
  else $error("scrub read beyond the table");

  write_in_free_slot_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      port_mem_write |-> access.free && write_allowed && held_valid
      && !(access.target.table_id == table_id_t'(TableId) && read_allowed && !WaitForWriteBack))
  else $error("write-back in a slot that is not free for this memory");

  // A port whose reads can wait keeps every correction, so it reads nothing while a word is held
  read_waits_for_write_back_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      WaitForWriteBack && port_mem_read |-> !held_valid)
  else $error("scrub read while a corrected word waits for its write-back");

  event_source_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (scrub_event.corrected || scrub_event.uncorrectable)
      |-> scrub_event.source == EccSourceScrub && scrub_event.table_id == table_id_t'(TableId))
  else $error("scrub event without its table or source");

  // Shadow of every word read since: a write-back needs a read with no touch after it
  bit touched_since_read[int unsigned];

  always @(posedge clk) begin
    if (!rst_n) begin
      touched_since_read.delete();
    end else begin
      for (int unsigned index = 0; index < Touches; index++) begin
        if (touch_valid[index] && touched_since_read.exists(int'(touch_addr[index]))) begin
          touched_since_read[int'(touch_addr[index])] = 1'b1;
        end
      end
      if (write_done) begin
        if (!touched_since_read.exists(int'(port_mem_addr))) begin
          $error("write-back of word %0d that was never read", port_mem_addr);
        end else if (touched_since_read[int'(port_mem_addr)]) begin
          $error("write-back of word %0d after a write since its scrub read", port_mem_addr);
        end
      end
      if (read_done) begin
        touched_since_read[int'(port_mem_addr)] = 1'b0;
        for (int unsigned index = 0; index < Touches; index++) begin
          if (touch_valid[index] && touch_addr[index] == port_mem_addr) begin
            touched_since_read[int'(port_mem_addr)] = 1'b1;
          end
        end
      end
    end
  end

  // Test plan cover point: a corrected word is written back
  plan_scrub_write_back :
  cover property (@(posedge clk) disable iff (!rst_n) write_done);

endmodule
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on BLKSEQ */
