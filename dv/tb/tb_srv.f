-F ../../rtl/dsg_srv.f
tb_srv.sv
