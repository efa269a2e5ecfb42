+incdir+.
-F ../../rtl/dsg_small.f
dsg_fe_model.sv
tb_frontend.sv
