# LMS taps saturate and never wrap, at the small build (sign-sign LMS), at a
# reduced full-LMS build of 2 lanes and 6 taps, and at the large build.
# Unbounded proofs by k-induction.

[tasks]
sign_sign
full_lms
large

[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
sign_sign: read_slang --top eq_taps_formal dsg_srv_pkg.sv dsg_pkg.sv dsg_loop_track.sv dsg_eq_guard.sv dsg_eq_erase.sv dsg_eq.sv eq_taps_formal.sv
full_lms: read_slang -D EQ_FULL_LMS --top eq_taps_formal dsg_srv_pkg.sv dsg_pkg.sv dsg_loop_track.sv dsg_eq_guard.sv dsg_eq_erase.sv dsg_eq.sv eq_taps_formal.sv
large: read_slang -D EQ_LARGE --top eq_taps_formal dsg_srv_pkg.sv dsg_pkg.sv dsg_loop_track.sv dsg_eq_guard.sv dsg_eq_erase.sv dsg_eq.sv eq_taps_formal.sv
prep -top eq_taps_formal

[files]
../../rtl/dsg_srv_pkg.sv
../../rtl/dsg_pkg.sv
../../rtl/dsg_loop_track.sv
../../rtl/dsg_eq_guard.sv
../../rtl/dsg_eq_erase.sv
../../rtl/dsg_eq.sv
eq_taps_formal.sv
