# Formal size: the register file alone, every register written by a free APB master within the
# protocol, the status, done and result inputs from the rest of the sequencer free in every cycle.
#
# A HARD_REPAIR command reaches flow control only when the APB write before its CMD write was the
# arm key, proved by k-induction at k = 5 cycles. STATUS.ARMED follows the key by an assertion of
# its own, so the step needs only the CMD write, its completion and the command that follows, and
# the base case of 5 cycles holds a whole write after reset.
#
# The register file's own concurrent assertions are beyond the formal front end, so the harness
# and the arm monitor are read first with a box of the probe's ports, and the register file is
# then read in the box's place without its assertions.
[tasks]
prove default

[options]
mode prove
depth 5
timeout 120

[engines]
smtbmc yices

[script]
read_slang -D FORMAL --empty-blackboxes --top thb_lane_arm_formal thb_lane_pkg.sv thb_lane_arm_probe_box.sv thb_lane_arm_monitor.sv thb_lane_arm_formal.sv
delete =thb_lane_arm_probe
read_slang --ignore-assertions -D SYNTHESIS --top thb_lane_arm_probe thb_lane_pkg.sv thb_lane_regs.sv thb_lane_arm_probe.sv
prep -top thb_lane_arm_formal
chformal -remove */u_arm_monitor.arm_hard_wir */u_arm_monitor.arm_program

[files]
../../rtl/thb_lane_pkg.sv
../../rtl/thb_lane_regs.sv
../../dv/sva/thb_lane_arm_monitor.sv
thb_lane_arm_probe_box.sv
thb_lane_arm_probe.sv
thb_lane_arm_formal.sv
