// Table-write buffer unit test
bind arl_fifo arl_fifo_checker #(.Depth(Depth)) u_fifo_checker (.*);
bind arl_tw_buffer arl_tw_buffer_checker u_tw_buffer_checker (.*);

module arl_tb_tw_buffer;

  import arl_pkg::*;

  localparam int unsigned Width = 100;
  localparam logic [7:0] TableId = 8'h23;
  localparam int unsigned Depth = TableWriteBufferDepth;

  typedef struct {
    logic [TableWriteSeqWidth-1:0]  seq;
    logic [TableWriteAddrWidth-1:0] addr;
    logic [Width-1:0]               data;
  } entry_t;

  logic clk;
  logic rst_n;
  table_write_t cp_table_write;
  logic head_valid;
  logic [TableWriteSeqWidth-1:0] head_seq;
  logic [TableWriteAddrWidth-1:0] head_addr;
  logic [Width-1:0] head_data;
  logic pop;

  arl_tw_buffer #(
      .Width  (Width),
      .Depth  (Depth),
      .TableId(TableId)
  ) u_buffer (
      .clk           (clk),
      .rst_n         (rst_n),
      .cp_table_write(cp_table_write),
      .head_valid    (head_valid),
      .head_seq      (head_seq),
      .head_addr     (head_addr),
      .head_data     (head_data),
      .pop           (pop)
  );

  entry_t model[$];
  int unsigned captured;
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

  // One cycle: check the head, then post a random write (own id or another) and maybe pop
  task automatic step();
    /*verilator no_inline_task*/
    entry_t entry;
    logic   own;
    if (head_valid !== (model.size() != 0)) fail("head_valid does not match the model");
    if (model.size() != 0) begin
      if (head_seq !== model[0].seq || head_addr !== model[0].addr
          || head_data !== model[0].data) begin
        fail($sformatf(
             "head seq %0d addr %h differs from seq %0d addr %h",
             head_seq,
             head_addr,
             model[0].seq,
             model[0].addr
             ));
      end
    end
    pop = (model.size() != 0) && ($urandom_range(2) == 0);
    if (pop) void'(model.pop_front());
    own = $urandom_range(1);
    cp_table_write.valid = $urandom_range(1);
    cp_table_write.seq = TableWriteSeqWidth'($urandom());
    cp_table_write.table_id = own ? TableId : 8'($urandom_range(255));
    cp_table_write.addr = TableWriteAddrWidth'($urandom());
    cp_table_write.data = {16{$urandom()}};
    // Posting to this table while it is full would break the budget rule
    if (cp_table_write.table_id == TableId && model.size() == Depth) begin
      cp_table_write.valid = 1'b0;
    end
    if (cp_table_write.valid && cp_table_write.table_id == TableId) begin
      entry.seq  = cp_table_write.seq;
      entry.addr = cp_table_write.addr;
      entry.data = cp_table_write.data[Width-1:0];
      model.push_back(entry);
      captured++;
    end
    @(negedge clk);
    if (!rst_n) model.delete();
  endtask

  initial begin
    errors = 0;
    captured = 0;
    cp_table_write = '0;
    pop = 1'b0;
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    #1 rst_n = 1'b1;
    @(negedge clk);
    for (int unsigned cycle = 0; cycle < 3000; cycle++) begin
      // Reset in mid-traffic
      if (cycle == 1500)
        fork
          begin
            #1 rst_n = 1'b0;
            @(negedge clk);
            #1 rst_n = 1'b1;
          end
        join_none
      step();
    end
    if (captured < 500) fail($sformatf("only %0d writes captured", captured));
    if (errors == 0) begin
      $display("TEST PASSED tw_buffer");
      $finish;
    end else begin
      $display("TEST FAILED tw_buffer: %s (%0d errors)", first_error, errors);
      $fatal(1);
    end
  end

  // Watchdog
  initial begin
    repeat (20_000) @(posedge clk);
    $display("TEST FAILED tw_buffer: watchdog");
    $fatal(1);
  end

endmodule
