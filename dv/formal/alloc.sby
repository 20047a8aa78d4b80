# Spare allocator at the formal size (four pages of two blocks, 2-bit generation): none lost, none
# granted twice, none pushed, released or granted again while tentative, owned or in grace.
# Bounded: the recycle FIFO rings are RAMs whose contents induction cannot tie to the pages.
[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 24
cover: mode cover
cover: depth 24
vcd_sim on

[engines]
bmc: abc bmc3
cover: smtbmc bitwuzla

[script]
read_slang -D ARL_FORMAL_SIZE --top arl_formal_alloc arl_pkg.sv arl_walk_pkg.sv arl_alloc_pkg.sv arl_sram_1r1w.sv arl_secded_pkg.sv arl_secded_enc.sv arl_secded_dec.sv arl_scrub_port.sv arl_scrubbed_1r1w.sv arl_spare_alloc_fifo.sv arl_spare_alloc_blocks.sv arl_spare_alloc.sv arl_formal_alloc.sv
prep -top arl_formal_alloc

[files]
rtl/arl_pkg.sv
rtl/arl_walk_pkg.sv
rtl/arl_alloc_pkg.sv
rtl/arl_sram_1r1w.sv
rtl/arl_secded_pkg.sv
rtl/arl_secded_enc.sv
rtl/arl_secded_dec.sv
rtl/arl_scrub_port.sv
rtl/arl_scrubbed_1r1w.sv
rtl/arl_spare_alloc_fifo.sv
rtl/arl_spare_alloc_blocks.sv
rtl/arl_spare_alloc.sv
dv/formal/arl_formal_alloc.sv
