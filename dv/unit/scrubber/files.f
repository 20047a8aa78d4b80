// Every task is compiled as a function of its own, which Verilator reports as impure
-Wno-IMPURE
rtl/arl_pkg.sv
rtl/arl_secded_pkg.sv
rtl/arl_secded_enc.sv
rtl/arl_secded_dec.sv
rtl/arl_scrub_port.sv
rtl/arl_scrub_hold.sv
rtl/arl_scrubber.sv
dv/checkers/arl_scrubber_checker.sv
dv/checkers/arl_scrub_hold_checker.sv
dv/checkers/arl_scrubber_bind.sv
dv/unit/scrubber/arl_tb_scrubber.sv
