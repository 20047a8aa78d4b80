// Two-port SRAM wrapper unit test
bind arl_sram_1r1w arl_sram_1r1w_checker #(
    .Depth(Depth),
    .RowsPerTile(RowsPerTile)
) u_sram_1r1w_checker (.*);

module arl_tb_sram_1r1w;

`ifdef ARL_ASAP7_MACROS
  localparam string TestName = "sram_1r1w_macro";
`else
  localparam string TestName = "sram_1r1w";
`endif

  localparam int unsigned Width = 70;
  localparam int unsigned Depth = 200;
  localparam int unsigned TileDepth = 64;
  localparam int unsigned AddrWidth = $clog2(Depth);
`ifdef ARL_ASAP7_MACROS
  localparam int unsigned WideDepth = 4096;
`else
  localparam int unsigned WideDepth = 65536;
`endif
  localparam int unsigned WideAddrWidth = $clog2(WideDepth);

  logic clk;
  logic rst_n;

  logic rd_req;
  logic [AddrWidth-1:0] rd_addr;
  logic [Width-1:0] rdata;
  logic wr_req;
  logic [AddrWidth-1:0] wr_addr;
  logic [Width-1:0] wdata;
  logic clear_start;
  logic clear_done;

  logic wide_rd_req;
  logic [WideAddrWidth-1:0] wide_rd_addr;
  logic [Width-1:0] wide_rdata;
  logic wide_clear_done;

  arl_sram_1r1w #(
      .Width(Width),
      .Depth(Depth),
      .TileDepth(TileDepth)
  ) u_sram (
      .clk        (clk),
      .rst_n      (rst_n),
      .rd_req     (rd_req),
      .rd_addr    (rd_addr),
      .rdata      (rdata),
      .wr_req     (wr_req),
      .wr_addr    (wr_addr),
      .wdata      (wdata),
      .clear_start(clear_start),
      .clear_done (clear_done)
  );

  // Many tiles: the clear still takes one tile depth
  arl_sram_1r1w #(
      .Width(Width),
      .Depth(WideDepth),
      .TileDepth(TileDepth)
  ) u_wide (
      .clk        (clk),
      .rst_n      (rst_n),
      .rd_req     (wide_rd_req),
      .rd_addr    (wide_rd_addr),
      .rdata      (wide_rdata),
      .wr_req     (1'b0),
      .wr_addr    ('0),
      .wdata      ('0),
      .clear_start(clear_start),
      .clear_done (wide_clear_done)
  );

  logic [Width-1:0] model[Depth];
  logic [Width-1:0] wide_model[int unsigned];

  int unsigned errors;
  string first_error;

  function automatic void fail(string why);
    if (errors == 0) first_error = why;
    if (errors < 5) $display("error at %0t: %s", $time, why);
    errors++;
  endfunction

  function automatic logic [Width-1:0] random_word();
    return {$urandom(), $urandom(), $urandom()};
  endfunction

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Reference clear sequencer: clear_done rises TileDepth edges after clear_start, and only then
  int unsigned clear_remaining;
  logic clear_done_expected;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_remaining <= 0;
      clear_done_expected <= 1'b0;
    end else if (clear_start) begin
      clear_remaining <= TileDepth;
      clear_done_expected <= 1'b0;
    end else if (clear_remaining != 0) begin
      clear_remaining <= clear_remaining - 1;
      if (clear_remaining == 1) clear_done_expected <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst_n && clear_done !== clear_done_expected) begin
      fail($sformatf("clear_done %b, expected %b", clear_done, clear_done_expected));
    end
    if (rst_n && wide_clear_done !== clear_done_expected) begin
      fail($sformatf("wide clear_done %b, expected %b", wide_clear_done, clear_done_expected));
    end
  end

  task automatic clear_and_time();
    /*verilator no_inline_task*/
    int unsigned cycles;
    @(negedge clk);
    clear_start = 1'b1;
    @(negedge clk);
    clear_start = 1'b0;
    cycles = 1;
    while (!(clear_done && wide_clear_done) && cycles <= TileDepth + 1) begin
      // Writes during the clear are ignored
      wr_req  = !clear_done;
      wr_addr = AddrWidth'($urandom_range(Depth - 1));
      wdata   = random_word();
      @(negedge clk);
      cycles++;
    end
    wr_req = 1'b0;
    if (cycles != TileDepth + 1) fail($sformatf("clear took %0d cycles", cycles));
    for (int unsigned address = 0; address < Depth; address++) model[address] = '0;
  endtask

  task automatic sweep();
    /*verilator no_inline_task*/
    for (int unsigned address = 0; address < Depth; address++) begin
      rd_req  = 1'b1;
      rd_addr = AddrWidth'(address);
      @(negedge clk);
      if (rdata !== model[address]) begin
        fail($sformatf("word %0d reads %h, expected %h", address, rdata, model[address]));
      end
    end
    rd_req = 1'b0;
    for (int unsigned sample = 0; sample < 300; sample ++) begin
      wide_rd_req  = 1'b1;
      wide_rd_addr = WideAddrWidth'($urandom());
      @(negedge clk);
      if (wide_rdata !== '0) fail($sformatf("wide word %0d not cleared", wide_rd_addr));
    end
    wide_rd_req = 1'b0;
  endtask

  // Random reads and writes, a third of them to the address being read, with an optional
  // one-cycle reset at reset_cycle
  task automatic random_traffic(int unsigned cycles, int reset_cycle = -1);
    /*verilator no_inline_task*/
    logic [Width-1:0] expected;
    logic expected_valid;
    expected_valid = 1'b0;
    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      // Both ports idle while in reset, and rdata is not defined after it
      if (int'(cycle) == reset_cycle) begin
        rd_req = 1'b0;
        wr_req = 1'b0;
        rst_n  = 1'b0;
        @(negedge clk);
        rst_n = 1'b1;
        expected_valid = 1'b0;
        continue;
      end
      rd_req  = $urandom_range(3) != 0;
      rd_addr = AddrWidth'($urandom_range(Depth - 1));
      wr_req  = $urandom_range(1);
      wr_addr = ($urandom_range(2) == 0) ? rd_addr : AddrWidth'($urandom_range(Depth - 1));
      wdata   = random_word();
      if (rd_req) begin
        expected = model[rd_addr];
        expected_valid = 1'b1;
      end
      if (wr_req) model[wr_addr] = wdata;
      @(negedge clk);
      if (expected_valid && rdata !== expected) begin
        fail($sformatf("rdata %h, expected %h", rdata, expected));
      end
    end
    rd_req = 1'b0;
    wr_req = 1'b0;
  endtask

  // Without clear_start for more than one tile depth, clear_done stays low and every word keeps
  // its value. A snapshot read first takes the current contents as the reference.
  task automatic hold_without_clear(input logic take_snapshot);
    /*verilator no_inline_task*/
    if (take_snapshot) begin
      for (int unsigned address = 0; address < Depth; address++) begin
        rd_req  = 1'b1;
        rd_addr = AddrWidth'(address);
        @(negedge clk);
        model[address] = rdata;
      end
      rd_req = 1'b0;
      wide_model.delete();
      for (int unsigned sample = 0; sample < 64; sample ++) begin
        wide_rd_req  = 1'b1;
        wide_rd_addr = WideAddrWidth'($urandom());
        @(negedge clk);
        wide_model[int'(wide_rd_addr)] = wide_rdata;
      end
      wide_rd_req = 1'b0;
    end else begin
      // The wide array is only ever cleared
      wide_model.delete();
      for (int unsigned sample = 0; sample < 64; sample ++) begin
        wide_model[$urandom_range(WideDepth-1)] = '0;
      end
    end

    for (int unsigned cycle = 0; cycle < TileDepth + 8; cycle++) begin
      @(negedge clk);
      if (clear_done || wide_clear_done) begin
        fail($sformatf("clear_done rose without clear_start, %0d cycles into the hold", cycle));
        break;
      end
    end

    for (int unsigned address = 0; address < Depth; address++) begin
      rd_req  = 1'b1;
      rd_addr = AddrWidth'(address);
      @(negedge clk);
      if (rdata !== model[address]) begin
        fail($sformatf(
             "word %0d changed to %h from %h without a clear", address, rdata, model[address]));
      end
    end
    rd_req = 1'b0;
    foreach (wide_model[address]) begin
      wide_rd_req  = 1'b1;
      wide_rd_addr = WideAddrWidth'(address);
      @(negedge clk);
      if (wide_rdata !== wide_model[address]) begin
        fail($sformatf("wide word %0d changed without a clear", address));
      end
    end
    wide_rd_req = 1'b0;
  endtask

  initial begin
    errors = 0;
    rd_req = 1'b0;
    rd_addr = '0;
    wr_req = 1'b0;
    wr_addr = '0;
    wdata = '0;
    clear_start = 1'b0;
    wide_rd_req = 1'b0;
    wide_rd_addr = '0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    if (clear_done) fail("clear_done high out of reset");

    // Out of reset with no clear requested
    hold_without_clear(1'b1);

    clear_and_time();
    sweep();
    random_traffic(5000);
    sweep();

    // Reset in mid-traffic, then no clear for a while, then clear again
    random_traffic(100, 37);
    if (clear_done) fail("clear_done high after reset");
    hold_without_clear(1'b0);
    clear_and_time();
    sweep();
    random_traffic(2000);
    sweep();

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
    repeat (50_000) @(posedge clk);
    $display("TEST FAILED %s: watchdog", TestName);
    $fatal(1);
  end

endmodule
