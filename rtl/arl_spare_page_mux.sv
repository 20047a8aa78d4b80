// Page return mux of the spare pool, an AND-OR tree on a registered one-hot page select
module arl_spare_page_mux
  import arl_pkg::*;
#(
    parameter int unsigned Width = 32
) (
    input  logic [SparePages-1:0] select,
    input  logic [     Width-1:0] page_rdata[SparePages],
    output logic [     Width-1:0] rdata
);

  always_comb begin
    rdata = '0;
    for (int page = 0; page < SparePages; page++) begin
      rdata |= page_rdata[page] & {Width{select[page]}};
    end
  end

endmodule
