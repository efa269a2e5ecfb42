../../rtl/dsg_srv_pkg.sv
../../rtl/dsg_pkg.sv
../../rtl/dsg_code_pkg.sv
../../rtl/dsg_sync.sv
../../rtl/dsg_cdc_fifo.sv
../../rtl/dsg_wr_enc.sv
../../rtl/dsg_wr_frame.sv
../../rtl/dsg_wr.sv
dsg_cover_fifo.sv
dsg_cover_wr.sv
tb_wr.sv
