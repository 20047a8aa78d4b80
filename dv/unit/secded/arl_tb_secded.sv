// SECDED codec unit test
module arl_tb_secded;

  localparam int unsigned Widths = 5;
  localparam int unsigned DataWidths[Widths] = '{20, 64, 100, 388, 1031};
  localparam int unsigned Samples = 3;

  logic [Widths-1:0] width_done;
  int unsigned errors;
  string first_error;

  initial errors = 0;

  function automatic void fail(string why);
    if (errors == 0) first_error = why;
    if (errors < 5) $display("error: %s", why);
    errors++;
  endfunction

  // Hsiao column of data bit n of a granule: the n-th byte value of weight 3, counted upwards,
  // then those of weight 5
  function automatic logic [7:0] expected_column(int unsigned offset);
    int unsigned seen = 0;
    for (int unsigned weight = 3; weight <= 5; weight += 2) begin
      for (int unsigned value = 0; value < 256; value++) begin
        if ($countones(value[7:0]) == weight) begin
          if (seen == offset) return value[7:0];
          seen++;
        end
      end
    end
    return 8'hxx;
  endfunction

  for (genvar index = 0; index < Widths; index++) begin : gen_width
    localparam int unsigned DataWidth = DataWidths[index];
    localparam int unsigned CodeWidth = arl_pkg::ecc_code_width(DataWidth);
    localparam int unsigned Granules = (DataWidth + 63) / 64;

    localparam int unsigned RandomWords = (DataWidth + 31) / 32;

    logic [32*RandomWords-1:0] random_bits;
    logic [DataWidth-1:0] data;
    logic [CodeWidth-1:0] code;
    logic [CodeWidth-1:0] error_mask;
    logic [DataWidth-1:0] decoded;
    logic corrected;
    logic uncorrectable;

    arl_secded_enc #(
        .DataWidth(DataWidth)
    ) u_enc (
        .data(data),
        .code(code)
    );

    arl_secded_dec #(
        .DataWidth(DataWidth)
    ) u_dec (
        .code         (code ^ error_mask),
        .data         (decoded),
        .corrected    (corrected),
        .uncorrectable(uncorrectable)
    );

    // Code word positions of granule g: its data bits, then its check bits
    function automatic int unsigned granule_bits(int unsigned granule);
      int unsigned remaining = DataWidth - 64 * granule;
      return (remaining < 64) ? remaining + 8 : 72;
    endfunction

    function automatic int unsigned granule_position(int unsigned granule, int unsigned offset);
      int unsigned data_bits = granule_bits(granule) - 8;
      return (offset < data_bits) ? 64 * granule + offset : DataWidth + 8 * granule + offset
          - data_bits;
    endfunction

    task automatic check_clean(string what);
      /*verilator no_inline_task*/
      #1;
      if (code[DataWidth-1:0] !== data)
        fail($sformatf("W=%0d %s: data field not systematic", DataWidth, what));
      if (decoded !== data || corrected || uncorrectable) begin
        fail($sformatf("W=%0d %s: clean word decoded wrongly", DataWidth, what));
      end
    endtask

    initial begin
      width_done[index] = 1'b0;
      error_mask = '0;

      // Zero data gives the all-zero code word
      data = '0;
      #1;
      if (code !== '0) fail($sformatf("W=%0d: zero data does not encode to zero", DataWidth));
      check_clean("zero");

      // Check bits of every one-hot data word against the column list of the code
      for (int unsigned bit_index = 0; bit_index < DataWidth; bit_index++) begin
        data = '0;
        data[bit_index] = 1'b1;
        #1;
        if (code[DataWidth+8*(bit_index/64)+:8] !== expected_column(bit_index % 64)) begin
          fail($sformatf("W=%0d: data bit %0d encodes to check bits %h, expected %h", DataWidth,
                         bit_index, code[DataWidth+8*(bit_index/64)+:8],
                         expected_column(bit_index % 64)));
        end
      end

      for (int unsigned sample = 0; sample < Samples + 2; sample ++) begin
        // Random, all-ones and random sparse data
        for (int unsigned word = 0; word < RandomWords; word++) begin
          random_bits[32*word+:32] = $urandom();
        end
        data = random_bits[DataWidth-1:0];
        if (sample == Samples) data = '1;
        if (sample == Samples + 1) data = DataWidth'(1) << $urandom_range(DataWidth - 1);
        error_mask = '0;
        check_clean("random");

        // Every single-bit error is corrected
        for (int unsigned position = 0; position < CodeWidth; position++) begin
          error_mask = '0;
          error_mask[position] = 1'b1;
          #1;
          if (decoded !== data || !corrected || uncorrectable) begin
            fail($sformatf(
                 "W=%0d: single error at bit %0d not corrected (corr %b unc %b)",
                 DataWidth,
                 position,
                 corrected,
                 uncorrectable
                 ));
          end
        end

        // Every double-bit error inside one granule is flagged
        for (int unsigned granule = 0; granule < Granules; granule++) begin
          for (int unsigned first = 0; first < granule_bits(granule); first++) begin
            for (int unsigned second = first + 1; second < granule_bits(granule); second++) begin
              error_mask = '0;
              error_mask[granule_position(granule, first)] = 1'b1;
              error_mask[granule_position(granule, second)] = 1'b1;
              #1;
              if (!uncorrectable) begin
                fail($sformatf(
                     "W=%0d: double error %0d,%0d in granule %0d not flagged",
                     DataWidth,
                     first,
                     second,
                     granule
                     ));
              end
            end
          end
        end

        // Single errors in two granules are both corrected
        if (Granules > 1) begin
          error_mask = '0;
          error_mask[$urandom_range(63)] = 1'b1;
          error_mask[DataWidth+8*(Granules-1)+$urandom_range(7)] = 1'b1;
          #1;
          if (decoded !== data || !corrected || uncorrectable) begin
            fail($sformatf("W=%0d: single errors in two granules not corrected", DataWidth));
          end
        end
      end
      width_done[index] = 1'b1;
    end
  end

  initial begin
    wait (&width_done);
    if (errors == 0) begin
      $display("TEST PASSED secded");
      $finish;
    end else begin
      $display("TEST FAILED secded: %s (%0d errors)", first_error, errors);
      $fatal(1);
    end
  end

  // Watchdog
  initial begin
    #50_000_000;
    $display("TEST FAILED secded: watchdog");
    $fatal(1);
  end

endmodule
