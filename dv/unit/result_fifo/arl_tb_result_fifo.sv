// Result FIFO unit test
//
// The testbench keeps the credit rule of the front end: no more than ResultFifoDepth results are
// in flight between the resolver output and the credit return.
bind arl_fifo arl_fifo_checker #(.Depth(Depth)) u_fifo_checker (.*);
bind arl_result_fifo arl_result_fifo_checker u_result_fifo_checker (.*);

module arl_tb_result_fifo;

  import arl_pkg::*;

  logic clk;
  logic rst_n;
  logic resolver_fifo_valid;
  result_t resolver_fifo_result;
  logic res_valid;
  logic res_ready;
  result_t res_result;
  logic fifo_fe_credit_return;

  arl_result_fifo u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .resolver_fifo_valid  (resolver_fifo_valid),
      .resolver_fifo_result (resolver_fifo_result),
      .res_valid            (res_valid),
      .res_ready            (res_ready),
      .res_result           (res_result),
      .fifo_fe_credit_return(fifo_fe_credit_return)
  );

  result_t expected[$];
  longint pushed_at[$];
  int credits;
  int unsigned transfers;
  int unsigned returns;
  int unsigned full_cycles;
  int unsigned push_percent;
  int unsigned ready_percent;
  longint edge_count;
  logic transfer_seen;

  int unsigned errors;
  string first_error;

  function automatic void fail(string why);
    if (errors == 0) first_error = why;
    if (errors < 5) $display("error at edge %0d: %s", edge_count, why);
    errors++;
  endfunction

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Monitor
  always @(posedge clk) begin
    edge_count++;
    if (!rst_n) begin
      if (res_valid) fail("res_valid during reset");
    end else begin
      if (fifo_fe_credit_return) begin
        credits++;
        returns++;
        if (!transfer_seen) fail("credit returned without a transfer");
      end
      // Every result is offered from one edge after the resolver output
      if (expected.size() != 0 && !res_valid && pushed_at[0] <= edge_count - 1) begin
        fail("result not offered one edge after the resolver output");
      end
      transfer_seen = res_valid && res_ready;
      if (res_valid && res_ready) begin
        transfers++;
        if (expected.size() == 0) begin
          fail("result with none expected");
        end else begin
          if (res_result !== expected[0]) fail("result out of order or corrupted");
          void'(expected.pop_front());
          void'(pushed_at.pop_front());
        end
      end
      if (resolver_fifo_valid) begin
        expected.push_back(resolver_fifo_result);
        pushed_at.push_back(edge_count);
        credits--;
        if (credits < 0) fail("testbench broke the credit rule");
      end
      if (credits == 0) full_cycles++;
    end
  end

  // Resolver and consumer
  always @(negedge clk) begin
    resolver_fifo_valid <= 1'b0;
    if (rst_n && credits > 0 && $urandom_range(99) < push_percent) begin
      resolver_fifo_valid  <= 1'b1;
      resolver_fifo_result <= {$urandom(), $urandom(), $urandom()};
    end
    res_ready <= $urandom_range(99) < ready_percent;
  end

  task automatic phase(int unsigned push, int unsigned ready, int unsigned cycles);
    /*verilator no_inline_task*/
    push_percent  = push;
    ready_percent = ready;
    repeat (cycles) @(negedge clk);
  endtask

  initial begin
    // The first reset must be an edge, or flops with random initial values keep them until the
    // first clock edge, where the reset checks already look
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    errors = 0;
    edge_count = 0;
    credits = ResultFifoDepth;
    transfers = 0;
    returns = 0;
    full_cycles = 0;
    transfer_seen = 1'b0;
    push_percent = 0;
    ready_percent = 100;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Full rate, fill with a stalled consumer, drain, then random
    phase(100, 100, 500);
    phase(100, 0, 200);
    phase(0, 100, 200);
    phase(60, 60, 3000);
    phase(100, 30, 2000);

    // Reset in mid-traffic
    rst_n = 1'b0;
    expected.delete();
    pushed_at.delete();
    credits = ResultFifoDepth;
    @(negedge clk);
    rst_n = 1'b1;
    phase(90, 70, 2000);
    phase(0, 100, 200);

    if (expected.size() != 0) fail("results left behind");
    if (full_cycles < 100) fail("FIFO never filled");
    $display("transfers %0d, credit returns %0d, cycles at zero credit %0d", transfers, returns,
             full_cycles);
    if (errors == 0) begin
      $display("TEST PASSED result_fifo");
      $finish;
    end else begin
      $display("TEST FAILED result_fifo: %s (%0d errors)", first_error, errors);
      $fatal(1);
    end
  end

  // Watchdog
  initial begin
    repeat (20_000) @(posedge clk);
    $display("TEST FAILED result_fifo: watchdog");
    $fatal(1);
  end

endmodule
