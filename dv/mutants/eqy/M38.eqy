# M38 against the original dsg_eq_guard.sv

[gold]
read_slang --top dsg_eq_guard rtl/dsg_srv_pkg.sv rtl/dsg_pkg.sv rtl/dsg_eq_guard.sv
prep -top dsg_eq_guard

[gate]
read_slang --top dsg_eq_guard rtl/dsg_srv_pkg.sv rtl/dsg_pkg.sv gate/rtl/dsg_eq_guard.sv
prep -top dsg_eq_guard

[strategy sat]
use sat
depth 5
