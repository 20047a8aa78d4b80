// Top-level testbench of the lookup engine

// Testbench processes keep their own state in blocking variables.
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off MULTIDRIVEN */
/* verilator lint_off SYNCASYNCNET */

module arl_tb_top;

  import arl_pkg::*;
  import arl_tb_pkg::*;

  localparam int HalfPeriod = 938;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  // Host memory and register master follow rst_n unless a test resets the block alone
  bit host_follows_reset = 1;
  logic host_rst_n;
  assign host_rst_n = rst_n || !host_follows_reset;
  bit peer_follows_reset = 1;
  logic peer_rst_n;
  assign peer_rst_n = rst_n || !peer_follows_reset;

  `include "arl_tb_dut.svh"

  // Second manager on the host memory
  logic [3:0] peer_awid;
  logic [63:0] peer_awaddr;
  logic [7:0] peer_awlen;
  logic [2:0] peer_awsize;
  logic [1:0] peer_awburst;
  logic peer_awvalid;
  logic peer_awready;
  logic [127:0] peer_wdata;
  logic [15:0] peer_wstrb;
  logic peer_wlast;
  logic peer_wvalid;
  logic peer_wready;
  logic [3:0] peer_bid;
  logic [1:0] peer_bresp;
  logic peer_bvalid;
  logic peer_bready;
  logic [3:0] peer_arid;
  logic [63:0] peer_araddr;
  logic [7:0] peer_arlen;
  logic [2:0] peer_arsize;
  logic [1:0] peer_arburst;
  logic peer_arvalid;
  logic peer_arready;
  logic [3:0] peer_rid;
  logic [127:0] peer_rdata;
  logic [1:0] peer_rresp;
  logic peer_rlast;
  logic peer_rvalid;
  logic peer_rready;

  arl_tb_axi_mem u_peer_mem (
      .clk(clk),
      .rst_n(host_rst_n),
      .awid(peer_awid),
      .awaddr(peer_awaddr),
      .awlen(peer_awlen),
      .awsize(peer_awsize),
      .awburst(peer_awburst),
      .awvalid(peer_awvalid),
      .awready(peer_awready),
      .wdata(peer_wdata),
      .wstrb(peer_wstrb),
      .wlast(peer_wlast),
      .wvalid(peer_wvalid),
      .wready(peer_wready),
      .bid(peer_bid),
      .bresp(peer_bresp),
      .bvalid(peer_bvalid),
      .bready(peer_bready),
      .arid(peer_arid),
      .araddr(peer_araddr),
      .arlen(peer_arlen),
      .arsize(peer_arsize),
      .arburst(peer_arburst),
      .arvalid(peer_arvalid),
      .arready(peer_arready),
      .rid(peer_rid),
      .rdata(peer_rdata),
      .rresp(peer_rresp),
      .rlast(peer_rlast),
      .rvalid(peer_rvalid),
      .rready(peer_rready)
  );

  arl_tb_peer_manager u_peer (
      .clk(clk),
      .rst_n(peer_rst_n),
      .awid(peer_awid),
      .awaddr(peer_awaddr),
      .awlen(peer_awlen),
      .awsize(peer_awsize),
      .awburst(peer_awburst),
      .awvalid(peer_awvalid),
      .awready(peer_awready),
      .wdata(peer_wdata),
      .wstrb(peer_wstrb),
      .wlast(peer_wlast),
      .wvalid(peer_wvalid),
      .wready(peer_wready),
      .bid(peer_bid),
      .bresp(peer_bresp),
      .bvalid(peer_bvalid),
      .bready(peer_bready),
      .arid(peer_arid),
      .araddr(peer_araddr),
      .arlen(peer_arlen),
      .arsize(peer_arsize),
      .arburst(peer_arburst),
      .arvalid(peer_arvalid),
      .arready(peer_arready),
      .rid(peer_rid),
      .rdata(peer_rdata),
      .rresp(peer_rresp),
      .rlast(peer_rlast),
      .rvalid(peer_rvalid),
      .rready(peer_rready)
  );

  `include "arl_tb_tests.svh"

endmodule
