// sram_sp unit test on the ASAP7 macro build of the wrapper
module arl_tb_sram_sp_macro;

  arl_tb_sram_sp u_test ();

endmodule
