// Scrub ports against parked entries: the level memory is driven directly, and each case places a
// held word, a scrub read or an uncorrectable word around the park and the write slot of the entry
/* verilator lint_off BLKSEQ */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off UNUSEDSIGNAL */
module arl_tb_fixed_level_park #(
    parameter int unsigned Level    = 1,
    parameter bit          DeepRead = 1'b0
) (
    input  logic        clk,
    input  logic        rst_n,
    output logic        done,
    output int unsigned failures
);

  import arl_pkg::*;
  import arl_walk_pkg::*;

  localparam int unsigned NodeDepth = 32;
  localparam int unsigned ActionDepth = 128;
  localparam bit LeafLevel = Level == FixedLevels - 1;
  localparam int unsigned NodeWordWidth = LeafLevel ? FixedNodeWidth + LeafExtWidth
      : FixedNodeWidth;
  localparam logic [3:0] Unit = 4'(UnitFixedFirst + Level);
  localparam int unsigned Span = 32;
  localparam int unsigned WriteA = 16;
  localparam int unsigned WriteB = 17;
  localparam int unsigned Tail = 12;
  localparam int Park = 4;

  // Level memory
  logic level_mem_node_read;
  access_slot_t level_mem_node_access;
  access_slot_t level_mem_action_access;
  logic init_done;
  logic walk_mem_clear;
  logic [1:0] walk_mem_child_park;
  fixed_child_entry_t [1:0] walk_mem_child_entry;
  logic [1:0] walk_mem_leaf_park;
  fixed_leaf_entry_t [1:0] walk_mem_leaf_entry;
  logic [1:0] level_mem_node_pending_slot;
  logic [1:0] level_mem_action_pending_slot;

  arl_level_mem #(
      .Level      (Level),
      .NodeDepth  (NodeDepth),
      .ActionDepth(ActionDepth),
      .DeepRead   (DeepRead)
  ) u_dut (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .cp_table_write               ('0),
      .level_mem_node_read          (level_mem_node_read),
      .level_mem_node_addr          ('0),
      .level_mem_node_write_slot    (1'b0),
      .level_mem_node_write_seq     ('0),
      .level_mem_node_access        (level_mem_node_access),
      .mem_pe_node                  (),
      .mem_pe_leaf_ext              (),
      .mem_pe_node_error            (),
      .mem_pe_length                (),
      .mem_pe_pointer               (),
      .mem_pe_child_error           (),
      .pe_mem_action_read           (1'b0),
      .pe_mem_action_addr           ('0),
      .level_mem_action_write_slot  (1'b0),
      .level_mem_action_write_seq   ('0),
      .level_mem_action_access      (level_mem_action_access),
      .next_action                  (),
      .ecc_event                    (),
      .scrub_event                  (),
      .init_done                    (init_done),
      .walk_mem_clear               (walk_mem_clear),
      .walk_mem_child_park          (walk_mem_child_park),
      .walk_mem_child_entry         (walk_mem_child_entry),
      .walk_mem_leaf_park           (walk_mem_leaf_park),
      .walk_mem_leaf_entry          (walk_mem_leaf_entry),
      .level_mem_node_pending_slot  (level_mem_node_pending_slot),
      .level_mem_action_pending_slot(level_mem_action_pending_slot)
  );

  // Encoders of the four word kinds
  logic [NodeWordWidth-1:0] node_data;
  logic [ecc_code_width(NodeWordWidth)-1:0] node_code;
  logic [LengthWordWidth-1:0] length_data;
  logic [ecc_code_width(LengthWordWidth)-1:0] length_code;
  logic [PointerWordWidth-1:0] pointer_data;
  logic [ecc_code_width(PointerWordWidth)-1:0] pointer_code;
  logic [ActionWidth-1:0] action_data;
  logic [ecc_code_width(ActionWidth)-1:0] action_code;

  arl_secded_enc #(
      .DataWidth(NodeWordWidth)
  ) u_node_enc (
      .data(node_data),
      .code(node_code)
  );
  arl_secded_enc #(
      .DataWidth(LengthWordWidth)
  ) u_length_enc (
      .data(length_data),
      .code(length_code)
  );
  arl_secded_enc #(
      .DataWidth(PointerWordWidth)
  ) u_pointer_enc (
      .data(pointer_data),
      .code(pointer_code)
  );
  arl_secded_enc #(
      .DataWidth(ActionWidth)
  ) u_action_enc (
      .data(action_data),
      .code(action_code)
  );

  function automatic int unsigned data_width(input int unsigned memory);
    unique case (memory)
      0: return NodeWordWidth;
      1: return LengthWordWidth;
      2: return PointerWordWidth;
      default: return ActionWidth;
    endcase
  endfunction

  task automatic encode(input int unsigned memory, input logic [511:0] data,
                        output logic [575:0] code);
    /*verilator no_inline_task*/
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

  function automatic logic [511:0] random_data(input int unsigned memory);
    logic [511:0] data = {16{$urandom}};
    return data & ((512'(1) << data_width(memory)) - 1);
  endfunction

  // Backdoor access to the behavioural arrays
  task automatic poke(input int unsigned memory, input int unsigned addr, input logic [575:0] code);
    /*verilator no_inline_task*/
    unique case (memory)
      0: u_dut.u_node_ram.gen_behavioral.mem[addr] = code;
      1: u_dut.u_length_ram.gen_behavioral.mem[addr] = code;
      2: u_dut.u_pointer_ram.gen_behavioral.mem[addr] = code;
      default: u_dut.u_action_ram.gen_behavioral.mem[addr] = code;
    endcase
  endtask

  function automatic logic [575:0] peek(input int unsigned memory, input int unsigned addr);
    unique case (memory)
      0: return 576'(u_dut.u_node_ram.gen_behavioral.mem[addr]);
      1: return 576'(u_dut.u_length_ram.gen_behavioral.mem[addr]);
      2: return 576'(u_dut.u_pointer_ram.gen_behavioral.mem[addr]);
      default: return 576'(u_dut.u_action_ram.gen_behavioral.mem[addr]);
    endcase
  endfunction

  function automatic void fail(input string why);
    failures++;
    if (failures <= 20) $display("park level %0d: %s", Level, why);
  endfunction

  // Words of one case: the faulty word in memory, its corrected code and the entry's new code
  typedef struct {
    int unsigned  addr;
    logic [575:0] bad;
    logic [575:0] clean;
    logic [511:0] fresh_data;
    logic [575:0] fresh;
  } word_t;

  word_t word_a;
  word_t word_b;
  logic [575:0] history_a[Span+Tail];
  logic [575:0] history_b[Span+Tail];

  task automatic make_word(input int unsigned memory, input int unsigned addr,
                           input bit double_error, output word_t word);
    /*verilator no_inline_task*/
    logic [511:0] data;
    int unsigned flip = $urandom % data_width(memory);
    word.addr = addr;
    data = random_data(memory);
    encode(memory, data, word.clean);
    word.bad = word.clean;
    word.bad[flip] = ~word.bad[flip];
    if (double_error)
      word.bad[(flip+1)%data_width(memory)] = ~word.bad[(flip+1)%data_width(memory)];
    word.fresh_data = random_data(memory);
    encode(memory, word.fresh_data, word.fresh);
    poke(memory, addr, word.bad);
  endtask

  function automatic access_slot_t slot_of(input logic free, input logic [7:0] table_id,
                                           input int unsigned addr);
    access_slot_t access;
    access.free   = free;
    access.update = 1'b0;
    access.target = scrub_target_t'({table_id, TableWriteAddrWidth'(addr)});
    return access;
  endfunction

  function automatic access_slot_t busy_slot();
    return slot_of(1'b0, ScrubTableNone, 0);
  endfunction

  function automatic access_slot_t free_slot();
    return slot_of(1'b1, ScrubTableNone, 0);
  endfunction

  function automatic access_slot_t scrub_slot(input int unsigned memory, input int unsigned addr);
    return slot_of(1'b1, {Unit, 4'(memory)}, addr);
  endfunction

  // One case. Cycles count at the memory's own access point: a scrub slot naming word A or B in
  // the cycles of read_a or read_b, a free slot in those of free, a busy slot elsewhere. Entry 0
  // parks word A at park_a and entry 1 word B at park_b (negative for none), and the write slots
  // apply them at WriteA and WriteB. The length and pointer access point is two cycles after the
  // node one, so their slots and write slots are sent two cycles early.
  task automatic run_case(input int unsigned memory, input logic [Span-1:0] read_a,
                          input logic [Span-1:0] read_b, input logic [Span-1:0] free,
                          input int park_a, input int park_b);
    /*verilator no_inline_task*/
    int unsigned lead = (memory == 1 || memory == 2) ? 2 : 0;
    for (int cycle = -int'(lead); cycle < int'(Span + Tail); cycle++) begin
      int slot;
      access_slot_t access;
      logic [1:0] pending;
      slot = cycle + int'(lead);
      @(negedge clk);
      if (cycle >= 0) begin
        history_a[cycle] = peek(memory, word_a.addr);
        history_b[cycle] = peek(memory, word_b.addr);
      end

      // Slot at the access point
      access  = busy_slot();
      pending = '0;
      if (slot >= int'(Span)) access = free_slot();
      else if (slot == int'(WriteA) && park_a >= 0) pending[0] = 1'b1;
      else if (slot == int'(WriteB) && park_b >= 0) pending[1] = 1'b1;
      else if (read_a[slot]) access = scrub_slot(memory, word_a.addr);
      else if (read_b[slot]) access = scrub_slot(memory, word_b.addr);
      else if (free[slot]) access = free_slot();
      level_mem_node_access = (memory == 3) ? busy_slot() : access;
      level_mem_action_access = (memory == 3) ? access : busy_slot();
      level_mem_node_pending_slot = (memory == 3) ? 2'b00 : pending;
      level_mem_action_pending_slot = (memory == 3) ? pending : 2'b00;

      // Parks
      walk_mem_child_park = '0;
      walk_mem_leaf_park = '0;
      walk_mem_child_entry = '0;
      walk_mem_leaf_entry = '0;
      for (int entry = 0; entry < 2; entry++) begin
        word_t word;
        word = (entry == 0) ? word_a : word_b;
        if (cycle == ((entry == 0) ? park_a : park_b)) begin
          if (memory == 0) begin
            walk_mem_leaf_park[entry] = 1'b1;
            walk_mem_leaf_entry[entry].node_addr = word.addr;
            walk_mem_leaf_entry[entry].node = word.fresh_data[FixedNodeWidth-1:0];
            walk_mem_leaf_entry[entry].ext = word.fresh_data >> FixedNodeWidth;
          end else begin
            walk_mem_child_park[entry] = 1'b1;
            walk_mem_child_entry[entry].node_addr = word.addr;
            walk_mem_child_entry[entry].length = word.fresh_data;
            walk_mem_child_entry[entry].pointer = word.fresh_data;
            walk_mem_child_entry[entry].action_valid = memory == 3;
            walk_mem_child_entry[entry].action_addr = word.addr;
            walk_mem_child_entry[entry].action = word.fresh_data;
          end
        end
      end
    end
    @(negedge clk);
    level_mem_node_access = busy_slot();
    level_mem_action_access = busy_slot();
    level_mem_node_pending_slot = '0;
    level_mem_action_pending_slot = '0;
    walk_mem_child_park = '0;
    walk_mem_leaf_park = '0;
  endtask

  task automatic expect_word(input string name, input int unsigned memory, input word_t word,
                             input logic [575:0] seen, input logic [575:0] expected,
                             input string what);
    /*verilator no_inline_task*/
    string held;
    if (seen !== expected) begin
      if (seen === word.bad) held = "the faulty word";
      else if (seen === word.clean) held = "the corrected old word";
      else if (seen === word.fresh) held = "the new word";
      else held = "another word";
      fail($sformatf(
           "memory %0d, %s: word %0d holds %s, expected %s", memory, name, word.addr, held, what));
    end
  endtask

  function automatic logic [Span-1:0] cycles(input int first, input int last);
    logic [Span-1:0] mask = '0;
    for (int cycle = first; cycle <= last; cycle++) mask[cycle] = 1'b1;
    return mask;
  endfunction

  int unsigned cases_run;

  // Every case ends with free slots after both write slots, where a word still held would be
  // written back, so the last check is that the new word of every parked entry is in memory
  task automatic park_cases(input int unsigned memory);
    /*verilator no_inline_task*/
    int unsigned base = 2 + 6 * (memory % 2);

    // A word held from before the park is written back in the park cycle
    make_word(memory, base, 1'b0, word_a);
    make_word(memory, base + 1, 1'b0, word_b);
    run_case(memory, cycles(0, 0), '0, cycles(Park, Park), Park, -1);
    expect_word("held, free park cycle", memory, word_a, history_a[Park+1], word_a.clean,
                "the corrected old word, written back in the park cycle");
    expect_word("held, free park cycle", memory, word_a, history_a[Span+Tail-1], word_a.fresh,
                "the new word");
    cases_run++;

    // A free slot a cycle after the park meets the delayed touch and drops the word
    make_word(memory, base, 1'b0, word_a);
    run_case(memory, cycles(0, 0), '0, cycles(Park + 1, Park + 1), Park, -1);
    expect_word("held, free after park", memory, word_a, history_a[WriteA], word_a.bad,
                "the faulty word, the write-back dropped");
    expect_word("held, free after park", memory, word_a, history_a[Span+Tail-1], word_a.fresh,
                "the new word");
    cases_run++;

    // Scrub reads in the park cycle and the one after are dirty and never held
    for (int offset = 0; offset < 2; offset++) begin
      make_word(memory, base, 1'b0, word_a);
      run_case(memory, cycles(Park + offset, Park + offset), '0, cycles(
               Park + offset + 1, WriteA - 1), Park, -1);
      expect_word($sformatf("read at park + %0d", offset), memory, word_a, history_a[WriteA],
                  word_a.bad, "the faulty word, the read dirty");
      expect_word($sformatf("read at park + %0d", offset), memory, word_a, history_a[Span+Tail-1],
                  word_a.fresh, "the new word");
      cases_run++;
    end

    // A read two cycles after the park is held and written back before the write slot
    make_word(memory, base, 1'b0, word_a);
    run_case(memory, cycles(Park + 2, Park + 2), '0, cycles(Park + 3, WriteA - 1), Park, -1);
    expect_word("read at park + 2", memory, word_a, history_a[WriteA], word_a.clean,
                "the corrected old word");
    expect_word("read at park + 2", memory, word_a, history_a[Span+Tail-1], word_a.fresh,
                "the new word");
    cases_run++;

    // Reads up to four cycles ahead of the write slot: held or in flight at the write slot, and
    // never written back over the new word afterwards
    for (int ahead = 1; ahead <= 4; ahead++) begin
      make_word(memory, base, 1'b0, word_a);
      run_case(memory, cycles(WriteA - ahead, WriteA - ahead), '0, '0, Park, -1);
      expect_word($sformatf("read %0d before the write slot", ahead), memory, word_a,
                  history_a[Span+Tail-1], word_a.fresh, "the new word");
      cases_run++;
    end

    // Entries for A and B park in consecutive cycles. A word of A held from before is dropped in
    // the free slot after its park, and one of B is written back there, a cycle before its touch.
    make_word(memory, base, 1'b0, word_a);
    make_word(memory, base + 1, 1'b0, word_b);
    run_case(memory, cycles(0, 0), '0, cycles(Park + 1, Park + 1), Park, Park + 1);
    expect_word("A then B, A held", memory, word_a, history_a[WriteA], word_a.bad,
                "the faulty word, the write-back dropped");
    expect_word("A then B, A held", memory, word_a, history_a[Span+Tail-1], word_a.fresh,
                "the new word");
    expect_word("A then B, A held", memory, word_b, history_b[Span+Tail-1], word_b.fresh,
                "the new word");
    cases_run++;

    make_word(memory, base, 1'b0, word_a);
    make_word(memory, base + 1, 1'b0, word_b);
    run_case(memory, '0, cycles(0, 0), cycles(Park + 1, Park + 1), Park, Park + 1);
    expect_word("A then B, B held", memory, word_b, history_b[Park+2], word_b.clean,
                "the corrected old word, written back a cycle after the park of A");
    expect_word("A then B, B held", memory, word_a, history_a[Span+Tail-1], word_a.fresh,
                "the new word");
    expect_word("A then B, B held", memory, word_b, history_b[Span+Tail-1], word_b.fresh,
                "the new word");
    cases_run++;

    // An uncorrectable word is never held at a fixed level, so free slots around the park leave it
    make_word(memory, base, 1'b1, word_a);
    run_case(memory, cycles(0, 0), '0, cycles(1, WriteA - 1), Park, -1);
    expect_word("uncorrectable", memory, word_a, history_a[WriteA], word_a.bad,
                "the uncorrectable word, left alone");
    expect_word("uncorrectable", memory, word_a, history_a[Span+Tail-1], word_a.fresh,
                "the new word");
    cases_run++;
  endtask

  initial begin
    done = 1'b0;
    failures = 0;
    cases_run = 0;
    level_mem_node_read = 1'b0;
    level_mem_node_access = busy_slot();
    level_mem_action_access = busy_slot();
    walk_mem_clear = 1'b0;
    walk_mem_child_park = '0;
    walk_mem_child_entry = '0;
    walk_mem_leaf_park = '0;
    walk_mem_leaf_entry = '0;
    level_mem_node_pending_slot = '0;
    level_mem_action_pending_slot = '0;
    @(posedge rst_n);
    wait (init_done);
    for (int unsigned memory = LeafLevel ? 0 : 1; memory < 4; memory++) begin
      park_cases(memory);
    end
    $display("park level %0d: %0d cases", Level, cases_run);
    done = 1'b1;
  end

endmodule
