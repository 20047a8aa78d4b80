// Code words of one 1R1W RAM held in flops at the formal size: every word once the clear is done,
// the read register while a reader uses it and the scrub port's read word are code words, so the
// scrub port never holds a correction to write back
module arl_formal_ram_words #(
    parameter  int unsigned Width     = 8,
    parameter  int unsigned Depth     = 8,
    localparam int unsigned CodeWidth = arl_pkg::ecc_code_width(Width),
    localparam int unsigned RowWidth  = $clog2(Depth)
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                clear_start,
    input logic                                clear_busy,
    input logic [ RowWidth-1:0]                clear_row,
    input logic                                clear_done,
    input logic [    Depth-1:0][CodeWidth-1:0] words,
    input logic [CodeWidth-1:0]                rdata,
    input logic                                rdata_used,
    input logic                                scrub_read,
    input logic [CodeWidth-1:0]                scrub_code,
    input logic                                scrub_coded,
    input logic                                scrub_fix,
    input logic                                scrub_held
);

  logic [Depth-1:0] word_ok;
  logic rdata_ok;
  logic scrub_ok;

  for (genvar word = 0; word < Depth; word++) begin : gen_word
    arl_formal_code_check #(
        .DataWidth(Width)
    ) u_check (
        .code(words[word]),
        .ok  (word_ok[word])
    );

    always_comb begin
      word_a :
      (* proof_part = "words" *)
      assert (!rst_n || ((!clear_done || word_ok[word])
          && (!(clear_busy && RowWidth'(word) < clear_row) || words[word] == '0)));
    end
  end

  arl_formal_code_check #(
      .DataWidth(Width)
  ) u_rdata_check (
      .code(rdata),
      .ok  (rdata_ok)
  );

  arl_formal_code_check #(
      .DataWidth(Width)
  ) u_scrub_check (
      .code(scrub_code),
      .ok  (scrub_ok)
  );

  always_comb begin
    clear_a :
    (* proof_part = "words" *)
    assert (!rst_n || (!(clear_busy && clear_done)
        && (clear_start ? !(clear_busy || clear_done) : (clear_busy || clear_done))));
  end
  always_comb begin
    rdata_a :
    (* proof_part = "words" *)
    assert (!rst_n || !(rdata_used || scrub_read) || (clear_done && rdata_ok));
  end
  always_comb begin
    scrub_a :
    (* proof_part = "words" *) assert (!rst_n || !scrub_coded || (clear_done && scrub_ok));
  end
  always_comb begin
    scrub_idle_a : (* proof_part = "words" *) assert (!rst_n || !(scrub_fix || scrub_held));
  end

  // Only the checks above read the clock
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_clk;
  /* verilator lint_on UNUSEDSIGNAL */

  assign unused_clk = clk;

endmodule
