# Formal size: 4 banks, two row and two column candidates of free commands, RL, WL, tRCD, tRP, tRAS,
# tRC, tRRD, tCCD, tWTR, tRTW, tWR, tRTP, tRREFD, tXP, tCKE and tMRD of 2 to 4 slots, tFAW, tRFC,
# tRFCSB and tXS of 2 to 8 slots, all held from an arbitrary value.
#
# The longest rule at formal size is a WRA, its auto-precharge and tRP, WL + 2 + tWR + tRP = 14
# slots or 7 cycles, and the engine registers the delays it derives from the registers in two
# stages. Ten cycles hold both and the cycle of the check, and also two tFAW windows of 8 slots.
# deep checks the first 10 cycles from reset, but does not finish within the time limit (without
# it, 9 cycles passed in 37 minutes on a loaded machine), so the default bmc task stops at 7
# cycles. After the two load cycles that leaves 10 slots of commands, one tFAW window and the rules
# of up to 8 slots, but not the 14-slot WRA to ACT chain or a second tFAW window. prove adds the
# induction step at k = 10, which did not finish either. deep and prove are not default tasks.
[tasks]
bmc default
deep
prove
cover default

[options]
bmc: mode bmc
bmc: depth 7
deep: mode bmc
deep: depth 10
prove: mode prove
prove: depth 10
cover: mode cover
cover: depth 10
timeout 900

# The base case runs faster in bitwuzla and the induction step in yices.
[engines]
prove: smtbmc --basecase bitwuzla
prove: smtbmc --induction yices
~prove: smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS --top thb_timing_formal thb_pkg.sv thb_timing_delays.sv thb_timing_counter.sv thb_timing_channel.sv thb_timing_faw.sv thb_timing_pairs.sv thb_timing_bank.sv thb_timing_pc.sv thb_timing.sv thb_timing_monitor.sv thb_timing_formal.sv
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
thb_timing_formal.sv
