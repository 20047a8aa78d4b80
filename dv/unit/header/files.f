// Every task is compiled as a function of its own, which Verilator reports as impure
-Wno-IMPURE
rtl/arl_pkg.sv
rtl/arl_ctrl_pkg.sv
rtl/arl_walk_pkg.sv
rtl/arl_stats_pkg.sv
rtl/arl_error_log.sv
rtl/arl_regs.sv
dv/checkers/arl_regs_checker.sv
+incdir+dv/unit/regs
dv/unit/header/arl_tb_header.sv
