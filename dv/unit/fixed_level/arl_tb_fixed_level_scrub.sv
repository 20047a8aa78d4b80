// Scrub write-back at a fixed level: a corrected word is written back in a free slot, and a table
// write to the same word after the scrub read drops the write-back

/* verilator lint_off BLKSEQ */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off UNUSEDSIGNAL */
module arl_tb_fixed_level_scrub #(
    parameter int unsigned Level = 2
) (
    input  logic        clk,
    input  logic        rst_n,
    output logic        done,
    output int unsigned failures
);

  import arl_pkg::*;

  localparam int unsigned NodeDepth = 32;
  localparam int unsigned ActionDepth = 128;
  localparam int unsigned NodeWidth = FixedNodeWidth;
  localparam logic [3:0] Unit = 4'(1 + Level);
  localparam int unsigned Memories = 4;

  slot_t prev_slot;
  action_result_t prev_action;
  slot_t next_slot;
  action_result_t next_action;
  table_write_t cp_table_write;
  logic init_done;
  ecc_event_t ecc_event;
  ecc_event_t scrub_event;

  arl_fixed_level #(
      .Level      (Level),
      .NodeDepth  (NodeDepth),
      .ActionDepth(ActionDepth),
      .Latency    (FixedLevelLatency)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .prev_slot     (prev_slot),
      .prev_action   (prev_action),
      .next_slot     (next_slot),
      .next_action   (next_action),
      .cp_table_write(cp_table_write),
      .init_done     (init_done),
      .ecc_event     (ecc_event),
      .scrub_event   (scrub_event),
      .pe_walk_info  ()
  );

  // Clean codes of the four word kinds
  logic [NodeWidth-1:0] node_data;
  logic [ecc_code_width(NodeWidth)-1:0] node_code;
  logic [LengthWordWidth-1:0] length_data;
  logic [ecc_code_width(LengthWordWidth)-1:0] length_code;
  logic [PointerWordWidth-1:0] pointer_data;
  logic [ecc_code_width(PointerWordWidth)-1:0] pointer_code;
  logic [ActionWidth-1:0] action_data;
  logic [ecc_code_width(ActionWidth)-1:0] action_code;

  arl_secded_enc #(.DataWidth(NodeWidth)) u_node_enc (
      .data(node_data),
      .code(node_code)
  );
  arl_secded_enc #(.DataWidth(LengthWordWidth)) u_length_enc (
      .data(length_data),
      .code(length_code)
  );
  arl_secded_enc #(.DataWidth(PointerWordWidth)) u_pointer_enc (
      .data(pointer_data),
      .code(pointer_code)
  );
  arl_secded_enc #(.DataWidth(ActionWidth)) u_action_enc (
      .data(action_data),
      .code(action_code)
  );

  function automatic int unsigned data_width(input int unsigned memory);
    unique case (memory)
      0: return NodeWidth;
      1: return LengthWordWidth;
      2: return PointerWordWidth;
      default: return ActionWidth;
    endcase
  endfunction

  // Encodes random data for one memory and returns data and code, both widened to 512 bits
  task automatic clean_word(input int unsigned memory, output logic [511:0] data,
                            output logic [575:0] code);
    /*verilator no_inline_task*/
    data = {16{$urandom}};
    data &= (512'(1) << data_width(memory)) - 1;
    node_data = data;
    length_data = data;
    pointer_data = data;
    action_data = data;
    #1;
    unique case (memory)
      0: code = node_code;
      1: code = length_code;
      2: code = pointer_code;
      default: code = action_code;
    endcase
  endtask

  // Backdoor access to the behavioural arrays
  task automatic poke(input int unsigned memory, input int unsigned addr, input logic [575:0] code);
    /*verilator no_inline_task*/
    unique case (memory)
      0: u_dut.u_mem.u_node_ram.gen_behavioral.mem[addr] = code;
      1: u_dut.u_mem.u_length_ram.gen_behavioral.mem[addr] = code;
      2: u_dut.u_mem.u_pointer_ram.gen_behavioral.mem[addr] = code;
      default: u_dut.u_mem.u_action_ram.gen_behavioral.mem[addr] = code;
    endcase
  endtask

  function automatic logic [575:0] peek(input int unsigned memory, input int unsigned addr);
    unique case (memory)
      0: return 576'(u_dut.u_mem.u_node_ram.gen_behavioral.mem[addr]);
      1: return 576'(u_dut.u_mem.u_length_ram.gen_behavioral.mem[addr]);
      2: return 576'(u_dut.u_mem.u_pointer_ram.gen_behavioral.mem[addr]);
      default: return 576'(u_dut.u_mem.u_action_ram.gen_behavioral.mem[addr]);
    endcase
  endfunction

  function automatic void fail(input string why);
    failures++;
    if (failures <= 10) $display("scrub level %0d: %s", Level, why);
  endfunction

  // Slots
  function automatic slot_t make_slot(input slot_kind_e kind, input logic [7:0] table_id,
                                      input int unsigned addr, input logic [3:0] seq);
    slot_t slot = '0;
    slot.kind = kind;
    slot.seq = (kind == SlotTableWrite) ? seq : '0;
    slot.next_level = LevelNone;
    if (kind == SlotScrub) slot.key = KeyWidth'({table_id, 24'(addr)});
    return slot;
  endfunction

  task automatic send(input slot_t slot);
    /*verilator no_inline_task*/
    @(negedge clk);
    prev_slot = slot;
  endtask

  task automatic send_free(input int unsigned count);
    /*verilator no_inline_task*/
    repeat (count) send(make_slot(SlotScrub, ScrubTableNone, 0, '0));
  endtask

  task automatic post_write(input int unsigned memory, input int unsigned addr,
                            input logic [511:0] data, input logic [3:0] seq);
    /*verilator no_inline_task*/
    @(negedge clk);
    cp_table_write = '{valid: 1'b1, seq: seq, table_id: table_id_t'({Unit, 4'(memory)}),
                       addr: 24'(addr), data: data};
    @(negedge clk);
    cp_table_write = '0;
  endtask

  // Scrub events seen
  ecc_event_t events[$];

  always @(posedge clk) begin
    if (rst_n && (scrub_event.corrected || scrub_event.uncorrectable)) events.push_back(scrub_event);
  end

  function automatic bit saw_event(input int unsigned memory, input int unsigned addr,
                                   input bit uncorrectable);
    foreach (events[index]) begin
      if (events[index].table_id == table_id_t'({Unit, 4'(memory)})
          && events[index].addr == 24'(addr) && events[index].source == EccSourceScrub
          && events[index].uncorrectable == uncorrectable
          && events[index].corrected == !uncorrectable) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  int unsigned writebacks_checked;
  int unsigned drops_checked;

  // One corrected word is scrubbed and written back, one is scrubbed and then rewritten by a
  // table write before the free slot, and one is uncorrectable and left alone
  task automatic scrub_memory(input int unsigned memory, input logic [3:0] seq);
    /*verilator no_inline_task*/
    logic [511:0] data;
    logic [575:0] code;
    logic [511:0] new_data;
    logic [575:0] new_code;
    logic [575:0] bad_code;
    int unsigned addr = 3 + memory;
    int unsigned flip = $urandom % data_width(memory);
    logic [7:0] table_id = {Unit, 4'(memory)};

    // Write-back
    clean_word(memory, data, code);
    bad_code = code;
    bad_code[flip] = ~bad_code[flip];
    poke(memory, addr, bad_code);
    send(make_slot(SlotScrub, table_id, addr, '0));
    send_free(12);
    if (peek(memory, addr) !== code) fail($sformatf("memory %0d word %0d not written back", memory, addr));
    if (!saw_event(memory, addr, 1'b0)) fail($sformatf("no corrected scrub event for memory %0d", memory));
    writebacks_checked++;

    // Table write after the scrub read, before any free slot
    clean_word(memory, data, code);
    bad_code = code;
    bad_code[flip] = ~bad_code[flip];
    poke(memory, addr, bad_code);
    clean_word(memory, new_data, new_code);
    post_write(memory, addr, new_data, seq);
    send(make_slot(SlotScrub, table_id, addr, '0));
    repeat (5) send(make_slot(SlotLookup, '0, 0, '0));
    send(make_slot(SlotTableWrite, '0, 0, seq));
    send_free(12);
    if (peek(memory, addr) !== new_code) begin
      fail($sformatf("memory %0d word %0d: write-back put the old word over a table write", memory,
           addr));
    end
    drops_checked++;

    // Uncorrectable: logged, left as it is
    clean_word(memory, data, code);
    bad_code = code;
    bad_code[0] = ~bad_code[0];
    bad_code[1] = ~bad_code[1];
    poke(memory, addr + 8, bad_code);
    send(make_slot(SlotScrub, table_id, addr + 8, '0));
    send_free(12);
    if (peek(memory, addr + 8) !== bad_code) fail($sformatf("memory %0d: uncorrectable word rewritten", memory));
    if (!saw_event(memory, addr + 8, 1'b1)) fail($sformatf("no uncorrectable scrub event for memory %0d", memory));
  endtask

  initial begin
    done = 1'b0;
    failures = 0;
    prev_slot = make_slot(SlotIdle, '0, 0, '0);
    prev_action = '0;
    cp_table_write = '0;
    @(posedge rst_n);
    wait (init_done);
    send_free(4);
    for (int unsigned memory = 0; memory < Memories; memory++) begin
      scrub_memory(memory, 4'(memory + 1));
    end
    $display("scrub level %0d: %0d write-backs and %0d dropped write-backs checked", Level,
             writebacks_checked, drops_checked);
    done = 1'b1;
  end

endmodule
