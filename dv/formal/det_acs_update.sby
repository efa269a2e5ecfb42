[tasks]
prove

[options]
prove: mode prove
prove: depth 1

[engines]
prove: smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS --top det_acs_update_formal dsg_srv_pkg.sv dsg_pkg.sv dsg_det_pkg.sv dsg_det_update.sv det_acs_update_formal.sv
prep -top det_acs_update_formal

[files]
../../rtl/dsg_srv_pkg.sv
../../rtl/dsg_pkg.sv
../../rtl/dsg_det_pkg.sv
../../rtl/dsg_det_update.sv
det_acs_update_formal.sv
