# M28 against the original dsg_ldpc_wb.sv

# Keep the rotators as black boxes, because both copies use the same file for
# them. Their inputs are compared, and their outputs are shared by both
# copies, which is sound because equal inputs give equal outputs.
[gold]
read_slang --blackboxed-module dsg_ldpc_rotate --top dsg_ldpc_wb rtl/dsg_srv_pkg.sv rtl/dsg_pkg.sv rtl/dsg_code_pkg.sv rtl/dsg_ldpc_rotate.sv rtl/dsg_ldpc_wb.sv
prep -top dsg_ldpc_wb

[gate]
read_slang --blackboxed-module dsg_ldpc_rotate --top dsg_ldpc_wb rtl/dsg_srv_pkg.sv rtl/dsg_pkg.sv rtl/dsg_code_pkg.sv rtl/dsg_ldpc_rotate.sv gate/rtl/dsg_ldpc_wb.sv
prep -top dsg_ldpc_wb

[strategy sat]
use sat
depth 5
