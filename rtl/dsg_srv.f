dsg_srv_table_pkg.sv
dsg_srv_pkg.sv
dsg_pkg.sv
dsg_srv_nco.sv
dsg_srv_dft.sv
dsg_srv_cordic.sv
dsg_srv_sym.sv
dsg_srv_burst.sv
dsg_srv_result.sv
dsg_srv.sv
