# Formal size: 4 banks, tRAS, tCCD, tRTP, WL, tWR, tRP, tRFC and tRREFD of 2 slots, TREFI of 32
# slots in all-bank mode and 128 in per-bank mode, TEMP rates of 0.25, 0.5 and 1, so refresh
# intervals of 32, 64 and 128 slots, POSTPONE of 1 or 2, PULL_IN of 0 or 1, PD_IDLE and SR_IDLE
# of 0 to 3. The locked registers and REF_EN are held, TEMP and the live registers are free.
# Scheduler ACTs are free in every cycle unless the unit's ACT hold stops them, and a REFSB is
# granted only at tRREFD from the last ACT of its pseudo-channel, so ACTs in every cycle stand
# for ACTs spaced closer than tRREFD.
#
# The debt limits and the per-bank round are proved by k-induction at k = 20 cycles. At formal
# size U is 31 slots, so 20 cycles hold the tick that makes a unit urgent and the refresh that
# must follow within U, and the invariants of the harness carry the rest.
[tasks]
prove default
cover default

[options]
prove: mode prove
prove: depth 20
cover: mode cover
cover: depth 20
timeout 300

[engines]
smtbmc yices

[script]
read_slang --top thb_refresh_formal thb_pkg.sv thb_refresh_pc.sv thb_refresh_power.sv thb_refresh.sv thb_refresh_formal_unit.sv thb_refresh_formal.sv
prep -top thb_refresh_formal

[files]
../../rtl/thb_pkg.sv
../../rtl/thb_refresh_pc.sv
../../rtl/thb_refresh_power.sv
../../rtl/thb_refresh.sv
thb_refresh_formal_unit.sv
thb_refresh_formal.sv
