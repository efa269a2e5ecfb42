+define+DSG_SMALL_BUILD
../../rtl/dsg_srv_pkg.sv
../../rtl/dsg_pkg.sv
../../rtl/dsg_ram_1rw.sv
../../rtl/dsg_ram_1r1w.sv
../../rtl/dsg_sync.sv
../../rtl/dsg_sbuf_recq.sv
../../rtl/dsg_sbuf_order.sv
../../rtl/dsg_sbuf_sched.sv
../../rtl/dsg_sbuf_mem.sv
../../rtl/dsg_sbuf.sv
dsg_cover_sbuf.sv
tb_sbuf.sv
