+incdir+.
-F ../../rtl/dsg_large.f
-F dsg_cover.f
dsg_fe_model.sv
tb_frontend.sv
