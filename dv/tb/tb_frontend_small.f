+incdir+.
-F ../../rtl/dsg_small.f
-F dsg_cover.f
dsg_fe_model.sv
tb_frontend.sv
