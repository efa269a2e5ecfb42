Implementation
==============

The design is synthesized for the slow corner of the ASAP7 PDK (RVT cells,
SS libraries) with both clocks at 450 MHz. The RAM wrappers place every array
of more than 4,096 bits in the platform's fakeram macros, and smaller arrays
are built from flip-flops. In the two-port wrapper (``dsg_ram_1r1w``) a read
and a write of one address in one clock read the old word, and rdata holds
while re is low. The tools in use, their versions and the scripts
that run them are described in ``tools/README.rst``.

Constraints
-----------

``syn/dsg_top.sdc`` constrains the top level. Times are in picoseconds, the
unit of the ASAP7 libraries.

.. list-table::
   :header-rows: 1

   * - Clock
     - Port
     - Period
     - Ports timed against it
   * - ``clk``
     - ``clk``
     - 2,222 ps (450 MHz)
     - ``adc_*``, ``fe_*``, ``wd_*``, ``read_gate``, ``write_gate``,
       ``servo_gate``, ``rst_n``
   * - ``host_clk``
     - ``host_clk``
     - 2,222 ps (450 MHz)
     - APB4, both streams, ``irq``, ``srv_valid``, ``srv_result``,
       ``host_rst_n``

Every input and output has a maximum delay of 40% of its clock's period
(889 ps). The block is expected to sit between registered neighbours, and
40% leaves them room for a flop, some logic and the wire to the pin. Every
input has a minimum delay of 20 ps, which stands for the clock-to-output of
the neighbouring flop. Every output has a minimum delay of -20 ps, so its data
must not change until 20 ps after the clock edge. This is the hold time of the
register that reads it, with no logic between the pin and that register. The
host's registers and the input registers of the front end and the write driver
are assumed to be ASAP7 registers clocked at the edge that the port delays
refer to. The worst hold time of a rising-edge ASAP7 RVT register in the
platform's Liberty files is 19.4 ps at WC and 6.0 ps at BC, and the larger
applies at both corners.

The constraints hold three exceptions:

.. list-table::
   :header-rows: 1

   * - Exception
     - Reason
   * - ``set_max_delay -ignore_clock_latency`` of one period of the capturing
       clock (2,222 ps) on every path from ``clk`` to ``host_clk`` and from
       ``host_clk`` to ``clk``
     - The clocks are asynchronous, but not every crossing is a one-bit
       synchronizer. The bits of a gray pointer of ``dsg_cdc_fifo`` must
       arrive within one period of the reading clock, and the FIFO word read
       beside the pointer and the data of ``dsg_cdc_bundle`` (the zone set,
       the active set, the write status and the servo result) must settle
       before the pointer or toggle has passed the two synchronizer flops.
       The bound replaces a clock group, which would leave these paths
       untimed.
   * - ``set_false_path -hold`` between ``clk`` and ``host_clk``, both ways
     - The clocks have no fixed phase, so no hold check between them means
       anything.
   * - ``set_false_path -from`` ``rst_n``, ``host_rst_n``, ``read_gate``,
       ``write_gate`` and ``servo_gate``
     - The resets assert asynchronously and are released through reset
       synchronizers, and the gates enter through two-flop synchronizers.
       Their port delays only document the budget.

Both synthesis and the router take the bound between the clocks. Synthesis
checks the setup of each bounded path against 2,222 ps less the capturing
register's setup time, and the router reports these paths in a path group of
their own (``path delay``), which ``make pnr-report`` counts among the setup
checks.

Synthesis leaves the reset and clock nets unbuffered, and the layout buffers
them. A timer that reads the synthesized netlist before placement therefore
shows the recovery checks at the reset pins far late. Until placement, you
should read only the timing of the data pins. From placement on, recovery and
removal are timed like any other check, and ``make pnr-report`` gives both at
each corner.

Units are synthesized and laid out alone with ``syn/dsg_unit.sdc``. It
creates the same clocks on the unit's own ``clk`` and ``host_clk`` ports and
bounds the paths between them as the top level does. Every port of a unit
with both clocks takes the clock of the registers behind it: an input the
clock of the registers whose data or reset pins it reaches, an output the
clock of the registers from which its paths start. Synthesis and the router
look these registers up when they read the constraints. In the five runs
with both clocks, the ports fall into the domains below.

.. list-table::
   :header-rows: 1

   * - Unit
     - Ports timed against ``host_clk``
     - Ports timed against ``clk``
   * - ``dsg_regs``
     - ``host_rst_n``, ``host_xing_rst_n``, ``host_chan_reset``, APB4,
       ``irq``, ``stat_valid``, ``stat``, ``stat_rd_info``, ``srv_valid``,
       ``srv_result``
     - ``rst_n``, ``chan_xing_rst_n``, ``chan_idle``, ``set``,
       ``set_load``, ``zone_busy``, ``overrun_pulse``,
       ``wr_status_valid``, ``wr_status``, ``srv_res_send``, ``srv_res``,
       ``srv_res_busy``
   * - ``dsg_fmt``
     - ``host_rst_n``, ``host_xing_rst_n``, ``host_chan_reset``, the read
       stream, ``stat_valid``, ``stat``, ``stat_rd_info``
     - ``rst_n``, ``chan_xing_rst_n``, ``rec_valid``, ``rec``,
       ``rec_ready``, ``rec_release``, ``res_rd``, ``res_data``
   * - ``dsg_wr``
     - ``host_rst_n``, ``host_xing_rst_n``, the write stream
     - ``rst_n``, ``chan_xing_rst_n``, ``read_gate``, ``write_gate``,
       ``set``, ``srv_hold``, ``zone_busy``, ``idle``, ``status_valid``,
       ``status``, ``wd_*``
   * - ``dsg_reset_bridge``
     - ``host_core_rst_n``, ``host_xing_rst_n``, ``host_chan_reset``
     - ``chan_rst_n``, ``chan_xing_rst_n``
   * - ``dsg_front``
     - ``host_rst_n``, ``host_xing_rst_n``, ``host_chan_reset``, APB4,
       ``irq``, ``stat_valid``, ``stat``, ``stat_rd_info``, ``srv_valid``,
       ``srv_result``
     - every other port, the gates at the pins among them

In these units a port that reaches no register, such as a bit of the zone
set that the unit does not read or ``pprot``, gets no delay, and the
constraints print how many there are. A unit with one clock times every port
against it. A port that reaches registers of both clocks stops the layout
and makes synthesis warn, except for ``rst_n`` and ``host_rst_n`` of
``dsg_reset_bridge``. These are the block's own reset pins, and they are cut
as at the top level. ``rst_n`` reaches only two host flops of the bridge, the
catcher and ``host_ack``, which feed only the bridge's synchronizers (see
:doc:`interface`, section Reset bridge). Every other reset port of a unit
(``rst_n``, ``host_rst_n``, ``chan_xing_rst_n`` and ``host_xing_rst_n``) is
driven by a register of the reset bridge inside ``dsg_top`` and is timed like
any other input of its clock, so the assertion and the release of every reset
are timed through the clear pins (to ``s_axis_tready`` of ``dsg_wr``, for
example) and checked for recovery and removal.

The port budgets of a unit differ from those of the top level, because both
ends of a path between two units are units:

.. list-table::
   :header-rows: 1

   * - Port
     - Maximum delay
     - Minimum delay
     - Left inside the unit
   * - Input
     - 40% of the period (888.8 ps)
     - 20 ps
     - 60% behind the port
   * - Output
     - 70% of the period (1,555.4 ps)
     - -20 ps
     - 30% ahead of the port

The two ends of a path between units therefore use 90% of the period, and
10% is left for the route between them. A unit output must come from a
register or close to it. A combinational path from an input port to an
output port of the same unit fails, as it should, because at the top level
it would join two budgets of 60% and 30% to a third. The minimum output delay
of -20 ps is the hold time of the ASAP7 register that reads the output in the
next unit, as at the top level.

The gate inputs of the units (``read_gate`` and ``write_gate`` of
``dsg_acq``, ``dsg_wr`` and ``dsg_eq``, and ``srv_gate`` of ``dsg_srv``)
are timed under these budgets like every other channel input. At the top
level each is driven by the output register of the gate synchronizer (for
``dsg_eq``, by a register after it), so every path through a gate port of a
unit runs between two registers of the channel domain and must meet the
clock. Only the first stage of the synchronizer takes the asynchronous
gate, and the top level cuts its paths at the gate ports.

Every port delay of a unit is measured from the clock at a reference pin,
not from the ideal clock edge. The reference pin of each clock is the clock
pin of the unit's register on that clock whose full name sorts first, and
``make pnr-report`` names it. Until the clock tree is built, the reference
pin sees the ideal edge, so synthesis and placement time the ports against
that edge. From clock-tree synthesis on, every stage propagates the clock to
that pin at each corner, so the port delays move with the tree at the slow
and at the fast corner alike and no latency is carried from one corner to
the other. At the top level the registers on both sides of a unit port sit
at leaves of the same clock tree, and a budget against the ideal edge would
take the tree's insertion delay from every output path and add it to the
hold requirement of every input. Across the macro-sized dies of ``dsg_sbuf``
and ``dsg_ldpc`` that delay is about half a nanosecond.

A virtual clock with a network latency does not serve here, because the
layout propagates every clock from clock-tree synthesis on and the latency
then drops out. A source latency would survive, but it is one value for
both corners. Synthesis reads ``-reference_pin`` as the clock at that pin
and warns that it does so. Each layout stage writes the constraints back
with the reference pin in place.

The top level keeps its own budgets of 40% at every port. Its ports face
the analog front end, the write driver and the host, not another unit, and
the block has not been laid out whole.

Running synthesis
-----------------

You need the OpenROAD-flow-scripts tree with its ASAP7 platform, named by
``FLOW_HOME``. Then run::

   make synth

