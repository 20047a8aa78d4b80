# m34: reset value of the free-list done flags in arl_spare_alloc_blocks set to all ones.
# Miter of the original and the mutant block lists with shared inputs. Both state RAMs are
# replaced by one free read port and clear flag, so the proof covers every RAM content and init
# time. Storage without reset starts equal in both copies. Every output and every other register
# is compared, the scrub port's held word too, and a done flag may differ only while its free-list
# entry is empty. The scrub slot is a shared free input.
[options]
mode prove
depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang --top arl_miter arl_pkg.sv arl_walk_pkg.sv arl_alloc_pkg.sv arl_secded_pkg.sv arl_secded_enc.sv arl_secded_dec.sv arl_scrub_port.sv arl_scrubbed_1r1w.sv arl_spare_alloc_blocks.sv mutant.sv miter.sv
prep -top arl_miter

[files]
rtl/arl_pkg.sv
rtl/arl_walk_pkg.sv
rtl/arl_alloc_pkg.sv
rtl/arl_secded_pkg.sv
rtl/arl_secded_enc.sv
rtl/arl_secded_dec.sv
rtl/arl_scrub_port.sv
rtl/arl_scrubbed_1r1w.sv
rtl/arl_spare_alloc_blocks.sv
mutant.sv

[file miter.sv]
// State RAM read data shared by both copies
module arl_sram_1r1w #(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 64,
    parameter int unsigned TileDepth = 64,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 rd_req,
    input  logic [AddrWidth-1:0] rd_addr,
    output logic [    Width-1:0] rdata,
    input  logic                 wr_req,
    input  logic [AddrWidth-1:0] wr_addr,
    input  logic [    Width-1:0] wdata,
    input  logic                 clear_start,
    output logic                 clear_done
);
  assign rdata      = arl_miter.ram_rdata[Width-1:0];
  assign clear_done = arl_miter.ram_clear_done;
endmodule

module arl_miter
  import arl_pkg::*;
  import arl_walk_pkg::*;
  import arl_alloc_pkg::*;
