// Every task is compiled as a function of its own, which Verilator reports as impure
-Wno-IMPURE
rtl/arl_pkg.sv
rtl/arl_fifo.sv
rtl/arl_result_fifo.sv
dv/checkers/arl_fifo_checker.sv
dv/checkers/arl_result_fifo_checker.sv
dv/unit/result_fifo/arl_tb_result_fifo.sv
