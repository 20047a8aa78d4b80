# m03: root entry register of arl_key_front_end loaded in every cycle instead of on root reads.
# Miter of the original and the mutant front end with shared inputs. Both root RAMs are replaced
# by one free read port and clear flag, so the proof covers every RAM content and init time.
# Outputs and the state of both copies are compared, the root register only where stage 4 reads it.
[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang --top arl_miter arl_pkg.sv arl_walk_pkg.sv arl_fifo.sv arl_tw_buffer.sv arl_secded_pkg.sv arl_secded_enc.sv arl_secded_dec.sv arl_scrub_port.sv arl_slot_scheduler.sv arl_key_front_end.sv mutant.sv miter.sv
prep -top arl_miter

[files]
rtl/arl_pkg.sv
rtl/arl_walk_pkg.sv
rtl/arl_fifo.sv
rtl/arl_tw_buffer.sv
rtl/arl_secded_pkg.sv
rtl/arl_secded_enc.sv
rtl/arl_secded_dec.sv
rtl/arl_scrub_port.sv
rtl/arl_slot_scheduler.sv
rtl/arl_key_front_end.sv
mutant.sv

[file miter.sv]
// Root RAM read data shared by both copies
module arl_sram_sp #(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 1024,
    parameter int unsigned TileDepth = 2048,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 req,
    input  logic                 write,
    input  logic [AddrWidth-1:0] addr,
    input  logic [    Width-1:0] wdata,
    output logic [    Width-1:0] rdata,
    input  logic                 clear_start,
    output logic                 clear_done
);
  assign rdata      = arl_miter.ram_rdata[Width-1:0];
  assign clear_done = arl_miter.ram_clear_done;
endmodule

