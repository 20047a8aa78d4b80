// Every task is compiled as a function of its own, which Verilator reports as impure
-Wno-IMPURE
rtl/arl_pkg.sv
rtl/arl_fixed_pe.sv
dv/unit/fixed_pe/arl_tb_fixed_pe.sv
