dsg_pkg.sv
dsg_code_pkg.sv
dsg_ram_1rw.sv
dsg_ram_1r1w.sv
dsg_sync.sv
dsg_reset_bridge.sv
dsg_regs.sv
dsg_dfe.sv
dsg_eq.sv
dsg_tim.sv
dsg_agc.sv
dsg_acq.sv
dsg_sbuf.sv
dsg_det.sv
dsg_ldpc.sv
dsg_fmt.sv
dsg_wr.sv
dsg_top.sv
