# Grace rule: the update walker head against the slot timing of the stage proofs, with one
# watched spare block, an abstract allocator and an abstract executor
[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -D ARL_FORMAL_SIZE --top arl_formal_grace arl_pkg.sv arl_walk_pkg.sv arl_ctrl_pkg.sv arl_update_walker.sv arl_formal_walker_env.sv arl_formal_grace.sv
prep -flatten -top arl_formal_grace
opt_clean -purge

[files]
rtl/arl_pkg.sv
rtl/arl_walk_pkg.sv
rtl/arl_ctrl_pkg.sv
rtl/arl_update_walker.sv
dv/formal/arl_formal_walker_env.sv
dv/formal/arl_formal_grace.sv
