../../rtl/dsg_srv_pkg.sv
../../rtl/dsg_pkg.sv
../../rtl/dsg_code_pkg.sv
../../rtl/dsg_ram_1rw.sv
../../rtl/dsg_ldpc_pkg.sv
../../rtl/dsg_ldpc_rotate.sv
../../rtl/dsg_ldpc_bank_ram.sv
../../rtl/dsg_ldpc_msg.sv
../../rtl/dsg_ldpc_cnu.sv
../../rtl/dsg_ldpc_qcalc.sv
../../rtl/dsg_ldpc_update.sv
../../rtl/dsg_ldpc_wb.sv
../../rtl/dsg_ldpc_issue.sv
../../rtl/dsg_ldpc.sv
dsg_cover_ldpc.sv
tb_ldpc.sv
