-F ../../rtl/dsg_srv.f
../../rtl/dsg_gate_sync.sv
dsg_srv_order_check.sv
dsg_cover_srv.sv
tb_srv.sv