This synthesizes both builds, first ``dsg_top`` and then each unit, and
writes into ``build/syn/<build>/<name>/``:

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``<name>.v``
     - gate netlist
   * - ``results.txt``, ``area.txt``, ``cells.txt``
     - cells, registers, area and the cell list
   * - ``memories.txt``
     - arrays built from flip-flops, with their sizes
   * - ``estimate.txt``
     - the latest paths by the estimate of the layout
   * - ``endpoints.txt``, ``paths.txt``, ``paths_clk.txt``, ``paths_host_clk.txt``
     - the worst endpoints and paths, timed with ideal clocks
   * - ``ports_from.txt``, ``ports_to.txt``
     - every endpoint that a failing path from an input port reaches, and
       every output port that a failing path ends at, with ideal clocks
   * - ``ports_through.txt``
     - each output with the inputs that reach it through logic alone
   * - ``synth.log``
     - the log

``build/syn/<build>/summary.txt`` collects one line per run. The target fails
if a run stops, if a clock is missed by the estimate of the layout, or if an
array of more than 4,096 bits is not a macro.

Two slack figures are given for each run. The estimate covers the wires, the
clock tree and the buffers that layout adds, and it is the figure that the
target checks. The ideal-clock figure times the netlist as written, with wire
loads by fan-out and no buffering of wide nets, so it is lower. Synthesis
trades any spare time for area, so a met clock shows a small positive
estimate even where the logic could run faster.

Layout, the equivalence proof and gate-level simulation of the units are
described under Sign-off flow below.

Results
-------

Both builds were synthesized by one ``make synth`` call on a fresh clone of
commit ``2aae60d``: for each build ``dsg_top``, the whole ``dsg_det`` and
every sign-off run, under the constraints of the Constraints section. The
call took 38 minutes on two threads, one build after the other, beside a
run of the test suite. Slacks are in picoseconds at the slow corner. The
estimate is the figure that the target checks. The ideal-clock columns give
the worst path of each clock as timed with ideal clocks and no buffering.
Every array of more than 4,096 bits was placed in macros in every run.

Large build:

.. list-table::
   :header-rows: 1

   * - Run
     - Cells
     - Registers
     - Area (µm²)
     - Macros
     - Estimate
     - ``clk``, ideal
     - ``host_clk``, ideal
   * - ``dsg_top``
     - 2,358,120
     - 431,499
     - 716,466
     - 188
     - +13
     - -222
     - -98
   * - ``dsg_reset_bridge``
     - 31
     - 14
     - 6
     - 0
     - +453
     - +553
     - +558
   * - ``dsg_front``
     - 145,567
     - 23,482
     - 23,611
     - 3
     - +22
     - -108
     - +81
   * - ``dsg_regs``
     - 22,277
     - 6,723
     - 4,733
     - 3
     - +29
     - +505
     - -104
   * - ``dsg_dfe``
     - 4,025
     - 781
     - 646
     - 0
     - +43
     - -26
     - -
   * - ``dsg_tone_corr``
     - 1,055
     - 284
     - 189
     - 0
     - +377
     - +503
     - -
   * - ``dsg_agc_sec``
     - 1,775
     - 496
     - 314
     - 0
     - +238
     - +189
     - -
   * - ``dsg_eq``
     - 76,215
     - 9,986
     - 11,893
     - 0
     - +3
     - -184
     - -
   * - ``dsg_tim``
     - 6,047
     - 618
     - 845
     - 0
     - +16
     - -134
     - -
   * - ``dsg_agc``
     - 1,265
     - 218
     - 191
     - 0
     - +178
     - +166
     - -
   * - ``dsg_acq``
     - 22,950
     - 3,401
     - 3,535
     - 0
     - +14
     - -115
     - -
   * - ``dsg_sbuf``
     - 30,486
     - 6,451
     - 228,405
     - 92
     - +16
     - -82
     - -
   * - ``dsg_det``
     - 1,877,513
     - 344,127
     - 273,176
     - 0
     - +23
     - -34
     - -
   * - ``dsg_det+engines=2``
     - 313,796
     - 61,343
     - 45,247
     - 0
     - +12
     - -79
     - -
   * - ``dsg_det_set``
     - 96,618
     - 19,580
     - 13,685
     - 0
     - +58
     - -102
     - -
   * - ``dsg_ldpc``
     - 227,424
     - 41,962
     - 178,093
     - 93
     - +5
     - +16
     - -
   * - ``dsg_fmt``
     - 6,381
     - 1,716
     - 972
     - 0
     - +52
     - +153
     - +168
   * - ``dsg_wr``
     - 44,249
     - 7,320
     - 6,231
     - 0
     - +7
     - -90
     - +383
   * - ``dsg_srv``
     - 26,574
     - 6,579
     - 4,541
     - 0
     - +122
     - +125
     - -

Small build:

.. list-table::
   :header-rows: 1

   * - Run
     - Cells
     - Registers
     - Area (µm²)
     - Macros
     - Estimate
     - ``clk``, ideal
     - ``host_clk``, ideal
   * - ``dsg_top``
     - 1,351,679
     - 254,669
     - 503,106
     - 158
     - +5
     - -126
     - +29
   * - ``dsg_reset_bridge``
     - 31
     - 14
     - 6
     - 0
     - +453
     - +553
     - +558
   * - ``dsg_front``
     - 57,298
     - 12,135
     - 9,895
     - 2
     - +3
     - -65
     - +10
   * - ``dsg_regs``
     - 19,459
     - 5,759
     - 3,900
     - 2
     - +64
     - +505
     - +26
   * - ``dsg_dfe``
     - 4,025
     - 781
     - 646
     - 0
     - +43
     - -26
     - -
   * - ``dsg_tone_corr``
     - 1,094
     - 306
     - 197
     - 0
     - +374
     - +503
     - -
   * - ``dsg_eq``
     - 12,773
     - 2,258
     - 2,090
     - 0
     - +96
     - +106
     - -
   * - ``dsg_tim``
     - 4,566
     - 479
     - 621
     - 0
     - +12
     - -143
     - -
   * - ``dsg_agc``
     - 1,051
     - 181
     - 157
     - 0
     - +273
     - +183
     - -
   * - ``dsg_acq``
     - 15,989
     - 2,724
     - 2,532
     - 0
     - +8
     - -68
     - -
   * - ``dsg_sbuf``
     - 27,308
     - 6,249
     - 162,813
     - 63
     - 0
     - -161
     - -
   * - ``dsg_det``
     - 976,436
     - 181,259
     - 142,135
     - 0
     - +4
     - -145
     - -
   * - ``dsg_det+engines=2``
     - 309,265
     - 59,919
     - 44,508
     - 0
     - +9
     - -168
     - -
   * - ``dsg_det_set``
     - 91,835
     - 18,156
     - 12,940
     - 0
     - +33
     - -133
     - -
   * - ``dsg_ldpc``
     - 227,424
     - 41,962
     - 178,093
     - 93
     - +5
     - +16
     - -
   * - ``dsg_fmt``
     - 5,624
     - 1,496
     - 857
     - 0
     - +51
     - +208
     - +269
   * - ``dsg_wr``
     - 44,146
     - 7,297
     - 6,254
     - 0
     - +23
     - +25
     - +365
   * - ``dsg_srv``
     - 19,228
     - 4,992
     - 3,336
     - 0
     - +72
     - +37
     - -

Every run of both builds meets 450 MHz by the estimate, so ``make synth``
passes on both builds. The margins are thin: the large top meets the estimate
by 13 ps, the small top by 5 ps, the small ``dsg_front`` by 3 ps and the
small build's ``dsg_sbuf`` by 0 ps. The figures of both tops are those of
commit ``e60465c``, whose RTL differs only in the hierarchy of ``dsg_front``.
On that commit the latest path of both tops by the estimate ran from an
engine's merge flag into its statistics sums
(``u_det.g_engine[5].u_engine.u_stats`` in both builds). On the RTL before ``corr.whole`` (commit ``b823c94``) the large top
missed the estimate by 8 ps on the same kind of path, which shows how little
separates a met and a missed estimate there.

With ideal clocks the worst ``clk`` path of the large ``dsg_top`` runs inside
the first reader's ``dsg_dfe`` (``u_front.g_reader[0].u_dfe.asym_coef[1]``
to ``dfe_sample[25]``, -222 ps), and that of the small ``dsg_top`` inside
``dsg_tim`` (``u_front.u_tim.int_shift[1]`` to ``u_front.u_tim.freq[0]``,
-126 ps). The
worst ``host_clk`` path of the large ``dsg_top`` runs from ``paddr``, with
the full input budget of 889 ps, through the address decode into the write
data of the zone table's macro (-98 ps). The same kind of path meets by
29 ps in the small build. These figures of the tops move by tens of
picoseconds between runs whose RTL differs only in the correlator. The negative ideal-clock figures of the unit runs either start at an
input port with its full budget (``dfe_sample`` in the large ``dsg_eq``,
``corr`` in ``dsg_tim``, ``cap_req`` and ``dec_rsp`` in ``dsg_sbuf``, ``set``
in the large ``dsg_wr``, ``paddr`` in the large ``dsg_regs``) or run between
registers: the gap levels of ``dsg_acq``, the correction stage of
``dsg_dfe`` and the statistics sums into the step registers of ``dsg_det``.
``dsg_ldpc`` takes the build configuration but uses none of its fields, so
its figures are the same in both builds. No output of ``dsg_top`` is reached
from an input through logic alone (``ports_through.txt``), and no output path
of ``dsg_top`` fails with ideal clocks (``ports_to.txt``), ``srv_valid`` and
``srv_result`` included.

Critical paths
--------------

These paths set the clock in earlier runs, before the final runs above. Each
was to be fixed in the RTL, not by an exception.

