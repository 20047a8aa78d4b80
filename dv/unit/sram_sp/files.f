// Every task is compiled as a function of its own, which Verilator reports as impure
-Wno-IMPURE
rtl/arl_pkg.sv
rtl/arl_sram_sp.sv
dv/checkers/arl_sram_sp_checker.sv
dv/unit/sram_sp/arl_tb_sram_sp.sv
