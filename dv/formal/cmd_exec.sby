# Releases of the command executor apart from walker commands and table-write slots in flight
[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -D ARL_FORMAL_SIZE --top arl_formal_cmd_exec arl_pkg.sv arl_walk_pkg.sv arl_ctrl_pkg.sv arl_cmd_release.sv arl_cmd_decode.sv arl_cmd_exec.sv arl_formal_cmd_exec.sv
prep -flatten -top arl_formal_cmd_exec
opt_clean -purge

[files]
rtl/arl_pkg.sv
rtl/arl_walk_pkg.sv
rtl/arl_ctrl_pkg.sv
rtl/arl_cmd_release.sv
rtl/arl_cmd_decode.sv
rtl/arl_cmd_exec.sv
dv/formal/arl_formal_cmd_exec.sv
