rtl/arl_pkg.sv
rtl/arl_ctrl_pkg.sv
rtl/arl_walk_pkg.sv
rtl/arl_update_walker.sv
dv/checkers/arl_update_walker_checker.sv
dv/unit/update_walker/arl_tb_update_walker.sv
