// Every task of the shared testbench is compiled as a function of its own, which Verilator
// reports as impure
-Wno-IMPURE
+define+ARL_ASAP7_MACROS
rtl/arl_pkg.sv
dv/unit/sram_sp_macro/arl_asap7_macro_models.sv
rtl/arl_sram_1r1w.sv
dv/checkers/arl_sram_1r1w_checker.sv
dv/unit/sram_1r1w/arl_tb_sram_1r1w.sv
dv/unit/sram_1r1w_macro/arl_tb_sram_1r1w_macro.sv
