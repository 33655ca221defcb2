# Formal size: 4 banks. The timing registers are free within the register rules at a narrowed
# range: tRAS, tCCD, tRTP, WL, tWR, tRP, tRFC and tRREFD of 2 or 3 slots, TREFI and tRFCSB
# free, POSTPONE of 1 to 8, PULL_IN of 0 to 15, PD_IDLE and SR_IDLE of 0 to 3. Every TEMP_RATE
# code is free and held, and gives an interval at or above a held floor that is larger than U.
# In per-bank mode tRFCSB + 2 is at most (NUM_BANKS - 1) times the floor, and SR_EN and SR_REQ
# stay 0 unless max(E - 1, 4) + U is at most POSTPONE times the floor (E the larger of tRP and
# tRFC, or of tRP and tRFCSB in per-bank mode). The locked registers and REF_EN are held, TEMP
# and the other live registers are free. Scheduler ACTs are free
# in every cycle unless the unit's ACT hold stops them. A REFSB is granted only at tRREFD from
# the last ACT or REFSB of its pseudo-channel and at tRFCSB from the last REFSB to its bank.
#
# The debt limits and the per-bank round are checked by k-induction, at k = 16 cycles at the
# reference size (U of 31 slots) and k = 23 with free registers (U of at most 37 slots). The
# window holds the U slots after the tick that makes a unit urgent, which k = 12 does not,
# and the invariants of the harness carry the rest, the REFSB history among them. debt_bmc
# checks the debt limits and the round alone from reset, for a search on a changed round rule.
[tasks]
prove default
cover default
prove_free
debt_bmc

[options]
prove: mode prove
prove: depth 16
prove_free: mode prove
prove_free: depth 23
cover: mode cover
cover: depth 20
debt_bmc: mode bmc
debt_bmc: depth 110
prove: timeout 600
prove_free: timeout 1200
cover: timeout 600
cover: vcd off
debt_bmc: timeout 3000

[engines]
prove: smtbmc bitwuzla
prove_free: smtbmc bitwuzla
cover: smtbmc bitwuzla
debt_bmc: abc bmc3

[script]
prove: read_slang -D REFERENCE_SIZE --top thb_refresh_formal thb_pkg.sv thb_refresh_pc.sv thb_refresh_power.sv thb_refresh.sv thb_refresh_formal_unit.sv thb_refresh_formal.sv
cover: read_slang -D REFERENCE_SIZE --top thb_refresh_formal thb_pkg.sv thb_refresh_pc.sv thb_refresh_power.sv thb_refresh.sv thb_refresh_formal_unit.sv thb_refresh_formal.sv
prove_free: read_slang --top thb_refresh_formal thb_pkg.sv thb_refresh_pc.sv thb_refresh_power.sv thb_refresh.sv thb_refresh_formal_unit.sv thb_refresh_formal.sv
debt_bmc: read_slang -D DEBT_ONLY -D BUG_SEARCH --top thb_refresh_formal thb_pkg.sv thb_refresh_pc.sv thb_refresh_power.sv thb_refresh.sv thb_refresh_formal_unit.sv thb_refresh_formal.sv
prep -top thb_refresh_formal

[files]
../../rtl/thb_pkg.sv
../../rtl/thb_refresh_pc.sv
../../rtl/thb_refresh_power.sv
../../rtl/thb_refresh.sv
thb_refresh_formal_unit.sv
thb_refresh_formal.sv
