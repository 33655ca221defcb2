[tasks]
bmc default
cover default
prove

[options]
bmc: mode bmc
bmc: depth 9
cover: mode cover
cover: depth 12
prove: mode prove
prove: depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS --top thb_sched_formal thb_pkg.sv thb_sched_oldest.sv thb_sched_queue.sv thb_sched.sv thb_sched_formal.sv
prep -top thb_sched_formal

[files]
../../rtl/thb_pkg.sv
../../rtl/thb_sched_oldest.sv
../../rtl/thb_sched_queue.sv
../../rtl/thb_sched.sv
thb_sched_formal.sv
