--timescale 1ps/1ps
-f rtl/thb.f
-f rtl/models.f
dv/sva/thb_timing_monitor.sv
dv/sva/thb_timing_ref.sv
dv/sva/thb_timing_check.sv
dv/sva/thb_timing_invariants.sv
dv/sva/thb_props.sv
+incdir+dv/tb
dv/tb/tb_pkg.sv
dv/tb/tb_rules_pkg.sv
dv/tb/tb_order_pkg.sv
dv/tb/tb_if.sv
dv/tb/tb_env_pkg.sv
dv/tb/tb_phy.sv
dv/tb/tb_checker.sv
dv/tb/tb_cover.sv
dv/tb/tb.sv
