rtl/arl_pkg.sv
rtl/arl_sram_sp.sv
dv/checkers/arl_sram_sp_checker.sv
dv/unit/sram_sp/arl_tb_sram_sp.sv
