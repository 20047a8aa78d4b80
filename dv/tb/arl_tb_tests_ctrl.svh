// Top-level tests of resets, AXI halts and scrubbing of the allocator and statistics RAMs

// Handshakes after the last release of rst_n, as edge numbers. Edge 1 is the first rising
// edge at which rst_n is high and starts cycle 1, so a port that accepts from the third
// cycle takes a transfer offered at release at edge 4.
int ctrl_lite_aw_edge = 0;
int ctrl_lite_w_edge = 0;
int ctrl_lite_ar_edge = 0;
int ctrl_lookup_edge = 0;
logic [TagWidth-1:0] ctrl_lookup_tag;
int ctrl_ready_edge = 0;
int unsigned ctrl_manager_transfers = 0;
longint unsigned ctrl_manager_first_cycle = 0;

// List reads of one bulk load
longint unsigned ctrl_list_low = 0;
longint unsigned ctrl_list_high = 0;
int unsigned ctrl_list_bursts = 0;
int unsigned ctrl_list_beats = 0;
logic [3:0] ctrl_list_id = '0;

always @(posedge clk or negedge rst_n) begin
  if (!rst_n) begin
    ctrl_lite_aw_edge = 0;
    ctrl_lite_w_edge = 0;
    ctrl_lite_ar_edge = 0;
    ctrl_lookup_edge = 0;
    ctrl_ready_edge = 0;
    ctrl_manager_transfers = 0;
    ctrl_manager_first_cycle = 0;
  end else begin
    int edge_index;
    edge_index = int'(cycle - release_cycle) + 1;
    if (s_axil_awvalid && s_axil_awready && ctrl_lite_aw_edge == 0) ctrl_lite_aw_edge = edge_index;
    if (s_axil_wvalid && s_axil_wready && ctrl_lite_w_edge == 0) ctrl_lite_w_edge = edge_index;
    if (s_axil_arvalid && s_axil_arready && ctrl_lite_ar_edge == 0) ctrl_lite_ar_edge = edge_index;
    if (req_ready && ctrl_ready_edge == 0) ctrl_ready_edge = edge_index;
    if (req_valid && req_ready && ctrl_lookup_edge == 0) begin
      ctrl_lookup_edge = edge_index;
      ctrl_lookup_tag  = req_tag;
    end
    if ((m_axi_arvalid && m_axi_arready) || (m_axi_awvalid && m_axi_awready)) begin
      if (ctrl_manager_transfers == 0) ctrl_manager_first_cycle = cycle;
      ctrl_manager_transfers++;
    end
    if (m_axi_arvalid && m_axi_arready && m_axi_araddr >= ctrl_list_low &&
        m_axi_araddr < ctrl_list_high) begin
      if (ctrl_list_bursts == 0) ctrl_list_id = m_axi_arid;
      ctrl_list_bursts++;
    end
    if (ctrl_list_bursts > 0 && m_axi_rvalid && m_axi_rready && m_axi_rid == ctrl_list_id)
      ctrl_list_beats++;
  end
end

// Progress lines are flushed, so a run cut short by the time-out still shows where it was
function automatic void progress(string what);
  $display("[%0d] %s", cycle, what);
  $fflush();
endfunction

// A read burst of the watched list still queued in the host memory
function automatic bit list_read_outstanding();
  foreach (u_mem.read_queue[n]) begin
    if (u_mem.read_queue[n].addr >= ctrl_list_low && u_mem.read_queue[n].addr < ctrl_list_high)
      return 1;
  end
  return 0;
endfunction

// Reset asserted between edges while traffic runs; every model answer is then a miss
task automatic reset_assert();
  /*verilator no_inline_task*/
  arl_tb_route_set no_routes = new();
  arl_tb_resolver_tables no_tables = new();
  #(HalfPeriod / 3);
  rst_n = 1'b0;
  model_now = new(no_routes, no_tables);
  model_next = null;
  window_open = 0;
endtask

task automatic reset_release();
  /*verilator no_inline_task*/
  repeat (5) @(posedge clk);
  @(negedge clk);
  check(!req_ready && !res_valid, "ready or result valid during reset");
  rst_n = 1'b1;
  release_cycle = cycle;
endtask

// STATUS polled back to back: the last read that saw init_done clear was accepted
// at zero_accept, and the first that saw it set returned at one_return
task automatic poll_init_done(output longint unsigned zero_accept,
                              output longint unsigned one_return);
  /*verilator no_inline_task*/
  logic [31:0] status;
  int polls = 0;
  zero_accept = 0;
  one_return  = 0;
  do begin
    longint unsigned accepted;
    u_cpu.acquire_bus();
    u_cpu.araddr  <= RegStatus;
    u_cpu.arvalid <= 1'b1;
    do @(posedge clk); while (!(u_cpu.arvalid && s_axil_arready));
    accepted = cycle;
    u_cpu.arvalid <= 1'b0;
    u_cpu.rready  <= 1'b1;
    do @(posedge clk); while (!s_axil_rvalid);
    status = s_axil_rdata;
    u_cpu.rready <= 1'b0;
    u_cpu.bus_busy = 0;
    if (!status[0]) zero_accept = accepted;
    else one_return = cycle;
    polls++;
  end while (!status[0] && polls < 4000);
  check(status[0], "STATUS.init_done never set");
