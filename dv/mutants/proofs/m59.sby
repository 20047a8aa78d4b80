# m59: the data of arl_axi_manager's beat register loads on any R beat or while the R ID names a
# client, with || in place of &&. Miter of the original and the mutant manager with shared inputs, with the
# parameters of arl_cmd_proc. Every output is compared, the client beat only while one of its valid
# bits is high, where a client reads it. Storage without reset starts equal in both copies. Every
# register is compared, the beat register only while one of its valid bits is high.
[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang --top arl_miter arl_pkg.sv arl_ctrl_pkg.sv arl_axi_manager.sv mutant.sv miter.sv
prep -top arl_miter
memory_map
setundef -undriven -zero
opt_clean

[files]
rtl/arl_pkg.sv
rtl/arl_ctrl_pkg.sv
rtl/arl_axi_manager.sv
mutant.sv

[file miter.sv]
`define SAME(path) (u_gold.path == u_gate.path)

module arl_miter
  import arl_ctrl_pkg::*;
#(
    parameter int unsigned ReadClients    = 3,
    parameter int unsigned MaxBurstBeats  = 16,
    parameter int unsigned MaxOutstanding = 8
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic            [    ReadClients-1:0]   client_axi_rd_req_valid,
    input host_request_t   [    ReadClients-1:0]   client_axi_rd_req,
    input logic                                    client_axi_wr_req_valid,
    input host_request_t                           client_axi_wr_req,
    input logic                                    client_axi_wr_data_valid,
    input logic            [  HostDataWidth-1:0]   client_axi_wr_data,
    input logic                                    m_axi_awready,
    input logic                                    m_axi_wready,
    input logic            [                3:0]   m_axi_bid,
    input logic            [                1:0]   m_axi_bresp,
    input logic                                    m_axi_bvalid,
    input logic                                    m_axi_arready,
    input logic            [                3:0]   m_axi_rid,
    input logic            [  HostDataWidth-1:0]   m_axi_rdata,
    input logic            [                1:0]   m_axi_rresp,
    input logic                                    m_axi_rlast,
    input logic                                    m_axi_rvalid
);

  typedef struct packed {
    logic [ReadClients-1:0]   axi_client_rd_req_ready;
    logic [ReadClients-1:0]   axi_client_rd_beat_valid;
    host_read_beat_t          axi_client_rd_beat;
    logic                     axi_client_wr_req_ready;
    logic                     axi_client_wr_data_ready;
    logic                     axi_client_wr_done_valid;
    host_write_done_t         axi_client_wr_done;
    logic                     axi_client_quiet;
    logic                     axi_regs_unknown_rid;
    logic [3:0]               m_axi_awid;
    logic [HostAddrWidth-1:0] m_axi_awaddr;
    logic [7:0]               m_axi_awlen;
    logic [2:0]               m_axi_awsize;
    logic [1:0]               m_axi_awburst;
    logic                     m_axi_awvalid;
    logic [HostDataWidth-1:0] m_axi_wdata;
    logic [HostBeatBytes-1:0] m_axi_wstrb;
    logic                     m_axi_wlast;
    logic                     m_axi_wvalid;
    logic                     m_axi_bready;
    logic [3:0]               m_axi_arid;
    logic [HostAddrWidth-1:0] m_axi_araddr;
    logic [7:0]               m_axi_arlen;
    logic [2:0]               m_axi_arsize;
    logic [1:0]               m_axi_arburst;
    logic                     m_axi_arvalid;
    logic                     m_axi_rready;
  } outputs_t;

  outputs_t gold;
  outputs_t gate;

  arl_axi_manager #(
      .ReadClients   (ReadClients),
      .MaxBurstBeats (MaxBurstBeats),
      .MaxOutstanding(MaxOutstanding)
  ) u_gold (
      .clk, .rst_n, .client_axi_rd_req_valid, .client_axi_wr_req_valid, .client_axi_wr_req,
      .client_axi_wr_data_valid, .client_axi_wr_data, .m_axi_awready, .m_axi_wready, .m_axi_bid,
      .m_axi_bresp, .m_axi_bvalid, .m_axi_arready, .m_axi_rid, .m_axi_rdata, .m_axi_rresp,
      .m_axi_rlast, .m_axi_rvalid,
      .client_axi_rd_req,
      .axi_client_rd_req_ready (gold.axi_client_rd_req_ready),
      .axi_client_rd_beat_valid(gold.axi_client_rd_beat_valid),
      .axi_client_rd_beat      (gold.axi_client_rd_beat),
      .axi_client_wr_req_ready (gold.axi_client_wr_req_ready),
      .axi_client_wr_data_ready(gold.axi_client_wr_data_ready),
      .axi_client_wr_done_valid(gold.axi_client_wr_done_valid),
      .axi_client_wr_done      (gold.axi_client_wr_done),
      .axi_client_quiet        (gold.axi_client_quiet),
      .axi_regs_unknown_rid    (gold.axi_regs_unknown_rid),
      .m_axi_awid              (gold.m_axi_awid),
      .m_axi_awaddr            (gold.m_axi_awaddr),
      .m_axi_awlen             (gold.m_axi_awlen),
      .m_axi_awsize            (gold.m_axi_awsize),
      .m_axi_awburst           (gold.m_axi_awburst),
      .m_axi_awvalid           (gold.m_axi_awvalid),
      .m_axi_wdata             (gold.m_axi_wdata),
      .m_axi_wstrb             (gold.m_axi_wstrb),
      .m_axi_wlast             (gold.m_axi_wlast),
      .m_axi_wvalid            (gold.m_axi_wvalid),
      .m_axi_bready            (gold.m_axi_bready),
      .m_axi_arid              (gold.m_axi_arid),
      .m_axi_araddr            (gold.m_axi_araddr),
      .m_axi_arlen             (gold.m_axi_arlen),
      .m_axi_arsize            (gold.m_axi_arsize),
      .m_axi_arburst           (gold.m_axi_arburst),
      .m_axi_arvalid           (gold.m_axi_arvalid),
      .m_axi_rready            (gold.m_axi_rready)
  );

  arl_axi_manager_mutant #(
      .ReadClients   (ReadClients),
      .MaxBurstBeats (MaxBurstBeats),
      .MaxOutstanding(MaxOutstanding)
  ) u_gate (
      .clk, .rst_n, .client_axi_rd_req_valid, .client_axi_wr_req_valid, .client_axi_wr_req,
      .client_axi_wr_data_valid, .client_axi_wr_data, .m_axi_awready, .m_axi_wready, .m_axi_bid,
      .m_axi_bresp, .m_axi_bvalid, .m_axi_arready, .m_axi_rid, .m_axi_rdata, .m_axi_rresp,
      .m_axi_rlast, .m_axi_rvalid,
      .client_axi_rd_req,
      .axi_client_rd_req_ready (gate.axi_client_rd_req_ready),
      .axi_client_rd_beat_valid(gate.axi_client_rd_beat_valid),
      .axi_client_rd_beat      (gate.axi_client_rd_beat),
      .axi_client_wr_req_ready (gate.axi_client_wr_req_ready),
      .axi_client_wr_data_ready(gate.axi_client_wr_data_ready),
      .axi_client_wr_done_valid(gate.axi_client_wr_done_valid),
      .axi_client_wr_done      (gate.axi_client_wr_done),
      .axi_client_quiet        (gate.axi_client_quiet),
      .axi_regs_unknown_rid    (gate.axi_regs_unknown_rid),
      .m_axi_awid              (gate.m_axi_awid),
      .m_axi_awaddr            (gate.m_axi_awaddr),
      .m_axi_awlen             (gate.m_axi_awlen),
      .m_axi_awsize            (gate.m_axi_awsize),
      .m_axi_awburst           (gate.m_axi_awburst),
      .m_axi_awvalid           (gate.m_axi_awvalid),
      .m_axi_wdata             (gate.m_axi_wdata),
      .m_axi_wstrb             (gate.m_axi_wstrb),
      .m_axi_wlast             (gate.m_axi_wlast),
      .m_axi_wvalid            (gate.m_axi_wvalid),
      .m_axi_bready            (gate.m_axi_bready),
      .m_axi_arid              (gate.m_axi_arid),
      .m_axi_araddr            (gate.m_axi_araddr),
      .m_axi_arlen             (gate.m_axi_arlen),
      .m_axi_arsize            (gate.m_axi_arsize),
      .m_axi_arburst           (gate.m_axi_arburst),
      .m_axi_arvalid           (gate.m_axi_arvalid),
      .m_axi_rready            (gate.m_axi_rready)
  );

  // Start in reset
  logic first_q = 1'b1;
  always_ff @(posedge clk) first_q <= 1'b0;
  always_comb if (first_q) assume (!rst_n);

  // Equal power-up contents of the storage without reset
  always_comb begin
    if (first_q) begin
      assume (`SAME(beat_q));
      assume (`SAME(w_data_q));
      for (int i = 0; i < MaxOutstanding; i++) begin
        for (int c = 0; c < ReadClients; c++) begin
          assume (`SAME(rd_burst_addr_q[c][i]));
          assume (`SAME(rd_burst_len_q[c][i]));
        end
        assume (`SAME(b_record_q[i]));
        assume (`SAME(w_len_q[i]));
        assume (`SAME(w_silent_burst_q[i]));
      end
    end
  end

  // Ports, the client beat only with a beat valid
  outputs_t gold_masked;
  outputs_t gate_masked;
  always_comb begin
    gold_masked = gold;
    gate_masked = gate;
    if (gold.axi_client_rd_beat_valid == '0) gold_masked.axi_client_rd_beat = '0;
    if (gate.axi_client_rd_beat_valid == '0) gate_masked.axi_client_rd_beat = '0;
  end
  always_comb assert (gold_masked == gate_masked);

  // Registers, the one the mutant changes only with its valid
  always_comb begin
    assert (`SAME(rd_active_q));
    assert (`SAME(rd_addr_q));
    assert (`SAME(rd_beats_q));
    assert (`SAME(rd_count_q));
    assert (`SAME(rd_open_q));
    assert (`SAME(rd_fault_q));
    assert (`SAME(rd_push_ptr_q));
    assert (`SAME(rd_pop_ptr_q));
    assert (`SAME(rd_beat_offset_q));
    assert (`SAME(ar_valid_q));
    assert (`SAME(ar_client_q));
    assert (`SAME(ar_addr_q));
    assert (`SAME(ar_len_q));
    assert (`SAME(rr_next_q));
    assert (`SAME(beat_valid_q));
    assert (`SAME(unknown_rid_q));
    if (u_gold.beat_valid_q != '0) assert (`SAME(beat_q));
    assert (`SAME(wr_active_q));
    assert (`SAME(wr_addr_q));
    assert (`SAME(wr_beats_q));
    assert (`SAME(aw_valid_q));
    assert (`SAME(aw_silent_q));
    assert (`SAME(aw_addr_q));
    assert (`SAME(aw_len_q));
    assert (`SAME(b_count_q));
    assert (`SAME(b_due_q));
    assert (`SAME(wr_fault_q));
    assert (`SAME(b_push_ptr_q));
    assert (`SAME(b_pop_ptr_q));
    assert (`SAME(w_count_q));
    assert (`SAME(w_push_ptr_q));
    assert (`SAME(w_pop_ptr_q));
    assert (`SAME(w_beat_q));
    assert (`SAME(w_valid_q));
    assert (`SAME(w_silent_q));
    assert (`SAME(w_last_q));
    assert (`SAME(w_data_q));
    assert (`SAME(done_valid_q));
    assert (`SAME(done_q));
    assert (`SAME(outcome_q));
    for (int i = 0; i < MaxOutstanding; i++) begin
      for (int c = 0; c < ReadClients; c++) begin
        assert (`SAME(rd_burst_addr_q[c][i]));
        assert (`SAME(rd_burst_len_q[c][i]));
      end
      assert (`SAME(b_record_q[i]));
      assert (`SAME(w_len_q[i]));
      assert (`SAME(w_silent_burst_q[i]));
    end
  end

endmodule
