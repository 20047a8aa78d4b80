# Slot order and latency of a fixed level, one task per latency (levels 0 to 3, and the deep
# levels 4 and 5 with the leaf walk stage)
[tasks]
level0
level4
level5

[options]
mode prove
depth 8

[engines]
smtbmc bitwuzla

[script]
level0: read_slang -G Level=0 -G Latency=5 -D ARL_FORMAL_SIZE --top arl_formal_fixed_level arl_pkg.sv arl_walk_pkg.sv arl_fifo.sv arl_tw_buffer.sv arl_secded_pkg.sv arl_secded_enc.sv arl_secded_dec.sv arl_scrub_port.sv arl_sram_sp.sv arl_fixed_pe.sv arl_level_write.sv arl_level_mem.sv arl_walk_stage_leaf.sv arl_walk_stage.sv arl_fixed_level.sv arl_formal_delay.sv arl_formal_slot_history.sv arl_formal_slot_latency.sv arl_formal_fixed_level.sv
level4: read_slang -G Level=4 -G Latency=6 -D ARL_FORMAL_SIZE --top arl_formal_fixed_level arl_pkg.sv arl_walk_pkg.sv arl_fifo.sv arl_tw_buffer.sv arl_secded_pkg.sv arl_secded_enc.sv arl_secded_dec.sv arl_scrub_port.sv arl_sram_sp.sv arl_fixed_pe.sv arl_level_write.sv arl_level_mem.sv arl_walk_stage_leaf.sv arl_walk_stage.sv arl_fixed_level.sv arl_formal_delay.sv arl_formal_slot_history.sv arl_formal_slot_latency.sv arl_formal_fixed_level.sv
level5: read_slang -G Level=5 -G Latency=6 -D ARL_FORMAL_SIZE --top arl_formal_fixed_level arl_pkg.sv arl_walk_pkg.sv arl_fifo.sv arl_tw_buffer.sv arl_secded_pkg.sv arl_secded_enc.sv arl_secded_dec.sv arl_scrub_port.sv arl_sram_sp.sv arl_fixed_pe.sv arl_level_write.sv arl_level_mem.sv arl_walk_stage_leaf.sv arl_walk_stage.sv arl_fixed_level.sv arl_formal_delay.sv arl_formal_slot_history.sv arl_formal_slot_latency.sv arl_formal_fixed_level.sv
prep -flatten -top arl_formal_fixed_level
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
rtl/arl_fixed_pe.sv
rtl/arl_level_write.sv
rtl/arl_level_mem.sv
rtl/arl_walk_stage_leaf.sv
rtl/arl_walk_stage.sv
rtl/arl_fixed_level.sv
dv/formal/arl_formal_delay.sv
dv/formal/arl_formal_slot_history.sv
dv/formal/arl_formal_slot_latency.sv
dv/formal/arl_formal_fixed_level.sv
