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

# Prove the slot descriptors with abc pdr alone, which takes less than half
# the time that sat needs to encode each of them.
[strategy pdr]
use sby
engine abc pdr
pin dsg_sbuf.u_sched.slot_desc.0
pin dsg_sbuf.u_sched.slot_desc.4
pin dsg_sbuf.u_sched.slot_desc.10
pin dsg_sbuf.u_sched.slot_desc.11
pin dsg_sbuf.u_sched.slot_desc.15
pin dsg_sbuf.u_sched.slot_desc.19
pin dsg_sbuf.u_sched.slot_desc.20
pin dsg_sbuf.u_sched.slot_desc.21
pin dsg_sbuf.u_sched.slot_desc.25
pin dsg_sbuf.u_sched.slot_desc.29
pin dsg_sbuf.u_sched.slot_desc.33
pin dsg_sbuf.u_sched.slot_desc.37
pin dsg_sbuf.u_sched.slot_desc.49
pin dsg_sbuf.u_sched.slot_desc.56
pin dsg_sbuf.u_sched.slot_desc.63
pin dsg_sbuf.u_sched.slot_desc.70
pin dsg_sbuf.u_sched.slot_desc.77
pin dsg_sbuf.u_sched.slot_desc.84
pin dsg_sbuf.u_sched.slot_desc.91
pin dsg_sbuf.u_sched.slot_desc.100
pin dsg_sbuf.u_sched.slot_desc.105
pin dsg_sbuf.u_sched.slot_desc.111
pin dsg_sbuf.u_sched.slot_desc.117
pin dsg_sbuf.u_sched.slot_desc.123
pin dsg_sbuf.u_sched.slot_desc.124
pin dsg_sbuf.u_sched.slot_desc.129
pin dsg_sbuf.u_sched.slot_desc.137
pin dsg_sbuf.u_sched.slot_desc.141
pin dsg_sbuf.u_sched.slot_desc.145
pin dsg_sbuf.u_sched.slot_desc.148
pin dsg_sbuf.u_sched.slot_desc.152
pin dsg_sbuf.u_sched.slot_desc.156
pin dsg_sbuf.u_sched.slot_desc.157
pin dsg_sbuf.u_sched.slot_desc.158
pin dsg_sbuf.u_sched.slot_desc.162
pin dsg_sbuf.u_sched.slot_desc.166
pin dsg_sbuf.u_sched.slot_desc.170
pin dsg_sbuf.u_sched.slot_desc.174
pin dsg_sbuf.u_sched.slot_desc.186
pin dsg_sbuf.u_sched.slot_desc.193
pin dsg_sbuf.u_sched.slot_desc.200
pin dsg_sbuf.u_sched.slot_desc.207
pin dsg_sbuf.u_sched.slot_desc.214
pin dsg_sbuf.u_sched.slot_desc.221
pin dsg_sbuf.u_sched.slot_desc.228
pin dsg_sbuf.u_sched.slot_desc.235
pin dsg_sbuf.u_sched.slot_desc.242
pin dsg_sbuf.u_sched.slot_desc.248
pin dsg_sbuf.u_sched.slot_desc.254
pin dsg_sbuf.u_sched.slot_desc.260
pin dsg_sbuf.u_sched.slot_desc.261
pin dsg_sbuf.u_sched.slot_desc.266
pin dsg_sbuf.u_sched.slot_desc.274
pin dsg_sbuf.u_sched.slot_desc.278
pin dsg_sbuf.u_sched.slot_desc.282
pin dsg_sbuf.u_sched.slot_desc.285
pin dsg_sbuf.u_sched.slot_desc.289
pin dsg_sbuf.u_sched.slot_desc.293
pin dsg_sbuf.u_sched.slot_desc.294
pin dsg_sbuf.u_sched.slot_desc.295
pin dsg_sbuf.u_sched.slot_desc.299
pin dsg_sbuf.u_sched.slot_desc.303
pin dsg_sbuf.u_sched.slot_desc.307
pin dsg_sbuf.u_sched.slot_desc.311
pin dsg_sbuf.u_sched.slot_desc.323
pin dsg_sbuf.u_sched.slot_desc.330
pin dsg_sbuf.u_sched.slot_desc.337
pin dsg_sbuf.u_sched.slot_desc.344
pin dsg_sbuf.u_sched.slot_desc.351
pin dsg_sbuf.u_sched.slot_desc.358
pin dsg_sbuf.u_sched.slot_desc.365
pin dsg_sbuf.u_sched.slot_desc.372
pin dsg_sbuf.u_sched.slot_desc.379
pin dsg_sbuf.u_sched.slot_desc.385
pin dsg_sbuf.u_sched.slot_desc.391
pin dsg_sbuf.u_sched.slot_desc.397
pin dsg_sbuf.u_sched.slot_desc.398
pin dsg_sbuf.u_sched.slot_desc.403
pin dsg_sbuf.u_sched.slot_desc.411
pin dsg_sbuf.u_sched.slot_desc.415
pin dsg_sbuf.u_sched.slot_desc.419
pin dsg_sbuf.u_sched.slot_desc.422
pin dsg_sbuf.u_sched.slot_desc.426
pin dsg_sbuf.u_sched.slot_desc.430
pin dsg_sbuf.u_sched.slot_desc.431
pin dsg_sbuf.u_sched.slot_desc.432
pin dsg_sbuf.u_sched.slot_desc.436
pin dsg_sbuf.u_sched.slot_desc.440
pin dsg_sbuf.u_sched.slot_desc.444
pin dsg_sbuf.u_sched.slot_desc.448
pin dsg_sbuf.u_sched.slot_desc.460
pin dsg_sbuf.u_sched.slot_desc.467
pin dsg_sbuf.u_sched.slot_desc.474
pin dsg_sbuf.u_sched.slot_desc.481
pin dsg_sbuf.u_sched.slot_desc.488
pin dsg_sbuf.u_sched.slot_desc.495
pin dsg_sbuf.u_sched.slot_desc.502
pin dsg_sbuf.u_sched.slot_desc.509
pin dsg_sbuf.u_sched.slot_desc.516
pin dsg_sbuf.u_sched.slot_desc.522
pin dsg_sbuf.u_sched.slot_desc.528
pin dsg_sbuf.u_sched.slot_desc.534
pin dsg_sbuf.u_sched.slot_desc.535
pin dsg_sbuf.u_sched.slot_desc.540
