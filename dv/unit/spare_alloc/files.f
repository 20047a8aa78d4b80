// Every task is compiled as a function of its own, which Verilator reports as impure
-Wno-IMPURE
+incdir+dv/unit/spare_alloc
rtl/arl_pkg.sv
rtl/arl_walk_pkg.sv
rtl/arl_alloc_pkg.sv
rtl/arl_sram_1r1w.sv
rtl/arl_secded_pkg.sv
rtl/arl_secded_enc.sv
rtl/arl_secded_dec.sv
rtl/arl_scrub_port.sv
rtl/arl_scrubbed_1r1w.sv
rtl/arl_scrub_hold.sv
rtl/arl_spare_alloc_fifo.sv
rtl/arl_spare_alloc_blocks.sv
rtl/arl_spare_alloc.sv
dv/checkers/arl_scrubber_checker.sv
dv/checkers/arl_scrubber_bind.sv
dv/checkers/arl_spare_alloc_checker.sv
dv/unit/spare_alloc/arl_tb_spare_alloc.sv
