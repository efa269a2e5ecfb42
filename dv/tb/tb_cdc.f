../../rtl/dsg_srv_pkg.sv
../../rtl/dsg_pkg.sv
../../rtl/dsg_sync.sv
../../rtl/dsg_reset_sync.sv
../../rtl/dsg_cdc_fifo.sv
../../rtl/dsg_cdc_bundle.sv
../../rtl/dsg_reset_bridge.sv
dsg_cover_fifo.sv
tb_cdc.sv