.. list-table::
   :header-rows: 1

   * - Path
     - Logic in the stage
     - Slack
     - Change
   * - ``dsg_tim``: ``prod_late``, ``prod_early`` to ``ted``
     - sum of the eight late and eight early products, as a 16-term
       tree and a 20-bit carry chain
     - -31 ps by the estimate, -279 ps ideal (``dsg_top``, large build)
     - Form each lane's difference ``ted_y * r_prev - y_prev * ted_r`` in
       the product stage, where both products share one partial-product
       tree, so that the sum stage adds eight terms. The loop latency does
       not change.
   * - ``dsg_tim``: ``ted_trk3``, ``ted`` to ``phase_acc``
     - gain select, variable shift ``>>> kp``, three-term sum, clamp to
       ``MAX_MOVE`` and the accumulator add
     - -248 ps ideal (``dsg_top``), -309 ps in the small build
     - Changed. The sum stage now selects ``kp`` and applies it, so the
       proportional term is registered. The product stage selects ``ki``
       and registers its rounding half and mask, the sum stage adds the half
       into the detector sum, and the accumulator stage only shifts and
       takes the one extra step of a negative sum. The clamp tests of a load
       and of a running loop run beside their adds, and ``set_load`` and
       ``restore`` pick the result at the end. ``dsg_agc`` selects its
       shift from ``err_trk1`` into a register in the sum stage. No code at
       a port and no loop latency changed.
   * - ``dsg_dfe``: zone ``asym_a`` and the port sample to ``dfe_sample``
     - square of the sample, 8 by 11 multiply, three-term sum and clamp
     - -214 ps ideal (``dsg_top``), -283 ps in the small build
     - Changed. The port register stage holds the square of each sample,
       so the correction stage holds the one multiply and the sum. The
       sample latency did not change.
   * - ``dsg_acq``: zone set to ``mark_level``
     - mark length mask, gap PRBS lookup modulo 127, and the expansion of
       each mark bit through the target levels
     - -269 ps ideal (``dsg_top``, small build)
     - Changed. The masked marks and the mark length are registered a
       clock before the mark levels. The zone set only changes between
       sectors, so the extra clock is never seen.
   * - ``dsg_sbuf``: ``slot_desc`` to the record queue ``store``
     - oldest-slot compare, record select and the write decode of three
       finish ports
     - -394 ps ideal (``dsg_sbuf`` alone, large build)
     - The reclaim victim is kept in a register that is updated every
       clock, so that a reclaim writes its record from flops. The register
       differs from the oldest iterating sector of the current clock only
       after a sector has stopped iterating, which leaves a slot free so
       that no reclaim takes place, or after one has started, which is
       younger than every other. The assertion
       ``victim_current`` checks this in simulation and in ``sbuf_bmc``.
       After the change, ``bash tools/synth.sh large dsg_sbuf`` gives +1 ps
       by the estimate and -208 ps ideal (small build: +61 and -133), and
       the worst paths start at the ``cap_req`` port with its full input
       budget and end in the record queue.
   * - ``dsg_det_acs``: ``metric`` to ``delta``
     - add, compare, select of the gap and saturation to ``REL_MAX``
     - missed by 28 ps by the estimate (``dsg_det`` alone, large build),
       +100 ps after the change
     - Both gaps are saturated before the select. The run after that change
       meets the clock.
   * - ``dsg_det_stats``: ``merge_q`` to ``sums_q``, and ``dsg_det_set``:
       ``run_q`` to the updated coefficients
     - 31- and 35-bit accumulators with the merge select, and the add of a
       31-bit shifted sum to a coefficient
     - -360 ps and -172 ps ideal (``dsg_det`` alone, large build), the
       estimate missed by 182 ps
     - The wide sums are split into high and low parts with a pending carry,
       and the shifted sums are limited to 18 bits a clock before the add.
       The run after these changes meets the clock by the estimate (+34 ps,
       -92 ps ideal, from the last engine's sums through the carry of the
       split sums and the shift into the step register).
   * - ``dsg_det_set``: ``pass_q`` (inverse variances) to the branch
       metric unit's ``term_q``
     - fan-out of the one pass-set register to all 16 engines, and the
       16-bit by 12-bit weighting multiply
     - missed by 12 ps by the estimate, -101 ps ideal (``dsg_det`` alone,
       large build, pass set in eighths of a step)
     - Each engine keeps its own copy of the inverse variances, loaded with
       its first step. A copy loaded every clock was merged back into one
       register by synthesis, so the copy is loaded with the engine's own
       enable. The run after the change gives +42 ps by the estimate and
       -64 ps ideal, the multiply alone from the engine's copy.
   * - ``dsg_tim``: zone set to ``fir_fold`` and ``target_fold``
     - ten-tap sum of the initial taps (three-term sum of the target), then
       the quadrant fold and both logarithms in one clock
     - -192 ps ideal (``dsg_tim`` alone, large build), -175 ps small
     - Changed. The tap and target vectors are registered from the set, so
       the fold starts at a register. phi_ref now follows the set four
       clocks after ``set_load``, and a start must come at least three
       clocks after ``set_load``, which an assertion checks. The sequencer
       gives at least four.
   * - ``dsg_tim``: ``loop_ctl`` to ``phase_acc``
     - gate and start flag select the frequency term ahead of the three-term
       sum, the clamp and the accumulator add
     - -89 ps ideal (``dsg_tim`` alone, large build), -79 ps small
     - Changed. The sum and clamp are formed with and without the frequency
       term, and ``loop_ctl`` and ``set_load`` only pick the result.
   * - ``dsg_acq``: zone set to ``mark_ext2``
     - sync-mark length, gap position modulo 127, the gap PRBS lookup and
       the shift by the mark length in one clock
     - -80 ps ideal (``dsg_acq`` alone, large build), -122 ps small
     - Changed. The mark length and both gap positions are registered a
       clock ahead, so the marks reach their levels three clocks after the
       set, still long before the first sync search.
   * - ``dsg_acq``: ``gap_base`` to ``ref_level``
     - gap index, PRBS or SM2 bit select and the sum of three target taps
       for each known gap level
     - -14 ps ideal in an intermediate run (``dsg_acq`` alone, large
       build), +79 ps before it
     - Changed. The eight levels of a 3-bit pattern are registered from the
       set, and each gap level is selected from them.
   * - ``dsg_eq``: zone set to ``mag_p``, ``mag_q`` and to ``leak``
     - absolute values and three compare-and-swap steps in turn, and the
       leakage shift from ``eq_leak``
     - -100 ps and -38 ps ideal (``dsg_eq`` alone, large build)
     - Changed. The three pairs are compared at once and the order is
       selected. The leakage shift and its enable are registered, which no
       update sees, because every update in flight is dropped on
       ``set_load``.
   * - ``dsg_dfe``: zone ``asym_a`` to ``dfe_sample``
     - 8-bit by 11-bit multiply from the set port, three-term sum and clamp
     - -120 ps ideal (``dsg_dfe`` alone, large build, with the asperity
       release), -115 ps small
     - Changed. The coefficient is registered from the set and applies from
       the clock after ``set_load``, as the equalizer chapter now states.
       The same stage gives -67 ps and -12 ps with ideal clocks from the
       register, at +9 ps and +37 ps by the estimate.
   * - ``dsg_det_stats``: ``err_q`` to ``cross1_q``, ``cross2_q``
     - 9-bit by 11-bit product of the prediction error and a past noise
       sample, and the square of the error
     - -67 ps ideal (``dsg_det`` alone, small build)
     - Changed. Each product is formed as two registered partial products
       of the low and high halves of its second operand, which the next
       clock adds. The pass takes one clock more (2,440 clocks in the large
       build).
   * - ``dsg_det_bmu``: ``ivar_q`` to ``term_q``
     - 16-bit by 12-bit weighting multiply
     - -64 ps ideal (``dsg_det`` alone, large build)
     - Changed. The weighting clock registers the products of the square
       with the low and high halves of the inverse variance, and the last
       clock adds both with the variance and prior terms at the scale of
       the product before the one shift. The branch metric latency did not
       change.
   * - ``dsg_eq``: ``ref_valid``, ``ref_level`` to ``eq_err``
     - the slicer error formed after the output registers from the known
       level that ``dsg_acq`` drove in the same clock, a path from an input
       to an output
     - -248 ps large, -234 ps small by the estimate (``dsg_eq`` alone, with
       70 % of the period at the outputs)
     - Changed. ``dsg_acq`` drives the known levels one clock ahead from
       registers, ``dsg_eq`` decides the known flag with its own
       ``eq_level`` and ``read_gate`` and registers ``eq_err`` with the
       outputs. Every ``eq_err`` value and every loop latency is the same.
       ``eq_valid``, which missed by 5.5 ps from its fan-out, meets the
       clock by +205 ps after this change without a register of its own.
   * - ``dsg_eq``: ``dfe_sample`` to ``product``
     - recoding of the late sample into radix-4 digits, fanned out to the
       ten products, and the product sum
     - -185 ps large, -31 ps small by the estimate, measured with the path
       above failing
     - Changed. The digits are formed from the tap registers and the sample
       feeds only the row selects. With ideal clocks the worst product path
       is -82 ps large and +42 ps small (-200 ps and -142 ps without the
       change, after the change above), for about 6 % more area. No clock
       was added.
   * - ``dsg_fmt``: ``rec_valid`` to ``rec_take``
     - the take formed from the buffer's valid in the same clock
     - -44 ps by the estimate (``dsg_fmt`` alone)
     - Changed. ``dsg_fmt`` drives ``rec_ready`` from its state and the
       crossing flag, and the record is taken in a clock with
       ``rec_ready`` and ``rec_valid`` high (see :doc:`buffer`, section
       Records).
   * - ``dsg_acq`` and ``dsg_wr``: ``read_gate``, ``write_gate`` to
       ``idle``, ``host_xing_rst_n`` to ``s_axis_tready`` and
       ``chan_xing_rst_n`` to ``status_valid``
     - paths from cut inputs to outputs, untimed
     - none, the inputs are cut
     - Changed. ``idle`` is a register written from the next state and the
       gate at the unit port, which is now the synchronized gate and is
       timed, and the stream and the write status open one clock after
       their crossing reset, from registers that the reset clears.
   * - ``dsg_det``: an engine's merge flag to its statistics level sums
     - the merge select, fanned out through a buffer tree to every sum of
       the engine, then the 27-bit add of each level sum
     - -6 ps by the estimate (``dsg_top``, large build, commit ``c99e936``),
       +52 ps in ``dsg_det`` alone
     - Changed. Each level sum adds the merged and the counted term in
       parallel and the merge flag selects between the two results. The
       function is the same, and a proof of the old against the new
       statistics module found them equal.

