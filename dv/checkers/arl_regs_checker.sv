// AXI4-Lite protocol assertions on the register block's subordinate port
module arl_regs_checker #(
    parameter int unsigned AddrWidth = 16,
    parameter int unsigned ResponseLimit = 16,
    parameter int unsigned PoolSizeWidth = 7
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [AddrWidth-1:0] s_axil_awaddr,
    input logic                 s_axil_awvalid,
    input logic                 s_axil_awready,
    input logic [         31:0] s_axil_wdata,
    input logic [          3:0] s_axil_wstrb,
    input logic                 s_axil_wvalid,
    input logic                 s_axil_wready,
    input logic [          1:0] s_axil_bresp,
    input logic                 s_axil_bvalid,
    input logic                 s_axil_bready,
    input logic [AddrWidth-1:0] s_axil_araddr,
    input logic                 s_axil_arvalid,
    input logic                 s_axil_arready,
    input logic [         31:0] s_axil_rdata,
    input logic [          1:0] s_axil_rresp,
    input logic                 s_axil_rvalid,
    input logic                 s_axil_rready,

    // Spare pool size in effect and the conditions that fix it
    input logic [PoolSizeWidth-1:0] regs_pool_size,
    input logic                     all_init_done,
    input logic                     enable
);

  default clocking @(posedge clk);
  endclocking

  // Handshakes
  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic ar_fire;
  logic r_fire;

  assign aw_fire = s_axil_awvalid && s_axil_awready;
  assign w_fire  = s_axil_wvalid && s_axil_wready;
  assign b_fire  = s_axil_bvalid && s_axil_bready;
  assign ar_fire = s_axil_arvalid && s_axil_arready;
  assign r_fire  = s_axil_rvalid && s_axil_rready;

  // Requests still owed a response, and cycles a complete request has waited for one
  int unsigned aw_open;
  int unsigned w_open;
  int unsigned ar_open;
  int unsigned write_wait;
  int unsigned read_wait;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_open    <= 0;
      w_open     <= 0;
      ar_open    <= 0;
      write_wait <= 0;
      read_wait  <= 0;
    end else begin
      aw_open <= aw_open + (aw_fire ? 1 : 0) - (b_fire ? 1 : 0);
      w_open <= w_open + (w_fire ? 1 : 0) - (b_fire ? 1 : 0);
      ar_open <= ar_open + (ar_fire ? 1 : 0) - (r_fire ? 1 : 0);
      write_wait <= (aw_open != 0 && w_open != 0 && !s_axil_bvalid) ? write_wait + 1 : 0;
      read_wait <= (ar_open != 0 && !s_axil_rvalid) ? read_wait + 1 : 0;
    end
  end

  // The first edge of a simulation samples flops that the reset has not reached yet
  logic reset_seen_q = 1'b0;

  always_ff @(posedge clk) begin
    reset_seen_q <= !rst_n;
  end

  // Manager side: a valid request holds until it is taken
  aw_hold_a :
  assert property (disable iff (!rst_n)
      s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
      s_axil_awaddr
  ))
  else $error("write address dropped or changed before awready");

  w_hold_a :
  assert property (disable iff (!rst_n)
      s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(
      {s_axil_wdata, s_axil_wstrb}
  ))
  else $error("write data dropped or changed before wready");

  ar_hold_a :
  assert property (disable iff (!rst_n)
      s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
      s_axil_araddr
  ))
  else $error("read address dropped or changed before arready");

  // Subordinate side: a response holds until it is taken
  b_hold_a :
  assert property (disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ))
  else $error("write response dropped or changed before bready");

  r_hold_a :
  assert property (disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      {s_axil_rdata, s_axil_rresp}
  ))
  else $error("read data dropped or changed before rready");

  // Exactly one response per request: none without an open request, and none left owed
  b_after_request_a :
  assert property (disable iff (!rst_n) s_axil_bvalid |-> aw_open != 0 && w_open != 0)
  else $error("write response without an open write");

  r_after_request_a :
  assert property (disable iff (!rst_n) s_axil_rvalid |-> ar_open != 0)
  else $error("read data without an open read");

  b_in_time_a :
  assert property (disable iff (!rst_n) write_wait < ResponseLimit)
  else $error("write accepted but not answered within %0d cycles", ResponseLimit);

  r_in_time_a :
  assert property (disable iff (!rst_n) read_wait < ResponseLimit)
  else $error("read accepted but not answered within %0d cycles", ResponseLimit);

  // Reset: nothing is ready or valid
  reset_quiet_a :
  assert property (reset_seen_q && !rst_n |-> !s_axil_awready && !s_axil_wready
                   && !s_axil_arready && !s_axil_bvalid && !s_axil_rvalid)
  else $error("AXI4-Lite ready or response valid while in reset");

  known_a :
  assert property (disable iff (!rst_n) !$isunknown(
      {s_axil_awready, s_axil_wready, s_axil_arready, s_axil_bvalid, s_axil_rvalid}
  ))
  else $error("AXI4-Lite handshake output unknown");

  // The pool is fixed from the first cycle with init done and the block enabled until reset
  logic pool_fixed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pool_fixed_q <= 1'b0;
    else if (all_init_done && enable) pool_fixed_q <= 1'b1;
  end

  pool_held_a :
  assert property (disable iff (!rst_n) pool_fixed_q |-> $stable(regs_pool_size))
  else $error("SPARE_POOL_SIZE.size_in_effect changed after the pool was fixed");

  pool_fixed_c :
  cover property (disable iff (!rst_n) $rose(pool_fixed_q)
                  && regs_pool_size != PoolSizeWidth'(1 << (PoolSizeWidth - 1)));

  // Stalled responses and back-to-back requests must occur
  b_stall_c :
  cover property (disable iff (!rst_n) s_axil_bvalid && !s_axil_bready);
  r_stall_c :
  cover property (disable iff (!rst_n) s_axil_rvalid && !s_axil_rready);
  request_in_reset_c :
  cover property (reset_seen_q && !rst_n && s_axil_awvalid && s_axil_arvalid);

endmodule

bind arl_regs arl_regs_checker #(
    .AddrWidth    (arl_ctrl_pkg::RegAddrWidth),
    .PoolSizeWidth(arl_pkg::SparePageWidth + 1)
) u_regs_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axil_awaddr (s_axil_awaddr),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_wdata  (s_axil_wdata),
    .s_axil_wstrb  (s_axil_wstrb),
    .s_axil_wvalid (s_axil_wvalid),
    .s_axil_wready (s_axil_wready),
    .s_axil_bresp  (s_axil_bresp),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_bready (s_axil_bready),
    .s_axil_araddr (s_axil_araddr),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_rdata  (s_axil_rdata),
    .s_axil_rresp  (s_axil_rresp),
    .s_axil_rvalid (s_axil_rvalid),
    .s_axil_rready (s_axil_rready),
    .regs_pool_size(regs_pool_size),
    .all_init_done (all_init_done),
    .enable        (regs_cp_config.enable)
);
