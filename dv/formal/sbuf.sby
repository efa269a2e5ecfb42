[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 20
cover: mode cover
cover: depth 20

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS --top sbuf_formal dsg_srv_pkg.sv dsg_pkg.sv ram_stub.sv dsg_sbuf_recq.sv dsg_sbuf_order.sv dsg_sbuf_sched.sv dsg_sbuf_mem.sv dsg_sbuf.sv sbuf_formal.sv
prep -top sbuf_formal

[files]
../../rtl/dsg_srv_pkg.sv
../../rtl/dsg_pkg.sv
ram_stub.sv
../../rtl/dsg_sbuf_recq.sv
../../rtl/dsg_sbuf_order.sv
../../rtl/dsg_sbuf_sched.sv
../../rtl/dsg_sbuf_mem.sv
../../rtl/dsg_sbuf.sv
sbuf_formal.sv
