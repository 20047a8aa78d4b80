// 1R1W SRAM of an off-path owner with its scrub port
//
// The owner's reads and writes always win the two ports. The scrub port reads in a cycle without
// an owner read and writes back in a cycle without an owner write, and every owner write is its
// touch. Because the ports are shared, an owner read and a scrub write-back of one word may meet,
// and the RAM then returns the old word, which the owner corrects like any other read.
module arl_scrubbed_1r1w #(
    parameter  int unsigned       Width     = 32,
    parameter  int unsigned       Depth     = 64,
    parameter  int unsigned       TileDepth = 64,
    parameter  logic        [7:0] TableId   = 8'h00,
    localparam int unsigned       CodeWidth = arl_pkg::ecc_code_width(Width),
    localparam int unsigned       AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    // Owner ports, code words
    input  logic                                  rd_req,
    input  logic                  [AddrWidth-1:0] rd_addr,
    output logic                  [CodeWidth-1:0] rdata,
    input  logic                                  wr_req,
    input  logic                  [AddrWidth-1:0] wr_addr,
    input  logic                  [CodeWidth-1:0] wdata,
    input  logic                                  clear_start,
    output logic                                  clear_done,
    // Scrub side
    input  arl_pkg::access_slot_t                 scrub_access,
    input  logic                                  scrub_dead,
    output logic                                  scrub_taken,
    output arl_pkg::ecc_event_t                   scrub_event
);

  logic                 scrub_read;
  logic                 scrub_write;
  logic [AddrWidth-1:0] scrub_addr;
  logic [CodeWidth-1:0] scrub_wdata;
  // The held word is only used by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                 scrub_held_valid;
  logic [AddrWidth-1:0] scrub_held_addr;
  /* verilator lint_on UNUSEDSIGNAL */

  arl_scrub_port #(
      .Width(Width),
      .Depth(Depth),
      .TableId(TableId),
      .Touches(1),
      .WaitForWriteBack(1'b1)
  ) u_scrub_port (
      .clk           (clk),
      .rst_n         (rst_n),
      .access        (scrub_access),
      .read_allowed  (!rd_req),
      .write_allowed (!wr_req),
      .read_dead     (scrub_dead),
      .touch_valid   (wr_req),
      .touch_addr    (wr_addr),
      .port_mem_read (scrub_read),
      .port_mem_write(scrub_write),
      .port_mem_addr (scrub_addr),
      .port_mem_wdata(scrub_wdata),
      .mem_port_rdata(rdata),
      .held_valid    (scrub_held_valid),
      .held_addr     (scrub_held_addr),
      .scrub_event   (scrub_event)
  );

  assign scrub_taken = scrub_read;

  arl_sram_1r1w #(
      .Width    (CodeWidth),
      .Depth    (Depth),
      .TileDepth(TileDepth)
  ) u_sram (
      .clk        (clk),
      .rst_n      (rst_n),
      .rd_req     (rd_req || scrub_read),
      .rd_addr    (rd_req ? rd_addr : scrub_addr),
      .rdata      (rdata),
      .wr_req     (wr_req || scrub_write),
      .wr_addr    (wr_req ? wr_addr : scrub_addr),
      .wdata      (wr_req ? wdata : scrub_wdata),
      .clear_start(clear_start),
      .clear_done (clear_done)
  );

endmodule
