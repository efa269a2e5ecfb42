# LMS taps saturate and never wrap, for every tap of every reader.
# sign_sign: small build, one reader, sign-sign LMS.
# full_lms: one reader, full LMS, 2 lanes and 6 taps.
# two_reader: two readers, full LMS, 2 lanes and 6 taps.
# large: large build, two readers.
# Unbounded proofs by k-induction. The cover task reaches both limits and an
# update between them for both readers of the two_reader build.

[tasks]
sign_sign
full_lms
two_reader
large
cover

[options]
sign_sign: mode prove
sign_sign: depth 3
full_lms: mode prove
full_lms: depth 3
two_reader: mode prove
two_reader: depth 3
large: mode prove
large: depth 3
cover: mode cover
cover: depth 16

[engines]
smtbmc bitwuzla

[script]
sign_sign: read_slang --top eq_taps_formal dsg_srv_pkg.sv dsg_pkg.sv dsg_loop_track.sv dsg_eq_guard.sv dsg_eq_erase.sv dsg_eq_fir.sv dsg_eq_lms.sv dsg_eq.sv eq_taps_formal.sv
full_lms: read_slang -D EQ_FULL_LMS --top eq_taps_formal dsg_srv_pkg.sv dsg_pkg.sv dsg_loop_track.sv dsg_eq_guard.sv dsg_eq_erase.sv dsg_eq_fir.sv dsg_eq_lms.sv dsg_eq.sv eq_taps_formal.sv
two_reader: read_slang -D EQ_TWO_READER --top eq_taps_formal dsg_srv_pkg.sv dsg_pkg.sv dsg_loop_track.sv dsg_eq_guard.sv dsg_eq_erase.sv dsg_eq_fir.sv dsg_eq_lms.sv dsg_eq.sv eq_taps_formal.sv
cover: read_slang -D EQ_TWO_READER -D EQ_COVER --top eq_taps_formal dsg_srv_pkg.sv dsg_pkg.sv dsg_loop_track.sv dsg_eq_guard.sv dsg_eq_erase.sv dsg_eq_fir.sv dsg_eq_lms.sv dsg_eq.sv eq_taps_formal.sv
large: read_slang -D EQ_LARGE --top eq_taps_formal dsg_srv_pkg.sv dsg_pkg.sv dsg_loop_track.sv dsg_eq_guard.sv dsg_eq_erase.sv dsg_eq_fir.sv dsg_eq_lms.sv dsg_eq.sv eq_taps_formal.sv
prep -top eq_taps_formal

[files]
../../rtl/dsg_srv_pkg.sv
../../rtl/dsg_pkg.sv
../../rtl/dsg_loop_track.sv
../../rtl/dsg_eq_guard.sv
../../rtl/dsg_eq_erase.sv
../../rtl/dsg_eq_fir.sv
../../rtl/dsg_eq_lms.sv
../../rtl/dsg_eq.sv
eq_taps_formal.sv
