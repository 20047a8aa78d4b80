// Every task is compiled as a function of its own, which Verilator reports as impure
-Wno-IMPURE
rtl/arl_pkg.sv
rtl/arl_fifo.sv
dv/checkers/arl_fifo_checker.sv
dv/unit/fifo/arl_tb_fifo.sv
