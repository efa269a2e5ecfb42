# M27 against the original dsg_sbuf.sv

# Keep the record queue, the memories and the RAM wrappers as black boxes,
# because both copies use the same files for them. Their inputs
# are compared, and their outputs are shared by both copies, which is sound
# because equal inputs give equal outputs. The RAM wrappers are read with the
# ports of the proof stand-ins.
[gold]
read_slang --blackboxed-module dsg_sbuf_recq --blackboxed-module dsg_sbuf_mem --blackboxed-module dsg_ram_1rw --blackboxed-module dsg_ram_1r1w --top dsg_sbuf rtl/dsg_srv_pkg.sv rtl/dsg_pkg.sv dv/formal/ram_stub.sv rtl/dsg_sbuf_recq.sv rtl/dsg_sbuf_order.sv rtl/dsg_sbuf_sched.sv rtl/dsg_sbuf_mem.sv rtl/dsg_sbuf.sv
prep -top dsg_sbuf
memory_map

[gate]
read_slang --blackboxed-module dsg_sbuf_recq --blackboxed-module dsg_sbuf_mem --blackboxed-module dsg_ram_1rw --blackboxed-module dsg_ram_1r1w --top dsg_sbuf rtl/dsg_srv_pkg.sv rtl/dsg_pkg.sv dv/formal/ram_stub.sv rtl/dsg_sbuf_recq.sv rtl/dsg_sbuf_order.sv rtl/dsg_sbuf_sched.sv rtl/dsg_sbuf_mem.sv gate/rtl/dsg_sbuf.sv
prep -top dsg_sbuf
memory_map

[strategy sat]
use sat
depth 5
