// Every task is compiled as a function of its own, which Verilator reports as impure
-Wno-IMPURE
rtl/arl_pkg.sv
rtl/arl_ctrl_pkg.sv
rtl/arl_axi_manager.sv
dv/checkers/arl_axi_manager_checker.sv
dv/unit/axi_manager/arl_tb_host_memory.sv
dv/unit/axi_manager/arl_tb_axi_manager.sv
