-f rtl/arl_top.f
+incdir+dv/tb
dv/checkers/arl_axi_manager_checker.sv
dv/checkers/arl_cmd_fetch_checker.sv
dv/checkers/arl_cmd_proc_checker.sv
dv/checkers/arl_fifo_checker.sv
dv/checkers/arl_fixed_level_checker.sv
dv/checkers/arl_walk_stage_checker.sv
dv/checkers/arl_key_front_end_checker.sv
dv/checkers/arl_nh_resolver_checker.sv
dv/checkers/arl_regs_checker.sv
dv/checkers/arl_scrubber_checker.sv
dv/checkers/arl_scrub_hold_checker.sv
dv/checkers/arl_scrubber_bind.sv
dv/checkers/arl_result_fifo_checker.sv
dv/checkers/arl_slot_scheduler_checker.sv
dv/checkers/arl_spare_level_checker.sv
dv/checkers/arl_spare_mem_checker.sv
dv/checkers/arl_spare_page_port_checker.sv
dv/checkers/arl_spare_write_queue_checker.sv
dv/checkers/arl_spare_tw_queue_checker.sv
dv/checkers/arl_spare_walk_checker.sv
dv/checkers/arl_spare_alloc_checker.sv
dv/checkers/arl_sram_1r1w_checker.sv
dv/checkers/arl_sram_sp_checker.sv
dv/checkers/arl_tw_buffer_checker.sv
dv/checkers/arl_vrf_stats_checker.sv
dv/checkers/arl_update_walker_checker.sv
dv/checkers/arl_cmd_exec_checker.sv
dv/checkers/arl_spare_node_edit_checker.sv
dv/checkers/arl_walk_stage_cover_checker.sv
dv/checkers/arl_alloc_neighbour_checker.sv
dv/checkers/arl_lookup_grace_checker.sv
dv/checkers/arl_spare_write_order_checker.sv
dv/checkers/arl_spare_walk_timing_checker.sv
dv/tb/arl_tb_pkg.sv
dv/tb/arl_tb_ecc_pkg.sv
dv/tb/arl_tb_axi_mem.sv
dv/tb/arl_tb_peer_manager.sv
dv/tb/arl_tb_cpu.sv
dv/tb/arl_tb_traffic.sv
dv/tb/arl_tb_consumer.sv
dv/tb/arl_tb_scoreboard.sv
dv/tb/arl_tb_port_checker.sv
dv/tb/arl_tb_top.sv
dv/tb/arl_tb_binds.sv
