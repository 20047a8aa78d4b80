rtl/arl_pkg.sv
rtl/arl_fixed_pe.sv
dv/unit/fixed_pe/arl_tb_fixed_pe.sv
