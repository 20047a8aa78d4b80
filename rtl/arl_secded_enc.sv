// SECDED encoder
//
// The word is split into 64-bit granules from bit 0 up, the last one narrower, and every granule
// gets 8 check bits from an odd-weight-column (Hsiao) code. The code word keeps the data in its low
// DataWidth bits and places the check bits of granule g at DataWidth + 8g. The code is linear,
// so zero data encodes to the all-zero code word.
module arl_secded_enc #(
    parameter  int unsigned DataWidth = 64,
    localparam int unsigned CodeWidth = arl_pkg::ecc_code_width(DataWidth)
) (
    input  logic [DataWidth-1:0] data,
    output logic [CodeWidth-1:0] code
);

  localparam int unsigned GranuleWidth = arl_pkg::EccGranuleWidth;
  localparam int unsigned CheckWidth = arl_pkg::EccCheckWidth;
  localparam int unsigned Granules = (DataWidth + GranuleWidth - 1) / GranuleWidth;

  // Check matrix columns: the 56 weight-3 bytes in ascending order, then weight-5 bytes
  function automatic logic [GranuleWidth-1:0][CheckWidth-1:0] hsiao_columns();
    logic [GranuleWidth-1:0][CheckWidth-1:0] columns;
    int unsigned found;
    columns = '0;
    found   = 0;
    for (int unsigned weight = 3; weight <= 5; weight += 2) begin
      for (int unsigned value = 0; value < (1 << CheckWidth); value++) begin
        if ($countones(value[CheckWidth-1:0]) == weight && found < GranuleWidth) begin
          columns[found] = value[CheckWidth-1:0];
          found++;
        end
      end
    end
    return columns;
  endfunction

  function automatic logic [CheckWidth-1:0][GranuleWidth-1:0] hsiao_row_masks();
    logic [GranuleWidth-1:0][  CheckWidth-1:0] columns;
    logic [  CheckWidth-1:0][GranuleWidth-1:0] masks;
    columns = hsiao_columns();
    for (int unsigned row = 0; row < CheckWidth; row++) begin
      for (int unsigned bit_index = 0; bit_index < GranuleWidth; bit_index++) begin
        masks[row][bit_index] = columns[bit_index][row];
      end
    end
    return masks;
  endfunction

  localparam logic [CheckWidth-1:0][GranuleWidth-1:0] RowMasks = hsiao_row_masks();

  assign code[DataWidth-1:0] = data;

  for (genvar granule = 0; granule < Granules; granule++) begin : gen_granule
    localparam int unsigned Low = granule * GranuleWidth;
    localparam int unsigned Remaining = DataWidth - Low;
    localparam int unsigned Bits = (Remaining < GranuleWidth) ? Remaining : GranuleWidth;

    logic [GranuleWidth-1:0] granule_data;

    assign granule_data = GranuleWidth'(data[Low+:Bits]);

    for (genvar row = 0; row < CheckWidth; row++) begin : gen_check
      assign code[DataWidth+granule*CheckWidth+row] = ^(granule_data & RowMasks[row]);
    end
  end

endmodule
