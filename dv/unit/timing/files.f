// top: thb_timing_tb
rtl/thb_pkg.sv
rtl/thb_timing_delays.sv
rtl/thb_timing_counter.sv
rtl/thb_timing_channel.sv
rtl/thb_timing_faw.sv
rtl/thb_timing_bank.sv
rtl/thb_timing_pc.sv
dv/sva/thb_timing_ref.sv
dv/sva/thb_timing_check.sv
dv/sva/thb_timing_monitor.sv
dv/sva/thb_timing_invariants.sv
rtl/thb_timing_pairs.sv
rtl/thb_timing.sv
dv/unit/timing/thb_timing_model_pkg.sv
dv/unit/timing/thb_timing_tb.sv
