// Top-level test of the scrub rate with every slot a scrub slot (design review row 26)

localparam logic [31:0] ScrubEveryIdleSlot = 32'h100;
localparam logic [31:0] ScrubEverySlot = 32'h001;
localparam int ScrubHeldWords = 40_960;
localparam int ScrubReferenceWords = 12_288;

// Held tables in walk order, with their depths
int scrub_held_tables[6] = '{'h90, 'h91, 'h92, 'h93, 'hA0, 'hA1};
int scrub_held_depths[6] = '{8192, 8192, 8192, 8192, 4096, 4096};

// Lookups offered while the scrubber is timed
bit scrub_rate_window = 0;
int scrub_rate_requests = 0;

always @(posedge clk) begin
  if (scrub_rate_window && req_valid) scrub_rate_requests++;
end

// Scrubber stopped, moved to a word, then started in the given mode
task automatic scrub_rate_start(logic [31:0] position, logic [31:0] interval,
                                output longint unsigned started);
  /*verilator no_inline_task*/
  u_cpu.reg_write(RegScrubInterval, 32'd0);
  repeat (200) @(posedge clk);
  u_cpu.reg_write(ScrubPositionReg, position);
  u_cpu.reg_write(RegScrubInterval, interval);
  started = cycle;
endtask

function automatic void scrub_rate_check(longint unsigned slots, int words, real expected,
                                         real tolerance, string what);
  real rate = real'(slots) / real'(words);
  $display("[%0d] %s: %0d slots for %0d words, %0.4f slots per word", cycle, what, slots, words,
           rate);
  check(rate >= expected - tolerance && rate <= expected + tolerance, $sformatf(
        "%s: %0.4f slots per word, expected %0.2f", what, rate, expected));
endfunction

// Walk from the first word of held table `first` to the end of the pass. Each table is timed
// from the first poll of SCRUB_POSITION that names it to the first that names the next one.
// The scrubber runs up to 32 reads ahead of the units, so the first table of a walk looks up
// to 64 slots short, which the tolerance of 0.02 slots per word covers for 8,192 words.
task automatic scrub_rate_held(int first, logic [31:0] interval, string mode,
                               output longint unsigned started, output longint unsigned pass_seen);
  /*verilator no_inline_task*/
  logic [31:0] position;
  logic [31:0] passes;
  logic [31:0] passes_before;
  longint unsigned entered[6];
  longint unsigned wrapped;
  int current;

  read_scrub_pass(passes_before);
  scrub_rate_start({8'(scrub_held_tables[first]), 24'd0}, interval, started);
  entered = '{default: 0};
  entered[first] = started;
  wrapped = 0;
  pass_seen = 0;
  current = first;
  do begin
    u_cpu.reg_read(ScrubPositionReg, position);
    for (int n = current + 1; n < 6; n++) begin
      if (position[31:24] == 8'(scrub_held_tables[n]) && entered[n] == 0) begin
        entered[n] = cycle;
        current = n;
      end
    end
    if (position[31:24] == 8'h00 && wrapped == 0) wrapped = cycle;
    read_scrub_pass(passes);
    if (passes != passes_before && pass_seen == 0) pass_seen = cycle;
  end while (pass_seen == 0 && cycle - started < 8 * ScrubHeldWords);

  check(pass_seen != 0, $sformatf("%s: SCRUB_PASSES still %0d after %0d cycles", mode, passes,
                                  8 * ScrubHeldWords));
  check(passes == passes_before + 1, $sformatf("%s: SCRUB_PASSES went from %0d to %0d", mode,
                                               passes_before, passes));
  check(wrapped != 0, $sformatf("%s: scrubber never wrapped to table 00", mode));
  for (int n = first; n < 6; n++) begin
    longint unsigned finished = (n == 5) ? wrapped : entered[n+1];
    check(entered[n] != 0 && finished > entered[n], $sformatf(
          "%s: table %h not seen entering and leaving", mode, scrub_held_tables[n]));
    if (entered[n] != 0 && finished > entered[n]) begin
      scrub_rate_check(finished - entered[n], scrub_held_depths[n], 4.0, 0.02, $sformatf(
                       "%s, table %h", mode, scrub_held_tables[n]));
    end
  end
endtask

task automatic test_scrub_rate();
  /*verilator no_inline_task*/
  logic [31:0] position;
  longint unsigned started;
  longint unsigned pass_seen;
  real per_word;

  bring_up();

  // No lookup, table write or update runs from here on, so every slot is a scrub slot. The
  // registers are polled back to back, a few cycles per read.
  scrub_rate_window = 1;

  // Tables 0x80, 0x83 and 0x84 are on the lookup path and take two slots a word
  scrub_rate_start(32'h8000_0000, ScrubEveryIdleSlot, started);
  do u_cpu.reg_read(ScrubPositionReg, position);
  while (position[31:24] != 8'h81 && cycle - started < 4 * ScrubReferenceWords);
  check(position[31:24] == 8'h81, $sformatf("scrubber at %h, short of table 81", position));
  scrub_rate_check(cycle - started, ScrubReferenceWords, 2.0, 0.01, "idle slots, tables 80 to 84");

  // Every held table in idle-slot mode, and the whole run up to the pass count, which comes up
  // to about 130 cycles after the last scrub slot
  scrub_rate_held(0, ScrubEveryIdleSlot, "idle slots", started, pass_seen);
  if (pass_seen != 0) begin
    per_word = real'(pass_seen - started) / real'(ScrubHeldWords);
    scrub_rate_check(pass_seen - started, ScrubHeldWords, 4.0, 0.01,
                     "idle slots, tables 90 to A1 up to the pass count");
    $display("MEASURE held_scrub_slots_per_word=%0.4f held_scrub_cycles=%0d", per_word,
             pass_seen - started);
  end

  // The last three held tables with SCRUB_INTERVAL at 1
  scrub_rate_held(3, ScrubEverySlot, "interval 1", started, pass_seen);

  u_cpu.reg_write(RegScrubInterval, 32'd0);
  scrub_rate_window = 0;
  check(scrub_rate_requests == 0, $sformatf("%0d lookups offered while the scrubber was timed",
                                            scrub_rate_requests));
endtask

initial begin
  #1;
  if (test_name == "scrub_rate") begin
    test_known = 1;
    test_scrub_rate();
    finish_test();
  end
end
