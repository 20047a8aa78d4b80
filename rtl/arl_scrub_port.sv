// Scrub port of one memory
//
// A scrub slot that names this table reads one word at the memory's access point. The word is
// registered, corrected and re-encoded over the next three cycles, and a corrected word is held
// until a later free slot passes the access point, where it is written back. Any write or new
// pending entry that touches the held address after the read drops the write-back, so an older
// word never lands over a newer one. Only one word is held, and a correction found while another
// one waits for its slot is reported but not written back. Ports of the held tables, whose reads
// can wait, set WaitForWriteBack and take no read until the last one has been decoded and its
// write-back has gone, so none of their corrections is lost. An uncorrectable word that the owner
// marks dead in the read cycle is written back as the cleared word, so it is logged only once.
//
// A memory whose owner lets another writer pre-empt the port at the memory sets LateBlock. The
// port then issues its access from the allowed inputs alone, and the blocked inputs, which may
// come late in the cycle, cancel it in the port's own state only.
module arl_scrub_port #(
    parameter  int unsigned       Width            = 64,
    parameter  int unsigned       Depth            = 1024,
    parameter  logic        [7:0] TableId          = 8'h00,
    parameter  int unsigned       Touches          = 1,
    parameter  bit                WaitForWriteBack = 1'b0,
    parameter  bit                LateBlock        = 1'b0,
    localparam int unsigned       CodeWidth        = arl_pkg::ecc_code_width(Width),
    localparam int unsigned       AddrWidth        = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    // Slot at the access point, and whether the owner lets the port read or write in this cycle.
    // The update flag and the address bits above the depth are not needed here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  arl_pkg::access_slot_t                                access,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                                 read_allowed,
    input  logic                                                 write_allowed,
    // With LateBlock, the access issued in this cycle lost the memory to a higher-priority write
    input  logic                                                 read_blocked = 1'b0,
    input  logic                                                 write_blocked = 1'b0,
    // The word read in this cycle holds no live data. Memories on the lookup path have none.
    input  logic                                                 read_dead = 1'b0,
    // Writes and new pending entries of the owner
    input  logic                  [  Touches-1:0]                touch_valid,
    input  logic                  [  Touches-1:0][AddrWidth-1:0] touch_addr,
    // Memory side, read data one cycle after the read
    output logic                                                 port_mem_read,
    output logic                                                 port_mem_write,
    output logic                  [AddrWidth-1:0]                port_mem_addr,
    output logic                  [CodeWidth-1:0]                port_mem_wdata,
    input  logic                  [CodeWidth-1:0]                mem_port_rdata,
    // Held word, for the owner's write check and the checker
    output logic                                                 held_valid,
    output logic                  [AddrWidth-1:0]                held_addr,
    output arl_pkg::ecc_event_t                                  scrub_event
);

  import arl_pkg::*;

  function automatic logic touched(input logic [Touches-1:0] valid,
                                   input logic [Touches-1:0][AddrWidth-1:0] addr,
                                   input logic [AddrWidth-1:0] word);
    logic hit;
    hit = 1'b0;
    for (int unsigned index = 0; index < Touches; index++) begin
      hit = hit || (valid[index] && (addr[index] == word));
    end
    return hit;
  endfunction

  // Read at the access point
  logic                 read_issue_s0;
  logic                 write_issue_s0;
  logic                 read_s0;
  logic                 write_s0;
  logic                 held_touched;
  logic [AddrWidth-1:0] read_addr_s0;

  assign read_addr_s0 = AddrWidth'(access.target.addr);
  logic read_busy;

  assign held_touched = touched(touch_valid, touch_addr, held_addr);
  assign read_issue_s0 = access.free && (access.target.table_id == table_id_t'(TableId))
      && read_allowed && !read_busy;

  // A late-blocked port issues a write-back even when a touch drops it in the same cycle. Such a
  // touch is either a write on the same page, which wins at the memory, or a new pending entry,
  // whose write lands after the old word.
  if (LateBlock) begin : gen_late_block
    assign write_issue_s0 = held_valid && access.free && !read_issue_s0 && write_allowed;
  end else begin : gen_early_block
    assign write_issue_s0 = held_valid && access.free && !read_issue_s0 && write_allowed
        && !held_touched;
  end

  assign read_s0 = read_issue_s0 && !read_blocked;
  assign write_s0 = write_issue_s0 && !write_blocked && !held_touched;

  assign port_mem_read = read_issue_s0;
  assign port_mem_write = write_issue_s0;
  assign port_mem_addr = write_issue_s0 ? held_addr : read_addr_s0;

  // Read data register
  logic                 read_s1_q;
  logic                 read_s2_q;
  logic                 read_s3_q;
  logic                 dirty_s1_q;
  logic                 dirty_s2_q;
  logic                 dirty_s3_q;
  logic                 dead_s1_q;
  logic                 dead_s2_q;
  logic [AddrWidth-1:0] addr_s1_q;
  logic [AddrWidth-1:0] addr_s2_q;
  logic [AddrWidth-1:0] addr_s3_q;
  logic [CodeWidth-1:0] code_s2_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_s1_q  <= 1'b0;
      read_s2_q  <= 1'b0;
      read_s3_q  <= 1'b0;
      dirty_s1_q <= 1'b0;
      dirty_s2_q <= 1'b0;
      dirty_s3_q <= 1'b0;
    end else begin
      read_s1_q  <= read_s0;
      read_s2_q  <= read_s1_q;
      read_s3_q  <= read_s2_q;
      dirty_s1_q <= read_s0 && touched(touch_valid, touch_addr, read_addr_s0);
      dirty_s2_q <= read_s1_q && (dirty_s1_q || touched(touch_valid, touch_addr, addr_s1_q));
      dirty_s3_q <= read_s2_q && (dirty_s2_q || touched(touch_valid, touch_addr, addr_s2_q));
    end
  end

  always_ff @(posedge clk) begin
    if (read_s0) begin
      addr_s1_q <= read_addr_s0;
      dead_s1_q <= read_dead;
    end
    if (read_s1_q) begin
      addr_s2_q <= addr_s1_q;
      dead_s2_q <= dead_s1_q;
      code_s2_q <= mem_port_rdata;
    end
    if (read_s2_q) begin
      addr_s3_q <= addr_s2_q;
    end
  end

  // Correction
  logic [Width-1:0] data_s2;
  logic             corrected_s2;
  logic             uncorrectable_s2;
  logic [Width-1:0] data_s3_q;
  logic             fix_s3_q;

  arl_secded_dec #(
      .DataWidth(Width)
  ) u_dec (
      .code         (code_s2_q),
      .data         (data_s2),
      .corrected    (corrected_s2),
      .uncorrectable(uncorrectable_s2)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fix_s3_q    <= 1'b0;
      scrub_event <= '0;
    end else begin
      fix_s3_q <= read_s2_q && (uncorrectable_s2 ? dead_s2_q : corrected_s2);
      scrub_event <= ecc_event_of(
          read_s2_q && corrected_s2,
          read_s2_q && uncorrectable_s2,
          EccSourceScrub,
          TableId,
          TableWriteAddrWidth'(addr_s2_q)
      );
    end
  end

  // A dead uncorrectable word goes back as zero data with its check bits
  always_ff @(posedge clk) begin
    if (read_s2_q && (corrected_s2 || uncorrectable_s2)) begin
      data_s3_q <= uncorrectable_s2 ? '0 : data_s2;
    end
  end

  // Held word
  logic [CodeWidth-1:0] data_code_s3;
  logic                 hold_s3;
  logic                 held_leaving;
  logic [CodeWidth-1:0] held_code_q;

  arl_secded_enc #(
      .DataWidth(Width)
  ) u_enc (
      .data(data_s3_q),
      .code(data_code_s3)
  );

  // The register takes a new word when it is empty or its word leaves in this cycle, so back-to-back
  // scrub slots lose no correction
  assign held_leaving = held_valid && (write_s0 || held_touched);
  assign hold_s3 = read_s3_q && fix_s3_q && (!held_valid || held_leaving) && !(dirty_s3_q || touched(
      touch_valid, touch_addr, addr_s3_q
  ));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_valid <= 1'b0;
    end else if (hold_s3) begin
      held_valid <= 1'b1;
    end else if (held_leaving) begin
      held_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (hold_s3) begin
      held_addr   <= addr_s3_q;
      held_code_q <= data_code_s3;
    end
  end

  assign port_mem_wdata = held_code_q;

  assign read_busy = WaitForWriteBack && (read_s1_q || read_s2_q || read_s3_q || held_valid);

endmodule
