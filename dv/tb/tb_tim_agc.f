../../rtl/dsg_srv_pkg.sv
../../rtl/dsg_pkg.sv
../../rtl/dsg_loop_track.sv
../../rtl/dsg_acq_table_pkg.sv
../../rtl/dsg_agc_pkg.sv
../../rtl/dsg_tone_corr.sv
../../rtl/dsg_tim.sv
../../rtl/dsg_agc.sv
../../rtl/dsg_agc_sec.sv
dsg_tim_agc_bench.sv
tb_tim_agc.sv
