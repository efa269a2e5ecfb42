+incdir+.
-F ../../rtl/dsg_small.f
-F dsg_cover.f
dsg_fe_model.sv
dsg_axis_sink.sv
dsg_axis_source.sv
dsg_host_edge_check.sv
dsg_top_harness.sv
tb_top.sv
