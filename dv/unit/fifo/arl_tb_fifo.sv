// FIFO unit test: a power-of-two depth and the result FIFO depth
bind arl_fifo arl_fifo_checker #(.Depth(Depth)) u_fifo_checker (.*);

module arl_tb_fifo;

  localparam int unsigned Fifos = 2;
  localparam int unsigned Depths[Fifos] = '{4, 80};
  localparam int unsigned Width = 37;

  logic clk;
  logic rst_n;
  logic [Fifos-1:0] fifo_done;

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

  for (genvar index = 0; index < Fifos; index++) begin : gen_fifo
    localparam int unsigned Depth = Depths[index];
    localparam int unsigned CountWidth = $clog2(Depth + 1);

    logic push;
    logic [Width-1:0] push_data;
    logic full;
    logic pop;
    logic [Width-1:0] pop_data;
    logic empty;
    logic [CountWidth-1:0] count;
    logic [Width-1:0] model[$];

    arl_fifo #(
        .Width(Width),
        .Depth(Depth)
    ) u_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .push     (push),
        .push_data(push_data),
        .full     (full),
        .pop      (pop),
        .pop_data (pop_data),
        .empty    (empty),
        .count    (count)
    );

    // Outputs against the model, then one random step driven by the model's state
    task automatic step(int unsigned push_weight, int unsigned pop_weight);
      /*verilator no_inline_task*/
      if (count !== CountWidth'(model.size())) begin
        fail($sformatf("depth %0d: count %0d, model %0d", Depth, count, model.size()));
      end
      if (full !== (model.size() == Depth) || empty !== (model.size() == 0)) begin
        fail($sformatf("depth %0d: flags full %b empty %b at %0d", Depth, full, empty, model.size()
             ));
      end
      if (model.size() > 0 && pop_data !== model[0]) begin
        fail($sformatf("depth %0d: head %h, expected %h", Depth, pop_data, model[0]));
      end
      pop = (model.size() > 0) && ($urandom_range(99) < pop_weight);
      push = (model.size() < Depth || pop) && ($urandom_range(99) < push_weight);
      push_data = {$urandom(), $urandom()};
      if (pop) void'(model.pop_front());
      if (push) model.push_back(push_data);
      @(negedge clk);
      if (!rst_n) model.delete();
    endtask

    initial begin
      fifo_done[index] = 1'b0;
      push = 1'b0;
      pop = 1'b0;
      push_data = '0;
      @(posedge rst_n);
      @(negedge clk);

      // Fill, drain, then mixed rates
      for (int unsigned cycle = 0; cycle < 3 * Depth; cycle++) step(100, 0);
      for (int unsigned cycle = 0; cycle < 3 * Depth; cycle++) step(0, 100);
      for (int unsigned cycle = 0; cycle < 4000; cycle++) step(70, 50);
      for (int unsigned cycle = 0; cycle < 4000; cycle++) step(50, 70);
      for (int unsigned cycle = 0; cycle < 4000; cycle++) step(90, 90);

      // A reset lands in this phase, and the FIFO works from the first cycle after it
      for (int unsigned cycle = 0; cycle < 4000; cycle++) step(60, 60);
      push = 1'b0;
      pop = 1'b0;
      fifo_done[index] = 1'b1;
    end
  end

  initial begin
    errors = 0;
    rst_n  = 1'b0;
    repeat (2) @(negedge clk);
    #1 rst_n = 1'b1;
    repeat (14000) @(negedge clk);
    // Reset with both FIFOs holding entries
    while (gen_fifo[0].model.size() == 0 || gen_fifo[1].model.size() == 0) @(negedge clk);
    #1 rst_n = 1'b0;
    @(negedge clk);
    #1 rst_n = 1'b1;
    wait (&fifo_done);
    if (errors == 0) begin
      $display("TEST PASSED fifo");
      $finish;
    end else begin
      $display("TEST FAILED fifo: %s (%0d errors)", first_error, errors);
      $fatal(1);
    end
  end

  // Watchdog
  initial begin
    repeat (100_000) @(posedge clk);
    $display("TEST FAILED fifo: watchdog");
    $fatal(1);
  end

endmodule
