+define+DSG_SMALL_BUILD
-F ../../rtl/dsg_srv.f
tb_srv.sv
