../../rtl/dsg_srv_pkg.sv
../../rtl/dsg_pkg.sv
../../rtl/dsg_det_pkg.sv
../../rtl/dsg_det_bmu.sv
../../rtl/dsg_det_acs.sv
../../rtl/dsg_det_sova.sv
../../rtl/dsg_det_stats.sv
../../rtl/dsg_det_update.sv
../../rtl/dsg_det_set.sv
../../rtl/dsg_det_engine.sv
../../rtl/dsg_det.sv
dsg_cover_det.sv
tb_det.sv
