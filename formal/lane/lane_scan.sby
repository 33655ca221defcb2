# Formal size: the scan engine alone, WRCK_HALF of 4 or 5, a WIR of 1 to 4 bits, WDR ops of 1 to 6
# bits and WAIT ops of 1 to 3 WRCK cycles, registers held from an arbitrary value. Ops are free in
# kind, capture and update, one at a time and the next any time after the done of the last, as
# flow control makes them. The WRCK start request is free.
#
# The port rules and the shift count are proved by k-induction at k = 12 cycles. The harness states
# the engine's state against the port monitor's (cycle, counter, queued op, divider and done) as
# invariants, so a window of one WRCK cycle and a little more, 2H + 2 cycles, closes the step.
#
# The engine's own concurrent assertions are beyond the formal front end, so the harness and the
# monitor are read first with a box of the probe's ports, and the probe and the engine are then
# read in the box's place without their assertions.
[tasks]
prove default

[options]
mode prove
depth 12
timeout 120

[engines]
smtbmc yices

[script]
read_slang -D FORMAL --empty-blackboxes --top thb_lane_scan_formal thb_lane_pkg.sv thb_lane_scan_probe_box.sv thb_lane_port_monitor.sv thb_lane_scan_formal.sv
delete =thb_lane_scan_probe
read_slang --ignore-assertions -D SYNTHESIS --top thb_lane_scan_probe thb_lane_pkg.sv thb_sync.sv thb_lane_scan.sv thb_lane_scan_probe.sv
prep -top thb_lane_scan_formal

[files]
../../rtl/thb_lane_pkg.sv
../../rtl/thb_sync.sv
../../rtl/thb_lane_scan.sv
../../dv/sva/thb_lane_port_monitor.sv
thb_lane_scan_probe_box.sv
thb_lane_scan_probe.sv
thb_lane_scan_formal.sv
