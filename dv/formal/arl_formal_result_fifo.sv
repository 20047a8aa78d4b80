// Result credits of the slot scheduler and the result FIFO, at a small depth. The lookup pipeline
// between them is modelled as an in-order queue of any latency from one cycle up, which covers
// the real fixed latency. Every launched lookup is numbered in its tag, the FIFO must hand the
// results out in that order, and a watched result must come out with the fields it went in with.
module arl_formal_result_fifo
  import arl_pkg::*;
#(
    parameter  int unsigned Depth         = 4,
    localparam int unsigned SequenceWidth = 4
) (
    input logic                        clk,
    input logic                        init_ok,
    input logic                        req_valid,
    input logic                        walker_fe_token_valid,
    input logic                        walker_fe_write_valid,
    input logic                        cp_fe_tw_valid,
    input logic    [              7:0] regs_fe_scrub_interval,
    input logic                        regs_fe_scrub_idle,
    input logic                        pipe_deliver,
    input result_t                     pipe_result,
    input logic                        res_ready,
    input logic    [SequenceWidth-1:0] watch
);

  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam int unsigned BufferDepth = Depth - 1;

  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  logic req_ready;
  logic fifo_fe_credit_return;
  logic resolver_fifo_valid;
  result_t resolver_fifo_result;
  logic res_valid;
  result_t res_result;

  /* verilator lint_off PINCONNECTEMPTY */
  arl_slot_scheduler #(
      .Credits(Depth)
  ) u_scheduler (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .init_ok               (init_ok),
      .req_valid             (req_valid),
      .req_ready             (req_ready),
      .walker_fe_token_valid (walker_fe_token_valid),
      .fe_walker_token_grant (),
      .walker_fe_write_valid (walker_fe_write_valid),
      .fe_walker_write_grant (),
      .cp_fe_tw_valid        (cp_fe_tw_valid),
      .fe_cp_tw_grant        (),
      .regs_fe_scrub_interval(regs_fe_scrub_interval),
      .regs_fe_scrub_idle    (regs_fe_scrub_idle),
      .fifo_fe_credit_return (fifo_fe_credit_return),
      .scheduler_fe_kind     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  arl_result_fifo #(
      .Depth(Depth)
  ) u_fifo (
      .clk                  (clk),
      .rst_n                (rst_n),
      .resolver_fifo_valid  (resolver_fifo_valid),
      .resolver_fifo_result (resolver_fifo_result),
      .res_valid            (res_valid),
      .res_ready            (res_ready),
      .res_result           (res_result),
      .fifo_fe_credit_return(fifo_fe_credit_return)
  );

  // Lookup pipeline
  logic launch;
  logic transfer;
  logic [CountWidth-1:0] flight_q;
  logic [SequenceWidth-1:0] launch_number_q;
  logic [SequenceWidth-1:0] deliver_number_q;
  logic [SequenceWidth-1:0] take_number_q;
  logic [CountWidth-1:0] outstanding_q;

  assign launch = req_valid && req_ready;
  assign transfer = res_valid && res_ready;
  assign resolver_fifo_valid = pipe_deliver && (flight_q != '0);

  assign resolver_fifo_result = '{
          tag: TagWidth'(deliver_number_q),
          status: pipe_result.status,
          len: pipe_result.len,
          action: pipe_result.action,
          next_hop: pipe_result.next_hop
      };

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flight_q <= '0;
      launch_number_q <= '0;
      deliver_number_q <= '0;
      take_number_q <= '0;
      outstanding_q <= '0;
    end else begin
      flight_q <= flight_q + CountWidth'(launch) - CountWidth'(resolver_fifo_valid);
      launch_number_q <= launch_number_q + SequenceWidth'(launch);
      deliver_number_q <= deliver_number_q + SequenceWidth'(resolver_fifo_valid);
      take_number_q <= take_number_q + SequenceWidth'(transfer);
      outstanding_q <= outstanding_q + CountWidth'(launch) - CountWidth'(fifo_fe_credit_return);
    end
  end

  // Watched result, named by its number
  logic [SequenceWidth-1:0] watch_q;
  logic watch_seen_q;
  result_t watch_result_q;
  logic watch_in;

  assign watch_in = resolver_fifo_valid && deliver_number_q == watch;

  always_ff @(posedge clk) begin
    watch_q <= watch;
    if (!rst_n) begin
      watch_seen_q <= 1'b0;
    end else if (watch_in) begin
      watch_seen_q <= 1'b1;
    end else if (transfer && take_number_q == watch) begin
      watch_seen_q <= 1'b0;
    end
    if (watch_in) begin
      watch_result_q <= resolver_fifo_result;
    end
  end

  always_comb assume (!rst_n || watch == watch_q);

  // FIFO internals
  logic buffer_push;
  logic buffer_pop;
  logic buffer_full;
  logic [CountWidth-1:0] buffer_count;
  logic [CountWidth-1:0] held;
  logic [CountWidth-1:0] credits;
  logic credit_pending;

  assign buffer_push = u_fifo.buffer_push;
  assign buffer_pop = u_fifo.buffer_pop;
  assign buffer_full = u_fifo.buffer_full;
  assign buffer_count = CountWidth'(u_fifo.buffer_count);
  assign held = buffer_count + CountWidth'(res_valid);
  assign credits = CountWidth'(u_scheduler.credits_q);
  assign credit_pending = u_fifo.credit_return_q;

  // Credits never let the buffer overflow, and req_ready is low while every credit is out
  always_comb no_overflow_a : assert (!rst_n || !(buffer_push && buffer_full && !buffer_pop));
  always_comb outstanding_bound_a : assert (!rst_n || outstanding_q <= CountWidth'(Depth));
  always_comb begin
    credits_out_a : assert (!rst_n || outstanding_q != CountWidth'(Depth) || !req_ready);
  end

  // Results leave in launch order, each once, with the fields they came in with
  always_comb begin
    order_a : assert (!rst_n || !res_valid || res_result.tag == TagWidth'(take_number_q));
  end
  always_comb begin
    watch_kept_a :
    assert (!rst_n || !(res_valid && watch_seen_q && take_number_q == watch)
        || res_result == watch_result_q);
  end

  // Every credit is in the scheduler, in flight, in the FIFO or on its way back
  always_comb begin
    credit_sum_a :
    assert (!rst_n || (CountWidth + 1)'(credits) + (CountWidth + 1)'(flight_q)
        + (CountWidth + 1)'(held) + (CountWidth + 1)'(credit_pending) == (CountWidth + 1)'(Depth));
  end
  always_comb begin
    outstanding_sum_a :
    assert (!rst_n || outstanding_q == flight_q + held + CountWidth'(credit_pending));
  end
  always_comb begin
    numbers_a :
    assert (!rst_n
        || (SequenceWidth'(launch_number_q - deliver_number_q) == SequenceWidth'(flight_q)
        && SequenceWidth'(deliver_number_q - take_number_q) == SequenceWidth'(held)));
  end

  // The buffer holds consecutive numbers behind the output register, and the watched result
  // unchanged
  for (genvar slot = 0; slot < BufferDepth; slot++) begin : gen_slot
    logic [CountWidth-1:0] position;
    logic live;
    result_t entry;
    logic [SequenceWidth-1:0] number;

    always_comb begin
      position = CountWidth'(slot) + CountWidth'(u_fifo.u_buffer.read_ptr_q);
      if (position >= CountWidth'(BufferDepth)) begin
        position = position - CountWidth'(BufferDepth);
      end
      live   = CountWidth'(slot) < buffer_count;
      entry  = u_fifo.u_buffer.storage_q[position];
      number = take_number_q + SequenceWidth'(res_valid) + SequenceWidth'(slot);
    end

    always_comb begin
      slot_order_a : assert (!rst_n || !live || entry.tag == TagWidth'(number));
    end
    always_comb begin
      slot_watch_a :
      assert (!rst_n || !(live && watch_seen_q && entry.tag == TagWidth'(watch))
          || entry == watch_result_q);
    end
  end

  // Buffer pointers, and the output register fills first
  logic [CountWidth-1:0] write_position;

  always_comb begin
    write_position = CountWidth'(u_fifo.u_buffer.read_ptr_q) + buffer_count;
    if (write_position >= CountWidth'(BufferDepth)) begin
      write_position = write_position - CountWidth'(BufferDepth);
    end
  end

  always_comb begin
    pointer_a :
    assert (!rst_n || (CountWidth'(u_fifo.u_buffer.read_ptr_q) < CountWidth'(BufferDepth)
        && buffer_count <= CountWidth'(BufferDepth)
        && write_position == CountWidth'(u_fifo.u_buffer.write_ptr_q)));
  end
  always_comb output_first_a : assert (!rst_n || res_valid || buffer_count == '0);
  always_comb begin
    watch_window_a :
    assert (!rst_n
        || watch_seen_q == (SequenceWidth'(watch - take_number_q) < SequenceWidth'(held)));
  end

  // Reach
  always_comb
    full_c : cover (rst_n && buffer_full && !req_ready && outstanding_q == CountWidth'(Depth));
  always_comb watch_c : cover (rst_n && transfer && watch_seen_q && take_number_q == watch);

endmodule
