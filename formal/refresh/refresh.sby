# The unit is read inside a wrapper that fixes the proof size and shows the harness the units'
# requests. The prove task did not close in the runs tried, so it is left out of the default set.
[tasks]
bmc cover: default
prove

[options]
bmc: mode bmc
bmc: depth 40
cover: mode cover
cover: depth 20
prove: mode prove

[engines]
bmc: abc bmc3
cover: smtbmc yices
prove: abc pdr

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
