+incdir+.
-F ../../rtl/dsg_large.f
dsg_fe_model.sv
tb_frontend.sv
