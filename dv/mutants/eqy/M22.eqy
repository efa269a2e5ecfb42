# M22 against the original dsg_eq.sv

[gold]
read_slang --top dsg_eq rtl/dsg_srv_pkg.sv rtl/dsg_pkg.sv rtl/dsg_loop_track.sv rtl/dsg_eq_guard.sv rtl/dsg_eq_erase.sv rtl/dsg_eq.sv
prep -top dsg_eq

[gate]
read_slang --top dsg_eq rtl/dsg_srv_pkg.sv rtl/dsg_pkg.sv rtl/dsg_loop_track.sv rtl/dsg_eq_guard.sv rtl/dsg_eq_erase.sv gate/rtl/dsg_eq.sv
prep -top dsg_eq

# Give up the SAT attempt on a partition after a few seconds and hand it to
# ABC, whose structural hashing merges the identical FIR products of both
# copies that SAT alone does not decide in time
[strategy sat]
use sat
depth 5
timeout 20

# Send the FIR products to ABC at once. SAT spends close to its whole time
# limit on each of them before it gives up or decides.
[strategy pdr]
use sby
engine abc pdr
pin dsg_eq.product.0
pin dsg_eq.product.18
pin dsg_eq.product.36
pin dsg_eq.product.54
pin dsg_eq.product.72
pin dsg_eq.product.100
pin dsg_eq.product.108
pin dsg_eq.product.126
pin dsg_eq.product.144
pin dsg_eq.product.162
pin dsg_eq.product.180
pin dsg_eq.product.198
pin dsg_eq.product.216
pin dsg_eq.product.234
pin dsg_eq.product.252
pin dsg_eq.product.270
pin dsg_eq.product.288
pin dsg_eq.product.306
pin dsg_eq.product.324
pin dsg_eq.product.342
pin dsg_eq.product.360
pin dsg_eq.product.378
pin dsg_eq.product.396
pin dsg_eq.product.414
pin dsg_eq.product.432
pin dsg_eq.product.450
pin dsg_eq.product.468
pin dsg_eq.product.486
pin dsg_eq.product.504
pin dsg_eq.product.522
pin dsg_eq.product.540
pin dsg_eq.product.558
pin dsg_eq.product.576
pin dsg_eq.product.594
pin dsg_eq.product.612
pin dsg_eq.product.630
pin dsg_eq.product.648
pin dsg_eq.product.666
pin dsg_eq.product.684
pin dsg_eq.product.702
pin dsg_eq.product.720
pin dsg_eq.product.738
pin dsg_eq.product.756
pin dsg_eq.product.774
pin dsg_eq.product.792
pin dsg_eq.product.810
pin dsg_eq.product.828
pin dsg_eq.product.846
pin dsg_eq.product.864
pin dsg_eq.product.882
pin dsg_eq.product.900
pin dsg_eq.product.918
pin dsg_eq.product.936
pin dsg_eq.product.954
pin dsg_eq.product.972
pin dsg_eq.product.1000
pin dsg_eq.product.1008
pin dsg_eq.product.1026
pin dsg_eq.product.1044
pin dsg_eq.product.1062
pin dsg_eq.product.1080
pin dsg_eq.product.1098
pin dsg_eq.product.1116
pin dsg_eq.product.1134
pin dsg_eq.product.1152
pin dsg_eq.product.1170
pin dsg_eq.product.1188
pin dsg_eq.product.1206
pin dsg_eq.product.1224
pin dsg_eq.product.1242
pin dsg_eq.product.1260
pin dsg_eq.product.1278
pin dsg_eq.product.1296
pin dsg_eq.product.1314
pin dsg_eq.product.1332
pin dsg_eq.product.1350
pin dsg_eq.product.1368
pin dsg_eq.product.1386
pin dsg_eq.product.1404
pin dsg_eq.product.1422
