# M57 against the original dsg_eq.sv

[gold]
read_slang --top dsg_eq rtl/dsg_srv_pkg.sv rtl/dsg_pkg.sv rtl/dsg_loop_track.sv rtl/dsg_eq_guard.sv rtl/dsg_eq_erase.sv rtl/dsg_eq_fir.sv rtl/dsg_eq_lms.sv rtl/dsg_eq.sv
prep -top dsg_eq

[gate]
read_slang --top dsg_eq rtl/dsg_srv_pkg.sv rtl/dsg_pkg.sv rtl/dsg_loop_track.sv rtl/dsg_eq_guard.sv rtl/dsg_eq_erase.sv rtl/dsg_eq_fir.sv rtl/dsg_eq_lms.sv gate/rtl/dsg_eq.sv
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
pin dsg_eq.u_fir.product.0
pin dsg_eq.u_fir.product.18
pin dsg_eq.u_fir.product.36
pin dsg_eq.u_fir.product.54
pin dsg_eq.u_fir.product.72
pin dsg_eq.u_fir.product.100
pin dsg_eq.u_fir.product.108
pin dsg_eq.u_fir.product.126
pin dsg_eq.u_fir.product.144
pin dsg_eq.u_fir.product.162
pin dsg_eq.u_fir.product.180
pin dsg_eq.u_fir.product.198
pin dsg_eq.u_fir.product.216
pin dsg_eq.u_fir.product.234
pin dsg_eq.u_fir.product.252
pin dsg_eq.u_fir.product.270
pin dsg_eq.u_fir.product.288
pin dsg_eq.u_fir.product.306
pin dsg_eq.u_fir.product.324
pin dsg_eq.u_fir.product.342
pin dsg_eq.u_fir.product.360
pin dsg_eq.u_fir.product.378
pin dsg_eq.u_fir.product.396
pin dsg_eq.u_fir.product.414
pin dsg_eq.u_fir.product.432
pin dsg_eq.u_fir.product.450
pin dsg_eq.u_fir.product.468
pin dsg_eq.u_fir.product.486
pin dsg_eq.u_fir.product.504
pin dsg_eq.u_fir.product.522
pin dsg_eq.u_fir.product.540
pin dsg_eq.u_fir.product.558
pin dsg_eq.u_fir.product.576
pin dsg_eq.u_fir.product.594
pin dsg_eq.u_fir.product.612
pin dsg_eq.u_fir.product.630
pin dsg_eq.u_fir.product.648
pin dsg_eq.u_fir.product.666
pin dsg_eq.u_fir.product.684
pin dsg_eq.u_fir.product.702
pin dsg_eq.u_fir.product.720
pin dsg_eq.u_fir.product.738
pin dsg_eq.u_fir.product.756
pin dsg_eq.u_fir.product.774
pin dsg_eq.u_fir.product.792
pin dsg_eq.u_fir.product.810
pin dsg_eq.u_fir.product.828
pin dsg_eq.u_fir.product.846
pin dsg_eq.u_fir.product.864
pin dsg_eq.u_fir.product.882
pin dsg_eq.u_fir.product.900
pin dsg_eq.u_fir.product.918
pin dsg_eq.u_fir.product.936
pin dsg_eq.u_fir.product.954
pin dsg_eq.u_fir.product.972
pin dsg_eq.u_fir.product.1000
pin dsg_eq.u_fir.product.1008
pin dsg_eq.u_fir.product.1026
pin dsg_eq.u_fir.product.1044
pin dsg_eq.u_fir.product.1062
pin dsg_eq.u_fir.product.1080
pin dsg_eq.u_fir.product.1098
pin dsg_eq.u_fir.product.1116
pin dsg_eq.u_fir.product.1134
pin dsg_eq.u_fir.product.1152
pin dsg_eq.u_fir.product.1170
pin dsg_eq.u_fir.product.1188
pin dsg_eq.u_fir.product.1206
pin dsg_eq.u_fir.product.1224
pin dsg_eq.u_fir.product.1242
pin dsg_eq.u_fir.product.1260
pin dsg_eq.u_fir.product.1278
pin dsg_eq.u_fir.product.1296
pin dsg_eq.u_fir.product.1314
pin dsg_eq.u_fir.product.1332
pin dsg_eq.u_fir.product.1350
pin dsg_eq.u_fir.product.1368
pin dsg_eq.u_fir.product.1386
pin dsg_eq.u_fir.product.1404
pin dsg_eq.u_fir.product.1422
pin dsg_eq.u_fir.product.1440
pin dsg_eq.u_fir.product.1458
pin dsg_eq.u_fir.product.1476
pin dsg_eq.u_fir.product.1494
pin dsg_eq.u_fir.product.1512
pin dsg_eq.u_fir.product.1530
pin dsg_eq.u_fir.product.1548
pin dsg_eq.u_fir.product.1566
pin dsg_eq.u_fir.product.1584
pin dsg_eq.u_fir.product.1602
pin dsg_eq.u_fir.product.1620
pin dsg_eq.u_fir.product.1638
pin dsg_eq.u_fir.product.1656
pin dsg_eq.u_fir.product.1674
pin dsg_eq.u_fir.product.1692
pin dsg_eq.u_fir.product.1710
pin dsg_eq.u_fir.product.1728
pin dsg_eq.u_fir.product.1746
pin dsg_eq.u_fir.product.1764
pin dsg_eq.u_fir.product.1782
pin dsg_eq.u_fir.product.1800
pin dsg_eq.u_fir.product.1818
pin dsg_eq.u_fir.product.1836
pin dsg_eq.u_fir.product.1854
pin dsg_eq.u_fir.product.1872
pin dsg_eq.u_fir.product.1890
pin dsg_eq.u_fir.product.1908
pin dsg_eq.u_fir.product.1926
pin dsg_eq.u_fir.product.1944
pin dsg_eq.u_fir.product.1962
pin dsg_eq.u_fir.product.1980
pin dsg_eq.u_fir.product.1998
pin dsg_eq.u_fir.product.2016
pin dsg_eq.u_fir.product.2034
pin dsg_eq.u_fir.product.2052
pin dsg_eq.u_fir.product.2070
pin dsg_eq.u_fir.product.2088
pin dsg_eq.u_fir.product.2106
pin dsg_eq.u_fir.product.2124
pin dsg_eq.u_fir.product.2142
pin dsg_eq.u_fir.product.2160
pin dsg_eq.u_fir.product.2178
pin dsg_eq.u_fir.product.2196
pin dsg_eq.u_fir.product.2214
pin dsg_eq.u_fir.product.2232
pin dsg_eq.u_fir.product.2250
pin dsg_eq.u_fir.product.2268
pin dsg_eq.u_fir.product.2286
pin dsg_eq.u_fir.product.2304
pin dsg_eq.u_fir.product.2322
pin dsg_eq.u_fir.product.2340
pin dsg_eq.u_fir.product.2358
pin dsg_eq.u_fir.product.2376
pin dsg_eq.u_fir.product.2394
pin dsg_eq.u_fir.product.2412
pin dsg_eq.u_fir.product.2430
pin dsg_eq.u_fir.product.2448
pin dsg_eq.u_fir.product.2466
pin dsg_eq.u_fir.product.2484
pin dsg_eq.u_fir.product.2502
pin dsg_eq.u_fir.product.2520
pin dsg_eq.u_fir.product.2538
pin dsg_eq.u_fir.product.2556
pin dsg_eq.u_fir.product.2574
pin dsg_eq.u_fir.product.2592
pin dsg_eq.u_fir.product.2610
pin dsg_eq.u_fir.product.2628
pin dsg_eq.u_fir.product.2646
pin dsg_eq.u_fir.product.2664
pin dsg_eq.u_fir.product.2682
pin dsg_eq.u_fir.product.2700
pin dsg_eq.u_fir.product.2718
pin dsg_eq.u_fir.product.2736
pin dsg_eq.u_fir.product.2754
pin dsg_eq.u_fir.product.2772
pin dsg_eq.u_fir.product.2790
pin dsg_eq.u_fir.product.2808
pin dsg_eq.u_fir.product.2826
pin dsg_eq.u_fir.product.2844
pin dsg_eq.u_fir.product.2862
