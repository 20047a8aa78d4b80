# Result credits of the slot scheduler and the result FIFO, at a credit depth of four
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 16

[engines]
smtbmc bitwuzla

[script]
read_slang -D ARL_FORMAL_SIZE --top arl_formal_result_fifo arl_pkg.sv arl_fifo.sv arl_slot_scheduler.sv arl_result_fifo.sv arl_formal_result_fifo.sv
prep -flatten -top arl_formal_result_fifo
opt_clean -purge

[files]
rtl/arl_pkg.sv
rtl/arl_fifo.sv
rtl/arl_slot_scheduler.sv
rtl/arl_result_fifo.sv
dv/formal/arl_formal_result_fifo.sv