After these changes, ``bash tools/synth.sh`` with 70 % of the period at the
unit outputs gives, by the estimate, +24 ps for ``dsg_eq`` large, +7 ps for
``dsg_eq`` small, +73 ps for ``dsg_acq``, +42 ps for ``dsg_fmt`` and 0 ps for
``dsg_wr`` (large build), and no output of these units is reached from an
input without a register. The gap levels of ``dsg_acq`` are now formed a
clock earlier, from the mark decision of the clock and pointers stepped a
clock ahead, and with ideal clocks its worst path runs from the sequencer
state through that decision into ``ref_level`` (-128 ps, +73 ps by the
estimate).

The paths that fail in the unit runs of ``dsg_wr`` (from the zone set
``set``) and of ``dsg_eq`` (from ``dfe_sample``) start at a port
with the full input budget. At the top level they start at a register and do not appear among
the worst paths.

After the changes to ``dsg_tim``, ``dsg_agc``, ``dsg_dfe`` and ``dsg_acq``,
the five front-end units were synthesized alone again, each as ``make synth``
runs it (``tools/synth.sh <build> <unit>``). These runs come before the
final runs above. Slacks are in picoseconds.

.. list-table::
   :header-rows: 1

   * - Unit
     - Large, estimate
     - Large, ideal
     - Small, estimate
     - Small, ideal
     - Worst path with ideal clocks
   * - ``dsg_tim``
     - +7
     - -192
     - +4
     - -175
     - ``set`` to ``fir_fold``
   * - ``dsg_agc``
     - +299
     - +255
     - +272
     - +201
     - ``gain_shift`` to ``gain_acc``
   * - ``dsg_dfe``
     - +6
     - -133
     - +4
     - -118
     - ``set`` (``asym_a``) to ``dfe_sample``
   * - ``dsg_acq``
     - +4
     - -80
     - +16
     - -122
     - ``set`` to the masked mark ``mark_ext2``
   * - ``dsg_regs``
     - +99
     - +87 (``host_clk``)
     - +22
     - -12 (``host_clk``)
     - ``stat_valid`` to the record and error counters

Every failing path of these runs now starts at the ``set`` port with the full
input budget, which at the top level is a register. The changed paths no
longer appear among the worst endpoints. ``dsg_agc`` now starts its
accumulator path at a register and has over 200 ps to spare. Because
synthesis spends any time it does not need on area, the unit estimates stay
small and say little about the margin of a single path. The top-level run
decides.

After the retiming of the zone vectors, marks, gap levels, leakage and
target sort, and of the detector products, the changed units were synthesized
alone again with ``bash tools/synth.sh <build> <unit>``, one run at a time.
The rows marked "before" are runs of the same script on the RTL just ahead of
these changes, and they match the table above. The rows marked "after" were
run on the same RTL merged with the later changes of other units: the two
asperity release fields in the zone set, the asperity release in
``dsg_dfe`` and the scheduler of ``dsg_sbuf``. This work did not change
``dsg_agc`` or ``dsg_sbuf``. Slacks are in picoseconds.

.. list-table::
   :header-rows: 1

   * - Unit, build
     - Cells
     - Estimate
     - ``clk``, ideal
     - Worst path with ideal clocks
   * - ``dsg_tim``, large, before
     - 6,688
     - +7
     - -192
     - ``set`` to ``fir_fold``
   * - ``dsg_tim``, large, after
     - 6,628
     - +34
     - +57
     - ``int_shift`` to ``freq``
   * - ``dsg_tim``, small, before
     - 5,272
     - +4
     - -175
     - ``set`` to ``target_fold``
   * - ``dsg_tim``, small, after
     - 5,342
     - +30
     - -12
     - ``int_shift`` to ``freq``
   * - ``dsg_acq``, large, before
     - 13,816
     - +4
     - -80
     - ``set`` to ``mark_ext2``
   * - ``dsg_acq``, large, after
     - 13,911
     - +87
     - -75
     - ``set`` to ``ref_level`` (gap levels)
   * - ``dsg_acq``, small, before
     - 9,624
     - +16
     - -122
     - ``set`` to ``mark_ext2``
   * - ``dsg_acq``, small, after
     - 9,627
     - +18
     - +168
     - ``set`` to ``mark_level``
   * - ``dsg_eq``, large, before
     - 32,002
     - +9
     - -149
     - ``dfe_sample`` to ``product``
   * - ``dsg_eq``, large, after
     - 32,403
     - +19
     - -122
     - ``dfe_sample`` to ``product``
   * - ``dsg_eq``, small, before
     - 10,971
     - +0
     - -126
     - ``dfe_sample`` to ``product``
   * - ``dsg_eq``, small, after
     - 11,451
     - +2
     - -102
     - ``dfe_sample`` to ``product``
   * - ``dsg_dfe``, large, before
     - 3,146
     - +0
     - -120
     - ``set`` (``asym_a``) to ``dfe_sample``
   * - ``dsg_dfe``, large, after
     - 3,149
     - +9
     - -67
     - ``asym_coef`` to ``dfe_sample``
   * - ``dsg_dfe``, small, before
     - 1,961
     - +1
     - -115
     - ``set`` (``asym_a``) to ``dfe_sample``
   * - ``dsg_dfe``, small, after
     - 1,928
     - +37
     - -12
     - ``asym_coef`` to ``dfe_sample``
   * - ``dsg_agc``, large, before
     - 1,235
     - +299
     - +255
     - ``gain_shift`` to ``gain_acc``
   * - ``dsg_agc``, small, before
     - 1,013
     - +272
     - +201
     - ``gain_shift`` to ``gain_acc``
   * - ``dsg_agc``, large, after
     - 1,221
     - +291
     - +251
     - ``gain_shift`` to ``gain_acc``
   * - ``dsg_agc``, small, after
     - 1,017
     - +276
     - +229
     - ``gain_shift`` to ``gain_acc``
   * - ``dsg_sbuf``, large, before
     - 20,769
     - +1
     - -208
     - ``cap_req`` to the record queue ``store``
   * - ``dsg_sbuf``, small, before
     - 14,392
     - +61
     - -133
     - ``cap_req`` to the scheduler's ``slot_state``
   * - ``dsg_sbuf``, large, after
     - 20,473
     - +81
     - -257
     - ``cap_req`` to the record queue ``store``
   * - ``dsg_sbuf``, small, after
     - 14,250
     - +54
     - -296
     - ``cap_req`` to the record queue ``store``

In ``dsg_tim`` no path from a port is among the worst any more. Its worst
path is now the frequency update from the registered integral shift, which
moved between +101 ps and -12 ps across runs of nearly the same RTL. The
worst path of ``dsg_eq`` in both builds runs from the ``dfe_sample`` port
with its full input budget through the newest lanes' tap products. Those
samples have no register of their own in ``dsg_eq``, and adding one would
move the equalizer's loop latency, so it is left to the top level, where
``dfe_sample`` is a register of ``dsg_dfe``. The worst path of ``dsg_acq``
in the large build runs from the ``set`` port (the gap length and SM2)
through the gap-level select. The ``dsg_dfe`` correction stage now starts
at the registered coefficient, but synthesis again spends the time it gains
on area until the estimate is just met, so the ideal-clock slack of that
stage stays negative. The worst paths of ``dsg_sbuf`` start at the
``cap_req`` port and run through the finish logic of the scheduler into the
record queue and the slot states. They were not changed here and are worse
after the scheduler's own change.

Between two runs of nearly the same RTL the ideal-clock slack of a unit can
move by 50 ps or more, because synthesis trades any time it does not need
by its estimate for area. The figures above therefore show where the long
paths are rather than how much margin a single path has.

``dsg_det_stats`` and ``dsg_det_bmu`` were also synthesized alone under the
unit constraints, before and after the split of their products. Their worst
paths start at the ports that the engine drives from registers (the merge
input of the statistics sums and the inverse variances), so the unit slack
says little. Between registers the statistics product stage went from
+171 ps (``err_q`` to ``cross1_q``) to +848 ps (``err_q`` to the partial
products), and the stage that adds the parts is not among the 80 worst
groups of endpoints. In the branch metric unit the stage from ``square_q``
changed from +575 ps to +555 ps with ideal clocks, and the last stage kept
over 1 ns. Synthesis spends any time it does not need on area, so this unit
run does not show the shorter multiply.

The zone-table read of ``dsg_regs`` was not changed. In these runs its worst
path, from ``paddr`` through the address decode and the table arbitration to
the copy counter and the RAM address, has over 130 ps to spare with ideal
clocks in both builds.

Reads by index
--------------

Every array that is read with a computed index either has a power-of-two
number of entries or has its index bounded first, so that simulation and the
netlist agree for every value the index can take. The buffer's slot arrays
(three slots in the small build), the banks of the decoder's Q memory and the
row select of both RAM wrappers are padded to a power of two with entries that
read as zero. The decoder's tables of 144 block columns are read through an
index that is forced to 0 past the last column, and its pending flags are
padded to 256 entries. Elaboration (``make elab``) reports no read past the
end of an array in either build. The bound adds a compare on the decoder's
write-back read address, and ``bash tools/synth.sh large dsg_ldpc`` still
gives +438 ps by the estimate and +238 ps ideal.

Sign-off flow
-------------

Each unit is laid out alone from its own synthesis, under the unit
constraints and at 450 MHz, and then proved equal to its RTL. A run is named
``<build>:<unit>``, and each run works in its own folder. The list
``PNR_RUNS`` holds 33 runs, 17 of the large build and 16 of the small:
every unit that ``dsg_top`` instantiates, with the detector taken at two
engines (``dsg_det+engines=2``) and by its set (``dsg_det_set``), and with
the reader glue and the gate synchronizer taken inside ``dsg_front``. The
small build has no ``dsg_agc_sec``. The section How each unit is taken below
gives the reasons. Run everything with::

   make synth
   make pnr

``make pnr`` also runs alone, and synthesizes what ``make synth`` has not
left. To take a part of the list, name the runs, and leave out the
gate-level runs of the tops with an empty ``PNR_GATE``:

.. code-block:: sh

   make pnr PNR_RUNS="large:dsg_agc small:dsg_dfe" PNR_GATE=

