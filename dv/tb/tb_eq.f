../../rtl/dsg_srv_pkg.sv
../../rtl/dsg_pkg.sv
../../rtl/dsg_loop_track.sv
../../rtl/dsg_eq_guard.sv
../../rtl/dsg_eq_erase.sv
../../rtl/dsg_eq_fir.sv
../../rtl/dsg_eq_lms.sv
../../rtl/dsg_eq.sv
dsg_cover_guard.sv
tb_eq.sv
