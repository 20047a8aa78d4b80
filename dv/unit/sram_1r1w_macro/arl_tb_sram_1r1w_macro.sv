// sram_1r1w unit test on the ASAP7 macro build of the wrapper
module arl_tb_sram_1r1w_macro;

  arl_tb_sram_1r1w u_test ();

endmodule
