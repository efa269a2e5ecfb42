# M46 against the original dsg_srv_sym.sv, with the delayed gate and the clear
# that the servo unit gives the stage

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS --top srv_sym_miter dsg_pkg.sv dsg_srv_pkg.sv dsg_srv_sym.sv dsg_srv_sym_mutant.sv srv_sym_miter.sv
prep -top srv_sym_miter
async2sync

[files]
rtl/dsg_pkg.sv
rtl/dsg_srv_pkg.sv
rtl/dsg_srv_sym.sv
dsg_srv_sym_mutant.sv gate/rtl/dsg_srv_sym.sv
dv/mutants/sby/srv_sym_miter.sv
