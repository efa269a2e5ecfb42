# Zone parameters change only between sectors: the read and write sequencers
# report idle only between sectors, and the set that the channel-side register
# file drives stays fixed while either has a sector open. Small build.
# Unbounded proof by k-induction.

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang --top chan_idle_formal dsg_srv_pkg.sv dsg_pkg.sv dsg_regs_chan.sv dsg_acq_table_pkg.sv dsg_acq_sync.sv dsg_acq.sv dsg_wr_frame.sv chan_idle_formal.sv
prep -top chan_idle_formal

[files]
../../rtl/dsg_srv_pkg.sv
../../rtl/dsg_pkg.sv
../../rtl/dsg_regs_chan.sv
../../rtl/dsg_acq_table_pkg.sv
../../rtl/dsg_acq_sync.sv
../../rtl/dsg_acq.sv
../../rtl/dsg_wr_frame.sv
chan_idle_formal.sv
