rtl/arl_pkg.sv
rtl/arl_secded_pkg.sv
rtl/arl_secded_enc.sv
rtl/arl_secded_dec.sv
dv/unit/secded/arl_tb_secded.sv
