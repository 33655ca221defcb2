rtl/thb_pkg.sv
rtl/thb_ecc_pkg.sv
rtl/thb_axi_fe.sv
rtl/thb_cmd_capture.sv
rtl/thb_cmd_pack.sv
rtl/thb_cmd_path.sv
rtl/thb_cmd_stage.sv
rtl/thb_ecc.sv
rtl/thb_ecc_secded_dec.sv
rtl/thb_ecc_secded_enc.sv
rtl/thb_fe_beat.sv
rtl/thb_fe_burst_queue.sv
rtl/thb_fe_fifo.sv
rtl/thb_fe_map.sv
rtl/thb_fe_rd.sv
rtl/thb_fe_rob.sv
rtl/thb_fe_wdb.sv
rtl/thb_fe_wr.sv
rtl/thb_init_seq.sv
rtl/thb_ram_1r1w.sv
rtl/thb_refresh.sv
rtl/thb_refresh_pc.sv
rtl/thb_refresh_power.sv
rtl/thb_regs.sv
rtl/thb_sched.sv
rtl/thb_sched_insert.sv
rtl/thb_sched_mode.sv
rtl/thb_sched_oldest.sv
rtl/thb_sched_cross.sv
rtl/thb_sched_pick.sv
rtl/thb_sched_queue.sv
rtl/thb_sched_queues.sv
rtl/thb_sched_stage.sv
rtl/thb_timing.sv
rtl/thb_timing_bank.sv
rtl/thb_timing_channel.sv
rtl/thb_timing_counter.sv
rtl/thb_timing_delays.sv
rtl/thb_timing_faw.sv
rtl/thb_timing_pairs.sv
rtl/thb_timing_pc.sv
rtl/thb_top.sv
