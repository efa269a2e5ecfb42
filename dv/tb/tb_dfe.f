../../rtl/dsg_srv_pkg.sv
../../rtl/dsg_pkg.sv
../../rtl/dsg_loop_track.sv
../../rtl/dsg_dfe.sv
tb_dfe.sv
