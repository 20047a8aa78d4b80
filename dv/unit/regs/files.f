rtl/arl_pkg.sv
rtl/arl_ctrl_pkg.sv
rtl/arl_regs.sv
dv/unit/regs/arl_tb_regs.sv
