# Formal size: 4 banks, 8-entry queues, IDs of 2 bits, at most three read and three write bursts
# of one or two beats in a run, a back end that returns each line 3 cycles after taking it.
#
# bmc checks that every burst is answered at most once, to its own ID and in its own order. Its
# depth of 12 cycles holds a two-beat read from the AR handshake to its last R beat: the address
# register, the split of two lines, the 3-cycle back end, the R register and two beats.
#
# bound checks the response time of the interface specification with the back end at D = 3, so
# 6 + 3 + 4n cycles for a read and 6 + 4n for a write. Its depth of 20 cycles reaches the limit of
# a lone burst of one beat (13 cycles for a read, 10 for a write) and of a lone two-beat read (17),
# not the limits of three bursts in flight (up to 33). The steps before 12 cannot reach a limit and
# are skipped. It is not a default task, because its step 13 alone takes longer than the time
# limit.
[tasks]
bmc default
bound
cover default
prove

[options]
bmc: mode bmc
bmc: depth 12
bound: mode bmc
bound: depth 20
bound: skip 12
cover: mode cover
cover: depth 14
prove: mode prove
prove: depth 8
# fe_bmc took 528 s on an otherwise idle machine, so this job gets more room than the others
timeout 900

[engines]
smtbmc bitwuzla

[script]
read_slang --ignore-assertions -D FORMAL -D SYNTHESIS --top thb_axi_fe_formal thb_pkg.sv fakeregfile_32x46.sv fakeregfile_64x64.sv thb_ram_1r1w.sv thb_fe_fifo.sv thb_fe_burst_queue.sv thb_fe_beat.sv thb_fe_map.sv thb_fe_rd.sv thb_fe_rob.sv thb_fe_wdb.sv thb_fe_wr.sv thb_axi_fe.sv thb_axi_fe_formal.sv
~bound: read_verilog -formal thb_axi_fe_check.v
bound: read_verilog -formal -DFAIR thb_axi_fe_check.v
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