endtask

// A register write and a register read offered together from the first cycle
// after release; returns the read data once both have finished
task automatic first_cycle_register_access(logic [15:0] write_addr, logic [31:0] write_data,
                                           logic [15:0] read_addr, output logic [31:0] read_data);
  bit address_done = 0;
  bit data_done = 0;
  bit read_done = 0;
  bit response_done = 0;
  bit data_back = 0;
  int edges = 0;
  u_cpu.bus_busy = 1;
  u_cpu.awaddr = write_addr;
  u_cpu.awvalid = 1'b1;
  u_cpu.wdata = write_data;
  u_cpu.wstrb = 4'hF;
  u_cpu.wvalid = 1'b1;
  u_cpu.araddr = read_addr;
  u_cpu.arvalid = 1'b1;
  u_cpu.bready = 1'b1;
  u_cpu.rready = 1'b1;
  read_data = '0;
  while (!(response_done && data_back) && edges < 200) begin
    @(posedge clk);
    edges++;
    if (address_done && data_done && s_axil_bvalid && !response_done) begin
      response_done = 1;
      check(s_axil_bresp == AxiOkay, $sformatf("first-cycle write response %0d", s_axil_bresp));
      u_cpu.bready <= 1'b0;
    end
    if (read_done && s_axil_rvalid && !data_back) begin
      data_back = 1;
      read_data = s_axil_rdata;
      u_cpu.rready <= 1'b0;
    end
    if (u_cpu.awvalid && s_axil_awready && !address_done) begin
      address_done = 1;
      u_cpu.awvalid <= 1'b0;
    end
    if (u_cpu.wvalid && s_axil_wready && !data_done) begin
      data_done = 1;
      u_cpu.wvalid <= 1'b0;
    end
    if (u_cpu.arvalid && s_axil_arready && !read_done) begin
      read_done = 1;
      u_cpu.arvalid <= 1'b0;
    end
  end
  check(response_done && data_back, "register accesses offered at release never finished");
  u_cpu.bus_busy = 0;
endtask

// A lookup put on the request port in the first cycle after release. The traffic
// source holds it until it is taken and then goes on drawing its own.
task automatic first_cycle_lookup(output logic [TagWidth-1:0] tag);
  logic [VrfWidth-1:0] vrf;
  logic family;
  logic [KeyWidth-1:0] key;
  draw_request(vrf, family, key);
  tag = u_traffic.next_tag;
  u_traffic.req_vrf = vrf;
  u_traffic.req_family = family;
  u_traffic.req_addr = key;
  u_traffic.req_hash = HashWidth'($urandom);
  u_traffic.req_tag = tag;
  u_traffic.next_tag = tag + 1'b1;
  u_traffic.req_valid = 1'b1;
  traffic_sent++;
endtask

// AXI halt behind a failed add (design review row 11, CTRL.resume rule)
task automatic wait_halted(string what);
  /*verilator no_inline_task*/
  logic [31:0] status;
  int polls = 0;
  do begin
    u_cpu.reg_read(RegStatus, status);
    polls++;
    if (!status[1]) repeat (20) @(posedge clk);
  end while (!status[1] && polls < 500);
  check(status[1], {what, ": STATUS.halted never set"});
endtask

