# Spare allocator at the formal size (four pages of two blocks, 2-bit generation): none lost, none
# granted twice, none pushed, released or granted again while tentative, owned or in grace. The
# RAM wrapper holds its words in flops at this size, so the harness can tie the FIFO rings and
# the state words to the block phases. The induction runs in parts: each task proves the
# assertions of its own proof_part and assumes the others one cycle late, which cannot hide the
# first failure of any of them.
[tasks]
prove_blocks
prove_fifos
prove_lists
prove_words
prove_retry
cover

[options]
prove_blocks: mode prove
prove_blocks: depth 1
prove_fifos: mode prove
prove_fifos: depth 1
prove_lists: mode prove
prove_lists: depth 1
prove_words: mode prove
prove_words: depth 1
prove_retry: mode prove
prove_retry: depth 2
cover: mode cover
cover: depth 32
vcd_sim on

[engines]
smtbmc bitwuzla

[script]
read_slang -D ARL_FORMAL_SIZE --top arl_formal_alloc arl_pkg.sv arl_walk_pkg.sv arl_alloc_pkg.sv arl_sram_1r1w.sv arl_secded_pkg.sv arl_secded_enc.sv arl_secded_dec.sv arl_scrub_port.sv arl_scrubbed_1r1w.sv arl_spare_alloc_fifo.sv arl_spare_alloc_blocks.sv arl_spare_alloc.sv arl_formal_code_check.sv arl_formal_ram_words.sv arl_formal_alloc.sv
prep -flatten -top arl_formal_alloc
opt_clean -purge
select -assert-none t:$check r:FLAVOR=assert %i a:proof_part=blocks %d a:proof_part=fifos %d a:proof_part=lists %d a:proof_part=words %d a:proof_part=retry %d
prove_blocks: chformal -assert -delay 1 t:$check a:proof_part=blocks %d
prove_blocks: chformal -assert -assert2assume t:$check a:proof_part=blocks %d
prove_fifos: chformal -assert -delay 1 t:$check a:proof_part=fifos %d
prove_fifos: chformal -assert -assert2assume t:$check a:proof_part=fifos %d
prove_lists: chformal -assert -delay 1 t:$check a:proof_part=lists %d
prove_lists: chformal -assert -assert2assume t:$check a:proof_part=lists %d
prove_words: chformal -assert -delay 1 t:$check a:proof_part=words %d
prove_words: chformal -assert -assert2assume t:$check a:proof_part=words %d
prove_retry: chformal -assert -delay 1 t:$check a:proof_part=retry %d
prove_retry: chformal -assert -assert2assume t:$check a:proof_part=retry %d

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
dv/formal/arl_formal_code_check.sv
dv/formal/arl_formal_ram_words.sv
dv/formal/arl_formal_alloc.sv
