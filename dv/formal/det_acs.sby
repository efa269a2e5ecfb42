[tasks]
prove

[options]
prove: mode prove

[engines]
prove: abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS --top det_acs_formal dsg_srv_pkg.sv dsg_pkg.sv dsg_det_pkg.sv dsg_det_acs.sv det_acs_formal.sv
prep -top det_acs_formal
async2sync

[files]
../../rtl/dsg_srv_pkg.sv
../../rtl/dsg_pkg.sv
../../rtl/dsg_det_pkg.sv
../../rtl/dsg_det_acs.sv
det_acs_formal.sv
