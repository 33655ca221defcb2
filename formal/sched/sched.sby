# Formal size: pseudo-channel 0 with 4 banks and 8-entry queues, eight ROB and WDB slots, two rows
# and two line columns. Issue, blocks and the WDB level are free inputs, so no timing window of the
# device bounds the trace. The depth of 9 cycles holds two requests to one line through the
# insertion, ready, pick and candidate stages, the two column commands of the first and the wake-up
# of the second, which is the shortest trace that can break line order. The prove task adds the
# invariants that tie the queues to the request table and runs k-induction at k = 4, which covers
# the ready, pick and candidate registers. It does not decide within the limit, so it is not a
# default task.
[tasks]
bmc default
cover default
prove

[options]
timeout 600
bmc: mode bmc
bmc: depth 9
cover: mode cover
cover: depth 12
prove: mode prove
prove: depth 4

[engines]
smtbmc bitwuzla

[script]
bmc: read_slang -D FORMAL -D SYNTHESIS --top thb_sched_formal thb_pkg.sv thb_sched_oldest.sv thb_sched_cross.sv thb_sched_queue.sv thb_sched_queues.sv thb_sched_insert.sv thb_sched_mode.sv thb_sched_stage.sv thb_sched_pick.sv thb_sched.sv thb_sched_formal.sv
cover: read_slang -D FORMAL -D SYNTHESIS --top thb_sched_formal thb_pkg.sv thb_sched_oldest.sv thb_sched_cross.sv thb_sched_queue.sv thb_sched_queues.sv thb_sched_insert.sv thb_sched_mode.sv thb_sched_stage.sv thb_sched_pick.sv thb_sched.sv thb_sched_formal.sv
prove: read_slang -D FORMAL -D SYNTHESIS -D SCHED_INVARIANTS --top thb_sched_formal thb_pkg.sv thb_sched_oldest.sv thb_sched_cross.sv thb_sched_queue.sv thb_sched_queues.sv thb_sched_insert.sv thb_sched_mode.sv thb_sched_stage.sv thb_sched_pick.sv thb_sched.sv thb_sched_formal.sv
prep -top thb_sched_formal

[files]
../../rtl/thb_pkg.sv
../../rtl/thb_sched_oldest.sv
../../rtl/thb_sched_cross.sv
../../rtl/thb_sched_queue.sv
../../rtl/thb_sched_queues.sv
../../rtl/thb_sched_insert.sv
../../rtl/thb_sched_mode.sv
../../rtl/thb_sched_stage.sv
../../rtl/thb_sched_pick.sv
../../rtl/thb_sched.sv
thb_sched_formal.sv
