# Zone set changes only at set_load, and set_load only after an idle clock.
# Unbounded proof by k-induction.

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang --top regs_set_formal dsg_srv_pkg.sv dsg_pkg.sv dsg_regs_chan.sv regs_set_formal.sv
prep -top regs_set_formal

[files]
../../rtl/dsg_srv_pkg.sv
../../rtl/dsg_pkg.sv
../../rtl/dsg_regs_chan.sv
regs_set_formal.sv