module arl_miter
  import arl_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          req_valid,
    input logic [          VrfWidth-1:0] req_vrf,
    input logic                          req_family,
    input logic [          KeyWidth-1:0] req_addr,
    input logic [         HashWidth-1:0] req_hash,
    input logic [          TagWidth-1:0] req_tag,
    input logic                          cp_fe_tw_valid,
    input logic [TableWriteSeqWidth-1:0] cp_fe_tw_seq,
    input logic                          walker_fe_token_valid,
    input token_request_t                walker_fe_token,
    input logic                          walker_fe_write_valid,
    input arl_walk_pkg::walk_token_t     walker_walk_token,
    input arl_walk_pkg::walk_control_t   walker_walk_control,
    input logic [                   7:0] regs_fe_scrub_interval,
    input logic                          regs_fe_scrub_idle,
    input scrub_target_t                 scrubber_fe_target,
    input logic                          fifo_fe_credit_return,
    input logic                          all_init_done,
    input table_write_t                  cp_table_write,
    input logic [                 127:0] ram_rdata,
    input logic                          ram_clear_done
);

  typedef struct packed {
    logic           req_ready;
    logic           fe_cp_tw_grant;
    logic           fe_walker_token_grant;
    logic           fe_walker_write_grant;
    slot_t          next_slot;
    action_result_t next_action;
    logic           init_done;
    ecc_event_t     ecc_event;
    logic           fe_scrubber_take;
    ecc_event_t     scrub_event;
    arl_walk_pkg::walk_status_t walk_status;
  } outputs_t;

  outputs_t gold;
  outputs_t gate;

  arl_key_front_end u_gold (
      .clk, .rst_n, .req_valid, .req_vrf, .req_family, .req_addr, .req_hash, .req_tag,
      .cp_fe_tw_valid, .cp_fe_tw_seq, .walker_fe_token_valid, .walker_fe_token,
      .walker_fe_write_valid, .walker_walk_token, .walker_walk_control, .regs_fe_scrub_interval,
      .regs_fe_scrub_idle, .scrubber_fe_target,
      .fifo_fe_credit_return, .all_init_done, .cp_table_write,
      .req_ready            (gold.req_ready),
      .fe_cp_tw_grant       (gold.fe_cp_tw_grant),
      .fe_walker_token_grant(gold.fe_walker_token_grant),
      .fe_walker_write_grant(gold.fe_walker_write_grant),
      .next_slot            (gold.next_slot),
      .next_action          (gold.next_action),
      .init_done            (gold.init_done),
      .ecc_event            (gold.ecc_event),
      .fe_scrubber_take     (gold.fe_scrubber_take),
      .scrub_event          (gold.scrub_event),
      .walk_status          (gold.walk_status)
  );

  arl_key_front_end_mutant u_gate (
      .clk, .rst_n, .req_valid, .req_vrf, .req_family, .req_addr, .req_hash, .req_tag,
      .cp_fe_tw_valid, .cp_fe_tw_seq, .walker_fe_token_valid, .walker_fe_token,
      .walker_fe_write_valid, .walker_walk_token, .walker_walk_control, .regs_fe_scrub_interval,
      .regs_fe_scrub_idle, .scrubber_fe_target,
      .fifo_fe_credit_return, .all_init_done, .cp_table_write,
      .req_ready            (gate.req_ready),
      .fe_cp_tw_grant       (gate.fe_cp_tw_grant),
      .fe_walker_token_grant(gate.fe_walker_token_grant),
      .fe_walker_write_grant(gate.fe_walker_write_grant),
      .next_slot            (gate.next_slot),
      .next_action          (gate.next_action),
      .init_done            (gate.init_done),
      .ecc_event            (gate.ecc_event),
      .fe_scrubber_take     (gate.fe_scrubber_take),
      .scrub_event          (gate.scrub_event),
      .walk_status          (gate.walk_status)
  );

  // Start in reset
  logic first_q = 1'b1;
  always_ff @(posedge clk) first_q <= 1'b0;
  always_comb if (first_q) assume (!rst_n);

  // Ports
  always_comb assert (gold == gate);

  // Control state, and payload registers wherever their stage holds a slot
  logic [3:0] live;
  always_comb begin
    for (int i = 0; i < 4; i++) begin
      live[i] = 2'(i - u_gold.u_tw_buffer.u_fifo.read_ptr_q)
          < u_gold.u_tw_buffer.u_fifo.count_q;
    end
  end

  always_comb begin
    assert (u_gold.root_clear_start_q == u_gate.root_clear_start_q);
    assert (u_gold.u_scheduler.plan_q == u_gate.u_scheduler.plan_q);
    assert (u_gold.u_scheduler.init_ok_q == u_gate.u_scheduler.init_ok_q);
    assert (u_gold.u_scheduler.credits_q == u_gate.u_scheduler.credits_q);
    assert (u_gold.u_scheduler.scrub_count_q == u_gate.u_scheduler.scrub_count_q);
    assert (u_gold.u_scheduler.scrub_pending_q == u_gate.u_scheduler.scrub_pending_q);
    assert (u_gold.u_tw_buffer.u_fifo.write_ptr_q == u_gate.u_tw_buffer.u_fifo.write_ptr_q);
    assert (u_gold.u_tw_buffer.u_fifo.read_ptr_q == u_gate.u_tw_buffer.u_fifo.read_ptr_q);
    assert (u_gold.u_tw_buffer.u_fifo.count_q == u_gate.u_tw_buffer.u_fifo.count_q);
    assert (u_gold.u_tw_buffer.u_fifo.count_q <= 3'd4);
    assert (u_gold.u_tw_buffer.u_fifo.write_ptr_q
        == 2'(u_gold.u_tw_buffer.u_fifo.read_ptr_q + u_gold.u_tw_buffer.u_fifo.count_q));
    for (int i = 0; i < 4; i++) begin
      if (live[i]) begin
        assert (u_gold.u_tw_buffer.u_fifo.storage_q[i] == u_gate.u_tw_buffer.u_fifo.storage_q[i]);
      end
    end
    assert (u_gold.ecc_event_s3_q == u_gate.ecc_event_s3_q);
    assert (u_gold.slot_s4_q == u_gate.slot_s4_q);
    assert (u_gold.kind_s1_q == u_gate.kind_s1_q);
    assert (u_gold.kind_s2_q == u_gate.kind_s2_q);
    assert (u_gold.kind_s3_q == u_gate.kind_s3_q);
    if (u_gold.u_scheduler.plan_q == SlotTokenHigh) begin
      assert (u_gold.token_high_q == u_gate.token_high_q);
    end
    if (u_gold.kind_s1_q != SlotIdle) assert (u_gold.request_s1_q == u_gate.request_s1_q);
    if (u_gold.kind_s2_q != SlotIdle) assert (u_gold.request_s2_q == u_gate.request_s2_q);
    if (u_gold.kind_s3_q != SlotIdle) assert (u_gold.request_s3_q == u_gate.request_s3_q);
  end

  // Default-route write state of the running token
  always_comb begin
    assert (u_gold.token_root_valid_q == u_gate.token_root_valid_q);
    assert (u_gold.walk_status_q == u_gate.walk_status_q);
    if (u_gold.token_root_valid_q) assert (u_gold.token_root_q == u_gate.token_root_q);
  end

  // Root scrub port, payload wherever its stage holds a read or a word
  always_comb begin
    assert (u_gold.u_root_scrub.read_s1_q == u_gate.u_root_scrub.read_s1_q);
    assert (u_gold.u_root_scrub.read_s2_q == u_gate.u_root_scrub.read_s2_q);
    assert (u_gold.u_root_scrub.read_s3_q == u_gate.u_root_scrub.read_s3_q);
    assert (u_gold.u_root_scrub.dirty_s1_q == u_gate.u_root_scrub.dirty_s1_q);
    assert (u_gold.u_root_scrub.dirty_s2_q == u_gate.u_root_scrub.dirty_s2_q);
    assert (u_gold.u_root_scrub.dirty_s3_q == u_gate.u_root_scrub.dirty_s3_q);
    assert (u_gold.u_root_scrub.fix_s3_q == u_gate.u_root_scrub.fix_s3_q);
    assert (u_gold.u_root_scrub.held_valid == u_gate.u_root_scrub.held_valid);
    if (u_gold.u_root_scrub.read_s1_q) begin
      assert (u_gold.u_root_scrub.addr_s1_q == u_gate.u_root_scrub.addr_s1_q);
    end
    if (u_gold.u_root_scrub.read_s2_q) begin
      assert (u_gold.u_root_scrub.addr_s2_q == u_gate.u_root_scrub.addr_s2_q);
      assert (u_gold.u_root_scrub.code_s2_q == u_gate.u_root_scrub.code_s2_q);
    end
    if (u_gold.u_root_scrub.read_s3_q) begin
      assert (u_gold.u_root_scrub.addr_s3_q == u_gate.u_root_scrub.addr_s3_q);
    end
    if (u_gold.u_root_scrub.read_s3_q && u_gold.u_root_scrub.fix_s3_q) begin
      assert (u_gold.u_root_scrub.data_s3_q == u_gate.u_root_scrub.data_s3_q);
    end
    if (u_gold.u_root_scrub.held_valid) begin
      assert (u_gold.u_root_scrub.held_addr == u_gate.u_root_scrub.held_addr);
      assert (u_gold.u_root_scrub.held_code_q == u_gate.u_root_scrub.held_code_q);
    end
  end

  // The register the mutant changes, where stage 4 reads it
  logic root_read_s3;
  assign root_read_s3 = (u_gold.kind_s3_q == SlotLookup) || (u_gold.kind_s3_q == SlotTokenLow)
      || (u_gold.kind_s3_q == SlotTokenHigh);
  always_comb begin
    if (root_read_s3) begin
      assert (u_gold.root_s3_q == u_gate.root_s3_q);
      assert (u_gold.root_error_s3_q == u_gate.root_error_s3_q);
    end
  end

endmodule
