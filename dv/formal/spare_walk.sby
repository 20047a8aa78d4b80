# Points of the spare levels' block requests, frees and amendments within a pass
[tasks]
level1
level2
level3

[options]
mode prove
depth 8

[engines]
smtbmc bitwuzla

[script]
level1: read_slang -G SpareLevel=1 -D ARL_FORMAL_SIZE --top arl_formal_spare_walk arl_pkg.sv arl_spare_pkg.sv arl_walk_pkg.sv arl_fifo.sv arl_tw_buffer.sv arl_secded_pkg.sv arl_secded_enc.sv arl_secded_dec.sv arl_scrub_port.sv arl_sram_sp.sv arl_spare_pe.sv arl_spare_level.sv arl_spare_node_edit.sv arl_spare_walk.sv arl_formal_spare_walk.sv
level2: read_slang -G SpareLevel=2 -D ARL_FORMAL_SIZE --top arl_formal_spare_walk arl_pkg.sv arl_spare_pkg.sv arl_walk_pkg.sv arl_fifo.sv arl_tw_buffer.sv arl_secded_pkg.sv arl_secded_enc.sv arl_secded_dec.sv arl_scrub_port.sv arl_sram_sp.sv arl_spare_pe.sv arl_spare_level.sv arl_spare_node_edit.sv arl_spare_walk.sv arl_formal_spare_walk.sv
level3: read_slang -G SpareLevel=3 -D ARL_FORMAL_SIZE --top arl_formal_spare_walk arl_pkg.sv arl_spare_pkg.sv arl_walk_pkg.sv arl_fifo.sv arl_tw_buffer.sv arl_secded_pkg.sv arl_secded_enc.sv arl_secded_dec.sv arl_scrub_port.sv arl_sram_sp.sv arl_spare_pe.sv arl_spare_level.sv arl_spare_node_edit.sv arl_spare_walk.sv arl_formal_spare_walk.sv
prep -flatten -top arl_formal_spare_walk
opt_clean -purge

[files]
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
rtl/arl_spare_node_edit.sv
rtl/arl_spare_walk.sv
dv/formal/arl_formal_spare_walk.sv
