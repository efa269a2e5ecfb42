# M39 against the original dsg_loop_track.sv

[gold]
read_slang --top dsg_loop_track rtl/dsg_srv_pkg.sv rtl/dsg_pkg.sv rtl/dsg_loop_track.sv
prep -top dsg_loop_track

[gate]
read_slang --top dsg_loop_track rtl/dsg_srv_pkg.sv rtl/dsg_pkg.sv gate/rtl/dsg_loop_track.sv
prep -top dsg_loop_track

[strategy sat]
use sat
depth 5
