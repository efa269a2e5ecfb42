# M20 against the original dsg_acq.sv

[gold]
read_slang --top dsg_acq rtl/dsg_srv_pkg.sv rtl/dsg_pkg.sv rtl/dsg_acq_table_pkg.sv rtl/dsg_acq_sync.sv rtl/dsg_acq.sv
prep -top dsg_acq

[gate]
read_slang --top dsg_acq rtl/dsg_srv_pkg.sv rtl/dsg_pkg.sv rtl/dsg_acq_table_pkg.sv rtl/dsg_acq_sync.sv gate/rtl/dsg_acq.sv
prep -top dsg_acq

[strategy sat]
use sat
depth 5
