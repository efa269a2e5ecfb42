../../rtl/dsg_srv_pkg.sv
../../rtl/dsg_pkg.sv
../../rtl/dsg_sync.sv
../../rtl/dsg_cdc_fifo.sv
../../rtl/dsg_fmt_chan.sv
../../rtl/dsg_fmt_host.sv
../../rtl/dsg_fmt.sv
dsg_cover_fifo.sv
dsg_cover_fmt.sv
tb_fmt.sv
