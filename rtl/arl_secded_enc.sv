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

  localparam logic [CheckWidth-1:0][GranuleWidth-1:0] RowMasks = arl_secded_pkg::hsiao_row_masks();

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
