// Key front end unit test
//
// The testbench plays requester, walker, command processor and result consumer. Expected slots
// are built from the accepted requests and grants seen at the ports and from the testbench's own
// copy of the root table, which follows table-write slots and the default rewrites of /0 updates
// in slot order.
bind arl_fifo arl_fifo_checker #(.Depth(Depth)) u_fifo_checker (.*);
bind arl_tw_buffer arl_tw_buffer_checker u_tw_buffer_checker (.*);
bind arl_sram_sp arl_sram_sp_checker #(
    .Depth(Depth),
    .RowsPerTile(RowsPerTile)
) u_sram_sp_checker (.*);
bind arl_slot_scheduler arl_slot_scheduler_checker #(.Credits(Credits)) u_scheduler_checker (.*);
bind arl_key_front_end arl_key_front_end_checker u_front_end_checker (.*);

module arl_tb_key_front_end;

  import arl_pkg::*;
  import arl_walk_pkg::*;

  localparam int unsigned Latency = FrontEndLatency - 1;
  localparam int unsigned CreditDelay = 62;
  localparam int unsigned RootCodeWidth = ecc_code_width(RootEntryWidth);
  localparam int unsigned RootClearCycles = 2048;
  localparam int unsigned History = 16;

  typedef struct {
    slot_kind_e kind;
    logic [TableWriteSeqWidth-1:0] seq;
    logic [VrfWidth-1:0] vrf;
    logic family;
    logic [KeyWidth-1:0] key;
    logic [HashWidth-1:0] hash;
    logic [TagWidth-1:0] tag;
    logic top;
  } launch_t;

  typedef struct {
    logic [TableWriteSeqWidth-1:0] seq;
    logic [TableWriteAddrWidth-1:0] addr;
    root_entry_t data;
  } root_write_t;

  // DUT ports
  logic clk;
  logic rst_n;
  logic req_valid;
  logic req_ready;
  logic [VrfWidth-1:0] req_vrf;
  logic req_family;
  logic [KeyWidth-1:0] req_addr;
  logic [HashWidth-1:0] req_hash;
  logic [TagWidth-1:0] req_tag;
  logic cp_fe_tw_valid;
  logic [TableWriteSeqWidth-1:0] cp_fe_tw_seq;
  logic fe_cp_tw_grant;
  logic walker_fe_token_valid;
  token_request_t walker_fe_token;
  logic fe_walker_token_grant;
  logic walker_fe_write_valid;
  logic fe_walker_write_grant;
  walk_token_t walker_walk_token;
  walk_control_t walker_walk_control;
  walk_status_t walk_status;
  logic [7:0] regs_fe_scrub_interval;
  logic fifo_fe_credit_return;
  logic all_init_done;
  table_write_t cp_table_write;
  slot_t next_slot;
  action_result_t next_action;
  logic init_done;
  ecc_event_t ecc_event;

  arl_key_front_end u_dut (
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
      .walk_status           (walk_status),
      .regs_fe_scrub_interval(regs_fe_scrub_interval),
      .regs_fe_scrub_idle    (1'b0),
      .scrubber_fe_target    (scrub_target_t'({ScrubTableNone, TableWriteAddrWidth'(0)})),
      .fe_scrubber_take      (),
      .fifo_fe_credit_return (fifo_fe_credit_return),
      .all_init_done         (all_init_done),
      .cp_table_write        (cp_table_write),
      .next_slot             (next_slot),
      .next_action           (next_action),
      .init_done             (init_done),
      .ecc_event             (ecc_event),
      .scrub_event           ()
  );

  // Test controls, set by the phase sequence
  int unsigned request_percent;
  int unsigned token_percent;
  int unsigned write_percent;
  int unsigned table_write_percent;
  int unsigned credit_percent;
  logic consumer_stall;
  logic exact_scrub;
  logic narrow_vrfs;
  logic ipv4_low_ones;

  // Models
  root_entry_t root_model[RootEntries];
  int unsigned corruption[int unsigned];
  root_write_t root_buffer_model[$];
  launch_t launch_at[longint];
  longint credit_due[$];
  int credits_model;
  int unsigned root_writes_outstanding;
  logic token_granted;
  logic write_granted;
  logic table_write_granted;

  // History rings indexed by edge
  logic [History-1:0] ready_history;
  logic [History-1:0] token_waiting_history;
  logic [History-1:0] write_waiting_history;
  logic [History-1:0] table_write_waiting_history;
  int credits_history[History];
  slot_kind_e kind_history[History];
  ecc_event_t ecc_history[History];

  longint edge_count;
  longint init_edge;
  longint reset_release_edge;
  longint last_scrub_edge;
  int unsigned high_since_scrub;
  int unsigned scrub_interval_seen;

  // Statistics
  int unsigned lookups_seen;
  int unsigned tokens_seen;
  int unsigned writes_seen;
  int unsigned table_writes_seen;
  int unsigned root_writes_applied;
  int unsigned scrubs_seen;
  int unsigned no_credit_cycles;
  int unsigned corrected_seen;
  int unsigned uncorrectable_seen;
  int unsigned hits_seen;
  int unsigned ipv4_low_seen;

  int unsigned errors;
  string first_error;

  function automatic void fail(string why);
    if (errors == 0) first_error = why;
    if (errors < 8) $display("error at edge %0d: %s", edge_count, why);
    errors++;
  endfunction

  function automatic logic is_reader(slot_kind_e kind);
    return kind inside {SlotLookup, SlotTokenLow, SlotTokenHigh};
  endfunction

  function automatic logic is_high_priority(slot_kind_e kind);
    return kind inside {SlotTokenLow, SlotTokenHigh, SlotWriteA, SlotWriteB, SlotTableWrite};
  endfunction

  function automatic logic [VrfWidth-1:0] pick_vrf();
    return narrow_vrfs ? VrfWidth'($urandom_range(5)) : VrfWidth'($urandom());
  endfunction

  function automatic logic [KeyWidth-1:0] random_key();
    return {$urandom(), $urandom(), $urandom(), $urandom()};
  endfunction

  // An IPv4 lookup leaves with key[95:0] cleared
  function automatic logic [KeyWidth-1:0] lookup_key(logic family, logic [KeyWidth-1:0] addr);
    if (family == FamilyIpv4) return {addr[KeyWidth-1-:Ipv4Width], (KeyWidth - Ipv4Width)'(0)};
    return addr;
  endfunction

  function automatic void reset_models();
    for (int unsigned address = 0; address < RootEntries; address++) root_model[address] = '0;
    corruption.delete();
    root_buffer_model.delete();
    launch_at.delete();
    credit_due.delete();
    credits_model = ResultFifoDepth;
    root_writes_outstanding = 0;
    last_scrub_edge = -1;
  endfunction

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Expected slot at the DUT output, checked against the root table model
  task automatic check_slot(launch_t launch, slot_t slot, ecc_event_t ecc);
    /*verilator no_inline_task*/
    root_entry_t entry;
    int unsigned address;
    int unsigned damage;
    if (slot.kind !== launch.kind) begin
      fail($sformatf("slot kind %s, expected %s", slot.kind.name(), launch.kind.name()));
      return;
    end
    if (slot.key !== launch.key) begin
      fail($sformatf(
           "%s slot of family %b has key %h, expected %h",
           launch.kind.name(),
           launch.family,
           slot.key,
           launch.key
           ));
    end
    if (slot.seq !== launch.seq || slot.vrf !== launch.vrf || slot.family !== launch.family
        || slot.hash !== launch.hash || slot.tag !== launch.tag || slot.top !== launch.top) begin
      fail($sformatf(
           "%s slot carries wrong request fields (tag %h, expected %h)",
           launch.kind.name(),
           slot.tag,
           launch.tag
           ));
    end
    if (!is_reader(launch.kind)) begin
      if (slot.next_level !== LevelNone || slot.error !== 1'b0) begin
        fail($sformatf("%s slot has a next level", launch.kind.name()));
      end
      if (ecc !== '0) fail("ECC event without a root read");
      return;
    end
    address = {launch.family, launch.vrf};
    entry   = root_model[address];
    damage  = corruption.exists(address) ? corruption[address] : 0;
    if (ecc.corrected !== (damage == 1) || ecc.uncorrectable !== (damage == 2)) begin
      fail($sformatf("ECC event %b for damage %0d at entry %0d", ecc, damage, address));
    end
    corrected_seen += int'(damage == 1);
    uncorrectable_seen += int'(damage == 2);
    if (damage == 2) begin
      if (slot.error !== 1'b1 || slot.next_level !== LevelNone) begin
        fail("uncorrectable root read not flagged");
      end
      return;
    end
    hits_seen += int'(entry.root_valid || entry.default_valid);
    if (slot.error !== 1'b0
        || slot.next_level !== (entry.root_valid ? entry.root_level : LevelNone)
        || slot.next_addr !== entry.root_addr || slot.match_len !== '0
        || slot.match_action !== entry.default_action || slot.matched !== entry.default_valid
        || slot.default_hit !== entry.default_valid) begin
      fail($sformatf(
           "%s slot for entry %0d: level %0d addr %h action %h matched %b, expected %p",
           launch.kind.name(),
           address,
           slot.next_level,
           slot.next_addr,
           slot.match_action,
           slot.matched,
           entry
           ));
    end
  endtask

  // Token slots at the output: the low slot's root entry is the one a /0 update rewrites, and an
  // uncorrectable read of either slot is reported as ECC abort until the next start
  root_entry_t pass_root;
  logic pass_root_ok;
  logic pass_ecc;
  int unsigned default_writes_applied;
  int unsigned walk_ecc_seen;

  function automatic void token_read(launch_t launch, logic low);
    int unsigned address;
    int unsigned damage;
    address = {launch.family, launch.vrf};
    damage  = corruption.exists(address) ? corruption[address] : 0;
    if (low) begin
      pass_root = root_model[address];
      pass_root_ok = (damage != 2);
      pass_ecc = (damage == 2);
    end else begin
      pass_ecc = pass_ecc || (damage == 2);
      // The high slot's read was registered one cycle before the slot left
      if (walk_status !== '{ecc_abort: pass_ecc, default: 1'b0}) begin
        fail($sformatf("walk status %p, expected ECC abort %b", walk_status, pass_ecc));
      end
      walk_ecc_seen += int'(pass_ecc);
    end
  endfunction

  // Write slot A of a /0 update: default fields from the token, the rest as the low slot read it
  function automatic void apply_default_write();
    root_entry_t entry;
    int unsigned address;
    if (!walker_walk_token.valid || walker_walk_token.length != 0 || !pass_root_ok) return;
    address = {walker_walk_token.family, walker_walk_token.vrf};
    entry = pass_root;
    if (walker_walk_token.op == WalkDelete) begin
      if (walker_walk_token.replacement_valid && walker_walk_token.replacement_length == 0) begin
        entry.default_valid  = 1'b1;
        entry.default_action = walker_walk_token.replacement_action;
      end else begin
        entry.default_valid  = 1'b0;
        entry.default_action = '0;
      end
    end else begin
      entry.default_valid  = 1'b1;
      entry.default_action = walker_walk_token.action;
    end
    root_model[address] = entry;
    corruption.delete(address);
    default_writes_applied++;
  endfunction

  // Table-write slot at the output: the root table takes the buffer head of the same seq
  function automatic void apply_table_write(logic [TableWriteSeqWidth-1:0] seq);
    if (root_buffer_model.size() != 0 && root_buffer_model[0].seq == seq) begin
      root_model[root_buffer_model[0].addr] = root_buffer_model[0].data;
      corruption.delete(root_buffer_model[0].addr);
      void'(root_buffer_model.pop_front());
      root_writes_outstanding--;
      root_writes_applied++;
    end
  endfunction

  // Priority and ready rules for the slot launched at edge launch_edge
  function automatic void check_schedule(longint launch_edge, slot_kind_e kind);
    int unsigned now = launch_edge % History;
    int unsigned earlier = (launch_edge - 1) % History;
    slot_kind_e previous = kind_history[earlier];
    logic forced = previous inside {SlotTokenLow, SlotWriteA};
    if (launch_edge < init_edge + 3) return;
    // req_ready is high exactly in cycles given to a lookup with a free credit
    if (kind == SlotLookup && !ready_history[now]) fail("lookup launched without req_ready");
    if (kind != SlotLookup && kind != SlotIdle && ready_history[now]) begin
      fail($sformatf("req_ready high in a %s cycle", kind.name()));
    end
    if (kind == SlotIdle && ready_history[now] != (credits_history[now] > 0)) begin
      fail($sformatf(
           "idle cycle with req_ready %b and %0d credits", ready_history[now], credits_history[now]
           ));
    end
    if (forced) return;
    // The highest request waiting at the previous edge wins
    if (token_waiting_history[earlier]) begin
      if (kind != SlotTokenLow) fail($sformatf("%s launched over a waiting token", kind.name()));
    end else if (write_waiting_history[earlier]) begin
      if (kind != SlotWriteA) fail($sformatf("%s launched over a waiting write", kind.name()));
    end else if (table_write_waiting_history[earlier]) begin
      if (kind != SlotTableWrite) begin
        fail($sformatf("%s launched over a waiting table write", kind.name()));
      end
    end else if (is_high_priority(kind)) begin
      fail($sformatf("%s launched with no request", kind.name()));
    end
  endfunction

  // Scrub slots: exactly every interval on a lookup-only stream, and otherwise late only by the
  // higher-priority slots in between
  function automatic void check_scrub(longint launch_edge, slot_kind_e kind);
    if (kind == SlotScrub) begin
      scrubs_seen++;
      if (scrub_interval_seen == 0) fail("scrub slot with the scrubber off");
      if (last_scrub_edge >= 0) begin
        if (launch_edge - last_scrub_edge > scrub_interval_seen + high_since_scrub) begin
          fail($sformatf("scrub slot %0d cycles after the last one", launch_edge - last_scrub_edge
               ));
        end
        if (exact_scrub && launch_edge - last_scrub_edge != scrub_interval_seen) begin
          fail($sformatf("scrub gap %0d on a lookup-only stream", launch_edge - last_scrub_edge));
        end
      end
      last_scrub_edge  = launch_edge;
      high_since_scrub = 0;
    end else if (is_high_priority(kind)) begin
      high_since_scrub++;
    end
  endfunction

  // Monitor: sample every port at the clock edge
  always @(posedge clk) begin
    int unsigned now;
    longint launch_edge;
    launch_t launch;
    edge_count++;
    now = edge_count % History;
    token_granted = 1'b0;
    write_granted = 1'b0;
    table_write_granted = 1'b0;
    if (!rst_n) begin
      if (req_ready || fe_walker_token_grant || fe_walker_write_grant || fe_cp_tw_grant) begin
        fail("handshake during reset");
      end
      reset_release_edge = edge_count;
      init_edge = 64'h1000_0000_0000_0000;
    end else begin
      // Init gating
      if (!(all_init_done && init_done)) begin
        if (req_ready || fe_walker_token_grant || fe_walker_write_grant || fe_cp_tw_grant) begin
          fail("handshake before init is done");
        end
      end else if (init_edge > edge_count) begin
        init_edge = edge_count;
      end
      if (init_done && !$past(init_done)) begin
        if (edge_count - reset_release_edge < RootClearCycles
            || edge_count - reset_release_edge > RootClearCycles + 4) begin
          fail($sformatf("root clear took %0d cycles", edge_count - reset_release_edge));
        end
      end

      // Handshakes at this edge
      ready_history[now] = req_ready;
      credits_history[now] = credits_model;
      token_waiting_history[now] = walker_fe_token_valid && !fe_walker_token_grant;
      write_waiting_history[now] = walker_fe_write_valid && !fe_walker_write_grant;
      table_write_waiting_history[now] = cp_fe_tw_valid && !fe_cp_tw_grant;
      ecc_history[now] = ecc_event;
      if (credits_model == 0) no_credit_cycles++;
      if (req_ready && credits_model <= 0) fail("req_ready with no credit");
      if (req_valid && req_ready) begin
        launch = '{
            SlotLookup,
            '0,
            req_vrf,
            req_family,
            lookup_key(req_family, req_addr),
            req_hash,
            req_tag,
            1'b0
        };
        ipv4_low_seen += int'(req_family == FamilyIpv4
            && req_addr[KeyWidth-Ipv4Width-1:0] != '0);
        launch_at[edge_count] = launch;
        credits_model--;
        credit_due.push_back(edge_count + CreditDelay);
      end
      if (fifo_fe_credit_return) credits_model++;
      if (walker_fe_token_valid && fe_walker_token_grant) begin
        launch = '{
            SlotTokenLow,
            '0,
            walker_fe_token.vrf,
            walker_fe_token.family,
            walker_fe_token.low_bound,
            '0,
            '0,
            1'b0
        };
        launch_at[edge_count] = launch;
        launch = '{
            SlotTokenHigh,
            '0,
            walker_fe_token.vrf,
            walker_fe_token.family,
            walker_fe_token.high_bound,
            '0,
            '0,
            walker_fe_token.high_is_top
        };
        launch_at[edge_count+1] = launch;
        token_granted = 1'b1;
      end
      if (walker_fe_write_valid && fe_walker_write_grant) begin
        launch_at[edge_count] = '{SlotWriteA, '0, '0, '0, '0, '0, '0, 1'b0};
        launch_at[edge_count+1] = '{SlotWriteB, '0, '0, '0, '0, '0, '0, 1'b0};
        write_granted = 1'b1;
      end
      if (cp_fe_tw_valid && fe_cp_tw_grant) begin
        launch_at[edge_count] = '{SlotTableWrite, cp_fe_tw_seq, '0, '0, '0, '0, '0, 1'b0};
        table_write_granted   = 1'b1;
      end

      // The slot on next_slot was launched Latency + 1 edges ago
      launch_edge = edge_count - Latency - 1;
      if (launch_edge > reset_release_edge) begin
        kind_history[launch_edge%History] = next_slot.kind;
        if (launch_at.exists(launch_edge)) begin
          check_slot(launch_at[launch_edge], next_slot, ecc_history[(edge_count-1)%History]);
          unique case (next_slot.kind)
            SlotLookup: lookups_seen++;
            SlotTokenLow: begin
              tokens_seen++;
              token_read(launch_at[launch_edge], 1'b1);
            end
            SlotTokenHigh: token_read(launch_at[launch_edge], 1'b0);
            SlotWriteA: begin
              writes_seen++;
              apply_default_write();
            end
            SlotTableWrite: begin
              table_writes_seen++;
              apply_table_write(next_slot.seq);
            end
            default: ;
          endcase
          launch_at.delete(launch_edge);
        end else if (!(next_slot.kind inside {SlotIdle, SlotScrub})) begin
          fail($sformatf("unexpected %s slot", next_slot.kind.name()));
        end else if (ecc_history[(edge_count-1)%History] !== '0) begin
          fail("ECC event without a root read");
        end
        if (launch_edge > reset_release_edge + 1) begin
          check_schedule(launch_edge, next_slot.kind);
          check_scrub(launch_edge, next_slot.kind);
        end
      end
    end
  end

  // Requester: valid and payload change freely, as the front end needs no stability
  always @(negedge clk) begin
    req_valid  <= $urandom_range(99) < request_percent;
    req_vrf    <= pick_vrf();
    req_family <= ipv4_low_ones ? FamilyIpv4 : 1'($urandom_range(1));
    req_addr   <= ipv4_low_ones ? {32'($urandom()), {(KeyWidth - Ipv4Width) {1'b1}}} : random_key();
    req_hash   <= HashWidth'($urandom());
    req_tag    <= TagWidth'($urandom());
  end

  // Consumer: returns one credit per result, no earlier than the result could arrive
  always @(negedge clk) begin
    fifo_fe_credit_return <= 1'b0;
    if (rst_n && !consumer_stall && credit_due.size() != 0 && credit_due[0] <= edge_count
        && $urandom_range(
            99
        ) < credit_percent) begin
      fifo_fe_credit_return <= 1'b1;
      void'(credit_due.pop_front());
    end
  end

  // Walker: passes of start, token pair, a read pass of random length and, when the pass is done,
  // a write pair. The token is held from start until a few cycles after the write grant.
  typedef enum int {
    PassIdle,
    PassStart,
    PassToken,
    PassRead,
    PassWrite,
    PassHold
  } pass_e;

  pass_e pass_state;
  int unsigned pass_wait;

  function automatic walk_token_t random_token();
    walk_token_t token;
    token = '0;
    token.valid = 1'b1;
    token.op = walk_op_e'($urandom_range(2));
    token.seq = $urandom();
    token.vrf = pick_vrf();
    token.family = $urandom_range(1);
    token.low_bound = random_key();
    token.high_bound = random_key();
    token.high_is_top = $urandom_range(1);
    token.length = ($urandom_range(1) == 0) ? '0 : LenWidth'($urandom_range(1, 128));
    token.action = ActionWidth'($urandom());
    token.replacement_valid = $urandom_range(1);
    token.replacement_length = ($urandom_range(1) == 0) ? '0 : LenWidth'($urandom_range(1, 128));
    token.replacement_action = ActionWidth'($urandom());
    return token;
  endfunction

  always @(negedge clk) begin
    walker_walk_control <= '0;
    if (!rst_n) begin
      walker_fe_token_valid <= 1'b0;
      walker_fe_write_valid <= 1'b0;
      walker_walk_token <= '0;
      pass_state = PassIdle;
    end else begin
      unique case (pass_state)
        PassIdle: begin
          if ($urandom_range(999) < token_percent) begin
            walker_walk_token <= random_token();
            walker_walk_control.start <= 1'b1;
            pass_state = PassStart;
          end
        end
        PassStart: begin
          walker_fe_token_valid <= 1'b1;
          walker_fe_token.vrf <= walker_walk_token.vrf;
          walker_fe_token.family <= walker_walk_token.family;
          walker_fe_token.low_bound <= walker_walk_token.low_bound;
          walker_fe_token.high_bound <= walker_walk_token.high_bound;
          walker_fe_token.high_is_top <= walker_walk_token.high_is_top;
          pass_state = PassToken;
        end
        PassToken: begin
          if (token_granted) begin
            walker_fe_token_valid <= 1'b0;
            pass_wait = $urandom_range(6, 80);
            pass_state = PassRead;
          end
        end
        PassRead: begin
          if (pass_wait != 0) begin
            pass_wait--;
          end else if ($urandom_range(999) < write_percent * 25) begin
            walker_fe_write_valid <= 1'b1;
            pass_state = PassWrite;
          end else begin
            walker_walk_token.valid <= 1'b0;
            pass_state = PassIdle;
          end
        end
        PassWrite: begin
          if (write_granted) begin
            walker_fe_write_valid <= 1'b0;
            pass_wait = 3;
            pass_state = PassHold;
          end
        end
        PassHold: begin
          if (pass_wait != 0) begin
            pass_wait--;
          end else begin
            walker_walk_token.valid <= 1'b0;
            pass_state = PassIdle;
          end
        end
        default: pass_state = PassIdle;
      endcase
    end
  end

  // Command processor: post a table write, then ask for its slot
  logic [TableWriteSeqWidth-1:0] next_seq;
  logic slot_wanted;

  always @(negedge clk) begin
    table_write_t write;
    root_write_t  root_write;
    cp_table_write <= '0;
    if (!rst_n) begin
      cp_fe_tw_valid <= 1'b0;
      slot_wanted <= 1'b0;
      next_seq <= '0;
    end else begin
      if (table_write_granted) cp_fe_tw_valid <= 1'b0;
      if (slot_wanted) begin
        cp_fe_tw_valid <= 1'b1;
        slot_wanted <= 1'b0;
      end else if ((!cp_fe_tw_valid || table_write_granted) && root_writes_outstanding < 4
                   && $urandom_range(
              999
          ) < table_write_percent) begin
        // Mostly root entries of the VRFs in use, sometimes another table's write
        write.valid = 1'b1;
        write.seq = next_seq;
        write.table_id = ($urandom_range(4) == 0) ? 8'($urandom_range(1, 255)) : 8'h00;
        write.addr = TableWriteAddrWidth'({1'($urandom()), pick_vrf()});
        write.data = {16{$urandom()}};
        cp_table_write <= write;
        cp_fe_tw_seq <= next_seq;
        next_seq <= next_seq + 1'b1;
        slot_wanted <= 1'b1;
        if (write.table_id == 8'h00) begin
          root_write.seq  = write.seq;
          root_write.addr = write.addr;
          root_write.data = write.data[RootEntryWidth-1:0];
          root_buffer_model.push_back(root_write);
          root_writes_outstanding++;
        end
      end
    end
  end

  // Flip bits of stored root entries while no slot is in flight. Damaged entries alternate
  // between uncorrectable and correctable, so that both kinds, and a token pair that meets an
  // uncorrectable entry, come up with every seed.
  task automatic corrupt_entries(int unsigned count);
    /*verilator no_inline_task*/
    int unsigned damaged = 0;
    for (int unsigned index = 0; index < count; index++) begin
      int unsigned address = {1'($urandom()), 12'($urandom_range(5))};
      int unsigned first = $urandom_range(RootCodeWidth - 1);
      int unsigned second = (first + $urandom_range(1, RootCodeWidth - 1)) % RootCodeWidth;
      int unsigned damage = corruption.exists(address) ? corruption[address] : 0;
      if (damage != 0) continue;
      damage = (damaged % 2 == 0) ? 2 : 1;
      damaged++;
      u_dut.u_root_ram.gen_behavioral.mem[address][first] ^= 1'b1;
      if (damage == 2) u_dut.u_root_ram.gen_behavioral.mem[address][second] ^= 1'b1;
      corruption[address] = damage;
    end
  endtask

  task automatic quiet(int unsigned cycles);
    /*verilator no_inline_task*/
    request_percent = 0;
    token_percent = 0;
    write_percent = 0;
    table_write_percent = 0;
    repeat (cycles) @(negedge clk);
  endtask

  task automatic apply_reset(int unsigned cycles);
    /*verilator no_inline_task*/
    rst_n = 1'b0;
    all_init_done = 1'b0;
    reset_models();
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic set_scrub(int unsigned interval);
    /*verilator no_inline_task*/
    regs_fe_scrub_interval = 8'(interval);
    scrub_interval_seen = interval;
    last_scrub_edge = -1;
  endtask

  initial begin
    // The first reset must be an edge, or flops with random initial values keep them until the
    // first clock edge, where the reset checks already look
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    errors = 0;
    edge_count = 0;
    init_edge = 64'h1000_0000_0000_0000;
    reset_release_edge = 0;
    lookups_seen = 0;
    tokens_seen = 0;
    writes_seen = 0;
    table_writes_seen = 0;
    root_writes_applied = 0;
    scrubs_seen = 0;
    no_credit_cycles = 0;
    corrected_seen = 0;
    uncorrectable_seen = 0;
    hits_seen = 0;
    default_writes_applied = 0;
    walk_ecc_seen = 0;
    pass_root_ok = 1'b0;
    pass_ecc = 1'b0;
    high_since_scrub = 0;
    consumer_stall = 1'b0;
    exact_scrub = 1'b0;
    narrow_vrfs = 1'b1;
    ipv4_low_ones = 1'b0;
    ipv4_low_seen = 0;
    credit_percent = 90;
    token_percent = 0;
    write_percent = 0;
    table_write_percent = 0;
    set_scrub(0);

    // Requests from the first cycle after reset; init done everywhere else, so only the root
    // clear holds them off
    request_percent = 100;
    cp_fe_tw_valid = 1'b0;
    walker_fe_token_valid = 1'b0;
    walker_fe_write_valid = 1'b0;
    @(negedge clk);
    apply_reset(4);
    all_init_done = 1'b1;
    wait (init_done);
    repeat (4) @(negedge clk);
    if (lookups_seen == 0 && credits_model == ResultFifoDepth)
      fail("no lookup accepted after init");

    // Lookups only
    request_percent = 80;
    repeat (1500) @(negedge clk);

    // IPv4 lookups with every bit of key[95:0] set
    ipv4_low_ones = 1'b1;
    repeat (300) @(negedge clk);
    ipv4_low_ones = 1'b0;

    // Lookup-only stream with a scrub slot every five cycles
    request_percent = 100;
    set_scrub(5);
    exact_scrub = 1'b1;
    repeat (400) @(negedge clk);
    exact_scrub = 1'b0;

    // Everything at once
    set_scrub(7);
    request_percent = 70;
    token_percent = 30;
    write_percent = 30;
    table_write_percent = 150;
    repeat (6000) @(negedge clk);

    // Credit exhaustion: the consumer stops, then resumes
    request_percent = 100;
    consumer_stall  = 1'b1;
    repeat (300) @(negedge clk);
    consumer_stall = 1'b0;
    repeat (300) @(negedge clk);
    if (no_credit_cycles < 100) fail("credits were never exhausted");

    // Damaged root entries. A token pass takes up to about 90 cycles, so the window holds a few
    // dozen passes, enough for one of them to read an uncorrectable entry with every seed.
    quiet(10);
    corrupt_entries(8);
    request_percent = 100;
    token_percent = 60;
    repeat (2000) @(negedge clk);
    token_percent = 0;
    table_write_percent = 150;
    repeat (600) @(negedge clk);

    // Reset in mid-traffic; all_init_done comes well after the root clear this time
    token_percent = 30;
    write_percent = 30;
    apply_reset(3);
    repeat (RootClearCycles + 500) @(negedge clk);
    if (credits_model != ResultFifoDepth) begin
      fail("lookup accepted before all_init_done");
    end
    all_init_done = 1'b1;
    narrow_vrfs   = 1'b0;
    repeat (1000) @(negedge clk);
    narrow_vrfs = 1'b1;
    repeat (1000) @(negedge clk);

    // Drain and summarize
    quiet(20);
    if (launch_at.size() != 0) fail($sformatf("%0d launches never left", launch_at.size()));
    $display("lookups %0d, tokens %0d, write pairs %0d, table writes %0d (root %0d), scrubs %0d",
             lookups_seen, tokens_seen, writes_seen, table_writes_seen, root_writes_applied,
             scrubs_seen);
    $display("root hits %0d, corrected %0d, uncorrectable %0d, cycles without credit %0d",
             hits_seen, corrected_seen, uncorrectable_seen, no_credit_cycles);
    $display("default rewrites %0d, token pairs with ECC abort %0d", default_writes_applied,
             walk_ecc_seen);
    $display("IPv4 lookups with nonzero key[95:0] %0d", ipv4_low_seen);
    if (tokens_seen < 20 || writes_seen < 20 || root_writes_applied < 50 || scrubs_seen < 100
        || corrected_seen == 0 || uncorrectable_seen == 0 || hits_seen < 1000
        || default_writes_applied < 10 || walk_ecc_seen == 0 || ipv4_low_seen < 500) begin
      fail("traffic mix too thin to mean anything");
    end
    if (errors == 0) begin
      $display("TEST PASSED key_front_end");
      $finish;
    end else begin
      $display("TEST FAILED key_front_end: %s (%0d errors)", first_error, errors);
      $fatal(1);
    end
  end

  // Watchdog
  initial begin
    repeat (40_000) @(posedge clk);
    $display("TEST FAILED key_front_end: watchdog");
    $fatal(1);
  end

endmodule
