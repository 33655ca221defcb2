[tasks]
bmc default
bound
cover default
prove

[options]
bmc: mode bmc
bmc: depth 12
bound: mode bmc
bound: depth 16
bound: skip 13
cover: mode cover
cover: depth 14
prove: mode prove
prove: depth 8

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
