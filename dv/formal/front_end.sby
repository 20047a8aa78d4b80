# Slot launch order and latency of the key front end with its slot scheduler
[options]
mode prove
depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang -D ARL_FORMAL_SIZE --top arl_formal_front_end arl_pkg.sv arl_walk_pkg.sv arl_fifo.sv arl_tw_buffer.sv arl_secded_pkg.sv arl_secded_enc.sv arl_secded_dec.sv arl_scrub_port.sv arl_sram_sp.sv arl_slot_scheduler.sv arl_key_front_end.sv arl_formal_delay.sv arl_formal_front_end.sv
prep -flatten -top arl_formal_front_end
opt_clean -purge

[files]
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
dv/formal/arl_formal_delay.sv
dv/formal/arl_formal_front_end.sv
