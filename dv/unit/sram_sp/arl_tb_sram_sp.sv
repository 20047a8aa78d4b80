// Single-port SRAM wrapper unit test
bind arl_sram_sp arl_sram_sp_checker #(
    .Depth(Depth),
    .RowsPerTile(RowsPerTile)
) u_sram_sp_checker (.*);

module arl_tb_sram_sp;

`ifdef ARL_ASAP7_MACROS
  localparam string TestName = "sram_sp_macro";
`else
  localparam string TestName = "sram_sp";
`endif

  // Small array with many tiles, and the deepest array of the design
  localparam int unsigned SmallWidth = 40;
  localparam int unsigned SmallDepth = 1000;
  localparam int unsigned SmallTileDepth = 64;
  localparam int unsigned SmallAddrWidth = $clog2(SmallDepth);
  localparam int unsigned BigWidth = 28;
`ifdef ARL_ASAP7_MACROS
  localparam int unsigned BigDepth = 8192;
`else
  localparam int unsigned BigDepth = 4194304;
`endif
  localparam int unsigned BigTileDepth = 2048;
  localparam int unsigned BigAddrWidth = $clog2(BigDepth);

  logic clk;
  logic rst_n;

  logic small_req;
  logic small_write;
  logic [SmallAddrWidth-1:0] small_addr;
  logic [SmallWidth-1:0] small_wdata;
  logic [SmallWidth-1:0] small_rdata;
  logic small_clear_start;
  logic small_clear_done;

  logic big_req;
  logic big_write;
  logic [BigAddrWidth-1:0] big_addr;
  logic [BigWidth-1:0] big_wdata;
  logic [BigWidth-1:0] big_rdata;
  logic big_clear_start;
  logic big_clear_done;

  arl_sram_sp #(
      .Width(SmallWidth),
      .Depth(SmallDepth),
      .TileDepth(SmallTileDepth)
  ) u_small (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (small_req),
      .write      (small_write),
      .addr       (small_addr),
      .wdata      (small_wdata),
      .rdata      (small_rdata),
      .clear_start(small_clear_start),
      .clear_done (small_clear_done)
  );

  arl_sram_sp #(
      .Width(BigWidth),
      .Depth(BigDepth),
      .TileDepth(BigTileDepth)
  ) u_big (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (big_req),
      .write      (big_write),
      .addr       (big_addr),
      .wdata      (big_wdata),
      .rdata      (big_rdata),
      .clear_start(big_clear_start),
      .clear_done (big_clear_done)
  );

  // Reference contents
  logic [SmallWidth-1:0] small_model[SmallDepth];
  logic [BigWidth-1:0] big_model[int unsigned];

  int unsigned errors;
  string first_error;

  function automatic void fail(string why);
    if (errors == 0) first_error = why;
    if (errors < 5) $display("error at %0t: %s", $time, why);
    errors++;
  endfunction

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Reference clear sequencers: clear_done rises TileDepth edges after clear_start, and only then
  int unsigned small_clear_remaining;
  int unsigned big_clear_remaining;
  logic small_done_expected;
  logic big_done_expected;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      small_clear_remaining <= 0;
      small_done_expected   <= 1'b0;
    end else if (small_clear_start) begin
      small_clear_remaining <= SmallTileDepth;
      small_done_expected   <= 1'b0;
    end else if (small_clear_remaining != 0) begin
      small_clear_remaining <= small_clear_remaining - 1;
      if (small_clear_remaining == 1) small_done_expected <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      big_clear_remaining <= 0;
      big_done_expected   <= 1'b0;
    end else if (big_clear_start) begin
      big_clear_remaining <= BigTileDepth;
      big_done_expected   <= 1'b0;
    end else if (big_clear_remaining != 0) begin
      big_clear_remaining <= big_clear_remaining - 1;
      if (big_clear_remaining == 1) big_done_expected <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst_n && small_clear_done !== small_done_expected) begin
      fail($sformatf("small clear_done %b, expected %b", small_clear_done, small_done_expected));
    end
    if (rst_n && big_clear_done !== big_done_expected) begin
      fail($sformatf("big clear_done %b, expected %b", big_clear_done, big_done_expected));
    end
  end

  task automatic idle_inputs();
    /*verilator no_inline_task*/
    small_req = 1'b0;
    small_write = 1'b0;
    small_addr = '0;
    small_wdata = '0;
    small_clear_start = 1'b0;
    big_req = 1'b0;
    big_write = 1'b0;
    big_addr = '0;
    big_wdata = '0;
    big_clear_start = 1'b0;
  endtask

  // Clear both arrays, writing into the small one while it clears, and time the clear
  task automatic clear_both();
    /*verilator no_inline_task*/
    int unsigned cycles;
    @(negedge clk);
    small_clear_start = 1'b1;
    big_clear_start   = 1'b1;
    @(negedge clk);
    small_clear_start = 1'b0;
    big_clear_start   = 1'b0;
    if (small_clear_done || big_clear_done) fail("clear_done still high after clear_start");
    cycles = 1;
    while (!big_clear_done) begin
      small_req   = !small_clear_done && ($urandom_range(1) != 0);
      small_write = 1'b1;
      small_addr  = SmallAddrWidth'($urandom_range(SmallDepth - 1));
      small_wdata = {$urandom(), $urandom()};
      @(negedge clk);
      cycles++;
      if (cycles == SmallTileDepth && small_clear_done) fail("small clear finished early");
      if (cycles == SmallTileDepth + 1 && !small_clear_done) fail("small clear not done in time");
      if (cycles > BigTileDepth + 1) begin
        fail("big clear not done in time");
        break;
      end
    end
    if (cycles != BigTileDepth + 1) fail($sformatf("big clear took %0d cycles", cycles));
    small_req = 1'b0;
    for (int unsigned address = 0; address < SmallDepth; address++) small_model[address] = '0;
    big_model.delete();
  endtask

  // Read every small word and a sample of big words, expecting the model contents
  task automatic sweep(int unsigned big_samples);
    /*verilator no_inline_task*/
    for (int unsigned address = 0; address < SmallDepth; address++) begin
      small_req   = 1'b1;
      small_write = 1'b0;
      small_addr  = SmallAddrWidth'(address);
      @(negedge clk);
      if (small_rdata !== small_model[address]) begin
        fail($sformatf(
             "small word %0d reads %h, expected %h", address, small_rdata, small_model[address]));
      end
    end
    small_req = 1'b0;
    for (int unsigned sample = 0; sample < big_samples; sample ++) begin
      int unsigned address = $urandom_range(BigDepth - 1);
      big_req   = 1'b1;
      big_write = 1'b0;
      big_addr  = BigAddrWidth'(address);
      @(negedge clk);
      big_req = 1'b0;
      if (big_rdata !== (big_model.exists(address) ? big_model[address] : '0)) begin
        fail($sformatf("big word %0d reads %h after clear", address, big_rdata));
      end
    end
  endtask

  // Random traffic on both arrays against the models, with an optional one-cycle reset at
  // reset_cycle
  task automatic random_traffic(int unsigned cycles, int reset_cycle = -1);
    /*verilator no_inline_task*/
    logic [SmallWidth-1:0] small_expected;
    logic [BigWidth-1:0] big_expected;
    logic small_expected_valid;
    logic big_expected_valid;
    int unsigned big_address;
    small_expected_valid = 1'b0;
    big_expected_valid   = 1'b0;
    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      // No access while in reset, and rdata is not defined after it
      if (int'(cycle) == reset_cycle) begin
        small_req = 1'b0;
        big_req = 1'b0;
        rst_n = 1'b0;
        @(negedge clk);
        rst_n = 1'b1;
        small_expected_valid = 1'b0;
        big_expected_valid = 1'b0;
        continue;
      end
      small_req = $urandom_range(3) != 0;
      small_write = $urandom_range(1);
      small_addr = SmallAddrWidth'($urandom_range(SmallDepth - 1));
      small_wdata = {$urandom(), $urandom()};
      big_req = $urandom_range(3) != 0;
      big_write = $urandom_range(1);
      big_address = (cycle % 4 == 0) ? $urandom_range(BigDepth - 1) :
          $urandom_range(63) * 2048 + $urandom_range(3);
      big_address = big_address % BigDepth;
      big_addr = BigAddrWidth'(big_address);
      big_wdata = BigWidth'($urandom());
      if (small_req && !small_write) begin
        small_expected = small_model[small_addr];
        small_expected_valid = 1'b1;
      end
      if (small_req && small_write) small_model[small_addr] = small_wdata;
      if (big_req && !big_write) begin
        big_expected = big_model.exists(big_address) ? big_model[big_address] : '0;
        big_expected_valid = 1'b1;
      end
      if (big_req && big_write) big_model[big_address] = big_wdata;
      @(negedge clk);
      // rdata holds the last read word through writes and idle cycles
      if (small_expected_valid && small_rdata !== small_expected) begin
        fail($sformatf("small rdata %h, expected %h", small_rdata, small_expected));
      end
      if (big_expected_valid && big_rdata !== big_expected) begin
        fail($sformatf("big rdata %h, expected %h", big_rdata, big_expected));
      end
    end
    idle_inputs();
  endtask

  // Without clear_start for more than one big tile depth, clear_done stays low and every word
  // keeps its value. A snapshot read first takes the current contents as the reference.
  task automatic hold_without_clear(input logic take_snapshot);
    /*verilator no_inline_task*/
    int unsigned big_addresses[$];
    for (int unsigned sample = 0; sample < 200; sample ++) begin
      int unsigned address;
      // Half of the samples in the first rows of a tile
      address = (sample % 2 == 0) ? $urandom_range(BigDepth - 1) :
          $urandom_range(63) * BigTileDepth + $urandom_range(3);
      big_addresses.push_back(address % BigDepth);
    end

    if (take_snapshot) begin
      for (int unsigned address = 0; address < SmallDepth; address++) begin
        small_req   = 1'b1;
        small_write = 1'b0;
        small_addr  = SmallAddrWidth'(address);
        @(negedge clk);
        small_model[address] = small_rdata;
      end
      small_req = 1'b0;
      big_model.delete();
      foreach (big_addresses[index]) begin
        big_req   = 1'b1;
        big_write = 1'b0;
        big_addr  = BigAddrWidth'(big_addresses[index]);
        @(negedge clk);
        big_model[big_addresses[index]] = big_rdata;
      end
      big_req = 1'b0;
    end

    for (int unsigned cycle = 0; cycle < BigTileDepth + 8; cycle++) begin
      @(negedge clk);
      if (small_clear_done || big_clear_done) begin
        fail($sformatf("clear_done rose without clear_start, %0d cycles into the hold", cycle));
        break;
      end
    end

    for (int unsigned address = 0; address < SmallDepth; address++) begin
      small_req   = 1'b1;
      small_write = 1'b0;
      small_addr  = SmallAddrWidth'(address);
      @(negedge clk);
      if (small_rdata !== small_model[address]) begin
        fail($sformatf(
             "small word %0d changed to %h from %h without a clear",
             address,
             small_rdata,
             small_model[address]
             ));
      end
    end
    small_req = 1'b0;
    foreach (big_addresses[index]) begin
      int unsigned address = big_addresses[index];
      big_req   = 1'b1;
      big_write = 1'b0;
      big_addr  = BigAddrWidth'(address);
      @(negedge clk);
      if (big_rdata !== (big_model.exists(address) ? big_model[address] : '0)) begin
        fail($sformatf("big word %0d changed to %h without a clear", address, big_rdata));
      end
    end
    big_req = 1'b0;
  endtask

  initial begin
    errors = 0;
    idle_inputs();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    if (small_clear_done || big_clear_done) fail("clear_done high out of reset");

    // Out of reset with no clear requested
    hold_without_clear(1'b1);

    // Clear from random contents, then check
    clear_both();
    sweep(500);

    // Traffic, then a full check
    random_traffic(5000);
    sweep(200);

    // Reset in mid-traffic, then no clear for a while
    random_traffic(300, 150);
    if (small_clear_done || big_clear_done) fail("clear_done high after reset");
    hold_without_clear(1'b0);

    // Reset in the middle of a clear aborts it
    @(negedge clk);
    small_clear_start = 1'b1;
    @(negedge clk);
    small_clear_start = 1'b0;
    repeat (10) @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    if (small_clear_done) fail("clear_done high after reset in mid-clear");

    // The aborted clear does not go on by itself
    hold_without_clear(1'b1);

    // Clear again and check the traffic is gone
    clear_both();
    sweep(200);
    random_traffic(2000);
    sweep(200);

    if (errors == 0) begin
      $display("TEST PASSED %s", TestName);
      $finish;
    end else begin
      $display("TEST FAILED %s: %s (%0d errors)", TestName, first_error, errors);
      $fatal(1);
    end
  end

  // Watchdog
  initial begin
    repeat (100_000) @(posedge clk);
    $display("TEST FAILED %s: watchdog", TestName);
    $fatal(1);
  end

endmodule
