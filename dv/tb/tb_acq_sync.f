../../rtl/dsg_srv_pkg.sv
../../rtl/dsg_pkg.sv
../../rtl/dsg_acq_table_pkg.sv
../../rtl/dsg_acq_sync.sv
../../rtl/dsg_acq.sv
dsg_cover_acq.sv
dsg_acq_bench.sv
tb_acq_sync.sv
