../../rtl/dsg_srv_table_pkg.sv
../../rtl/dsg_srv_pkg.sv
../../rtl/dsg_pkg.sv
../../rtl/dsg_ram_1rw.sv
../../rtl/dsg_sync.sv
../../rtl/dsg_reset_sync.sv
../../rtl/dsg_cdc_bundle.sv
../../rtl/dsg_reset_bridge.sv
../../rtl/dsg_regs_srv.sv
../../rtl/dsg_regs_ext.sv
../../rtl/dsg_regs_host.sv
../../rtl/dsg_regs_chan.sv
../../rtl/dsg_regs.sv
dsg_cover_regs.sv
tb_regs.sv
