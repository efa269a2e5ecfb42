dsg_cover_top.sv
dsg_cover_regs.sv
dsg_cover_acq.sv
dsg_cover_guard.sv
dsg_cover_sbuf.sv
dsg_cover_det.sv
dsg_cover_ldpc.sv
dsg_cover_fmt.sv
dsg_cover_wr.sv
dsg_cover_fifo.sv
