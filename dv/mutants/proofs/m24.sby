# m24: reset value of the fetch address in arl_cmd_fetch set to all ones.
# Every restart loads the address, and a queue makes no request before its first restart after
# reset: until then its run input is low or its limit is zero. arl_cmd_proc keeps that rule for
# its three queues (ring, list and release list), which its checker asserts. Each queue is built
# twice, original and mutant, with the parameters of arl_cmd_proc and the same free inputs within
# that rule. Every output and every register must match, the address once a restart has loaded
# it. Storage without reset starts equal in both copies. An index past the end of an array gives
# an undefined value, which is tied to zero in both copies alike.
[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang --top arl_miter arl_pkg.sv arl_ctrl_pkg.sv arl_cmd_fetch.sv mutant.sv miter.sv
prep -top arl_miter
memory_map
techmap -map +/techmap.v t:$shiftx
setundef -undriven -zero
opt_clean

[files]
rtl/arl_pkg.sv
rtl/arl_ctrl_pkg.sv
rtl/arl_cmd_fetch.sv
mutant.sv

[file miter.sv]
`define SAME(path) (u_gold.path == u_gate.path)

// Original and mutant queue on the same inputs
module arl_fetch_pair
  import arl_ctrl_pkg::*;
#(
    parameter int unsigned EntryBeats  = CommandBeats,
    parameter int unsigned Depth       = 4,
    parameter int unsigned PeekEntries = 1
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      first,
    input logic                      run,
    input logic                      restart,
    input logic [ HostAddrWidth-1:0] restart_base,
    input logic [RingIndexWidth-1:0] restart_index,
    input logic [RingIndexWidth-1:0] restart_mask,
    input logic [RingIndexWidth-1:0] limit_index,
    input logic                      axi_fetch_req_ready,
    input logic                      axi_fetch_beat_valid,
    input host_read_beat_t           axi_fetch_beat,
    input logic                      entry_pop
);

  typedef struct packed {
    logic                                                   fetch_axi_req_valid;
    host_request_t                                          fetch_axi_req;
    logic                                                   entry_valid;
    logic [EntryBeats*HostDataWidth-1:0]                    entry_data;
    logic                                                   entry_error;
    logic [1:0]                                             entry_resp;
    logic [HostAddrWidth-1:0]                               entry_error_addr;
    logic [$clog2(Depth+1)-1:0]                             entry_count;
    logic [PeekEntries-1:0][HostDataWidth-1:0]              peek_header;
    logic [PeekEntries-1:0]                                 peek_error;
    logic [PeekEntries-1:0][1:0]                            peek_resp;
    logic [PeekEntries-1:0][HostAddrWidth-1:0]              peek_error_addr;
  } outputs_t;

  outputs_t gold;
  outputs_t gate;

  arl_cmd_fetch #(
      .EntryBeats (EntryBeats),
      .Depth      (Depth),
      .PeekEntries(PeekEntries)
  ) u_gold (
      .clk, .rst_n, .run, .restart, .restart_base, .restart_index, .restart_mask, .limit_index,
      .axi_fetch_req_ready, .axi_fetch_beat_valid, .axi_fetch_beat, .entry_pop,
      .fetch_axi_req_valid(gold.fetch_axi_req_valid),
      .fetch_axi_req      (gold.fetch_axi_req),
      .entry_valid        (gold.entry_valid),
      .entry_data         (gold.entry_data),
      .entry_error        (gold.entry_error),
      .entry_resp         (gold.entry_resp),
      .entry_error_addr   (gold.entry_error_addr),
      .entry_count        (gold.entry_count),
      .peek_header        (gold.peek_header),
      .peek_error         (gold.peek_error),
      .peek_resp          (gold.peek_resp),
      .peek_error_addr    (gold.peek_error_addr)
  );

  arl_cmd_fetch_mutant #(
      .EntryBeats (EntryBeats),
      .Depth      (Depth),
      .PeekEntries(PeekEntries)
  ) u_gate (
      .clk, .rst_n, .run, .restart, .restart_base, .restart_index, .restart_mask, .limit_index,
      .axi_fetch_req_ready, .axi_fetch_beat_valid, .axi_fetch_beat, .entry_pop,
      .fetch_axi_req_valid(gate.fetch_axi_req_valid),
      .fetch_axi_req      (gate.fetch_axi_req),
      .entry_valid        (gate.entry_valid),
      .entry_data         (gate.entry_data),
      .entry_error        (gate.entry_error),
      .entry_resp         (gate.entry_resp),
      .entry_error_addr   (gate.entry_error_addr),
      .entry_count        (gate.entry_count),
      .peek_header        (gate.peek_header),
      .peek_error         (gate.peek_error),
      .peek_resp          (gate.peek_resp),
      .peek_error_addr    (gate.peek_error_addr)
  );

  // Equal power-up contents of the entry storage
  always_comb begin
    if (first) begin
      assume (`SAME(error_q));
      for (int i = 0; i < Depth; i++) begin
        assume (`SAME(data_q[i]));
        assume (`SAME(resp_q[i]));
        assume (`SAME(error_addr_q[i]));
      end
    end
  end

  // The window opens with a restart
  logic opened_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) opened_q <= 1'b0;
    else if (restart) opened_q <= 1'b1;
  end
  always_comb assume (!rst_n || opened_q || restart || !run || (limit_index == '0));

  // Ports
  always_comb begin
    assert (gold.fetch_axi_req_valid == gate.fetch_axi_req_valid);
    assert (gold.fetch_axi_req == gate.fetch_axi_req);
    assert (gold.entry_valid == gate.entry_valid);
    assert (gold.entry_data == gate.entry_data);
    assert (gold.entry_error == gate.entry_error);
    assert (gold.entry_resp == gate.entry_resp);
    assert (gold.entry_error_addr == gate.entry_error_addr);
    assert (gold.entry_count == gate.entry_count);
    assert (gold.peek_header == gate.peek_header);
    assert (gold.peek_error == gate.peek_error);
    assert (gold.peek_resp == gate.peek_resp);
    assert (gold.peek_error_addr == gate.peek_error_addr);
  end

  // Registers, the one the mutant changes once it is loaded
  always_comb begin
    assert (`SAME(base_q));
    assert (`SAME(mask_q));
    assert (`SAME(index_q));
    if (opened_q) assert (`SAME(addr_q));
    else assert ((u_gold.index_q == '0) && (u_gold.mask_q == '0) && !u_gold.req_valid_q
                 && (!u_gold.chunk_valid_q || (u_gold.chunk_q == '0)));
    assert (`SAME(count_q));
    assert (`SAME(reserved_q));
    assert (`SAME(inflight_q));
    assert (`SAME(discard_q));
    assert (`SAME(chunk_q));
    assert (`SAME(chunk_valid_q));
    assert (`SAME(req_valid_q));
    assert (`SAME(req_q));
    assert (`SAME(write_ptr_q));
    assert (`SAME(read_ptr_q));
    assert (u_gold.write_ptr_q < Depth);
    assert (u_gold.read_ptr_q < Depth);
    assert (`SAME(beat_q));
    assert (`SAME(error_q));
    for (int i = 0; i < Depth; i++) begin
      assert (`SAME(data_q[i]));
      assert (`SAME(resp_q[i]));
      assert (`SAME(error_addr_q[i]));
    end
  end

