# Every sector leaves within its bound of global iterations.
# prove: passes, runs and records stay within the bound (unbounded, k-induction).
# last_run: no pass or run follows a sector's last allowed run (bounded, depth 24).

[tasks]
prove
last_run

[options]
prove: mode prove
prove: depth 4
last_run: mode bmc
last_run: depth 24

[engines]
prove: smtbmc yices
last_run: smtbmc bitwuzla

[script]
prove: read_slang --top sbuf_iter_formal dsg_srv_pkg.sv dsg_pkg.sv ram_stub.sv dsg_sbuf_recq.sv dsg_sbuf_order.sv dsg_sbuf_sched.sv dsg_sbuf_mem.sv dsg_sbuf.sv sbuf_iter_formal.sv
last_run: read_slang -D ITER_LAST_RUN --top sbuf_iter_formal dsg_srv_pkg.sv dsg_pkg.sv ram_stub.sv dsg_sbuf_recq.sv dsg_sbuf_order.sv dsg_sbuf_sched.sv dsg_sbuf_mem.sv dsg_sbuf.sv sbuf_iter_formal.sv
prep -top sbuf_iter_formal

[files]
../../rtl/dsg_srv_pkg.sv
../../rtl/dsg_pkg.sv
ram_stub.sv
../../rtl/dsg_sbuf_recq.sv
../../rtl/dsg_sbuf_order.sv
../../rtl/dsg_sbuf_sched.sv
../../rtl/dsg_sbuf_mem.sv
../../rtl/dsg_sbuf.sv
sbuf_iter_formal.sv
