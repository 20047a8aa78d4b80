// Every task is compiled as a function of its own, which Verilator reports as impure
-Wno-IMPURE
rtl/arl_pkg.sv
rtl/arl_fifo.sv
rtl/arl_tw_buffer.sv
dv/checkers/arl_fifo_checker.sv
dv/checkers/arl_tw_buffer_checker.sv
dv/unit/tw_buffer/arl_tb_tw_buffer.sv
