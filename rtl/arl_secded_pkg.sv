// Hsiao check matrix shared by the SECDED encoder and decoder
package arl_secded_pkg;

  localparam int unsigned GranuleWidth = arl_pkg::EccGranuleWidth;
  localparam int unsigned CheckWidth = arl_pkg::EccCheckWidth;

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

endpackage