endmodule

module arl_miter
  import arl_ctrl_pkg::*;
(
    input logic                                   clk,
    input logic                                   rst_n,
    input logic            [                 2:0] run,
    input logic            [                 2:0] restart,
    input logic            [ HostAddrWidth-1:0]   restart_base,
    input logic            [RingIndexWidth-1:0]   restart_index,
    input logic            [RingIndexWidth-1:0]   restart_mask,
    input logic [2:0]      [RingIndexWidth-1:0]   limit_index,
    input logic            [                 2:0] axi_fetch_req_ready,
    input logic            [                 2:0] axi_fetch_beat_valid,
    input host_read_beat_t                        axi_fetch_beat,
    input logic            [                 2:0] entry_pop
);

  // Start in reset
  logic first_q = 1'b1;
  always_ff @(posedge clk) first_q <= 1'b0;
  always_comb if (first_q) assume (!rst_n);

  // Queues with the parameters of arl_cmd_proc. The rule constrains a queue's limit, so every
  // queue has a limit of its own.
  arl_fetch_pair #(
      .EntryBeats (CommandBeats),
      .Depth      (4),
      .PeekEntries(1)
  ) u_ring (
      .clk, .rst_n, .first(first_q), .restart_base, .restart_index, .restart_mask, .axi_fetch_beat,
      .limit_index         (limit_index[0]),
      .run                 (run[0]),
      .restart             (restart[0]),
      .axi_fetch_req_ready (axi_fetch_req_ready[0]),
      .axi_fetch_beat_valid(axi_fetch_beat_valid[0]),
      .entry_pop           (entry_pop[0])
  );

  arl_fetch_pair #(
      .EntryBeats (ListEntryBeats),
      .Depth      (6),
      .PeekEntries(MaxCommitTargets)
  ) u_list (
      .clk, .rst_n, .first(first_q), .restart_base, .restart_index, .restart_mask, .axi_fetch_beat,
      .limit_index         (limit_index[1]),
      .run                 (run[1]),
      .restart             (restart[1]),
      .axi_fetch_req_ready (axi_fetch_req_ready[1]),
      .axi_fetch_beat_valid(axi_fetch_beat_valid[1]),
      .entry_pop           (entry_pop[1])
  );

  arl_fetch_pair #(
      .EntryBeats (1),
      .Depth      (8),
      .PeekEntries(1)
  ) u_release (
      .clk, .rst_n, .first(first_q), .restart_base, .restart_index, .restart_mask, .axi_fetch_beat,
      .limit_index         (limit_index[2]),
      .run                 (run[2]),
      .restart             (restart[2]),
      .axi_fetch_req_ready (axi_fetch_req_ready[2]),
      .axi_fetch_beat_valid(axi_fetch_beat_valid[2]),
      .entry_pop           (entry_pop[2])
  );

endmodule
