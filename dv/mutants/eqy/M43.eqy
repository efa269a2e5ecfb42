# M43 against the original dsg_srv_sym.sv, at the ports of dsg_srv from reset

# The mutant changes only the reset value of sam_valid, so both copies of the
# servo unit are flattened and compared whole at its ports. Every internal
# net is left unmatched, so that the proof holds the state of both copies and
# starts from the reset that the harness asserts in the first clock. The reset
# is free in every later clock.
[gold]
read_slang --top srv_reset_formal rtl/dsg_pkg.sv rtl/dsg_srv_table_pkg.sv rtl/dsg_srv_pkg.sv rtl/dsg_srv_nco.sv rtl/dsg_srv_dft.sv rtl/dsg_srv_cordic.sv rtl/dsg_srv_sym.sv rtl/dsg_srv_burst.sv rtl/dsg_srv_result.sv rtl/dsg_srv.sv dv/formal/srv_reset_formal.sv
prep -top srv_reset_formal
flatten

[gate]
read_slang --top srv_reset_formal rtl/dsg_pkg.sv rtl/dsg_srv_table_pkg.sv rtl/dsg_srv_pkg.sv rtl/dsg_srv_nco.sv rtl/dsg_srv_dft.sv rtl/dsg_srv_cordic.sv gate/rtl/dsg_srv_sym.sv rtl/dsg_srv_burst.sv rtl/dsg_srv_result.sv rtl/dsg_srv.sv dv/formal/srv_reset_formal.sv
prep -top srv_reset_formal
flatten

# Match the outputs only
[match *]
gold-match srv_hold
gold-match srv_idle
gold-match res_send
gold-match res
gold-nomatch *
gate-nomatch *

[partition *]
merge *

# Prove from the initial state, not by induction over matched registers
[strategy pdr]
use sby
engine abc pdr
xprop off
