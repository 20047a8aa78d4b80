rtl/arl_pkg.sv
rtl/arl_fifo.sv
rtl/arl_tw_buffer.sv
dv/checkers/arl_fifo_checker.sv
dv/checkers/arl_tw_buffer_checker.sv
dv/unit/tw_buffer/arl_tb_tw_buffer.sv
