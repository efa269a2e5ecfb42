dsg_axis_source.sv
dsg_axis_sink.sv
tb_axis_loop.sv
