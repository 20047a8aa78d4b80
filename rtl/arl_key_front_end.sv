// Key front end: request intake, root/default table and slot launch
//
// The slot scheduler picks the kind of every slot, and the slot then spends four cycles here:
// the request register, the root table read, ECC correction, and the launch register that drives
// next_slot. Lookup and token slots read the root entry of their VRF and family and leave with the
// root node and the default route. Table-write slots write the root table at the read access
// point, so lookups ahead of them see the old entry and lookups behind them the new one. Write slot
// A of a /0 update rewrites the default route at the same point.
module arl_key_front_end
  import arl_pkg::*;
  import arl_walk_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    req_valid,
    output logic                                    req_ready,
    input  logic           [          VrfWidth-1:0] req_vrf,
    input  logic                                    req_family,
    input  logic           [          KeyWidth-1:0] req_addr,
    input  logic           [         HashWidth-1:0] req_hash,
    input  logic           [          TagWidth-1:0] req_tag,
    input  logic                                    cp_fe_tw_valid,
    input  logic           [TableWriteSeqWidth-1:0] cp_fe_tw_seq,
    output logic                                    fe_cp_tw_grant,
    input  logic                                    walker_fe_token_valid,
    input  token_request_t                          walker_fe_token,
    output logic                                    fe_walker_token_grant,
    input  logic                                    walker_fe_write_valid,
    output logic                                    fe_walker_write_grant,
    input  walk_token_t                             walker_walk_token,
    input  walk_control_t                           walker_walk_control,
    output walk_status_t                            walk_status,
    input  logic           [                   7:0] regs_fe_scrub_interval,
    input  logic                                    regs_fe_scrub_idle,
    input  scrub_target_t                           scrubber_fe_target,
    output logic                                    fe_scrubber_take,
    input  logic                                    fifo_fe_credit_return,
    input  logic                                    all_init_done,
    input  table_write_t                            cp_table_write,
    output slot_t                                   next_slot,
    output action_result_t                          next_action,
    output logic                                    init_done,
    output ecc_event_t                              ecc_event,
    output ecc_event_t                              scrub_event
);

  localparam int unsigned RootCodeWidth = ecc_code_width(RootEntryWidth);
  localparam logic [7:0] RootTableId = {UnitFrontEnd, MemRoot};
  localparam logic [KeyWidth-1:0] Ipv4KeyMask = {
    {Ipv4Width{1'b1}}, {(KeyWidth - Ipv4Width) {1'b0}}
  };

  // Slot fields carried through the front end
  typedef struct packed {
    logic [TableWriteSeqWidth-1:0] seq;
    logic [VrfWidth-1:0]           vrf;
    logic                          family;
    logic [KeyWidth-1:0]           key;
    logic [HashWidth-1:0]          hash;
    logic [TagWidth-1:0]           tag;
    logic                          top;
  } request_t;

  function automatic logic kind_reads_root(slot_kind_e kind);
    return (kind == SlotLookup) || (kind == SlotTokenLow) || (kind == SlotTokenHigh);
  endfunction

  slot_kind_e                            scheduler_fe_kind;
  logic                                  root_clear_start_q;
  logic                                  root_clear_done;
  logic                                  init_ok;

  request_t                              token_high_q;
  request_t                              request_in;

  slot_kind_e                            kind_s1_q;
  request_t                              request_s1_q;
  slot_kind_e                            kind_s2_q;
  request_t                              request_s2_q;
  slot_kind_e                            kind_s3_q;
  request_t                              request_s3_q;
  root_entry_t                           root_s3_q;
  logic                                  root_error_s3_q;
  slot_t                                 slot_s4_q;
  slot_t                                 slot_s4_next;
  ecc_event_t                            ecc_event_s3_q;

  logic                                  root_read_s1;
  logic                                  root_write_s1;
  logic                                  root_write_in_range_s1;
  logic                                  root_req_s1;
  logic        [      RootAddrWidth-1:0] root_addr_s1;
  logic        [      RootCodeWidth-1:0] root_wdata_s1;
  logic        [      RootCodeWidth-1:0] root_rdata_s2;
  logic        [     RootEntryWidth-1:0] root_data_s2;
  logic                                  root_corrected_s2;
  logic                                  root_uncorrectable_s2;
  logic                                  root_read_s2;

  logic                                  tw_head_valid;
  logic        [ TableWriteSeqWidth-1:0] tw_head_seq;
  logic        [TableWriteAddrWidth-1:0] tw_head_addr;
  logic        [     RootEntryWidth-1:0] tw_head_data;
  logic                                  tw_pop_s1;

  // Init: clear the root table once after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      root_clear_start_q <= 1'b1;
    end else begin
      root_clear_start_q <= 1'b0;
    end
  end

  assign init_done = root_clear_done;
  assign init_ok   = all_init_done && root_clear_done;

  // Scheduler
  arl_slot_scheduler u_scheduler (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .init_ok               (init_ok),
      .req_valid             (req_valid),
      .req_ready             (req_ready),
      .walker_fe_token_valid (walker_fe_token_valid),
      .fe_walker_token_grant (fe_walker_token_grant),
      .walker_fe_write_valid (walker_fe_write_valid),
      .fe_walker_write_grant (fe_walker_write_grant),
      .cp_fe_tw_valid        (cp_fe_tw_valid),
      .fe_cp_tw_grant        (fe_cp_tw_grant),
      .regs_fe_scrub_interval(regs_fe_scrub_interval),
      .regs_fe_scrub_idle    (regs_fe_scrub_idle),
      .fifo_fe_credit_return (fifo_fe_credit_return),
      .scheduler_fe_kind     (scheduler_fe_kind)
  );

  // High-bound slot of a granted token, launched in the next cycle
  always_ff @(posedge clk) begin
    if (fe_walker_token_grant) begin
      token_high_q.seq    <= '0;
      token_high_q.vrf    <= walker_fe_token.vrf;
      token_high_q.family <= walker_fe_token.family;
      token_high_q.key    <= walker_fe_token.high_bound;
      token_high_q.hash   <= '0;
      token_high_q.tag    <= '0;
      token_high_q.top    <= walker_fe_token.high_is_top;
    end
  end

  // Lookup key, IPv4 bits [95:0] cleared
  logic [KeyWidth-1:0] lookup_key;

  assign lookup_key = (req_family == FamilyIpv4) ? (req_addr & Ipv4KeyMask) : req_addr;

  // Request register contents by slot kind
  always_comb begin
    request_in = '0;
    unique case (scheduler_fe_kind)
      SlotLookup: begin
        request_in.vrf    = req_vrf;
        request_in.family = req_family;
        request_in.key    = lookup_key;
        request_in.hash   = req_hash;
        request_in.tag    = req_tag;
      end
      SlotTokenLow: begin
        request_in.vrf    = walker_fe_token.vrf;
        request_in.family = walker_fe_token.family;
        request_in.key    = walker_fe_token.low_bound;
      end
      SlotTokenHigh: begin
        request_in = token_high_q;
      end
      SlotTableWrite: begin
        request_in.seq = cp_fe_tw_seq;
      end
      SlotScrub: begin
        request_in.key = KeyWidth'(scrubber_fe_target);
      end
      default: begin
      end
    endcase
  end

  assign fe_scrubber_take = scheduler_fe_kind == SlotScrub;

  // Stage 1: request register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kind_s1_q <= SlotIdle;
    end else begin
      kind_s1_q <= scheduler_fe_kind;
    end
  end

  always_ff @(posedge clk) begin
    if (scheduler_fe_kind != SlotIdle) begin
      request_s1_q <= request_in;
    end
  end

  // Root table write buffer
  arl_tw_buffer #(
      .Width  (RootEntryWidth),
      .Depth  (TableWriteBufferDepth),
      .TableId(RootTableId)
  ) u_tw_buffer (
      .clk           (clk),
      .rst_n         (rst_n),
      .cp_table_write(cp_table_write),
      .head_valid    (tw_head_valid),
      .head_seq      (tw_head_seq),
      .head_addr     (tw_head_addr),
      .head_data     (tw_head_data),
      .pop           (tw_pop_s1)
  );

  // Default route of a /0 update, applied by write slot A
  root_entry_t                       token_root_q;
  logic                              token_root_valid_q;
  walk_status_t                      walk_status_q;
  logic                              default_write_s1;
  root_entry_t                       default_entry;
  logic         [RootEntryWidth-1:0] root_write_data_s1;

  // Root table access point
  assign root_read_s1 = kind_reads_root(kind_s1_q);
  assign tw_pop_s1 = (kind_s1_q == SlotTableWrite) && tw_head_valid
      && (tw_head_seq == request_s1_q.seq);
  assign root_write_in_range_s1 = (tw_head_addr >> RootAddrWidth) == '0;
  assign root_write_s1 = tw_pop_s1 && root_write_in_range_s1;
  // A /0 route rewrites only the default fields of the entry that its token low slot read. No
  // table write can reach the entry in between, because a token and its write pair belong to one
  // command.
  always_comb begin
    default_entry = token_root_q;
    if (walker_walk_token.op == WalkDelete) begin
      default_entry.default_valid = walker_walk_token.replacement_valid
          && (walker_walk_token.replacement_length == '0);
      default_entry.default_action = default_entry.default_valid
          ? walker_walk_token.replacement_action : '0;
    end else begin
      default_entry.default_valid  = 1'b1;
      default_entry.default_action = walker_walk_token.action;
    end
  end

  assign default_write_s1 = (kind_s1_q == SlotWriteA) && walker_walk_token.valid
      && (walker_walk_token.length == '0) && token_root_valid_q;
  assign root_write_data_s1 = default_write_s1 ? RootEntryWidth'(default_entry) : tw_head_data;

  // Scrub port
  logic                     root_scrub_read_s1;
  logic                     root_scrub_write_s1;
  logic [RootAddrWidth-1:0] root_scrub_addr_s1;
  logic [RootCodeWidth-1:0] root_scrub_wdata_s1;
  access_slot_t             root_access_s1;
  logic [RootAddrWidth-1:0] default_addr_s1;

  assign root_access_s1 = access_slot_of(kind_s1_q, request_s1_q.key[ScrubTargetWidth-1:0]);
  assign default_addr_s1 = {walker_walk_token.family, walker_walk_token.vrf};

  /* verilator lint_off PINCONNECTEMPTY */
  arl_scrub_port #(
      .Width  (RootEntryWidth),
      .Depth  (RootEntries),
      .TableId(RootTableId),
      .Touches(2)
  ) u_root_scrub (
      .clk           (clk),
      .rst_n         (rst_n),
      .access        (root_access_s1),
      .read_allowed  (1'b1),
      .write_allowed (1'b1),
      .touch_valid   ({default_write_s1, root_write_s1}),
      .touch_addr    ({default_addr_s1, tw_head_addr[RootAddrWidth-1:0]}),
      .port_mem_read (root_scrub_read_s1),
      .port_mem_write(root_scrub_write_s1),
      .port_mem_addr (root_scrub_addr_s1),
      .port_mem_wdata(root_scrub_wdata_s1),
      .mem_port_rdata(root_rdata_s2),
      .held_valid    (),
      .held_addr     (),
      .scrub_event   (scrub_event)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign root_req_s1 = root_read_s1 || root_write_s1 || default_write_s1 || root_scrub_read_s1
      || root_scrub_write_s1;
  assign root_addr_s1 = root_write_s1 ? tw_head_addr[RootAddrWidth-1:0]
      : default_write_s1 ? default_addr_s1
      : (root_scrub_read_s1 || root_scrub_write_s1) ? root_scrub_addr_s1
      : {request_s1_q.family, request_s1_q.vrf};

  arl_secded_enc #(
      .DataWidth(RootEntryWidth)
  ) u_root_enc (
      .data(root_write_data_s1),
      .code(root_wdata_s1)
  );

  arl_sram_sp #(
      .Width(RootCodeWidth),
      .Depth(RootEntries)
  ) u_root_ram (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (root_req_s1),
      .write      (root_write_s1 || default_write_s1 || root_scrub_write_s1),
      .addr       (root_addr_s1),
      .wdata      (root_scrub_write_s1 ? root_scrub_wdata_s1 : root_wdata_s1),
      .rdata      (root_rdata_s2),
      .clear_start(root_clear_start_q),
      .clear_done (root_clear_done)
  );

  // Stage 2: root read data and ECC
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kind_s2_q <= SlotIdle;
    end else begin
      kind_s2_q <= kind_s1_q;
    end
  end

  always_ff @(posedge clk) begin
    if (kind_s1_q != SlotIdle) begin
      request_s2_q <= request_s1_q;
    end
  end

  arl_secded_dec #(
      .DataWidth(RootEntryWidth)
  ) u_root_dec (
      .code         (root_rdata_s2),
      .data         (root_data_s2),
      .corrected    (root_corrected_s2),
      .uncorrectable(root_uncorrectable_s2)
  );

  assign root_read_s2 = kind_reads_root(kind_s2_q);

  // Stage 3: corrected root entry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kind_s3_q      <= SlotIdle;
      ecc_event_s3_q <= '0;
    end else begin
      kind_s3_q                    <= kind_s2_q;
      ecc_event_s3_q <= ecc_event_of(
          root_read_s2 && root_corrected_s2,
          root_read_s2 && root_uncorrectable_s2,
          (kind_s2_q == SlotLookup) ? EccSourceLookup : EccSourceUpdate,
          RootTableId,
          TableWriteAddrWidth'({request_s2_q.family, request_s2_q.vrf})
      );
    end
  end

  always_ff @(posedge clk) begin
    if (kind_s2_q != SlotIdle) begin
      request_s3_q <= request_s2_q;
    end
  end

  always_ff @(posedge clk) begin
    if (root_read_s2) begin
      root_s3_q       <= root_entry_t'(root_data_s2);
      root_error_s3_q <= root_uncorrectable_s2;
    end
  end

  assign ecc_event = ecc_event_s3_q;

  // Root entry and read status of the running token
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_root_valid_q <= 1'b0;
      walk_status_q      <= '0;
    end else if (walker_walk_control.start) begin
      token_root_valid_q <= 1'b0;
      walk_status_q      <= '0;
    end else begin
      if ((kind_s2_q == SlotTokenLow) && !root_uncorrectable_s2) token_root_valid_q <= 1'b1;
      if (((kind_s2_q == SlotTokenLow) || (kind_s2_q == SlotTokenHigh))
          && root_uncorrectable_s2) begin
        walk_status_q.ecc_abort <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (kind_s2_q == SlotTokenLow) begin
      token_root_q <= root_entry_t'(root_data_s2);
    end
  end

  assign walk_status = walk_status_q;

  // Token fields that only the walk stages use
  logic unused_ok;
  assign unused_ok = ^{
    walker_walk_token.seq,
    walker_walk_token.low_bound,
    walker_walk_token.high_bound,
    walker_walk_token.high_is_top,
    walker_walk_control.drop
  };

  // Stage 4: launch
  always_comb begin
    slot_s4_next            = '0;
    slot_s4_next.kind       = kind_s3_q;
    slot_s4_next.next_level = LevelNone;
    if (kind_s3_q != SlotIdle) begin
      slot_s4_next.seq    = request_s3_q.seq;
      slot_s4_next.vrf    = request_s3_q.vrf;
      slot_s4_next.family = request_s3_q.family;
      slot_s4_next.key    = request_s3_q.key;
      slot_s4_next.hash   = request_s3_q.hash;
      slot_s4_next.tag    = request_s3_q.tag;
      slot_s4_next.top    = request_s3_q.top;
    end
    if (kind_reads_root(kind_s3_q)) begin
      slot_s4_next.next_level   = (root_error_s3_q || !root_s3_q.root_valid) ? LevelNone
          : root_s3_q.root_level;
      slot_s4_next.next_addr = root_s3_q.root_addr;
      slot_s4_next.match_action = root_s3_q.default_action;
      slot_s4_next.matched = root_s3_q.default_valid;
      slot_s4_next.default_hit = root_s3_q.default_valid;
      slot_s4_next.error = root_error_s3_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_s4_q            <= '0;
      slot_s4_q.next_level <= LevelNone;
    end else begin
      slot_s4_q <= slot_s4_next;
    end
  end

  assign next_slot   = slot_s4_q;
  assign next_action = '0;

endmodule
