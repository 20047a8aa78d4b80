// Every task is compiled as a function of its own, which Verilator reports as impure
-Wno-IMPURE
rtl/arl_pkg.sv
rtl/arl_sram_1r1w.sv
dv/checkers/arl_sram_1r1w_checker.sv
dv/unit/sram_1r1w/arl_tb_sram_1r1w.sv
