// Slot launch of the key front end. An accepted lookup, a granted token, a granted write pair and
// a granted table write each leave on next_slot exactly FrontEndLatency cycles after the grant.
module arl_formal_front_end
  import arl_pkg::*;
  import arl_walk_pkg::*;
(
    input logic                                    clk,
    input logic                                    req_valid,
    input logic           [          VrfWidth-1:0] req_vrf,
    input logic                                    req_family,
    input logic           [          KeyWidth-1:0] req_addr,
    input logic           [         HashWidth-1:0] req_hash,
    input logic           [          TagWidth-1:0] req_tag,
    input logic                                    cp_fe_tw_valid,
    input logic           [TableWriteSeqWidth-1:0] cp_fe_tw_seq,
    input logic                                    walker_fe_token_valid,
    input token_request_t                          walker_fe_token,
    input logic                                    walker_fe_write_valid,
    input walk_token_t                             walker_walk_token,
    input walk_control_t                           walker_walk_control,
    input logic           [                   7:0] regs_fe_scrub_interval,
    input logic                                    regs_fe_scrub_idle,
    input scrub_target_t                           scrubber_fe_target,
    input logic                                    fifo_fe_credit_return,
    input logic                                    all_init_done,
    input table_write_t                            cp_table_write
);

  localparam int unsigned Latency = FrontEndLatency;

  typedef struct packed {
    logic lookup;
    logic token;
    logic write;
    logic table_write;
    logic [TableWriteSeqWidth-1:0] seq;
    logic [TagWidth-1:0] tag;
  } launch_t;

  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  logic req_ready;
  logic fe_cp_tw_grant;
  logic fe_walker_token_grant;
  logic fe_walker_write_grant;
  slot_t next_slot;

  /* verilator lint_off PINCONNECTEMPTY */
  arl_key_front_end u_front_end (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .req_valid             (req_valid),
      .req_ready             (req_ready),
      .req_vrf               (req_vrf),
      .req_family            (req_family),
      .req_addr              (req_addr),
      .req_hash              (req_hash),
      .req_tag               (req_tag),
      .cp_fe_tw_valid        (cp_fe_tw_valid),
      .cp_fe_tw_seq          (cp_fe_tw_seq),
      .fe_cp_tw_grant        (fe_cp_tw_grant),
      .walker_fe_token_valid (walker_fe_token_valid),
      .walker_fe_token       (walker_fe_token),
      .fe_walker_token_grant (fe_walker_token_grant),
      .walker_fe_write_valid (walker_fe_write_valid),
      .fe_walker_write_grant (fe_walker_write_grant),
      .walker_walk_token     (walker_walk_token),
      .walker_walk_control   (walker_walk_control),
      .walk_status           (),
      .regs_fe_scrub_interval(regs_fe_scrub_interval),
      .regs_fe_scrub_idle    (regs_fe_scrub_idle),
      .scrubber_fe_target    (scrubber_fe_target),
      .fe_scrubber_take      (),
      .fifo_fe_credit_return (fifo_fe_credit_return),
      .all_init_done         (all_init_done),
      .cp_table_write        (cp_table_write),
      .next_slot             (next_slot),
      .next_action           (),
      .init_done             (),
      .ecc_event             (),
      .scrub_event           ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Grants, Latency cycles deep
  launch_t launch;
  logic checked;
  launch_t left;

  assign launch = '{
          lookup: req_valid && req_ready,
          token: fe_walker_token_grant,
          write: fe_walker_write_grant,
          table_write: fe_cp_tw_grant,
          seq: cp_fe_tw_seq,
          tag: req_tag
      };

  arl_formal_delay #(
      .T      (launch_t),
      .Latency(Latency)
  ) u_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in       (launch),
      .out_valid(checked),
      .out      (left)
  );

  // Each granted slot leaves Latency cycles after its grant, so none passes another
  always_comb begin
    lookup_latency_a :
    assert (!checked || ((next_slot.kind == SlotLookup) == left.lookup
        && (!left.lookup || next_slot.tag == left.tag)));
  end

  always_comb token_latency_a : assert (!checked || (next_slot.kind == SlotTokenLow) == left.token);
  always_comb write_latency_a : assert (!checked || (next_slot.kind == SlotWriteA) == left.write);

  always_comb begin
    table_write_latency_a :
    assert (!checked || ((next_slot.kind == SlotTableWrite) == left.table_write
        && (!left.table_write || next_slot.seq == left.seq)));
  end

endmodule
