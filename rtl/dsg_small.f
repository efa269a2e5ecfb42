+define+DSG_SMALL_BUILD
dsg_srv_table_pkg.sv
dsg_srv_pkg.sv
dsg_pkg.sv
dsg_code_pkg.sv
dsg_det_pkg.sv
dsg_acq_table_pkg.sv
dsg_agc_pkg.sv
dsg_ram_1rw.sv
dsg_ram_1r1w.sv
dsg_sync.sv
dsg_gate_sync.sv
dsg_reset_sync.sv
dsg_cdc_fifo.sv
dsg_cdc_bundle.sv
dsg_reset_bridge.sv
dsg_regs_srv.sv
dsg_regs_ext.sv
dsg_regs_host.sv
dsg_regs_chan.sv
dsg_regs.sv
dsg_loop_track.sv
dsg_dfe.sv
dsg_eq_guard.sv
dsg_eq_erase.sv
dsg_eq_fir.sv
dsg_eq_lms.sv
dsg_eq.sv
dsg_tone_corr.sv
dsg_tim.sv
dsg_agc.sv
dsg_agc_sec.sv
dsg_rd_delay.sv
dsg_rd_ctl.sv
dsg_acq_sync.sv
dsg_acq.sv
dsg_sbuf_recq.sv
dsg_sbuf_order.sv
dsg_sbuf_sched.sv
dsg_sbuf_mem.sv
dsg_sbuf.sv
dsg_det_bmu.sv
dsg_det_acs.sv
dsg_det_sova.sv
dsg_det_stats.sv
dsg_det_update.sv
dsg_det_set.sv
dsg_det_engine.sv
dsg_det.sv
dsg_ldpc_pkg.sv
dsg_ldpc_rotate.sv
dsg_ldpc_bank_ram.sv
dsg_ldpc_msg.sv
dsg_ldpc_cnu.sv
dsg_ldpc_qcalc.sv
dsg_ldpc_update.sv
dsg_ldpc_wb.sv
dsg_ldpc_issue.sv
dsg_ldpc.sv
dsg_fmt_chan.sv
dsg_fmt_host.sv
dsg_fmt.sv
dsg_wr_enc.sv
dsg_wr_frame.sv
dsg_wr.sv
dsg_srv_nco.sv
dsg_srv_dft.sv
dsg_srv_cordic.sv
dsg_srv_sym.sv
dsg_srv_burst.sv
dsg_srv_result.sv
dsg_srv.sv
dsg_front.sv
dsg_top.sv