.. list-table::
   :header-rows: 1

   * - Target
     - Step
     - Output
   * - ``make synth``
     - Synthesizes the top, the whole detector and every sign-off run of
       both builds, and fails if a run stops or misses the estimate.
     - ``build/syn/<build>/<name>/``
   * - ``make pnr``
     - Takes each run through four steps, ``PNR_JOBS`` runs at a time (half
       the cores, at most 4) on ``PNR_CORES`` threads each (2 by default):
       synthesis, unless a netlist newer than every source of the RTL, the
       constraints and the synthesis scripts is in place; layout from the
       floorplan to the merged GDS; the sign-off check of ``make
       pnr-report``; and the proof of ``make equivalence``. It then prints
       the sign-off table of every run and runs ``make gate-x`` and ``make
       gate-top`` on the top netlist of each build in ``PNR_GATE`` (both by
       default), synthesizing the top first unless its netlist is current.
       It fails if any step of any run or any gate-level run fails, and
       names each with the step it stopped at.
     - ``build/pnr/`` (a log and a status per run, the sign-off table and
       the gate-level logs), ``build/syn/layout/<name>_<build>/``
   * - ``make pnr-synth``
     - Synthesizes each run alone and keeps the inner stages that guide the
       proof. It takes every run and fails at the end if a run stopped or
       the summary of its build failed.
     - ``build/syn/<build>/<name>/``
   * - ``make pnr-report``
     - Prints one line per run: whether every net is routed, the router's DRC
       count, the worst setup slack at WC and the worst hold slack at WC and
       BC. Below it come the setup slack at BC and the recovery and removal
       slacks at WC and BC, and each clock's reference pin with the clock's
       insertion delay at that pin at WC and BC.
     - the terminal
   * - ``make equivalence``
     - Proves each routed netlist equal to its RTL.
     - ``build/eq/<name>_<build>/``
   * - ``make gate-x``
     - Simulates a synthesized netlist from X and checks its control
       outputs after reset.
     - ``build/gate/x_<top>_<build>/``
   * - ``make gate-top``
     - Runs one servo wedge and then one sector of one build through
       ``tb_top`` on that build's top netlist, the small build unless
       ``GATE_BUILD`` is ``large``.
     - ``build/gate/top_wedge_small/``, ``build/gate/top_wedge/``

A large unit can also be taken at a reduced size of the same RTL, through
its configuration, or sub-unit by sub-unit. ``large:dsg_det+engines=2`` is
``dsg_det`` with the large build's configuration except for two engines, and
it is synthesized and laid out as ``dsg_det_engines2``. Any field of the
build configuration can be set this way. ``large:dsg_det_engine`` takes one
engine at the large build's configuration.

Layout settings
~~~~~~~~~~~~~~~

``syn/layout/config.mk`` is the one layout configuration of every run. It
places the core at 45% utilization with a placement density of 0.60, times
setup at the slow corner (``WC``) and hold at both corners (``WC`` and
``BC``), and takes the LEF and Liberty of every RAM macro that the netlist
places, with a halo of 2 µm. The platform gives the macros one Liberty model,
so they are timed with the same model at both corners. The SDC is
``syn/dsg_unit.sdc``, with a maximum and a minimum delay on every port that
reaches a register. A second attempt at a unit can set its own
``CORE_UTILIZATION`` and ``PLACE_DENSITY`` in the environment of the layout
step.

A unit with a wide port and little logic needs a longer die edge than a 45%
core gives, because the router places its pins about 9.5 to a micrometre of
edge. ``syn/layout/floorplan.py`` therefore lowers the utilization of such a
unit until the edge gives each port bit 1/8 µm, and keeps every core at
least 10 µm a side, which the power straps need. The zone set port alone has
1,195 bits in the large build. In the runs of commit ``2aae60d`` this placed
``dsg_agc`` at 12.5% (large) and 11.4% (small), ``dsg_agc_sec`` at 22.3%,
``dsg_det_set`` at 32.9% and 31.1%, ``dsg_dfe`` at 40.3% and the small
``dsg_tim`` at 43.1%, and ``dsg_reset_bridge`` at 6.2% on its 10 µm core.
Every other run is at 45%. The script reads the port bits from the netlist
and the cell area from the synthesis results, and the layout stops if
either is missing.

After the flow's final report, ``syn/layout/signoff_report.tcl`` writes
``6_signoff.rpt`` into the run's reports. It counts the signal nets with two
or more pins and no wire, names the reference pin of each clock's port
delays as the constraints in use give it, gives the clock's early and late
arrival at that pin at each corner, and gives the worst slack of each path
group for setup and hold at each corner from the extracted parasitics. The
recovery and removal checks form the ``asynchronous`` path group, and the
report gives that group alone in a section of its own for each check and
corner. ``6_signoff_paths.rpt`` beside it holds the worst path of each group,
check and corner. ``make pnr-report`` (``syn/layout/signoff_summary.py``)
reads the report, the router's DRC count and the final constraints. It takes
setup and hold from the path groups of the clocks and of the bounded paths
between the clocks (``path delay``), and recovery and removal from their own
sections. It
fails a run whose report, section or clock is missing, whose recovery or
removal section holds anything but the ``asynchronous`` group, whose line it
cannot read, whose clock is not 2,222 ps, that has a port delay without a
reference pin or a clock with more than one, or that has an unrouted net, a
DRC or a negative setup, hold, recovery or removal slack at either corner.

Equivalence
~~~~~~~~~~~

``make equivalence`` compares the routed netlist of each run (without the
physical-only cells) with a reference elaborated from the RTL at the same
configuration. The RAM macros are black boxes in both, so they are compared
at their pins. Registers are free, which lets the proof accept registers
that synthesis merged, copied or moved, and every power-up state of the
netlist must act as one of the RTL. Units with both clocks are proved with
the control rule off, so this step does not check glitches on clocks and
resets or the clock-domain crossings. A run passes only on a proof. A
refused job, a difference or no answer within the budget (``EQ_WALL_S``,
3,600 s by default) fails it.

Gate-level simulation
~~~~~~~~~~~~~~~~~~~~~

``make gate-x`` runs the synthesized netlist of ``dsg_top`` in the build that
``GATE_BUILD`` names (``small`` by default, or ``large``), or the netlist that
``GATE_NETLIST`` names, with the ASAP7 RVT cell models and the RAM macro
models, without timing, and every flop starting at X. It holds the inputs at zero
and both resets low for 16 clocks, releases them, and after 64 clocks checks
for 64 clocks that every listed output is 0 or 1. The list is ``fe_phase``,
``fe_gain``, ``fe_pole``, ``wd_valid``, ``wd_nrz``, ``wd_precomp``,
``s_axis_tready``, ``m_axis_tvalid``, ``m_axis_tlast``, ``pready``,
``pslverr``, ``irq`` and ``srv_valid``.
An unknown bit fails the run. ``GATE_TOP`` and ``GATE_OUTPUTS`` take another
netlist, where an empty list checks every output.

``make gate-top`` writes one scenario of the build that ``GATE_BUILD``
names with ``dv/gate/wedge_sector_vectors.py`` and runs ``tb_top`` on it,
with ``dsg_top`` replaced by ``dv/gate/dsg_top_shadow.sv``. The scenario
holds a servo wedge of the default servo format at 8 samples per servo bit
and then one sector at the default zone set. Its waveforms, plan and
expected values come from the reference model through the scenario code of
the top-level servo tests, so the test follows the model's servo format and
timing. The writer stops if the model does not read the wedge or decode the
sector.

The shadow module runs the netlist and a copy of the RTL on the same
inputs. The testbench's port checks see the netlist. They cover the
front-end codes in every clock, the servo result at ``srv_valid`` and
``srv_result`` and its clock, the servo result registers, ``SRV_COUNT`` and
the servo interrupt bits read over APB4, and the sector's record on the read
stream. Its probes of the capture request and the loop controls read the RTL
copy, because the netlist no longer names those signals. The module also
fails the run on every output where the netlist differs from a known RTL
value. Synthesize the top first with ``bash tools/synth.sh small dsg_top``
(or ``large``).

How each unit is taken
~~~~~~~~~~~~~~~~~~~~~~

Every unit that ``dsg_top`` instantiates is laid out in both builds, each
from its own synthesis at the build's configuration. Most are laid out
whole and alone. Three kinds are taken otherwise.

The detector is too large for one flat layout (1,877,513 cells in the large
build). It is taken at a reduced size of the same RTL,
``dsg_det+engines=2`` (two engines in place of sixteen or eight, 313,796
cells in the large build), which holds the set, the update and two complete
engines, and by its set alone, ``dsg_det_set``. The engines are copies of
one module, so the two-engine run times every path of an engine and of the
set. One engine alone (``large:dsg_det_engine``) could not be placed on the
RTL before two-reader combining, because its 14,440 port bits needed more
pin positions than the 7,912 on the edge of its die at 45% utilization, and
it is not a run.

The reader glue, ``dsg_rd_ctl`` and ``dsg_rd_delay``, passes logic from its
inputs to its outputs: the joined asperity flags, the fallback at the start
and the reader status from the loop controls and the roles, and the delayed
secondary samples, whose newest clock is the input itself. Each such path
runs from a register of one unit to a register of another. Under the unit
budgets, which leave 60% of the period behind an input and 30% ahead of an
output, a path from an input port to an output port of one run fails
whatever its length, and the role selection and gain select in the top level
are the same kind of path. These units and that selection are therefore
laid out inside ``dsg_front``, with the register file, the gate synchronizer
at the width that the top gives it, both readers' correlators and front
ends, ``dsg_agc_sec``, the equalizer, the loops and the sequencer. Every path
through the glue then starts and ends at a register of the run, and
``dsg_front`` has no path from an input to an output. Laid out alone under
the same settings, on the RTL of commit ``8da7541``, ``large:dsg_rd_ctl``
missed setup by 354.8 ps at WC (from ``ta_active_rd`` to
``fallback_start``) and ``large:dsg_rd_delay`` by 531.5 ps (from the delay
field of the zone set to ``sample_out``), each on a path between its ports.

The units of ``dsg_front`` are also laid out alone, apart from the reader
glue and the gate synchronizer, so a path inside one of them is timed under
the unit budgets as well.

