# M22 against the original dsg_eq.sv

[gold]
read_slang --top dsg_eq rtl/dsg_srv_pkg.sv rtl/dsg_pkg.sv rtl/dsg_loop_track.sv rtl/dsg_eq_guard.sv rtl/dsg_eq_erase.sv rtl/dsg_eq.sv
prep -top dsg_eq

[gate]
read_slang --top dsg_eq rtl/dsg_srv_pkg.sv rtl/dsg_pkg.sv rtl/dsg_loop_track.sv rtl/dsg_eq_guard.sv rtl/dsg_eq_erase.sv gate/rtl/dsg_eq.sv
prep -top dsg_eq

# Give up the SAT attempt on a partition after a few seconds and hand it to
# ABC, whose structural hashing merges the identical FIR products of both
# copies that SAT alone does not decide in time
[strategy sat]
use sat
depth 5
timeout 20

[strategy pdr]
use sby
engine abc pdr
