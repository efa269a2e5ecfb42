../../rtl/dsg_srv_pkg.sv
../../rtl/dsg_pkg.sv
dsg_fe_model.sv
tb_fe_model.sv