Layout results
~~~~~~~~~~~~~~

Every run was made by one plain ``make pnr`` on a fresh clone of commit
``2aae60d``, after ``make synth`` on the same clone, under the constraints
of the Constraints section and the layout settings of
``syn/layout/config.mk``. ``make synth`` left every netlist current, so
``make pnr`` synthesized nothing again. Four runs went at a time on two
threads each, beside a run of ``.ci/run`` on the same eight-core machine,
and the whole target took 74 minutes, the gate-level runs of both tops
included. Slacks are in picoseconds at 450 MHz. The insertion delay is the
latest arrival of the clock's rising edge at the run's reference pin, at WC
and at BC, given for each clock where a unit has two. The layout and proof
times are only a guide.

.. list-table::
   :header-rows: 1

   * - Run
     - Setup, WC
     - Hold, WC
     - Hold, BC
     - Recovery, WC/BC
     - Removal, WC/BC
     - Reference insertion, WC/BC
     - Signal nets, router DRC
     - Proof
     - Layout time
     - RTL
   * - ``large:dsg_det+engines=2``
     - +406.6
     - +13.5
     - +10.0
     - +495.5/+910.0
     - +252.3/+139.2
     - 394/238
     - all 375,581 routed, 0
     - equivalent (319 s)
     - 1644 s
     - ``2aae60d``
   * - ``large:dsg_ldpc``
     - +295.6
     - +24.0
     - +2.7
     - +533.8/+943.3
     - +259.7/+143.9
     - 496/297
     - all 315,972 routed, 0
     - equivalent (350 s)
     - 2279 s
     - ``2aae60d``
   * - ``large:dsg_front``
     - +179.0
     - +12.3
     - +12.2
     - +421.0/+870.0
     - +36.9/+26.4
     - clk 339/206; host_clk 315/174
     - all 183,115 routed, 0
     - equivalent (227 s)
     - 1048 s
     - ``2aae60d``
   * - ``large:dsg_sbuf``
     - +155.1
     - +15.7
     - +17.0
     - +346.2/+833.2
     - +192.8/+84.2
     - 889/512
     - all 95,024 routed, 0
     - equivalent (18 s)
     - 1477 s
     - ``2aae60d``
   * - ``large:dsg_eq``
     - +129.2
     - +21.7
     - +17.9
     - +587.0/+964.8
     - +144.8/+85.4
     - 212/123
     - all 103,827 routed, 0
     - equivalent (121 s)
     - 452 s
     - ``2aae60d``
   * - ``large:dsg_det_set``
     - +262.7
     - +16.7
     - +13.9
     - +959.0/+1,147.3
     - +58.7/+34.4
     - 287/179
     - all 123,509 routed, 0
     - equivalent (69 s)
     - 583 s
     - ``2aae60d``
   * - ``large:dsg_wr``
     - +134.4
     - +13.1
     - +13.0
     - +1,055.8/+1,203.5
     - +16.6/+14.5
     - clk 166/103; host_clk 87/54
     - all 47,381 routed, 0
     - equivalent (26 s)
     - 325 s
     - ``2aae60d``
   * - ``large:dsg_acq``
     - +443.4
     - +11.1
     - +12.0
     - +714.7/+1,030.3
     - +23.4/+19.6
     - 158/98
     - all 27,289 routed, 0
     - equivalent (23 s)
     - 250 s
     - ``2aae60d``
   * - ``large:dsg_srv``
     - +378.2
     - +22.0
     - +15.9
     - +690.8/+1,003.1
     - +43.7/+32.2
     - 157/96
     - all 32,026 routed, 0
     - equivalent (15 s)
     - 181 s
     - ``2aae60d``
   * - ``large:dsg_regs``
     - +164.4
     - +22.8
     - +15.6
     - +923.7/+1,133.2
     - +29.6/+25.6
     - clk 146/92; host_clk 155/96
     - all 26,169 routed, 0
     - equivalent (6 s)
     - 169 s
     - ``2aae60d``
   * - ``large:dsg_tim``
     - +146.4
     - +19.7
     - +17.4
     - +1,126.2/+1,233.5
     - +54.3/+37.0
     - 87/53
     - all 7,996 routed, 0
     - equivalent (17 s)
     - 106 s
     - ``2aae60d``
   * - ``large:dsg_fmt``
     - +270.7
     - +25.2
     - +17.4
     - +1,116.3/+1,222.9
     - +30.5/+22.1
     - clk 97/60; host_clk 75/42
     - all 7,414 routed, 0
     - equivalent (8 s)
     - 157 s
     - ``2aae60d``
   * - ``large:dsg_dfe``
     - +370.4
     - +11.8
     - +12.2
     - +1,072.0/+1,201.1
     - +41.2/+30.8
     - 81/49
     - all 5,396 routed, 0
     - equivalent (17 s)
     - 149 s
     - ``2aae60d``
   * - ``large:dsg_agc_sec``
     - +462.9
     - +7.3
     - +11.5
     - +1,181.4/+1,260.4
     - +102.2/+60.3
     - 84/46
     - all 2,335 routed, 0
     - equivalent (4 s)
     - 158 s
     - ``2aae60d``
   * - ``large:dsg_agc``
     - +417.5
     - +12.3
     - +14.3
     - +1,242.5/+1,289.2
     - +59.5/+38.6
     - 71/39
     - all 1,872 routed, 0
     - equivalent (2 s)
     - 105 s
     - ``2aae60d``
   * - ``large:dsg_tone_corr``
     - +509.1
     - +8.1
     - +11.7
     - +1,229.5/+1,283.8
     - +63.5/+38.9
     - 72/38
     - all 1,437 routed, 0
     - equivalent (4 s)
     - 91 s
     - ``2aae60d``
   * - ``large:dsg_reset_bridge``
     - +513.4
     - +67.3
     - +31.2
     - +2,142.6/+2,186.3
     - +63.6/+24.1
     - clk 28/14; host_clk 29/15
     - all 48 routed, 0
     - equivalent (1 s)
     - 82 s
     - ``2aae60d``
   * - ``small:dsg_det+engines=2``
     - +352.6
     - +22.2
     - +15.3
     - +672.0/+1,003.8
     - +54.5/+34.9
     - 365/218
     - all 370,966 routed, 0
     - equivalent (157 s)
     - 820 s
     - ``2aae60d``
   * - ``small:dsg_ldpc``
     - +295.6
     - +24.0
     - +2.7
     - +533.8/+943.3
     - +259.7/+143.9
     - 496/297
     - all 315,972 routed, 0
     - equivalent (158 s)
     - 1140 s
     - ``2aae60d``
   * - ``small:dsg_front``
     - +315.4
     - +11.1
     - +11.3
     - +558.0/+952.2
     - +32.7/+19.1
     - clk 218/134; host_clk 220/131
     - all 68,004 routed, 0
     - equivalent (42 s)
     - 215 s
     - ``2aae60d``
   * - ``small:dsg_sbuf``
     - +126.1
     - +10.2
     - +15.8
     - +551.6/+938.4
     - +135.7/+80.7
     - 772/457
     - all 76,740 routed, 0
     - equivalent (13 s)
     - 398 s
     - ``2aae60d``
   * - ``small:dsg_eq``
     - +208.8
     - +18.6
     - +16.8
     - +929.7/+1,133.2
     - +52.9/+34.0
     - 124/74
     - all 16,087 routed, 0
     - equivalent (15 s)
     - 91 s
     - ``2aae60d``
   * - ``small:dsg_det_set``
     - +217.2
     - +15.9
     - +10.7
     - +929.2/+1,141.3
     - +41.2/+32.4
     - 285/179
     - all 118,266 routed, 0
     - equivalent (35 s)
     - 295 s
     - ``2aae60d``
   * - ``small:dsg_wr``
     - +266.8
     - +27.0
     - +19.8
     - +1,080.4/+1,208.0
     - +19.0/+15.3
     - clk 165/101; host_clk 90/59
     - all 47,206 routed, 0
     - equivalent (20 s)
     - 177 s
     - ``2aae60d``
   * - ``small:dsg_acq``
     - +472.3
     - +14.2
     - +13.3
     - +806.7/+1,074.5
     - +39.5/+29.2
     - 139/85
     - all 19,044 routed, 0
     - equivalent (13 s)
     - 114 s
     - ``2aae60d``
   * - ``small:dsg_srv``
     - +433.1
     - +20.2
     - +16.0
     - +886.8/+1,118.8
     - +34.0/+28.8
     - 146/90
     - all 23,225 routed, 0
     - equivalent (10 s)
     - 96 s
     - ``2aae60d``
   * - ``small:dsg_regs``
     - +301.6
     - +24.8
     - +16.1
     - +948.3/+1,143.9
     - +39.5/+29.1
     - clk 133/83; host_clk 152/93
     - all 22,758 routed, 0
     - equivalent (6 s)
     - 111 s
     - ``2aae60d``
   * - ``small:dsg_tim``
     - +168.4
     - +16.1
     - +16.8
     - +1,097.7/+1,221.7
     - +87.4/+53.6
     - 89/49
     - all 5,847 routed, 0
     - equivalent (10 s)
     - 73 s
     - ``2aae60d``
   * - ``small:dsg_fmt``
     - +271.9
     - +21.6
     - +17.5
     - +1,129.3/+1,226.9
     - +34.3/+24.8
     - clk 92/56; host_clk 42/28
     - all 6,584 routed, 0
     - equivalent (3 s)
     - 90 s
     - ``2aae60d``
   * - ``small:dsg_dfe``
     - +370.4
     - +11.8
     - +12.2
     - +1,072.0/+1,201.1
     - +41.2/+30.8
     - 81/49
     - all 5,396 routed, 0
     - equivalent (5 s)
     - 82 s
     - ``2aae60d``
   * - ``small:dsg_agc``
     - +392.7
     - +10.9
     - +14.8
     - +1,228.1/+1,282.8
     - +56.0/+36.0
     - 70/38
     - all 1,478 routed, 0
     - equivalent (2 s)
     - 50 s
     - ``2aae60d``
   * - ``small:dsg_tone_corr``
     - +505.6
     - +9.3
     - +13.7
     - +1,213.6/+1,275.0
     - +62.2/+39.7
     - 74/40
     - all 1,450 routed, 0
     - equivalent (3 s)
     - 50 s
     - ``2aae60d``
   * - ``small:dsg_reset_bridge``
     - +513.4
     - +67.3
     - +31.2
     - +2,142.6/+2,186.3
     - +63.6/+24.1
     - clk 28/14; host_clk 29/15
     - all 48 routed, 0
     - equivalent (1 s)
     - 45 s
     - ``2aae60d``

