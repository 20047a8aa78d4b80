// Every task is compiled as a function of its own, which Verilator reports as impure
-Wno-IMPURE
// Unoptimized C++ builds in about three quarters of the CPU time, and the run still takes seconds
-MAKEFLAGS OPT_FAST=-O0
-MAKEFLAGS OPT_SLOW=-O0
-MAKEFLAGS OPT_GLOBAL=-O0
rtl/arl_pkg.sv
rtl/arl_walk_pkg.sv
rtl/arl_fifo.sv
rtl/arl_tw_buffer.sv
rtl/arl_secded_pkg.sv
rtl/arl_secded_enc.sv
rtl/arl_secded_dec.sv
rtl/arl_scrub_port.sv
rtl/arl_sram_sp.sv
rtl/arl_fixed_pe.sv
rtl/arl_level_write.sv
rtl/arl_level_mem.sv
rtl/arl_walk_stage_leaf.sv
rtl/arl_walk_stage.sv
rtl/arl_fixed_level.sv
dv/checkers/arl_fixed_level_checker.sv
dv/checkers/arl_walk_stage_checker.sv
dv/checkers/arl_scrubber_checker.sv
dv/checkers/arl_scrubber_bind.sv
dv/unit/fixed_level/arl_tb_fixed_level_run.sv
dv/unit/fixed_level/arl_tb_fixed_level_walk.sv
dv/unit/fixed_level/arl_tb_fixed_level_scrub.sv
dv/unit/fixed_level/arl_tb_fixed_level_park.sv
dv/unit/fixed_level/arl_tb_fixed_level.sv
