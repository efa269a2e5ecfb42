# Servo symbol stage: the delayed gate is low from a reset to the first clear,
# and stays low from its fall in the symbol path to the next clear. The
# samples, the DFT sums, the CORDIC results and the symbol stage's products,
# sums and threshold are cut and free in every clock. Every valid, window and
# gate pipeline is kept, because a wedge that ended early on a free SAM miss
# or burst would let the previous preamble start the symbol path too soon.
# The proof is k-induction over the rule and the harness's own checks on the
# gate bits, the window results in flight and the symbol stage.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 70

[engines]
prove: smtbmc yices
cover: smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS --top srv_sym_gate_formal dsg_pkg.sv dsg_srv_table_pkg.sv dsg_srv_pkg.sv dsg_srv_nco.sv dsg_srv_dft.sv dsg_srv_cordic.sv dsg_srv_sym.sv dsg_srv_burst.sv dsg_srv_result.sv dsg_srv.sv srv_sym_gate_formal.sv
prep -top srv_sym_gate_formal
cutpoint w:dut.pre_sample w:dut.dly_sample w:dut.sum_i w:dut.sum_q w:dut.cordic_mag w:dut.cordic_angle
cutpoint w:dut.u_sym.prod w:dut.u_sym.tree_part w:dut.u_sym.done_sum w:dut.u_sym.weak_piece w:dut.u_sym.weak_part w:dut.u_sym.thr w:dut.u_sym.thr_neg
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
srv_sym_gate_formal.sv
