# M28 against the original dsg_ldpc_wb.sv

# Keep the rotators as black boxes, because both copies use the same file for
# them. Their inputs are compared, and their outputs are shared by both
# copies, which is sound because equal inputs give equal outputs.

# Split the wide cells before partitioning. The for-loops leave one mux and
# compare chain across all lanes of out_ext and diff, and without the split
# every partition of one lane carries the logic of all of them.
[gold]
read_slang --blackboxed-module dsg_ldpc_rotate --top dsg_ldpc_wb rtl/dsg_srv_pkg.sv rtl/dsg_pkg.sv rtl/dsg_code_pkg.sv rtl/dsg_ldpc_rotate.sv rtl/dsg_ldpc_wb.sv
prep -top dsg_ldpc_wb
splitcells

[gate]
read_slang --blackboxed-module dsg_ldpc_rotate --top dsg_ldpc_wb rtl/dsg_srv_pkg.sv rtl/dsg_pkg.sv rtl/dsg_code_pkg.sv rtl/dsg_ldpc_rotate.sv gate/rtl/dsg_ldpc_wb.sv
prep -top dsg_ldpc_wb
splitcells

# Prove the table lookups and row sums with pdr alone. Each takes sat half a
# minute to a minute to encode, against a few seconds for pdr. A partition
# that is renamed by a change of width falls back to sat and is still proved.
[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
pin dsg_ldpc_wb.out_row.0
pin dsg_ldpc_wb.out_row.4
pin dsg_ldpc_wb.out_row.10
pin dsg_ldpc_wb.out_row.12
pin dsg_ldpc_wb.out_shift.0
pin dsg_ldpc_wb.out_shift.10
pin dsg_ldpc_wb.out_shift.16
pin dsg_ldpc_wb.out_shift.24
pin dsg_ldpc_wb.out_used.0
pin dsg_ldpc_wb.out_used.1
pin dsg_ldpc_wb.out_used.2
pin dsg_ldpc_wb.out_used.3
pin dsg_ldpc_wb.row_next.0
pin dsg_ldpc_wb.row_next.256
pin dsg_ldpc_wb.row_next.512
pin dsg_ldpc_wb.row_next.1000
pin dsg_ldpc_wb.row_next.1024
pin dsg_ldpc_wb.row_next.1280
pin dsg_ldpc_wb.row_next.1536
pin dsg_ldpc_wb.row_next.1792
pin dsg_ldpc_wb.row_next.2048
pin dsg_ldpc_wb.row_next.2304
pin dsg_ldpc_wb.row_next.2560
pin dsg_ldpc_wb.row_next.2816
pin dsg_ldpc_wb.row_next.3072
pin dsg_ldpc_wb.row_next.3328
pin dsg_ldpc_wb.row_next.3584
pin dsg_ldpc_wb.row_next.3840
