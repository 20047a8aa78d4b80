// SECDED decoder
//
// Recomputes the check bits of every 64-bit granule and compares them with the stored ones. A
// syndrome equal to a data column flips that bit, a single-bit syndrome is a check-bit error, and
// any other nonzero syndrome is uncorrectable. The flags are the OR over granules, so a word can
// report corrected and uncorrectable together. Purely combinational.
module arl_secded_dec #(
    parameter  int unsigned DataWidth = 64,
    localparam int unsigned CodeWidth = arl_pkg::ecc_code_width(DataWidth)
) (
    input  logic [CodeWidth-1:0] code,
    output logic [DataWidth-1:0] data,
    output logic                 corrected,
    output logic                 uncorrectable
);

  localparam int unsigned GranuleWidth = arl_pkg::EccGranuleWidth;
  localparam int unsigned CheckWidth = arl_pkg::EccCheckWidth;
  localparam int unsigned Granules = (DataWidth + GranuleWidth - 1) / GranuleWidth;

  localparam logic [GranuleWidth-1:0][CheckWidth-1:0] Columns = arl_secded_pkg::hsiao_columns();
  localparam logic [CheckWidth-1:0][GranuleWidth-1:0] RowMasks = arl_secded_pkg::hsiao_row_masks();

  logic [Granules-1:0] granule_corrected;
  logic [Granules-1:0] granule_uncorrectable;

  for (genvar granule = 0; granule < Granules; granule++) begin : gen_granule
    localparam int unsigned Low = granule * GranuleWidth;
    localparam int unsigned Remaining = DataWidth - Low;
    localparam int unsigned Bits = (Remaining < GranuleWidth) ? Remaining : GranuleWidth;

    logic [GranuleWidth-1:0] granule_data;
    logic [  CheckWidth-1:0] stored_check;
    logic [  CheckWidth-1:0] syndrome;
    logic [        Bits-1:0] flip;
    logic                    check_bit_error;

    assign granule_data = GranuleWidth'(code[Low+:Bits]);
    assign stored_check = code[DataWidth+granule*CheckWidth+:CheckWidth];

    // Syndrome
    for (genvar row = 0; row < CheckWidth; row++) begin : gen_syndrome
      assign syndrome[row] = ^(granule_data & RowMasks[row]) ^ stored_check[row];
    end

    // Correction
    for (genvar bit_index = 0; bit_index < Bits; bit_index++) begin : gen_flip
      assign flip[bit_index] = syndrome == Columns[bit_index];
    end

    assign data[Low+:Bits] = code[Low+:Bits] ^ flip;
    assign check_bit_error = (|syndrome) && ((syndrome & (syndrome - 1'b1)) == '0);
    assign granule_corrected[granule] = (|flip) || check_bit_error;
    assign granule_uncorrectable[granule] = (|syndrome) && !(|flip) && !check_bit_error;
  end

  assign corrected = |granule_corrected;
  assign uncorrectable = |granule_uncorrectable;

endmodule