(
    input logic                                        clk,
    input logic                                        rst_n,
    input logic                                        grant_valid,
    input logic                  [SpareBlockWidth-1:0] grant_block,
    input logic                  [SpareLevelWidth-1:0] grant_level,
    input owner_tag_t                                  grant_tag,
    input alloc_free_t           [    SpareLevels-1:0] walk_alloc_free,
    input logic                                        walker_alloc_settle,
    input logic                                        walker_alloc_cancel,
    input logic                                        walker_alloc_grace_end,
    input alloc_release_t                              cp_alloc_release,
    input access_slot_t                                scrub_access,
    input logic                                        scrub_dead,
    input logic                  [              127:0] ram_rdata,
    input logic                                        ram_clear_done
);

  typedef struct packed {
    alloc_release_result_t alloc_cp_release_result;
    alloc_report_t         alloc_cp_report;
    block_push_t           blocks_fifo_push;
    logic                  blocks_waiting;
    logic                  init_done;
    ecc_event_t            ecc_event;
    ecc_event_t            scrub_event;
    logic                  scrub_taken;
  } outputs_t;

  outputs_t gold;
  outputs_t gate;

  arl_spare_alloc_blocks u_gold (
      .clk, .rst_n, .grant_valid, .grant_block, .grant_level, .grant_tag, .walk_alloc_free,
      .walker_alloc_settle, .walker_alloc_cancel, .walker_alloc_grace_end, .cp_alloc_release,
      .alloc_cp_release_result(gold.alloc_cp_release_result),
      .alloc_cp_report        (gold.alloc_cp_report),
      .blocks_fifo_push       (gold.blocks_fifo_push),
      .blocks_waiting         (gold.blocks_waiting),
      .scrub_access, .scrub_dead,
      .init_done              (gold.init_done),
      .ecc_event              (gold.ecc_event),
      .scrub_event            (gold.scrub_event),
      .scrub_taken            (gold.scrub_taken)
  );

  arl_spare_alloc_blocks_mutant u_gate (
      .clk, .rst_n, .grant_valid, .grant_block, .grant_level, .grant_tag, .walk_alloc_free,
      .walker_alloc_settle, .walker_alloc_cancel, .walker_alloc_grace_end, .cp_alloc_release,
      .alloc_cp_release_result(gate.alloc_cp_release_result),
      .alloc_cp_report        (gate.alloc_cp_report),
      .blocks_fifo_push       (gate.blocks_fifo_push),
      .blocks_waiting         (gate.blocks_waiting),
      .scrub_access, .scrub_dead,
      .init_done              (gate.init_done),
      .ecc_event              (gate.ecc_event),
      .scrub_event            (gate.scrub_event),
      .scrub_taken            (gate.scrub_taken)
  );

  localparam int unsigned GraceEntries = GraceBanks * ListEntries;

  // Start in reset, with equal power-up contents of the storage without reset
  logic first_q = 1'b1;
  always_ff @(posedge clk) first_q <= 1'b0;
  always_comb begin
    if (first_q) begin
      assume (!rst_n);
      assume (u_gold.forward_word_q == u_gate.forward_word_q);
      assume (u_gold.grant_block_q == u_gate.grant_block_q);
      assume (u_gold.grant_level_q == u_gate.grant_level_q);
      assume (u_gold.grant_tag_q == u_gate.grant_tag_q);
      assume (u_gold.free_ok_q == u_gate.free_ok_q);
      assume (u_gold.free_block_q == u_gate.free_block_q);
      assume (u_gold.free_tag_q == u_gate.free_tag_q);
      assume (u_gold.grace_block_q == u_gate.grace_block_q);
      assume (u_gold.grace_tag_q == u_gate.grace_tag_q);
    end
  end

  // Ports
  always_comb assert (gold == gate);

  // State of both copies
  always_comb begin
    assert (u_gold.clear_started_q == u_gate.clear_started_q);
    assert (u_gold.release_q == u_gate.release_q);
    assert (u_gold.release_result_q == u_gate.release_result_q);
    assert (u_gold.release_write_q == u_gate.release_write_q);
    assert (u_gold.u_state.u_scrub_port.held_valid == u_gate.u_state.u_scrub_port.held_valid);
    if (u_gold.u_state.u_scrub_port.held_valid) begin
      assert (u_gold.u_state.u_scrub_port.held_addr == u_gate.u_state.u_scrub_port.held_addr);
      assert (u_gold.u_state.u_scrub_port.held_code_q
          == u_gate.u_state.u_scrub_port.held_code_q);
    end
    assert (u_gold.lookup_pending_q == u_gate.lookup_pending_q);
    assert (u_gold.lookup_index_q == u_gate.lookup_index_q);
    assert (u_gold.forward_valid_q == u_gate.forward_valid_q);
    assert (u_gold.forward_word_q == u_gate.forward_word_q);
    assert (u_gold.report_q == u_gate.report_q);
    assert (u_gold.push_q == u_gate.push_q);
    assert (u_gold.grant_valid_q == u_gate.grant_valid_q);
    assert (u_gold.grant_settle_q == u_gate.grant_settle_q);
    assert (u_gold.grant_return_q == u_gate.grant_return_q);
    assert (u_gold.grant_block_q == u_gate.grant_block_q);
    assert (u_gold.grant_level_q == u_gate.grant_level_q);
    assert (u_gold.grant_tag_q == u_gate.grant_tag_q);
    assert (u_gold.free_settle_q == u_gate.free_settle_q);
    assert (u_gold.free_settle_bank_q == u_gate.free_settle_bank_q);
    assert (u_gold.free_valid_q == u_gate.free_valid_q);
    assert (u_gold.free_issued_q == u_gate.free_issued_q);
    assert (u_gold.free_ok_q == u_gate.free_ok_q);
    assert (u_gold.free_block_q == u_gate.free_block_q);
    assert (u_gold.free_tag_q == u_gate.free_tag_q);
    assert (u_gold.grace_valid_q == u_gate.grace_valid_q);
    assert (u_gold.grace_unsettled_q == u_gate.grace_unsettled_q);
    assert (u_gold.grace_block_q == u_gate.grace_block_q);
    assert (u_gold.grace_tag_q == u_gate.grace_tag_q);
    assert (u_gold.grace_ended_q == u_gate.grace_ended_q);
    assert (u_gold.settle_bank_q == u_gate.settle_bank_q);
    assert (u_gold.end_bank_q == u_gate.end_bank_q);
    assert (u_gold.grace_groups_q == u_gate.grace_groups_q);
  end

  // The register the mutant changes, wherever its entry holds a free
  always_comb begin
    assert ((u_gold.free_done_q & u_gold.free_valid_q)
        == (u_gate.free_done_q & u_gate.free_valid_q));
  end

endmodule