// Resume written while STATUS.idle is clear: it may clear the halt only
task automatic resume_while_busy(string what);
  /*verilator no_inline_task*/
  logic [31:0] status;
  u_cpu.reg_read(RegStatus, status);
  check(status[1] && !status[3], $sformatf(
        "%s: STATUS %h before the resume, expected halted with idle clear", what, status));
  u_cpu.reg_write(RegCtrl, 32'h3);
endtask

task automatic clear_halt_cause(logic [31:0] error_bits);
  /*verilator no_inline_task*/
  u_mem.set_error(0, 0, AxiOkay, 1'b0, 1'b0);
  u_cpu.reg_write(RegErrStatus, error_bits);
  u_cpu.reg_write(RegIrqStatus, 32'h2);
endtask

task automatic test_add_fail_fetch_error();
  /*verilator no_inline_task*/
  list_entry_t list[$];
  int unsigned seq;
  int unsigned add_seq;
  int unsigned delete_seq;
  int unsigned repeat_seq;
  int unsigned stored_seq;
  longint unsigned entry_addr;
  logic [31:0] value;
  logic [31:0] high;
  logic [7:0] queued_status = $test$plusargs("PLANT_SKIP_FAULT") ? CplDone : CplSkipped;
  int slot = directed_slot(0, 0);
  route_t lower = make_route(0, 128'h0A01_0000, 17, 20'h00021);
  route_t upper = make_route(0, 128'h0A01_8000, 17, 20'h00022);
  route_t whole = make_route(0, 128'h0A01_0000, 16, 20'h00023);
  directed_bring_up();
  directed_leaf(slot, 0, '{}, 1, 20'h00020, list);
  u_cpu.bulk_load(list, 8, "directed leaf");
  start_update_traffic(0);

  // Two /17 routes whose outer bounds are the bounds of the /16
  update_done(OpAdd, slot, lower, 1, 0, "lower /17", seq);
  update_done(OpAdd, slot, upper, 0, 0, "upper /17", seq);
  update_lookups(1000, 0, 100);
  progress("two /17 routes stored");

  // The /16 finds both bounds stored, and an uncorrectable leaf word aborts it
  flip_leaf_bits(leaf_address(0));
  model_now.poisoned[slot] = '0;
  start_update_traffic(0);
  repeat (300) @(posedge clk);
  update_fails(OpAdd, slot, whole, CplEccAbort, "add of the /16 over a bad leaf word", add_seq);
  expect_register(RegStatus, 32'h6, 32'h4, "skipping after the ECC abort");
  drain();
  flip_leaf_bits(leaf_address(0));
  model_now.poisoned.delete(slot);
  start_update_traffic(0);

  progress("add of the /16 aborted");

  // The ring fetch of the queued delete of the /16 fails
  entry_addr = cmd_entry_addr(u_cpu.cmd_prod);
  u_mem.set_error(entry_addr, entry_addr + 64, AxiSlvErr, 1'b1, 1'b0);
  send_update(OpDelete, slot, whole, 0, delete_seq);
  wait_halted("ring fetch of the queued delete");
  expect_register(RegErrStatus, 32'h30F, 32'h201, "ring fetch error log");
  u_cpu.reg_read(RegErrAddrLo, value);
  u_cpu.reg_read(RegErrAddrHi, high);
  check({high, value} >= entry_addr && {high, value} < entry_addr + 64, $sformatf(
        "ERR_ADDR %h is not a beat of the delete's ring entry at %h", {high, value}, entry_addr));
  expect_register(RegCmdCons, '1, delete_seq, "CMD_CONS at the queued delete");
  expect_register(RegStatus, 32'hE, 32'h6, "halted and skipping, not idle, after the fetch error");
  check(!u_cpu.completions.exists(delete_seq), "queued delete completed while halted");
  clear_halt_cause(32'h301);
  resume_while_busy("resume after the ring fetch error");
  u_cpu.expect_completion(delete_seq, queued_status,
                          "delete of the failed /16 behind a resume written while busy");
  expect_register(RegStatus, 32'h6, 32'h4, "skipping after a resume written while busy");
  update_lookups(1500, 0, 100);
  start_update_traffic(0);

  progress("queued delete done after the first resume");

  // A later completion write fails, with a delete of a stored route queued behind it
  entry_addr = cpl_entry_addr(u_cpu.cpl_seen);
  u_mem.set_error(entry_addr, entry_addr + 16, AxiSlvErr, 1'b0, 1'b1);
  send_update(OpDelete, slot, whole, 0, repeat_seq);
  send_update(OpDelete, slot, lower, 0, stored_seq);
  wait_halted("completion write");
  expect_register(RegErrStatus, 32'h30F, 32'h204, "completion write error log");
  u_cpu.reg_read(RegErrAddrLo, value);
  u_cpu.reg_read(RegErrAddrHi, high);
  check({high, value} == entry_addr, $sformatf(
        "ERR_ADDR %h, completion entry at %h", {high, value}, entry_addr));
  check(!u_cpu.completions.exists(repeat_seq), "failed completion landed in memory");
  clear_halt_cause(32'h204);
  resume_while_busy("resume after the completion write error");
  u_cpu.expect_completion(repeat_seq, queued_status, "second delete of the /16");
  u_cpu.expect_completion(stored_seq, queued_status, "delete of a stored /17 behind it");
  expect_register(RegStatus, 32'h6, 32'h4, "skipping after the second resume written while busy");

  // The /17 routes still resolve, then a resume at idle clears skipping
  update_lookups(3000, 0, 100);
  resume_when_idle();
  start_update_traffic(0);
  update_done(OpAdd, slot, whole, 0, 0, "the /16 once skipping is over", seq);
  update_done(OpDelete, slot, whole, 0, 0, "delete of the /16", seq);
  update_done(OpDelete, slot, lower, 0, 0, "lower /17 on its shared bound", seq);
  update_done(OpDelete, slot, upper, 0, 1, "upper /17, the last route of the node", seq);
  drain();
  check(ledger.live_count() == 0, $sformatf("%0d blocks live at the end", ledger.live_count()));
  update_lookups(2000, 0, 90);
endtask

// Reset while a bulk load's list read has beats outstanding (design review row 13)
localparam int OldListVrfBase = 3900;
localparam int NewListVrfBase = 3950;
localparam int OldNextHopBase = 1024;

task automatic test_reset_mid_bulk_load();
  /*verilator no_inline_task*/
  list_entry_t old_list[$];
  list_entry_t new_list[$];
  arl_tb_route_set old_vrfs = new();
  arl_tb_route_set routes_old;
  longint unsigned old_addr;
  longint unsigned waited;
  int unsigned seq;
  int unsigned checked_before;
  bit plant = $test$plusargs("PLANT_OLD_LIST");
  route_t route;
  bring_up();
  load_resolver();
  load_case("corner");

  // A long list of next hops that no new list writes, with root entries of
  // otherwise unused VRFs spread through it
  for (int n = 0; n < 1600; n++) begin
    if (n % 50 == 7) begin
      int vrf = OldListVrfBase + n / 50;
      old_list.push_back(root_entry(12'(vrf), n[0], 20'h00011));
      old_vrfs.add_vrf(12'(vrf), n[0]);
    end else begin
      old_list.push_back(next_hop_entry(OldNextHopBase + n, 32'hDEAD_0000 | 32'(n)));
    end
  end
  u_cpu.write_list(old_list, 0, old_list.size(), old_addr);
  ctrl_list_low = old_addr;
  ctrl_list_high = old_addr + 80 * old_list.size();
  ctrl_list_bursts = 0;
  ctrl_list_beats = 0;

  // Slow host reads, so that list bursts are still queued when the reset comes
  u_mem.delay_min = 80;
  u_mem.delay_max = 240;
  // Each root entry of the list is one table write, so a lookup sees it or not
  routes_old = routes_now.clone();
  foreach (old_list[n]) begin
    if (old_list[n].table_id == 8'h00) begin
      route = '0;
      route.action = 20'h00011;
      routes_old.add(old_list[n].addr[VrfWidth-1:0], old_list[n].addr[VrfWidth], route);
    end
  end
  traffic_sets = {routes_now, old_vrfs};
  start_traffic(0, 100);
  repeat (200) @(posedge clk);
  model_next = new(routes_old, tables_now);
  window_open = 1;
  u_cpu.submit(command_bulk_load(old_addr, old_list.size()), 0, seq);
  waited = cycle;
  while (!(ctrl_list_beats >= 20 && list_read_outstanding()) && cycle - waited < 20000)
    @(posedge clk);
  check(ctrl_list_beats >= 20 && list_read_outstanding(), $sformatf(
        "list read never had beats outstanding (%0d bursts, %0d beats)", ctrl_list_bursts,
        ctrl_list_beats));
  $display("[%0d] reset with %0d list beats read and bursts outstanding", cycle, ctrl_list_beats);
  $fflush();
  reset_assert();
  u_mem.delay_min = 2;
  u_mem.delay_max = 40;
  reset_release();

  // Nothing moves on the manager port before the rings are set up, and every lookup misses
  wait_init();
  progress("init done after the reset");

  // The count runs with a consumer that never stalls, because the consumer's long stalls
  // alone leave fewer than 1,000 ready cycles in 3,000 in about one run of eight
  start_traffic(1, 100);
  checked_before = results_checked;
  repeat (3000) @(posedge clk);
  drain();
  check(results_checked - checked_before > 1000, $sformatf(
        "only %0d lookups answered after the reset", results_checked - checked_before));
  check(ctrl_manager_transfers == 0, $sformatf(
        "%0d AXI4 manager transfers after the reset with CTRL.enable at 0",
        ctrl_manager_transfers));
  expect_register(RegStatus, 32'hF, 32'h9, "STATUS after the reset");
  expect_register(RegCmdCons, '1, 32'h0, "CMD_CONS after the reset");
  expect_register(RegCplProd, '1, 32'h0, "CPL_PROD after the reset");
  u_cpu.setup_rings();
  repeat (500) @(posedge clk);
  check(ctrl_manager_transfers == 0, "AXI4 manager transfers with an empty ring");
  check(u_cpu.cpl_seen == 0, "a completion appeared with no command in the new ring");

  progress("rings set up again");

  // New loads: resolver tables, the case image, and VRFs whose default actions name
  // next hops that only the interrupted list wrote
  load_resolver();
  load_case("corner");
  for (int n = 0; n < 8; n++) begin
    new_list.push_back(root_entry(12'(NewListVrfBase + n), 1'b0, 20'(OldNextHopBase + 7 * n + 1)));
  end
  u_cpu.bulk_load(new_list, 8, "roots after the reset");
  for (int n = 0; n < 8; n++) begin
    route = '0;
    route.action = 20'(OldNextHopBase + 7 * n + 1);
    routes_now.add(12'(NewListVrfBase + n), 1'b0, route);
  end
  if (plant) begin
    foreach (old_list[n]) begin
      if (old_list[n].table_id == 8'h00) begin
        route = '0;
        route.action = 20'h00011;
        routes_now.add(old_list[n].addr[VrfWidth-1:0], old_list[n].addr[VrfWidth], route);
      end
    end
  end
  traffic_sets = {routes_now, old_vrfs};
  run_lookups(3000, 0, 90);
  run_lookups(1500, 1, 100);
endtask

// Register, lookup and ring accesses in the first cycle after a reset in mid-traffic
task automatic test_reset_first_cycle();
  list_entry_t list[$];
  longint unsigned list_addr;
  longint unsigned zero_accept;
  longint unsigned one_return;
  logic [31:0] status;
  logic [31:0] value;
  logic [TagWidth-1:0] tag;
  int unsigned seq;
  int unsigned checked_before;
  bring_up();
  load_resolver();
  load_case("corner");
  start_traffic(0, 100);
  repeat ($urandom_range(3000, 1000)) @(posedge clk);

  reset_assert();
  reset_release();
  first_cycle_lookup(tag);
  first_cycle_register_access(RegTwBudget, 32'h2, RegStatus, status);
  $display("[%0d] after release: AW at edge %0d, W at edge %0d, AR at edge %0d", cycle,
           ctrl_lite_aw_edge, ctrl_lite_w_edge, ctrl_lite_ar_edge);
  $fflush();
  check(ctrl_lite_aw_edge == 4 && ctrl_lite_w_edge == 4 && ctrl_lite_ar_edge == 4, $sformatf(
        "register accesses offered from the first cycle taken at edges %0d (AW), %0d (W) and %0d (AR), expected edge 4",
        ctrl_lite_aw_edge, ctrl_lite_w_edge, ctrl_lite_ar_edge));
  check(status[3:0] == 4'b1000, $sformatf(
        "STATUS read in the first cycle returns %h, expected idle alone", status));
  expect_register(RegTwBudget, 32'h7, 32'h2, "TW_BUDGET written in the first cycle");

  progress("first-cycle accesses done");

  // Rings set up at once, with a bulk load of the resolver tables waiting in them
  u_cpu.setup_rings();
  tables_now = new();
  tables_now.generate_tables(256, 16, list);
  if ($test$plusargs("PLANT_MODEL_FAULT")) begin
    foreach (tables_now.next_hop[n]) tables_now.next_hop[n] ^= 32'h1;
  end
  u_cpu.write_list(list, 0, list.size(), list_addr);
  u_cpu.submit(command_bulk_load(list_addr, list.size()), 0, seq);
  u_cpu.reg_read(RegStatus, value);
  check(!value[0] && ctrl_manager_transfers == 0, $sformatf(
        "rings set up %0d cycles after release, init already done (STATUS %h)",
        cycle - release_cycle, value));
  poll_init_done(zero_accept, one_return);
  for (int n = 0; n < 100 && ctrl_lookup_edge == 0; n++) @(posedge clk);
  $display("[%0d] init_done between cycles %0d and %0d after release, first lookup at edge %0d",
           cycle, zero_accept - release_cycle, one_return - release_cycle, ctrl_lookup_edge);
  $fflush();

  // The lookup port waits for init_done
  check(ctrl_lookup_edge != 0 && ctrl_lookup_tag == tag, $sformatf(
        "first lookup taken after release has tag %h, the first-cycle lookup has %h",
        ctrl_lookup_tag, tag));
  check(ctrl_ready_edge == ctrl_lookup_edge, $sformatf(
        "req_ready high at edge %0d, before the held lookup was taken at edge %0d",
        ctrl_ready_edge, ctrl_lookup_edge));
  check(release_cycle + longint'(ctrl_lookup_edge) > zero_accept + 1, $sformatf(
        "lookup taken at edge %0d, init_done still clear at cycle %0d", ctrl_lookup_edge,
        zero_accept - release_cycle));
  check(release_cycle + longint'(ctrl_lookup_edge) <= one_return + 4, $sformatf(
        "lookup taken at edge %0d, init_done already set at cycle %0d", ctrl_lookup_edge,
        one_return - release_cycle));

  // Each access took effect: the bulk load and the lookups behind it
  u_cpu.expect_completion(seq, CplDone, "bulk load queued during init");
  check(ctrl_manager_transfers > 0 && ctrl_manager_first_cycle > zero_accept, $sformatf(
        "first AXI4 manager transfer at cycle %0d after release, init_done still clear at %0d",
        ctrl_manager_first_cycle - release_cycle, zero_accept - release_cycle));
  checked_before = results_checked;
  drain();
  check(results_checked - checked_before > 0, "no lookup answered after the reset");
  load_case("corner");
  run_lookups(3000, 0, 90);
  run_lookups(1500, 1, 100);
endtask

initial begin
  #1;
  if (test_name == "add_fail_fetch_error") begin
    test_known = 1;
    test_add_fail_fetch_error();
    finish_test();
  end
end

initial begin
  #1;
  if (test_name == "reset_mid_bulk_load") begin
    test_known = 1;
    test_reset_mid_bulk_load();
    finish_test();
  end
end

initial begin
  #1;
  if (test_name == "reset_first_cycle") begin
    test_known = 1;
    test_reset_first_cycle();
    finish_test();
  end
end

// Scrubbing of the allocator RAMs and the statistics copies (design review row 15).
// Table ids and word addresses of these RAMs in the scrub order.
localparam int AllocStateTable = 8'h90;
localparam int AllocFifoTable = 8'h91;
localparam int StatsCopyTable = 8'hA0;

function automatic int alloc_fifo_table(int level);
  return AllocFifoTable + level - 1;
endfunction

function automatic int stats_copy_table(int copy);
  return StatsCopyTable + copy;
endfunction

// Backdoor to one coded row of these RAMs
task automatic alloc_stats_access(int table_id, int addr, bit write, inout logic [1023:0] row,
                                  output bit found);
  /*verilator no_inline_task*/
  found = 1;
  if (!write) row = '0;
  case (table_id)
    AllocStateTable: begin
      if (write) u_dut.u_spare_alloc.u_blocks.u_state.u_sram.gen_behavioral.mem[addr] = row[$bits(u_dut.u_spare_alloc.u_blocks.u_state.u_sram.gen_behavioral.mem[0])-1:0];
      else row = 1024'(u_dut.u_spare_alloc.u_blocks.u_state.u_sram.gen_behavioral.mem[addr]);
    end
    AllocFifoTable + 0: begin
      if (write) u_dut.u_spare_alloc.gen_fifo[0].u_fifo.u_ring.u_sram.gen_behavioral.mem[addr] = row[$bits(u_dut.u_spare_alloc.gen_fifo[0].u_fifo.u_ring.u_sram.gen_behavioral.mem[0])-1:0];
      else row = 1024'(u_dut.u_spare_alloc.gen_fifo[0].u_fifo.u_ring.u_sram.gen_behavioral.mem[addr]);
    end
    AllocFifoTable + 1: begin
      if (write) u_dut.u_spare_alloc.gen_fifo[1].u_fifo.u_ring.u_sram.gen_behavioral.mem[addr] = row[$bits(u_dut.u_spare_alloc.gen_fifo[1].u_fifo.u_ring.u_sram.gen_behavioral.mem[0])-1:0];
      else row = 1024'(u_dut.u_spare_alloc.gen_fifo[1].u_fifo.u_ring.u_sram.gen_behavioral.mem[addr]);
    end
    AllocFifoTable + 2: begin
      if (write) u_dut.u_spare_alloc.gen_fifo[2].u_fifo.u_ring.u_sram.gen_behavioral.mem[addr] = row[$bits(u_dut.u_spare_alloc.gen_fifo[2].u_fifo.u_ring.u_sram.gen_behavioral.mem[0])-1:0];
      else row = 1024'(u_dut.u_spare_alloc.gen_fifo[2].u_fifo.u_ring.u_sram.gen_behavioral.mem[addr]);
    end
    StatsCopyTable + 0: begin
      if (write) u_dut.u_vrf_stats.g_copy[0].u_counter_ram.gen_behavioral.mem[addr] = row[$bits(u_dut.u_vrf_stats.g_copy[0].u_counter_ram.gen_behavioral.mem[0])-1:0];
      else row = 1024'(u_dut.u_vrf_stats.g_copy[0].u_counter_ram.gen_behavioral.mem[addr]);
    end
    StatsCopyTable + 1: begin
      if (write) u_dut.u_vrf_stats.g_copy[1].u_counter_ram.gen_behavioral.mem[addr] = row[$bits(u_dut.u_vrf_stats.g_copy[1].u_counter_ram.gen_behavioral.mem[0])-1:0];
      else row = 1024'(u_dut.u_vrf_stats.g_copy[1].u_counter_ram.gen_behavioral.mem[addr]);
    end
    default: found = 0;
  endcase
endtask

// One flipped bit is correctable; two bits of granule 0 are not
task automatic plant_scrub_error(int table_id, int addr, int bits, output logic [1023:0] clean,
                                 output logic [1023:0] bad, output bit found);
  /*verilator no_inline_task*/
  logic [1023:0] row;
  alloc_stats_access(table_id, addr, 0, row, found);
  clean = row;
  bad = row;
  if (!found) begin
    report_error($sformatf("no backdoor path to table %02h address %h", table_id, addr));
    return;
  end
  if (bits == 1) begin
    bad[2] = ~bad[2];
  end else begin
    bad[0] = ~bad[0];
    bad[1] = ~bad[1];
  end
  alloc_stats_access(table_id, addr, 1, bad, found);
endtask

// Move the scrubber just ahead of a word and wait for its scrub entry in the log
task automatic scrub_word(int table_id, int addr, bit uncorrectable, string what);
  /*verilator no_inline_task*/
  log_entry_t entries[$];
  bit overflow;
  bit logged = 0;
  longint unsigned started = cycle;
  clear_error_log();
  u_cpu.reg_write(ScrubPositionReg, {8'(table_id), 24'(addr > 2 ? addr - 2 : 0)});
  while (!logged && cycle - started < 20000) begin
    repeat (100) @(posedge clk);
    read_error_log(entries, overflow);
    foreach (entries[n]) begin
      if (entries[n].table_id == table_id && entries[n].addr == addr &&
          entries[n].source == SourceScrub && entries[n].uncorrectable == uncorrectable)
        logged = 1;
      else if (entries[n].table_id == table_id && entries[n].addr == addr)
        report_error($sformatf("%s: log entry %s", what, show_log_entry(entries[n])));
    end
  end
  progress($sformatf("%s: scrub entry %0d", what, logged));
  check(logged, $sformatf("%s: no %s scrub entry for table %02h address %h in the error log", what,
                          uncorrectable ? "uncorrectable" : "corrected", table_id, addr));
endtask

// A correctable word is written back clean and counted
task automatic scrub_corrects(int table_id, int addr, string what);
  /*verilator no_inline_task*/
  logic [1023:0] clean;
  logic [1023:0] bad;
  logic [1023:0] row;
  logic [31:0] corrected;
  bit found;
  clear_ecc_counters();
  plant_scrub_error(table_id, addr, 1, clean, bad, found);
  if (!found) return;
  scrub_word(table_id, addr, 0, what);
  repeat (50) @(posedge clk);
  alloc_stats_access(table_id, addr, 0, row, found);
  check(found && row == clean, $sformatf("%s: word %h of table %02h not written back clean", what,
                                         addr, table_id));
  u_cpu.reg_read(EccCorrectedReg, corrected);
  check(corrected > 0, $sformatf("%s: ECC_CORRECTED did not count the scrub correction", what));
  expect_register(EccUncorrectableReg, '1, 0, {what, ": ECC_UNCORRECTABLE"});
endtask

// An uncorrectable word is logged and left as it is
task automatic scrub_leaves(int table_id, int addr, string what);
  /*verilator no_inline_task*/
  logic [1023:0] clean;
  logic [1023:0] bad;
  logic [1023:0] row;
  logic [31:0] count;
  bit found;
  clear_ecc_counters();
  u_cpu.reg_write(RegIrqStatus, IrqEcc);
  plant_scrub_error(table_id, addr, 2, clean, bad, found);
  if (!found) return;
  scrub_word(table_id, addr, 1, what);
  alloc_stats_access(table_id, addr, 0, row, found);
  check(found && row == bad, $sformatf("%s: uncorrectable word %h of table %02h was rewritten",
                                       what, addr, table_id));
  u_cpu.reg_read(EccUncorrectableReg, count);
  check(count > 0, $sformatf("%s: ECC_UNCORRECTABLE did not count the scrub read", what));
  expect_register(RegIrqStatus, IrqEcc, IrqEcc, {what, ": IRQ_STATUS.ecc"});
  alloc_stats_access(table_id, addr, 1, clean, found);
  u_cpu.reg_write(RegIrqStatus, IrqEcc);
endtask

// An uncorrectable word that holds no live data is logged once and written back cleared (zero
// data with zero check bits), and the next scrub of it finds nothing
task automatic scrub_clears(int table_id, int addr, string what);
  /*verilator no_inline_task*/
  logic [1023:0] clean;
  logic [1023:0] bad;
  logic [1023:0] row;
  logic [31:0] count;
  bit found;
  clear_ecc_counters();
  u_cpu.reg_write(RegIrqStatus, IrqEcc);
  plant_scrub_error(table_id, addr, 2, clean, bad, found);
  if (!found) return;
  scrub_word(table_id, addr, 1, what);
  repeat (100) @(posedge clk);
  alloc_stats_access(table_id, addr, 0, row, found);
  check(found && row == '0, $sformatf("%s: dead word %h of table %02h not cleared", what, addr,
                                      table_id));
  u_cpu.reg_read(EccUncorrectableReg, count);
  check(count == 1, $sformatf("%s: ECC_UNCORRECTABLE counted %0d scrub reads", what, count));
  expect_register(RegIrqStatus, IrqEcc, IrqEcc, {what, ": IRQ_STATUS.ecc"});
  u_cpu.reg_write(RegIrqStatus, IrqEcc);

  // The next pass over the word reads it clean
  clear_ecc_counters();
  u_cpu.reg_write(ScrubPositionReg, {8'(table_id), 24'(addr > 2 ? addr - 2 : 0)});
  repeat (400) @(posedge clk);
  u_cpu.reg_read(EccUncorrectableReg, count);
  check(count == 0, $sformatf("%s: %0d uncorrectable events on the next pass", what, count));
  expect_register(EccCorrectedReg, '1, 0, {what, ": ECC_CORRECTED on the next pass"});
endtask

task automatic test_scrub_alloc_stats();
  /*verilator no_inline_task*/
  list_entry_t list[$];
  arl_tb_route_set quiet = new();
  int quiet_vrfs[$] = '{4090, 4091, 4092};
  int chain = directed_slot(0, 1);
  route_t deepest;
  int unsigned seq;
  int owned_block = -1;
  int vrfs[$];
  bring_up();
  stats_watch = 1;
  vrf_cleared.delete();
  vrf_cleared_default.delete();
  load_resolver();
  load_case("corner");
  update_attach_case();

  // Blocks at every spare level, and a level 3 block freed into its recycle FIFO
  directed_leaf(chain, 0, '{}, 1, 0, list);
  u_cpu.bulk_load(list, 8, "directed leaf");
  foreach (quiet_vrfs[n]) quiet.add_vrf(12'(quiet_vrfs[n]), 1'b0);
  traffic_sets = {routes_cpu, quiet};
  start_traffic(1, 100);
  ipv6_chain(chain, deepest);
  foreach (ledger.live[block]) if (int'(ledger.live[block].level) == 2) owned_block = block;
  check(owned_block >= 0, "no level 2 block owned after the chain");
  repeat (2000) @(posedge clk);

  progress("spare blocks at every level");

  // Scrub slots under full traffic; the quiet VRFs keep their counts from here on
  traffic_sets = {routes_cpu};
  u_cpu.reg_write(RegScrubInterval, 32'd4);
  repeat (200) @(posedge clk);

  // Allocator state word of an owned block, and a word of each recycle FIFO
  scrub_corrects(AllocStateTable, owned_block, "allocator state of an owned block");
  for (int level = 1; level <= 3; level++) begin
    scrub_corrects(alloc_fifo_table(level), 5, $sformatf("recycle FIFO of level %0d", level));
  end
  // An owned block's state word is live and left. Page 63 has no level and level 2's ring holds
  // no entry in its RAM, so those words are dead and cleared.
  scrub_leaves(AllocStateTable, owned_block, "allocator state of an owned block");
  check(u_dut.u_spare_alloc.page_owned_q[63] == 1'b0, "page 63 is held by a level");
  scrub_clears(AllocStateTable, 8191, "allocator state of a block in a page no level holds");
  check(u_dut.u_spare_alloc.gen_fifo[1].u_fifo.ram_count_q == 0, "level 2 ring holds entries");
  scrub_clears(alloc_fifo_table(2), 9, "recycle FIFO of level 2 outside its entries");

  // Statistics words of VRFs without traffic in both copies
  for (int copy = 0; copy < 2; copy++) begin
    scrub_corrects(stats_copy_table(copy), quiet_vrfs[copy], $sformatf(
                   "statistics copy %0d of VRF %0d", copy, quiet_vrfs[copy]));
  end
  // The copy that holds a quiet VRF's counts is live, the other one dead
  begin
    int current = int'(u_dut.u_vrf_stats.copy_current_q[quiet_vrfs[2]]);
    scrub_leaves(stats_copy_table(current), quiet_vrfs[2], "statistics copy with the counts");
    scrub_clears(stats_copy_table(1 - current), quiet_vrfs[2], "statistics copy without the counts");
  end

  // Busy VRFs with errors in both copies while the scrubber passes over them
  begin
    logic [1023:0] clean;
    logic [1023:0] bad;
    bit found;
    for (int vrf = 0; vrf < 6; vrf++) begin
      for (int copy = 0; copy < 2; copy++) begin
        plant_scrub_error(stats_copy_table(copy), vrf, 1, clean, bad, found);
      end
    end
    u_cpu.reg_write(ScrubPositionReg, {8'(stats_copy_table(0)), 24'd0});
    repeat (400) @(posedge clk);
    u_cpu.reg_write(ScrubPositionReg, {8'(stats_copy_table(1)), 24'd0});
    repeat (400) @(posedge clk);
  end
  drain();
  u_cpu.reg_write(RegScrubInterval, 32'd0);

  progress("statistics words scrubbed");

  // Counts exact against the model in every VRF that had lookups
  foreach (vrf_accepted[vrf]) vrfs.push_back(vrf);
  foreach (vrfs[n]) begin
    if ($test$plusargs("PLANT_STATS_FAULT") && n == 0) vrf_accepted[vrfs[n]]++;
    check_vrf_counters(vrfs[n], 1, 0, "after scrubbing the statistics copies");
  end
  check(vrfs.size() > 20, $sformatf("only %0d VRFs had lookups", vrfs.size()));

  // The scrubbed state word still names the owner: the deletes free with matching tags
  start_update_traffic(0);
  update_done(OpDelete, chain, deepest, -1, 0, "deepest chain route", seq);
  update_done(OpDelete, chain, make_route(1, 128'h5000 << 112, 4, 0), -1, 0, "middle chain route",
              seq);
  update_done(OpDelete, chain, make_route(1, 128'h4000 << 112, 2, 0), -1, 0, "outer chain route",
              seq);
  check(!ledger.live.exists(owned_block), $sformatf(
        "level 2 block %0d with the scrubbed state word was never freed", owned_block));
  drain();
  stats_watch = 0;
  update_lookups(2000, 0, 90);
endtask

initial begin
  #1;
  if (test_name == "scrub_alloc_stats") begin
    test_known = 1;
    test_scrub_alloc_stats();
    finish_test();
  end
end
