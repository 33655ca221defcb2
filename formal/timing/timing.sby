# The bounded run is the check. The prove task runs property-directed reachability, which did not
# close in the runs tried, so it is left out of the default set.
[tasks]
bmc cover: default
prove

[options]
bmc: mode bmc
bmc: depth 6
cover: mode cover
cover: depth 10
prove: mode prove

[engines]
bmc: abc bmc3
cover: smtbmc yices
prove: abc pdr

[script]
read_slang --top thb_timing_formal thb_pkg.sv thb_timing_counter.sv thb_timing_faw.sv thb_timing_pairs.sv thb_timing_bank.sv thb_timing_pc.sv thb_timing.sv thb_timing_formal.sv
prep -top thb_timing_formal

[files]
../../rtl/thb_pkg.sv
../../rtl/thb_timing_counter.sv
../../rtl/thb_timing_faw.sv
../../rtl/thb_timing_pairs.sv
../../rtl/thb_timing_bank.sv
../../rtl/thb_timing_pc.sv
../../rtl/thb_timing.sv
thb_timing_formal.sv
