// Every task is compiled as a function of its own, which Verilator reports as impure
-Wno-IMPURE
rtl/arl_pkg.sv
rtl/arl_ctrl_pkg.sv
rtl/arl_walk_pkg.sv
rtl/arl_update_walker.sv
dv/checkers/arl_update_walker_checker.sv
dv/unit/update_walker/arl_tb_update_walker.sv
