# Pass controls of the update walker head towards the allocator
[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -D ARL_FORMAL_SIZE --top arl_formal_walker arl_pkg.sv arl_walk_pkg.sv arl_ctrl_pkg.sv arl_update_walker.sv arl_formal_walker_env.sv arl_formal_walker.sv
prep -flatten -top arl_formal_walker
opt_clean -purge

[files]
rtl/arl_pkg.sv
rtl/arl_walk_pkg.sv
rtl/arl_ctrl_pkg.sv
rtl/arl_update_walker.sv
dv/formal/arl_formal_walker_env.sv
dv/formal/arl_formal_walker.sv
