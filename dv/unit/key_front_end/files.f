// Every task is compiled as a function of its own, which Verilator reports as impure
-Wno-IMPURE
rtl/arl_pkg.sv
rtl/arl_walk_pkg.sv
rtl/arl_fifo.sv
rtl/arl_tw_buffer.sv
rtl/arl_secded_pkg.sv
rtl/arl_secded_enc.sv
rtl/arl_secded_dec.sv
rtl/arl_scrub_port.sv
rtl/arl_sram_sp.sv
rtl/arl_slot_scheduler.sv
rtl/arl_key_front_end.sv
dv/checkers/arl_fifo_checker.sv
dv/checkers/arl_tw_buffer_checker.sv
dv/checkers/arl_sram_sp_checker.sv
dv/checkers/arl_slot_scheduler_checker.sv
dv/checkers/arl_key_front_end_checker.sv
dv/unit/key_front_end/arl_tb_key_front_end.sv