Every run meets 450 MHz at its first attempt, with every net routed, no
router DRC and no negative setup, hold, recovery or removal slack at WC or
BC, and every routed netlist is proved equal to its RTL, the RAM macros of
``dsg_front``, ``dsg_sbuf`` and ``dsg_ldpc`` compared at their pins. The
small build's ``dsg_ldpc`` gives the same figures as the large build's,
because the decoder uses no field of the build configuration. The worst
paths, from ``6_signoff_paths.rpt`` of each layout, are the following (a
RAM macro is named without its pin):

.. list-table::
   :header-rows: 1

   * - Run
     - Worst setup path, WC
     - Worst hold path (corner)
     - Worst removal path, BC
   * - ``large:dsg_det+engines=2``
     - ``slot_q[0]`` to ``ext_rd[8]``
     - ``req[98]`` to ``u_set.desc_q[98]`` (BC)
     - ``rst_n`` to ``g_engine[0].u_engine.tag_q[9][9]``
   * - ``large:dsg_ldpc``
     - ``state[0]`` to ``chn_rd[10]``
     - ``u_cnu.fin[251]`` to ``u_cmp.g_bank[0].u_ram.g_macro.g_row[0].g_col[0].g_64x256.u_macro`` (BC)
     - ``rst_n`` to ``rd3[18]``
   * - ``large:dsg_front``
     - ``paddr[10]`` to ``u_regs.u_host.u_ext.g_table.u_table.g_macro.g_row[0].g_col[0].g_256x32.u_macro``
     - ``adc_sample[13]`` to ``g_reader[0].u_tone_corr.port_sample[13]`` (BC)
     - ``host_rst_n`` to ``u_regs.u_host.sm_len[4]``
   * - ``large:dsg_sbuf``
     - ``u_recq.take_seq[3]`` to ``rec[35]``
     - ``cap_sample[2]`` to ``u_mem.assembly[130]`` (WC)
     - ``rst_n`` to ``u_mem.pend``
   * - ``large:dsg_eq``
     - ``dfe_sample[9]`` to ``u_fir.product[988]``
     - ``loop_ctl[3]`` to ``u_guard.over_field_1`` (BC)
     - ``rst_n`` to ``u_primary_taps.update[32]``
   * - ``large:dsg_det_set``
     - ``desc[49]`` to ``seed_norm_q[18]``
     - ``desc[30]`` to ``desc_q[30]`` (BC)
     - ``rst_n`` to ``desc_q[116]``
   * - ``large:dsg_wr``
     - ``set[1160]`` to ``u_frame.data_word[18]``
     - ``read_gate`` to ``u_frame.read_gate_reg`` (BC)
     - ``host_rst_n`` to ``host_in_sector``
   * - ``large:dsg_acq``
     - ``set[1148]`` to ``u_sync.gap_newer[1]``
     - ``eq_sample[55]`` to ``delay_line[0][62]`` (WC)
     - ``rst_n`` to ``delay_line[0][39]``
   * - ``large:dsg_srv``
     - ``step[2]`` to ``u_nco.lane_step[214]``
     - ``dfe_sample[16]`` to ``sample_reg[16]`` (BC)
     - ``rst_n`` to ``u_sym.weak_piece[42]``
   * - ``large:dsg_regs``
     - ``stat_valid`` to ``u_host.error_count[30]``
     - ``srv_res[30]`` to ``u_srv_xing.hold[30]`` (BC)
     - ``host_xing_rst_n`` to ``u_srv_xing.ack_toggle``
   * - ``large:dsg_tim``
     - ``set_load`` to ``phase_acc[16]``
     - ``loop_ctl[5]`` to ``start_q`` (BC)
     - ``rst_n`` to ``u_track.gear_count[12]``
   * - ``large:dsg_fmt``
     - ``u_credit_sync.q[4]`` to ``rec_release``
     - ``rec[40]`` to ``u_chan.cur[40]`` (BC)
     - ``rst_n`` to ``u_chan.cur[33]``
   * - ``large:dsg_dfe``
     - ``adc_sample[0]`` to ``port_clips[2]``
     - ``adc_sample[38]`` to ``port_sample[38]`` (WC)
     - ``rst_n`` to ``port_sum[0]``
   * - ``large:dsg_agc_sec``
     - ``corr[18]`` to ``legs[14]``
     - ``sec_sample[3]`` to ``own_sample[3]`` (WC)
     - ``rst_n`` to ``amp_err[52]``
   * - ``large:dsg_agc``
     - ``servo_on`` to ``fe_gain[1]``
     - ``loop_ctl[6]`` to ``u_track.gate_q`` (WC)
     - ``rst_n`` to ``legs[16]``
   * - ``large:dsg_tone_corr``
     - ``corr[25]`` to ``corr[26]``
     - ``adc_sample[23]`` to ``port_sample[23]`` (WC)
     - ``rst_n`` to ``port_sample[18]``
   * - ``large:dsg_reset_bridge``
     - ``u_chan_core.chain[1]`` to ``chan_rst_n``
     - ``u_chan_core.chain[0]`` to ``u_chan_core.chain[1]`` (BC)
     - ``u_host_core.chain[1]`` to ``host_chan_reset``
   * - ``small:dsg_det+engines=2``
     - ``u_set.sums_q[334]`` to ``u_set.step_q[162]``
     - ``smp_data[36]`` to ``g_engine[1].u_engine.smp_shift_q[28]`` (BC)
     - ``rst_n`` to ``go_q[1]``
   * - ``small:dsg_ldpc``
     - ``state[0]`` to ``chn_rd[10]``
     - ``u_cnu.fin[251]`` to ``u_cmp.g_bank[0].u_ram.g_macro.g_row[0].g_col[0].g_64x256.u_macro`` (BC)
     - ``rst_n`` to ``rd3[18]``
   * - ``small:dsg_front``
     - ``u_tim.u_track.started`` to ``u_tim.phase_acc[18]``
     - ``adc_sample[22]`` to ``g_reader[0].u_tone_corr.port_sample[22]`` (WC)
     - ``host_xing_rst_n`` to ``u_regs.u_srv_xing.u_req_sync.meta``
   * - ``small:dsg_sbuf``
     - ``u_recq.take_seq[2]`` to ``rec[52]``
     - ``set[737]`` to ``u_sched.open_desc[33]`` (WC)
     - ``rst_n`` to ``u_recq.stage_rec[62]``
   * - ``small:dsg_eq``
     - ``dfe_sample[8]`` to ``u_fir.product[484]``
     - ``set[1032]`` to ``u_primary_taps.acc[63]`` (BC)
     - ``rst_n`` to ``u_guard.over_valid_1``
   * - ``small:dsg_det_set``
     - ``desc[47]`` to ``seed_norm_q[19]``
     - ``sums[4220]`` to ``sums_q[4220]`` (BC)
     - ``rst_n`` to ``desc_q[105]``
   * - ``small:dsg_wr``
     - ``set[1154]`` to ``u_enc.buf_count[4]``
     - ``write_gate`` to ``u_frame.write_gate_reg`` (BC)
     - ``host_rst_n`` to ``host_in_sector``
   * - ``small:dsg_acq``
     - ``u_sync.sync_closed`` to ``ref_preamble``
     - ``set[1125]`` to ``u_sync.window[3]`` (BC)
     - ``rst_n`` to ``u_sync.count_q[21]``
   * - ``small:dsg_srv``
     - ``step[1]`` to ``u_nco.lane_step[100]``
     - ``reader`` to ``u_result.res[194]`` (BC)
     - ``rst_n`` to ``srv_gate_reg``
   * - ``small:dsg_regs``
     - ``stat_valid`` to ``u_host.error_count[31]``
     - ``stat[7]`` to ``u_host.last_status[7]`` (BC)
     - ``host_xing_rst_n`` to ``u_srv_xing.u_req_sync.meta``
   * - ``small:dsg_tim``
     - ``corr[17]`` to ``meas_fold[1]``
     - ``loop_ctl[6]`` to ``u_track.gate_q`` (WC)
     - ``rst_n`` to ``freq[5]``
   * - ``small:dsg_fmt``
     - ``u_credit_sync.q[4]`` to ``rec_release``
     - ``rec[42]`` to ``u_chan.cur[42]`` (BC)
     - ``rst_n`` to ``u_chan.cur[40]``
   * - ``small:dsg_dfe``
     - ``adc_sample[0]`` to ``port_clips[2]``
     - ``adc_sample[38]`` to ``port_sample[38]`` (WC)
     - ``rst_n`` to ``port_sum[0]``
   * - ``small:dsg_agc``
     - ``servo_on`` to ``fe_gain[5]``
     - ``set[279]`` to ``servo_gain[7]`` (WC)
     - ``rst_n`` to ``lane_err[14]``
   * - ``small:dsg_tone_corr``
     - ``corr[25]`` to ``corr[30]``
     - ``adc_sample[23]`` to ``port_sample[23]`` (WC)
     - ``rst_n`` to ``hist_guard[15]``
   * - ``small:dsg_reset_bridge``
     - ``u_chan_core.chain[1]`` to ``chan_rst_n``
     - ``u_chan_core.chain[0]`` to ``u_chan_core.chain[1]`` (BC)
     - ``u_host_core.chain[1]`` to ``host_chan_reset``

