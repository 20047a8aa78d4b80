// Line-rate lookup source

// Testbench processes keep their own state in blocking variables.
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off MULTIDRIVEN */
/* verilator lint_off SYNCASYNCNET */

module arl_tb_traffic (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          req_ready,
    output logic                          req_valid,
    output logic [ arl_pkg::VrfWidth-1:0] req_vrf,
    output logic                          req_family,
    output logic [ arl_pkg::KeyWidth-1:0] req_addr,
    output logic [arl_pkg::HashWidth-1:0] req_hash,
    output logic [ arl_pkg::TagWidth-1:0] req_tag
);

  import arl_pkg::*;
  import arl_tb_pkg::*;

  logic [TagWidth-1:0] next_tag;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid <= 1'b0;
      req_vrf <= '0;
      req_family <= 1'b0;
      req_addr <= '0;
      req_hash <= '0;
      req_tag <= '0;
      next_tag <= '0;
    end else begin
      if (!req_valid || req_ready) begin
        if (traffic_enable && (traffic_limit < 0 || traffic_sent < traffic_limit) && $urandom_range(
                99
            ) < traffic_valid_percent) begin
          logic [VrfWidth-1:0] vrf;
          logic family;
          logic [KeyWidth-1:0] key;
          draw_request(vrf, family, key);
          if (traffic_ipv4_low_bits && !family) key[95:0] = {$urandom, $urandom, $urandom | 32'h1};
          req_valid <= 1'b1;
          req_vrf <= vrf;
          req_family <= family;
          req_addr <= key;
          req_hash <= HashWidth'($urandom);
          req_tag <= next_tag;
          next_tag <= next_tag + 1'b1;
          traffic_sent++;
        end else begin
          req_valid <= 1'b0;
        end
      end
    end
  end

endmodule
