# Formal size: 4 banks, 8-entry scheduler queues, IDs of 2 bits and bursts of one or two beats.
# THB_FORMAL_SIZE sets the entries of the AR and AW queues, the ROB and the WDB. FE_READS and
# FE_WRITES cap the bursts of each direction in a run. The back end takes line requests and
# returns lines freely, except in bound (below).
#
# prove is a k-induction at k = 1 with 8-entry buffers and up to eight reads and three writes. Its
# assertions are that every burst is answered at most once, to its own ID and in its own order,
# and the invariants that tie the table of open bursts to the AR and AW queues, the ROB, the
# forward buffer, the R and B queues and the WDB (INVARIANTS). Its step takes about 7 minutes of
# one core, and twice that under load, hence the longer time limit.
#
# bmc is the bounded form of the same checks with 4-entry buffers, depth 12. It is not a default
# task, because prove holds for every depth. The cover task reaches the checked cases at 4-entry
# buffers by step 11.
#
# bound checks the response time of the interface specification with 8-entry buffers and one burst
# of each direction in a run. The back end takes a request at the latest in the cycle after it is
# offered and returns each line within D = 3 cycles, and the master never holds RREADY or BREADY
# low for two cycles, so the limits are 13 + 3 + 4n cycles for a read and 6 + 4n for a write. Its
# depth of 28 cycles holds the limit of a two-beat read accepted in cycle 3 (24 cycles) and that of
# a two-beat write.
#
# bound_order is bound with two single-beat reads, so that the younger read's line can overtake
# the older one's, and one write. Its depth of 30 cycles holds the limit of the second read when
# the two AR handshakes are in cycles 3 and 4 (24 cycles). It is not a default task, to save CI
# time.
[tasks]
prove default
bmc
bound default fair
bound_order fair
cover default

[options]
bmc: mode bmc
bmc: depth 12
bound: mode bmc
bound: depth 28
bound_order: mode bmc
bound_order: depth 30
cover: mode cover
cover: depth 14
prove: mode prove
prove: depth 1
prove: timeout 1500
~prove: timeout 600

[engines]
bmc: abc bmc3
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla
bound: abc bmc3
bound_order: abc bmc3

[script]
bmc: read_slang --ignore-assertions -D FORMAL -D SYNTHESIS -D THB_FORMAL_SIZE=4 -D FE_READS=8 -D FE_WRITES=3 --top thb_axi_fe_formal thb_pkg.sv fakeregfile_32x46.sv fakeregfile_64x64.sv thb_ram_1r1w.sv thb_fe_fifo.sv thb_fe_burst_queue.sv thb_fe_beat.sv thb_fe_map.sv thb_fe_rd.sv thb_fe_rob.sv thb_fe_wdb.sv thb_fe_wr.sv thb_axi_fe.sv thb_axi_fe_formal.sv
cover: read_slang --ignore-assertions -D FORMAL -D SYNTHESIS -D THB_FORMAL_SIZE=4 -D FE_READS=8 -D FE_WRITES=3 --top thb_axi_fe_formal thb_pkg.sv fakeregfile_32x46.sv fakeregfile_64x64.sv thb_ram_1r1w.sv thb_fe_fifo.sv thb_fe_burst_queue.sv thb_fe_beat.sv thb_fe_map.sv thb_fe_rd.sv thb_fe_rob.sv thb_fe_wdb.sv thb_fe_wr.sv thb_axi_fe.sv thb_axi_fe_formal.sv
bound: read_slang --ignore-assertions -D FORMAL -D SYNTHESIS -D THB_FORMAL_SIZE=8 -D FE_READS=1 -D FE_WRITES=1 --top thb_axi_fe_formal thb_pkg.sv fakeregfile_32x46.sv fakeregfile_64x64.sv thb_ram_1r1w.sv thb_fe_fifo.sv thb_fe_burst_queue.sv thb_fe_beat.sv thb_fe_map.sv thb_fe_rd.sv thb_fe_rob.sv thb_fe_wdb.sv thb_fe_wr.sv thb_axi_fe.sv thb_axi_fe_formal.sv
bound_order: read_slang --ignore-assertions -D FORMAL -D SYNTHESIS -D THB_FORMAL_SIZE=8 -D FE_READS=2 -D FE_WRITES=1 -D FE_SINGLE_BEAT_READS --top thb_axi_fe_formal thb_pkg.sv fakeregfile_32x46.sv fakeregfile_64x64.sv thb_ram_1r1w.sv thb_fe_fifo.sv thb_fe_burst_queue.sv thb_fe_beat.sv thb_fe_map.sv thb_fe_rd.sv thb_fe_rob.sv thb_fe_wdb.sv thb_fe_wr.sv thb_axi_fe.sv thb_axi_fe_formal.sv
prove: read_slang --ignore-assertions -D FORMAL -D SYNTHESIS -D INVARIANTS -D THB_FORMAL_SIZE=8 -D FE_READS=8 -D FE_WRITES=3 --top thb_axi_fe_formal thb_pkg.sv fakeregfile_32x46.sv fakeregfile_64x64.sv thb_ram_1r1w.sv thb_fe_fifo.sv thb_fe_burst_queue.sv thb_fe_beat.sv thb_fe_map.sv thb_fe_rd.sv thb_fe_rob.sv thb_fe_wdb.sv thb_fe_wr.sv thb_axi_fe.sv thb_axi_fe_formal.sv
prove: read_verilog -formal -DINVARIANTS thb_axi_fe_check.v
bmc: read_verilog -formal thb_axi_fe_check.v
cover: read_verilog -formal thb_axi_fe_check.v
fair: read_verilog -formal -DFAIR thb_axi_fe_check.v
prep -top thb_axi_fe_check
flatten
setundef -undriven -anyseq

[files]
../../rtl/thb_pkg.sv
../../rtl/models/fakeregfile_32x46.sv
../../rtl/models/fakeregfile_64x64.sv
../../rtl/thb_ram_1r1w.sv
../../rtl/thb_fe_fifo.sv
../../rtl/thb_fe_burst_queue.sv
../../rtl/thb_fe_beat.sv
../../rtl/thb_fe_map.sv
../../rtl/thb_fe_rd.sv
../../rtl/thb_fe_rob.sv
../../rtl/thb_fe_wdb.sv
../../rtl/thb_fe_wr.sv
../../rtl/thb_axi_fe.sv
thb_axi_fe_formal.sv
thb_axi_fe_check.v
