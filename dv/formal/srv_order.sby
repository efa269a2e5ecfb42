# Servo results: one per taken or refused gate, in gate order, none for an
# ignored gate, and the unit idle only after its result is sent. The datapath
# submodules are cut at their outputs, which are free in every clock.

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 60

[engines]
prove: abc pdr
cover: smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS --top srv_order_formal dsg_pkg.sv dsg_srv_table_pkg.sv dsg_srv_pkg.sv dsg_srv_nco.sv dsg_srv_dft.sv dsg_srv_cordic.sv dsg_srv_sym.sv dsg_srv_burst.sv dsg_srv_result.sv dsg_srv.sv dsg_srv_order_check.sv srv_order_formal.sv
prep -top srv_order_formal
cutpoint w:dut.pre_sample w:dut.pre_pos w:dut.pre_gate w:dut.dly_sample w:dut.dly_pos w:dut.dly_gate
cutpoint w:dut.sum_i w:dut.sum_q w:dut.dft_done w:dut.dft_tag w:dut.win_close
cutpoint w:dut.cordic_valid w:dut.cordic_mag w:dut.cordic_angle w:dut.cordic_tag
cutpoint w:dut.sam_found w:dut.sam_missed w:dut.sam_pos w:dut.sam_valid w:dut.track w:dut.track_valid w:dut.wedge w:dut.wedge_valid
cutpoint w:dut.burst w:dut.burst_valid w:dut.burst_first w:dut.burst_end w:dut.burst_arm w:dut.burst_tag
opt_clean
async2sync
stat

[files]
../../rtl/dsg_pkg.sv
../../rtl/dsg_srv_table_pkg.sv
../../rtl/dsg_srv_pkg.sv
../../rtl/dsg_srv_nco.sv
../../rtl/dsg_srv_dft.sv
../../rtl/dsg_srv_cordic.sv
../../rtl/dsg_srv_sym.sv
../../rtl/dsg_srv_burst.sv
../../rtl/dsg_srv_result.sv
../../rtl/dsg_srv.sv
../tb/dsg_srv_order_check.sv
srv_order_formal.sv
