// Handshake rules at the ports of the lookup engine

// Testbench processes keep their own state in blocking variables.
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off MULTIDRIVEN */
/* verilator lint_off SYNCASYNCNET */

module arl_tb_port_checker (
    input logic         clk,
    input logic         rst_n,
    input logic         res_valid,
    input logic         res_ready,
    input logic [ 78:0] res_payload,
    input logic         m_axi_arvalid,
    input logic         m_axi_arready,
    input logic [ 80:0] m_axi_ar_payload,
    input logic         m_axi_awvalid,
    input logic         m_axi_awready,
    input logic [ 80:0] m_axi_aw_payload,
    input logic         m_axi_wvalid,
    input logic         m_axi_wready,
    input logic [144:0] m_axi_w_payload,
    input logic         s_axil_rvalid,
    input logic         s_axil_rready,
    input logic [ 33:0] s_axil_r_payload,
    input logic         s_axil_bvalid,
    input logic         s_axil_bready,
    input logic [  1:0] s_axil_bresp,
    input logic         req_ready,
    input logic         irq,
    input logic         s_axil_awready,
    input logic         s_axil_wready,
    input logic         s_axil_arready,
    input logic         m_axi_bready,
    input logic         m_axi_rready
);

  // Result stays valid and stable until taken
  res_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid && !res_ready |=> res_valid && $stable(
      res_payload
  ))
  else arl_tb_pkg::report_error("res_hold: result changed or dropped while stalled");

  // AXI4 manager channels hold while stalled
  ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      m_axi_ar_payload
  ))
  else arl_tb_pkg::report_error("ar_hold: AR changed or dropped while stalled");
  aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      m_axi_aw_payload
  ))
  else arl_tb_pkg::report_error("aw_hold: AW changed or dropped while stalled");
  w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      m_axi_w_payload
  ))
  else arl_tb_pkg::report_error("w_hold: W changed or dropped while stalled");

  // AXI4-Lite responses hold while stalled
  axil_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_r_payload
  ))
  else arl_tb_pkg::report_error("axil_r_hold: AXI4-Lite R changed or dropped while stalled");
  axil_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ))
  else arl_tb_pkg::report_error("axil_b_hold: AXI4-Lite B changed or dropped while stalled");

  // While rst_n is low nothing is offered or accepted, and every output with a reset value holds
  // it. rst_n is asserted asynchronously, so the outputs take these values before the first edge
  // of a reset. The first reset of a simulation is the exception: its first edge samples flops
  // that start at random values and that the reset has not reached yet, so there the comparison
  // starts at the second edge. Every reset must be compared at one edge at least.
  localparam logic [80:0] AddrReset = {4'd0, 64'd0, 8'd0, 3'd4, 2'd1};
  localparam logic [16:0] WriteReset = {16'hFFFF, 1'b0};

  logic reset_seen_q = 1'b0;
  logic released_q = 1'b0;
  int unsigned reset_edges_q = 0;

  always @(posedge clk) begin
    reset_seen_q <= !rst_n;
    if (rst_n && reset_seen_q) begin
      released_q <= 1'b1;
      arl_tb_pkg::check(reset_edges_q != 0, "reset released with no output compared");
      reset_edges_q <= 0;
    end
    if (!rst_n && (reset_seen_q || released_q)) begin
      reset_edges_q <= reset_edges_q + 1;
      arl_tb_pkg::reset_port_checks++;
      arl_tb_pkg::check(!req_ready && !res_valid && !irq,
                        "req_ready, res_valid or irq high during reset");
      arl_tb_pkg::check(!m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid,
                        "AXI4 manager valid high during reset");
      arl_tb_pkg::check(
          !s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_rvalid && !s_axil_bvalid,
          "AXI4-Lite ready or valid high during reset");
      arl_tb_pkg::check(m_axi_ar_payload === AddrReset, $sformatf(
                        "arid/addr/len/size/burst %h %h %h %h %h during reset, expected 0 0 0 4 1",
                        m_axi_ar_payload[80:77],
                        m_axi_ar_payload[76:13],
                        m_axi_ar_payload[12:5],
                        m_axi_ar_payload[4:2],
                        m_axi_ar_payload[1:0]
                        ));
      arl_tb_pkg::check(m_axi_aw_payload === AddrReset, $sformatf(
                        "awid/addr/len/size/burst %h %h %h %h %h during reset, expected 0 0 0 4 1",
                        m_axi_aw_payload[80:77],
                        m_axi_aw_payload[76:13],
                        m_axi_aw_payload[12:5],
                        m_axi_aw_payload[4:2],
                        m_axi_aw_payload[1:0]
                        ));
      arl_tb_pkg::check(m_axi_w_payload[16:0] === WriteReset, $sformatf(
                        "wstrb, wlast %h %b during reset, expected ffff 0",
                        m_axi_w_payload[16:1],
                        m_axi_w_payload[0]
                        ));
      arl_tb_pkg::check(
          (m_axi_bready === 1'b1) && (m_axi_rready === 1'b1), $sformatf(
          "bready, rready %b %b during reset, expected 1 1", m_axi_bready, m_axi_rready));
      arl_tb_pkg::check((s_axil_r_payload === '0) && (s_axil_bresp === '0), $sformatf(
                        "AXI4-Lite rdata, rresp, bresp %h %h %h during reset, expected 0 0 0",
                        s_axil_r_payload[33:2],
                        s_axil_r_payload[1:0],
                        s_axil_bresp
                        ));
    end
  end

endmodule
