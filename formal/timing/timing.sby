# Formal size: 4 banks, two row and two column candidates of free commands, RL, WL, tRCD, tRP, tRAS,
# tRC, tRRD, tCCD, tWTR, tRTW, tWR, tRTP, tRREFD, tXP, tCKE and tMRD of 2 to 4 slots, tFAW, tRFC,
# tRFCSB and tXS of 2 to 8 slots, all held from an arbitrary value.
#
# prove is a k-induction at k = 1. The invariants of thb_timing_invariants tie every wait, ok bit,
# tFAW ring entry and derived delay of the engine to the ages of the timing table monitor, so the
# step closes in one cycle and the proof holds for every cycle, not only for a window from reset.
# Every state that the step starts from satisfies the invariants, and the base case starts from
# reset, so a bounded task adds nothing.
# cover shows that the harness reaches the interesting cases, which also shows that the
# constraints leave the proof something to check.
[tasks]
prove default
cover default

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 10
timeout 900

# The induction step decides in bitwuzla and does not finish in yices.
[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS --top thb_timing_formal thb_pkg.sv thb_timing_delays.sv thb_timing_counter.sv thb_timing_channel.sv thb_timing_faw.sv thb_timing_pairs.sv thb_timing_bank.sv thb_timing_pc.sv thb_timing.sv thb_timing_monitor.sv thb_timing_invariants.sv thb_timing_formal.sv
prep -top thb_timing_formal

[files]
../../rtl/thb_pkg.sv
../../rtl/thb_timing_delays.sv
../../rtl/thb_timing_counter.sv
../../rtl/thb_timing_channel.sv
../../rtl/thb_timing_faw.sv
../../rtl/thb_timing_pairs.sv
../../rtl/thb_timing_bank.sv
../../rtl/thb_timing_pc.sv
../../rtl/thb_timing.sv
../../dv/sva/thb_timing_monitor.sv
../../dv/sva/thb_timing_invariants.sv
thb_timing_formal.sv
