// Every task is compiled as a function of its own, which Verilator reports as impure
-Wno-IMPURE
// Unoptimized C++ builds in about three quarters of the CPU time, and the run still takes seconds
-MAKEFLAGS OPT_FAST=-O0
-MAKEFLAGS OPT_SLOW=-O0
-MAKEFLAGS OPT_GLOBAL=-O0
+incdir+dv/unit/cmd_proc
rtl/arl_pkg.sv
rtl/arl_walk_pkg.sv
rtl/arl_ctrl_pkg.sv
rtl/arl_walk_pkg.sv
rtl/arl_stats_pkg.sv
rtl/arl_axi_manager.sv
rtl/arl_cmd_fetch.sv
rtl/arl_cmd_release.sv
rtl/arl_cmd_decode.sv
rtl/arl_cmd_exec.sv
rtl/arl_cmd_complete.sv
rtl/arl_cmd_proc.sv
rtl/arl_error_log.sv
rtl/arl_regs.sv
dv/checkers/arl_axi_manager_checker.sv
dv/checkers/arl_cmd_fetch_checker.sv
dv/checkers/arl_cmd_proc_checker.sv
dv/unit/axi_manager/arl_tb_host_memory.sv
dv/unit/cmd_proc/arl_tb_cmd_proc.sv
