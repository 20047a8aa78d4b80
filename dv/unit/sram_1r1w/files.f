rtl/arl_pkg.sv
rtl/arl_sram_1r1w.sv
dv/checkers/arl_sram_1r1w_checker.sv
dv/unit/sram_1r1w/arl_tb_sram_1r1w.sv
