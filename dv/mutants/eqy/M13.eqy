# M13 against the original dsg_det_bmu.sv

[gold]
read_slang --top dsg_det_bmu rtl/dsg_srv_pkg.sv rtl/dsg_pkg.sv rtl/dsg_det_pkg.sv rtl/dsg_det_bmu.sv
prep -top dsg_det_bmu

# Split the pipeline arrays into registers
memory_map

[gate]
read_slang --top dsg_det_bmu rtl/dsg_srv_pkg.sv rtl/dsg_pkg.sv rtl/dsg_det_pkg.sv gate/rtl/dsg_det_bmu.sv
prep -top dsg_det_bmu
memory_map

[strategy sat]
use sat
depth 5
