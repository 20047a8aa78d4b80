// Every task is compiled as a function of its own, which Verilator reports as impure
-Wno-IMPURE
// Unoptimized C++ builds in less than half the CPU time, and the run still takes under a minute
-MAKEFLAGS OPT_FAST=-O0
-MAKEFLAGS OPT_SLOW=-O0
-MAKEFLAGS OPT_GLOBAL=-O0
rtl/arl_pkg.sv
rtl/arl_spare_pkg.sv
rtl/arl_walk_pkg.sv
rtl/arl_fifo.sv
rtl/arl_tw_buffer.sv
rtl/arl_secded_pkg.sv
rtl/arl_secded_enc.sv
rtl/arl_secded_dec.sv
rtl/arl_scrub_port.sv
rtl/arl_sram_sp.sv
rtl/arl_spare_pe.sv
rtl/arl_spare_level.sv
rtl/arl_spare_page_port.sv
rtl/arl_spare_page_mux.sv
rtl/arl_spare_tw_queue.sv
rtl/arl_spare_write_queue.sv
rtl/arl_spare_pages.sv
rtl/arl_spare_mem.sv
rtl/arl_spare_node_edit.sv
rtl/arl_spare_walk.sv
dv/checkers/arl_fifo_checker.sv
dv/checkers/arl_tw_buffer_checker.sv
dv/checkers/arl_spare_level_checker.sv
dv/checkers/arl_spare_mem_checker.sv
dv/checkers/arl_spare_page_port_checker.sv
dv/checkers/arl_spare_write_queue_checker.sv
dv/checkers/arl_spare_tw_queue_checker.sv
dv/checkers/arl_spare_walk_checker.sv
dv/checkers/arl_scrubber_checker.sv
dv/checkers/arl_scrubber_bind.sv
+incdir+dv/unit/spare_level
dv/unit/spare_level/arl_tb_spare_level_bind.sv
dv/unit/spare_level/arl_tb_spare_level.sv