The reset ports of the units are timed, and in every unit but the reset
bridge the worst recovery and removal paths start at a reset port. Removal
is the closest of the four checks in several units, because a reset port
reaches its registers through few buffers: +14.5 ps at BC in the large
``dsg_wr``, from ``host_rst_n`` into the write stream's sector flag, and
+22.1 ps in the large ``dsg_fmt``. The bounded paths between the clocks meet
with room to spare. Their worst slack at WC is +1,824.0 ps in the small
``dsg_wr``, +1,855.4 ps in the large ``dsg_wr``, +1,882.3 ps and
+1,885.1 ps in ``dsg_fmt``, +1,954.5 ps and +1,966.5 ps in ``dsg_front``,
+1,992.6 ps and +1,998.4 ps in ``dsg_regs`` and +2,071.4 ps in
``dsg_reset_bridge``, because each of these paths runs from one register
through a few gates to the next. The closest hold of all runs, +2.7 ps at BC
in ``dsg_ldpc``, ends at a RAM macro pin, which is timed with the platform's
one macro model at both corners.

Every synthesis of a run in the ``make synth`` call of the Results section
finished and meets the estimate:

.. list-table::
   :header-rows: 1

   * - Run
     - Cells
     - Macros
     - Estimate
     - Ideal clocks
     - Worst path with ideal clocks
   * - ``large:dsg_det+engines=2``
     - 313,796
     - 0
     - +12
     - -79
     - ``u_set.sums_q[593]`` to ``u_set.step_q[288]``
   * - ``large:dsg_ldpc``
     - 227,424
     - 93
     - +5
     - +16
     - ``req[144]`` to ``u_issue.issue_edge[5]``
   * - ``large:dsg_front``
     - 145,567
     - 3
     - +22
     - -108 (``clk``)
     - ``u_eq.u_primary_taps.acc[50]`` to ``u_eq.u_primary_taps.acc[48]``
   * - ``large:dsg_sbuf``
     - 30,486
     - 92
     - +16
     - -82
     - ``cap_req[28]`` to ``u_sched.slot_state[1]``
   * - ``large:dsg_eq``
     - 76,215
     - 0
     - +3
     - -184
     - ``dfe_sample[1]`` to ``u_fir.product[16]``
   * - ``large:dsg_det_set``
     - 96,618
     - 0
     - +58
     - -102
     - ``desc[48]`` to ``seed_norm_q[18]``
   * - ``large:dsg_wr``
     - 44,249
     - 0
     - +7
     - -90 (``clk``)
     - ``set[1160]`` to ``u_frame.data_word[14]``
   * - ``large:dsg_acq``
     - 22,950
     - 0
     - +14
     - -115
     - ``state[1]`` to ``ref_level[8]``
   * - ``large:dsg_srv``
     - 26,574
     - 0
     - +122
     - +125
     - ``u_cordic.stage[527]`` to ``u_cordic.stage[635]``
   * - ``large:dsg_regs``
     - 22,277
     - 3
     - +29
     - -104 (``host_clk``)
     - ``paddr[10]`` to the write data of the zone table macro
   * - ``large:dsg_tim``
     - 6,047
     - 0
     - +16
     - -134
     - ``corr[1]`` to ``meas_fold[3]``
   * - ``large:dsg_fmt``
     - 6,381
     - 0
     - +52
     - +153 (``clk``)
     - ``u_chan.sub[0]`` to ``u_chan.crc[16]``
   * - ``large:dsg_dfe``
     - 4,025
     - 0
     - +43
     - -26
     - ``asym_coef[7]`` to ``dfe_sample[16]``
   * - ``large:dsg_agc_sec``
     - 1,775
     - 0
     - +238
     - +189
     - ``amp_shift[1]`` to ``gain_acc[19]``
   * - ``large:dsg_agc``
     - 1,265
     - 0
     - +178
     - +166
     - ``gain_shift[1]`` to ``gain_acc[18]``
   * - ``large:dsg_tone_corr``
     - 1,055
     - 0
     - +377
     - +503
     - ``corr[9]`` to ``corr[10]``
   * - ``large:dsg_reset_bridge``
     - 31
     - 0
     - +453
     - +553 (``clk``)
     - ``u_chan_core.chain[1]`` to ``chan_rst_n``
   * - ``small:dsg_det+engines=2``
     - 309,265
     - 0
     - +9
     - -168
     - ``u_set.sums_q[815]`` to ``u_set.step_q[396]``
   * - ``small:dsg_ldpc``
     - 227,424
     - 93
     - +5
     - +16
     - ``req[144]`` to ``u_issue.issue_edge[5]``
   * - ``small:dsg_front``
     - 57,298
     - 2
     - +3
     - -65 (``clk``)
     - ``u_acq.loop_ctl[6]`` to ``u_tim.phase_acc[17]``
   * - ``small:dsg_sbuf``
     - 27,308
     - 63
     - 0
     - -161
     - ``dec_rsp[6]`` to ``u_recq.stage_rec[108]``
   * - ``small:dsg_eq``
     - 12,773
     - 0
     - +96
     - +106
     - ``u_primary_taps.acc[120]`` to ``u_primary_taps.acc[135]``
   * - ``small:dsg_det_set``
     - 91,835
     - 0
     - +33
     - -133
     - ``desc[48]`` to ``seed_norm_q[19]``
   * - ``small:dsg_wr``
     - 44,146
     - 0
     - +23
     - +25 (``clk``)
     - ``set[1154]`` to ``u_enc.buf_count[4]``
   * - ``small:dsg_acq``
     - 15,989
     - 0
     - +8
     - -68
     - ``state[1]`` to ``ref_level[8]``
   * - ``small:dsg_srv``
     - 19,228
     - 0
     - +72
     - +37
     - ``u_cordic.stage[1007]`` to ``u_cordic.stage[1115]``
   * - ``small:dsg_regs``
     - 19,459
     - 2
     - +64
     - +26 (``host_clk``)
     - ``stat_valid`` to ``u_host.error_count[31]``
   * - ``small:dsg_tim``
     - 4,566
     - 0
     - +12
     - -143
     - ``corr[1]`` to ``meas_fold[3]``
   * - ``small:dsg_fmt``
     - 5,624
     - 0
     - +51
     - +208 (``clk``)
     - ``u_chan.sub[1]`` to ``u_chan.crc[25]``
   * - ``small:dsg_dfe``
     - 4,025
     - 0
     - +43
     - -26
     - ``asym_coef[7]`` to ``dfe_sample[16]``
   * - ``small:dsg_agc``
     - 1,051
     - 0
     - +273
     - +183
     - ``corr[18]`` to ``legs[1]``
   * - ``small:dsg_tone_corr``
     - 1,094
     - 0
     - +374
     - +503
     - ``corr[9]`` to ``corr[10]``
   * - ``small:dsg_reset_bridge``
     - 31
     - 0
     - +453
     - +553 (``clk``)
     - ``u_chan_core.chain[1]`` to ``chan_rst_n``

The negative ideal-clock figures start at an input port with its full budget
(``paddr``, ``dfe_sample``, ``corr``, ``cap_req``, ``dec_rsp``, ``desc``,
``set``) or run between registers (``dsg_dfe``, ``dsg_acq``, the detector's
sums, and in ``dsg_front`` the tap accumulators of the large equalizer and
the loop controls into the small build's timing loop), and every one of
these runs meets at both corners after layout.

Servo unit
~~~~~~~~~~

``large:dsg_srv`` is laid out whole (26,574 cells, no macros). Its zone set
port carries the servo format with ``srv_weak``, and its gate input
``srv_gate`` is timed like any other channel input. The small build's unit
(19,228 cells) is laid out as well. It meets the estimate by 72 ps in
synthesis, with its worst ideal-clock path inside the CORDIC stages
(``u_cordic.stage[1007]`` to ``u_cordic.stage[1115]``, +37 ps), and its
layout meets by +433.1 ps in setup at WC.

Gate-level results
~~~~~~~~~~~~~~~~~~

The netlists of ``dsg_top`` from the ``make synth`` call on commit
``2aae60d`` (see Results) were run by ``make pnr`` in the simulator with the
ASAP7 RVT cell models and the RAM macro models, without timing, one run
after the other. The wall times below are those of the earlier runs on
commit ``e60465c``, whose top netlists had the same cell counts. Under
``make pnr`` both steps of a build took about 5 minutes (large) and 3
minutes (small) beside other work, and every figure below was the same.

.. list-table::
   :header-rows: 1

   * - Step
     - Large build
     - Small build
   * - Netlist of ``dsg_top``
     - 2,358,120 cells, 188 macros, +13 ps by the estimate
     - 1,351,679 cells, 158 macros, +5 ps by the estimate
   * - ``make gate-x``
     - passed, 12 s (``GATE_BUILD=large``)
     - passed, 7 s
   * - ``make gate-top``
     - passed, 140 s (``GATE_BUILD=large``)
     - passed, 94 s

``make gate-x`` started every flop at X, held both resets for 16 clocks, and
found all 13 listed outputs, ``m_axis_tlast`` and ``srv_valid`` among them,
known in each of the 64 clocks that it checks after 64 clocks out of reset,
in both builds.

``make gate-top`` ran one servo wedge and then one sector through ``tb_top``
on each netlist, and every check passed in both builds. The netlist never
differed from a known value of the RTL copy. The servo result gave status 0,
``sam_pos`` 64, track 1445, wedge 17, the four bursts and ``amp`` 397,548
(large) and 404,470 (small), as the model expects, and the result registers
read over APB4 matched them. The sector then locked after 176 bits in the
large build and 108 in the small, was framed by SM1, and its record with
1,023 data words matched the model's over 5,493 compared clocks (large) and
10,438 (small).

What was not run
----------------

- No build of the whole design was laid out. The top netlists of both
  builds were simulated on the RTL of commit ``2aae60d`` and never proved
  equal to their RTL as a whole.
- ``dsg_det`` was laid out only at two engines and by its set, and
  ``dsg_det_engine`` alone was not tried again after it could not be placed
  on the RTL before two-reader combining. ``dsg_rd_ctl``, ``dsg_rd_delay``
  and the gate synchronizer at the top's width were laid out only inside
  ``dsg_front``.
- Equivalence was proved unit by unit on the routed netlists, never on the
  top-level netlist. The proofs check neither clock-domain crossings nor
  glitches on clocks and resets. Gate-level simulation runs without timing.
