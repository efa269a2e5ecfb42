Implementation
==============

The design is synthesized for the slow corner of the ASAP7 PDK (RVT cells,
SS libraries) with both clocks at 450 MHz. The RAM wrappers place every array
of more than 4,096 bits in the platform's fakeram macros, and smaller arrays
are built from flip-flops. The tools in use, their versions and the scripts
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
(889 ps) and a minimum delay of 20 ps. The block is expected to sit between
registered neighbours, and 40% leaves them room for a flop, some logic and the
wire to the pin. The minimum of 20 ps stands for the clock-to-output of a
neighbouring flop, so hold is checked at every port once the clock tree
exists.

The constraints hold two exceptions:

.. list-table::
   :header-rows: 1

   * - Exception
     - Reason
   * - ``set_clock_groups -asynchronous`` between ``clk`` and ``host_clk``
     - Every crossing goes through a two-flop synchronizer, a gray-pointer
       FIFO or a bundle whose data is held stable until it is acknowledged.
   * - ``set_false_path -from`` ``rst_n``, ``host_rst_n``, ``read_gate``,
       ``write_gate`` and ``servo_gate``
     - The resets assert asynchronously and are released through reset
       synchronizers, and the gates enter through two-flop synchronizers.
       Their port delays only document the budget.

Synthesis leaves the reset and clock nets unbuffered, and the layout buffers
them. A timer that reads the synthesized netlist before placement therefore
shows the recovery checks at the reset pins far late. Until placement, you
should read only the timing of the data pins. From placement on, recovery and
removal are timed like any other check.

Units are synthesized and laid out alone with ``syn/dsg_unit.sdc``. It
creates the same clocks on the unit's own ``clk`` and ``host_clk`` ports,
places the APB4, stream, ``irq``, ``stat`` and ``host_*`` ports in the host
domain and every other port in the channel domain, and cuts the same resets
as the top level, and the crossing resets ``chan_xing_rst_n`` and
``host_xing_rst_n`` with them. At the top level both crossing resets come from
registers of the reset bridge, and ``host_xing_rst_n`` asserts from its
register as well, so its paths through the clear pins of the host end (to
``s_axis_tready``, for example) are timed as ``host_clk`` paths. ``rst_n``
reaches only two host flops of the bridge, the catcher and ``host_ack``,
which feed only the bridge's synchronizers (see :doc:`interface`, section
Reset bridge).

The port budgets of the unit constraints differ from those of the top level,
because both ends of a path between two units are units:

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
     - 20 ps
     - 30% ahead of the port

The two ends of a path between units therefore use 90% of the period, and
10% is left for the route between them. A unit output must come from a
register or close to it. A combinational path from an input port to an
output port of the same unit fails, as it should, because at the top level
it would join two budgets of 60% and 30% to a third.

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

Both builds were synthesized by one ``make synth`` call on commit
``e0d3934``, whole and unit by unit: ``dsg_top`` and each of the thirteen
units of each build, under the unit constraints of the Constraints section.
The call took 16 minutes on two threads, one build after the other. Slacks
are in picoseconds at the slow corner. The estimate is the figure that the
target checks. The ideal-clock columns give the worst path of each clock as
timed with ideal clocks and no buffering. Every array of more than 4,096
bits was placed in macros in every run.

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
     - 2,289,913
     - 422,824
     - 705,485
     - 187
     - +26
     - -131
     - +11
   * - ``dsg_reset_bridge``
     - 32
     - 15
     - 7
     - 0
     - +453
     - +553
     - +565
   * - ``dsg_regs``
     - 19,255
     - 5,748
     - 3,880
     - 2
     - +2
     - +505
     - -28
   * - ``dsg_dfe``
     - 3,374
     - 493
     - 516
     - 0
     - +89
     - +29
     - -
   * - ``dsg_eq``
     - 35,567
     - 5,269
     - 5,699
     - 0
     - +2
     - -76
     - -
   * - ``dsg_tim``
     - 6,993
     - 832
     - 991
     - 0
     - +7
     - +52
     - -
   * - ``dsg_agc``
     - 1,265
     - 218
     - 191
     - 0
     - +206
     - +171
     - -
   * - ``dsg_acq``
     - 22,784
     - 3,377
     - 3,517
     - 0
     - +15
     - -91
     - -
   * - ``dsg_sbuf``
     - 28,711
     - 5,989
     - 228,078
     - 92
     - +24
     - +6
     - -
   * - ``dsg_det``
     - 1,875,088
     - 344,126
     - 272,819
     - 0
     - +38
     - -66
     - -
   * - ``dsg_ldpc``
     - 230,431
     - 41,962
     - 178,362
     - 93
     - +2
     - +246
     - -
   * - ``dsg_fmt``
     - 5,063
     - 1,336
     - 772
     - 0
     - +39
     - +193
     - +481
   * - ``dsg_wr``
     - 44,645
     - 7,320
     - 6,354
     - 0
     - +5
     - -31
     - +369
   * - ``dsg_srv``
     - 26,553
     - 6,578
     - 4,538
     - 0
     - +141
     - +83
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
     - 1,351,101
     - 254,264
     - 502,832
     - 158
     - +21
     - -167
     - -40
   * - ``dsg_reset_bridge``
     - 32
     - 15
     - 7
     - 0
     - +453
     - +553
     - +565
   * - ``dsg_regs``
     - 19,285
     - 5,748
     - 3,881
     - 2
     - +64
     - +505
     - +18
   * - ``dsg_dfe``
     - 2,149
     - 350
     - 331
     - 0
     - +89
     - +35
     - -
   * - ``dsg_eq``
     - 12,785
     - 2,258
     - 2,090
     - 0
     - +63
     - +44
     - -
   * - ``dsg_tim``
     - 5,405
     - 749
     - 782
     - 0
     - +6
     - +23
     - -
   * - ``dsg_agc``
     - 1,055
     - 181
     - 158
     - 0
     - +278
     - +285
     - -
   * - ``dsg_acq``
     - 15,836
     - 2,703
     - 2,515
     - 0
     - +4
     - -90
     - -
   * - ``dsg_sbuf``
     - 25,508
     - 5,807
     - 162,502
     - 63
     - +21
     - +65
     - -
   * - ``dsg_det``
     - 977,328
     - 181,258
     - 142,070
     - 0
     - +32
     - -99
     - -
   * - ``dsg_ldpc``
     - 230,431
     - 41,962
     - 178,362
     - 93
     - +2
     - +246
     - -
   * - ``dsg_fmt``
     - 5,063
     - 1,336
     - 772
     - 0
     - +39
     - +193
     - +481
   * - ``dsg_wr``
     - 44,009
     - 7,297
     - 6,241
     - 0
     - +6
     - +1
     - +367
   * - ``dsg_srv``
     - 19,235
     - 4,991
     - 3,337
     - 0
     - +65
     - +25
     - -

Every run of both builds meets 450 MHz by the estimate, so ``make synth``
passes on both builds. The netlist of every unit other than ``dsg_regs`` is
identical to that of the ``make synth`` call on ``ad474f7``, in both builds.
Since that commit the RTL changed only in the servo format registers of
``dsg_regs`` and in an assertion of ``dsg_srv``, which synthesis does not
read.

A servo format write now takes its decode, its old word and its refusal
from registers that are loaded in every clock with ``psel`` high. The path
from the ``paddr`` port into the servo format registers, which on
``ad474f7`` made the small ``dsg_top`` miss the estimate by 12 ps (-298 ps
with ideal clocks), no longer appears among the worst paths or endpoints of
either top. The worst ``host_clk`` path of ``dsg_top`` now
runs from ``paddr`` into the copy word of the host registers
(``u_regs.u_host.copy_word[3]``), +11 ps large and -40 ps small with ideal
clocks, and such paths meet the estimate by 227 ps (large) and 317 ps
(small). The ``dsg_regs`` unit alone meets the estimate by only 2 ps in the
large build (64 ps small), from ``paddr`` with its full unit budget of
889 ps into ``u_host.copy_active``.

The latest path of both tops by the estimate runs from an engine's level
merge flag into its level sums (``u_det.g_engine[7].u_engine.u_stats``),
+26 ps large and +21 ps small. With ideal clocks the worst ``clk`` path of
``dsg_top`` runs inside ``dsg_eq`` in the large build (``u_eq.acc[192]`` to
``u_eq.acc[204]``, -131 ps) and inside ``dsg_dfe`` in the small build
(``u_dfe.asym_coef[7]`` to ``u_dfe.dfe_sample[24]``, -167 ps). The negative
ideal-clock figures of the unit runs either start at an input port with
its full budget (``set`` in the large ``dsg_wr``, ``dfe_sample`` in the
large ``dsg_eq``, ``stat_valid`` in the large ``dsg_regs``) or run
between registers: the gap levels of ``dsg_acq`` (-91 ps large, -90 ps
small) and the statistics sums into the step registers of ``dsg_det``
(-66 ps large, -99 ps small). ``dsg_fmt`` and ``dsg_ldpc`` take the build
configuration but use none of its fields, so their figures are the same in
both builds. No output of ``dsg_top`` is reached from an input through
logic alone (``ports_through.txt``), and no output path of ``dsg_top``
fails with ideal clocks (``ports_to.txt``), ``srv_valid`` and ``srv_result``
included.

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
``PNR_RUNS`` holds fifteen runs: every unit that ``make synth``
synthesizes for the large build, with ``dsg_det`` taken at two engines
(``large:dsg_det+engines=2``), the detector's set (``large:dsg_det_set``)
and the sign-sign equalizer of the small build (``small:dsg_eq``). The
section How each unit is taken below gives the reason for the detector and
for the small build's servo unit. To take a part of the list, name the runs:

.. code-block:: sh

   make pnr-synth pnr pnr-report equivalence PNR_RUNS="large:dsg_agc large:dsg_dfe"

Use ``make -k`` to lay out and prove the runs whose synthesis misses the
estimate as well.

.. list-table::
   :header-rows: 1

   * - Target
     - Step
     - Output
   * - ``make pnr-synth``
     - Synthesizes each run alone and keeps the inner stages that guide the
       proof. It takes every run and fails at the end if a run stopped or
       the summary of its build failed.
     - ``build/syn/<build>/<name>/``
   * - ``make pnr``
     - Lays out each run in turn, from the floorplan to the merged GDS, on
       ``PNR_CORES`` threads (2 by default), and fails at the end if a run
       did not finish.
     - ``build/syn/layout/<name>_<build>/``
   * - ``make pnr-report``
     - Prints one line per run: whether every net is routed, the router's DRC
       count, the worst setup slack at WC and the worst hold slack at WC and
       BC. Below it, each clock's reference pin and the clock's insertion
       delay at that pin at WC and BC.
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
``syn/dsg_unit.sdc``, with a maximum and a minimum delay on every port. A
second attempt at a unit can set its own ``CORE_UTILIZATION`` and
``PLACE_DENSITY`` in the environment of the layout step. ``dsg_agc`` is
placed at 25% utilization, because its 1,128 port bits need more pin
positions than the edge of its die holds at 45%.

After the flow's final report, ``syn/layout/signoff_report.tcl`` writes
``6_signoff.rpt`` into the run's reports. It counts the signal nets with two
or more pins and no wire, names the reference pin of each clock's port
delays as the constraints in use give it, gives the clock's early and late
arrival at that pin at each corner, and gives the worst slack of each path
group at each corner from the extracted parasitics. ``make pnr-report``
(``syn/layout/signoff_summary.py``) reads that file, the router's DRC count
and the final constraints. It fails a run whose report, section or clock is
missing, whose line it cannot read, whose clock is not 2,222 ps, that has a
port delay without a reference pin or a clock with more than one, or that
has an unrouted net, a DRC or a negative slack.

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
``s_axis_tready``, ``m_axis_tvalid``, ``pready``, ``pslverr`` and ``irq``.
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

Every unit of the large build and the small build's ``dsg_eq`` is laid out
whole from its own synthesis, except ``dsg_det``. The small build's
``dsg_srv`` has no run of its own. It differs from the large build's only
in the stages that take one sample of each lane (the sample registers, the
lane positions, the DFT products and the symbol sums), which are half as
wide, and every other
stage is the same in both builds. A flat layout of the whole
detector (1,837,957 cells) is not planned. It is taken at a reduced size of
the same RTL, ``large:dsg_det+engines=2`` (two engines in place of sixteen,
304,773 cells), which holds the set, the update and two complete engines,
and its set alone, ``large:dsg_det_set``. The sixteen engines are copies of
one module, so the two-engine run times every path of an engine and of the
set. ``large:dsg_det_engine`` (one engine alone) cannot be placed: its
14,440 port bits need more pin positions than the 7,912 on the edge of its
die at 45% utilization.

Layout results
~~~~~~~~~~~~~~

``large:dsg_regs`` was synthesized with ``make pnr-synth``, laid out with
``make pnr PNR_CORES=2``, read back with ``make pnr-report`` and proved with
``make equivalence`` on commit ``e0d3934``, each with
``PNR_RUNS=large:dsg_regs``. Every other run stands on commit ``ad474f7``,
because its netlist has not changed since. The netlist of every other unit
that ``make synth`` synthesizes on ``e0d3934`` is identical to the one laid
out, and ``make pnr-synth`` on ``e0d3934`` gave the same netlists for
``large:dsg_det+engines=2`` and ``large:dsg_det_set`` as those laid out.
``large:dsg_det_set`` was synthesized and laid out on commit ``c99e936``,
whose RTL differs from ``ad474f7`` only in the engine's statistics, which
the set does not hold. The runs on ``ad474f7`` were synthesized by
``make pnr-synth PNR_RUNS=<runs>``, laid out with
``make pnr PNR_RUNS=<run> PNR_CORES=2``, read back with ``make pnr-report``
and proved with ``make equivalence``, two runs at a time on a shared
machine. Every run is under the unit constraints of the Constraints
section, in which the gate ports of the units are timed, and took the layout
settings of ``syn/layout/config.mk``. Slacks are in picoseconds at 450 MHz. The insertion delay is the latest
arrival of the clock's rising edge at the run's reference pin, at WC and at
BC, in picoseconds, given for each clock where a unit has two. The layout
times are only a guide.

.. list-table::
   :header-rows: 1

   * - Run
     - Setup, WC
     - Hold, WC
     - Hold, BC
     - Reference insertion, WC/BC
     - Nets, router DRC
     - Proof
     - Layout time
   * - ``large:dsg_reset_bridge``
     - +513.6
     - +64.0
     - +24.3
     - clk 28/14; host_clk 29/15
     - all routed, 0
     - equivalent (1 s)
     - 39 s
   * - ``large:dsg_regs``
     - +188.5
     - +24.1
     - +16.5
     - clk 144/88; host_clk 182/101
     - all routed, 0
     - equivalent (4 s)
     - 59 s
   * - ``large:dsg_dfe``
     - +418.7
     - +11.1
     - +14.2
     - 90/50
     - all routed, 0
     - equivalent (3 s)
     - 37 s
   * - ``large:dsg_eq``
     - +157.6
     - +22.1
     - +15.8
     - 165/104
     - all routed, 0
     - equivalent (26 s)
     - 81 s
   * - ``small:dsg_eq``
     - +185.7
     - +14.0
     - +12.3
     - 125/80
     - all routed, 0
     - equivalent (17 s)
     - 73 s
   * - ``large:dsg_tim``
     - +200.8
     - +26.9
     - +19.2
     - 91/56
     - all routed, 0
     - equivalent (13 s)
     - 39 s
   * - ``large:dsg_agc``
     - +415.7
     - +11.3
     - +14.8
     - 68/36
     - all routed, 0
     - equivalent (1 s)
     - 40 s
   * - ``large:dsg_acq``
     - +418.1
     - +20.3
     - +15.3
     - 137/85
     - all routed, 0
     - equivalent (8 s)
     - 128 s
   * - ``large:dsg_sbuf``
     - +103.1
     - +14.9
     - +11.5
     - 905/537
     - all routed, 0
     - equivalent (21 s)
     - 851 s
   * - ``large:dsg_det+engines=2``
     - +360.5
     - +16.5
     - +11.6
     - 395/234
     - all routed, 0
     - equivalent (103 s)
     - 680 s
   * - ``large:dsg_det_set``
     - +336.3
     - +5.9
     - +9.3
     - 280/170
     - all routed, 0
     - equivalent (67 s)
     - 208 s
   * - ``large:dsg_ldpc``
     - +178.2
     - +26.6
     - +7.4
     - 559/347
     - all routed, 0
     - equivalent (137 s)
     - 865 s
   * - ``large:dsg_fmt``
     - +273.1
     - +26.1
     - +18.9
     - clk 90/56; host_clk 42/28
     - all routed, 0
     - equivalent (3 s)
     - 60 s
   * - ``large:dsg_wr``
     - +153.0
     - +21.1
     - +15.3
     - clk 178/115; host_clk 93/59
     - all routed, 0
     - equivalent (12 s)
     - 87 s
   * - ``large:dsg_srv``
     - +395.3
     - +20.9
     - +14.1
     - 157/94
     - all routed, 0
     - equivalent (17 s)
     - 94 s

Every run meets 450 MHz with every net routed, no router DRC and positive
setup and hold slack at both corners, and every routed netlist is proved
equal to its RTL, the RAM macros of ``dsg_regs``, ``dsg_sbuf`` and
``dsg_ldpc`` compared at their pins. Each run met at its first attempt. The
worst paths, from the final report of each layout, are the following:

.. list-table::
   :header-rows: 1

   * - Run
     - Worst setup path, WC
     - Worst hold path (corner)
   * - ``large:dsg_reset_bridge``
     - ``u_host_core.chain[1]`` to ``host_chan_reset``
     - ``u_host_core.chain[1]`` to ``host_chan_reset`` (BC)
   * - ``large:dsg_regs``
     - ``stat_valid`` to ``u_host.error_count[31]``
     - ``srv_res[182]`` to ``u_srv_xing.hold[182]`` (BC)
   * - ``large:dsg_dfe``
     - ``adc_sample[2]`` to ``port_clips[2]``
     - ``set[636]`` to ``asym_coef[3]`` (WC)
   * - ``large:dsg_eq``
     - ``dfe_sample[8]`` to ``product[1384]``
     - ``ta_erase`` to ``u_erase.erase_line[0]`` (BC)
   * - ``small:dsg_eq``
     - ``dfe_sample[0]`` to ``product[502]``
     - ``loop_ctl[6]`` to ``u_track.gate_q`` (BC)
   * - ``large:dsg_tim``
     - ``set_load`` to ``phase_acc[14]``
     - ``set[649]`` to ``saved_freq[0]`` (BC)
   * - ``large:dsg_agc``
     - ``servo_on`` to ``fe_gain[2]``
     - ``loop_ctl[6]`` to ``u_track.gate_q`` (WC)
   * - ``large:dsg_acq``
     - ``set[909]`` to ``u_sync.gap_newer[1]``
     - ``set[382]`` to ``loop_ctl[2]`` (BC)
   * - ``large:dsg_sbuf``
     - ``u_recq.take_seq[0]`` to ``rec[0]``
     - ``cap_sample[4]`` to ``u_mem.assembly[132]`` (BC)
   * - ``large:dsg_det+engines=2``
     - ``u_set.norm_q[137]`` to ``u_set.run_q[280]``
     - ``req[58]`` to ``u_set.desc_q[58]`` (BC)
   * - ``large:dsg_det_set``
     - ``desc[45]`` to ``seed_norm_q[18]``
     - ``sums[1745]`` to ``sums_q[1745]`` (WC)
   * - ``large:dsg_ldpc``
     - ``state[0]`` to ``chn_rd[0]``
     - ``u_cnu.fin[2348]`` to a RAM macro of ``u_cmp`` (BC)
   * - ``large:dsg_fmt``
     - ``u_credit_sync.q[4]`` to ``rec_release``
     - ``rec[15]`` to ``u_chan.cur[15]`` (BC)
   * - ``large:dsg_wr``
     - ``set[913]`` to ``u_frame.data_word[2]``
     - ``read_gate`` to ``u_frame.read_gate_reg`` (BC)
   * - ``large:dsg_srv``
     - ``step[2]`` to ``u_nco.lane_step[213]``
     - ``dfe_sample[10]`` to ``sample_reg[10]`` (BC)

The gate ports are now timed, and they meet in every unit that has one. The
worst hold path of ``dsg_wr`` runs from its ``read_gate`` port into the gate
register of the framer (+15.3 ps at BC). ``dsg_agc`` again places its core
at 25% utilization, and its pins fit with the wider zone set. Against the
layouts before ``ad474f7``, setup slack at WC fell by 64 ps in
``dsg_sbuf`` and rose by 135 ps in ``dsg_acq`` and by 90 ps in the large
``dsg_eq``. With the servo format registers of ``e0d3934``, ``dsg_regs``
meets setup at WC by 188.5 ps, 103.9 ps less than on ``ad474f7``, and its
worst path now runs from the ``stat_valid`` port with its full input budget
into the error counter, where on ``ad474f7`` it ran from a zone set bit to
its port.

``dsg_det+engines=2`` was also laid out on ``c99e936``, before the change to
the statistics. It met with +379.9 ps setup at WC and +10.3 ps and +8.1 ps
hold at WC and BC, its worst setup path then running from an engine's merge
flag into its level sums, and it was proved equal to that RTL.

Every ``make pnr-synth`` call on ``ad474f7`` and earlier failed at its end
on the summary of its build, which also reads the ``dsg_top`` row. The large
``dsg_top`` row missed the estimate on ``c99e936`` or was still being written
by a ``make synth`` call that ran at the same time, and the small
``dsg_top`` missed it on ``ad474f7``. The calls on ``e0d3934`` passed,
because both tops now meet the estimate (see Results). Every synthesis of a
run finished, and every run meets the estimate:

.. list-table::
   :header-rows: 1

   * - Run
     - Cells
     - Macros
     - Estimate
     - Ideal clocks
     - Worst path with ideal clocks
   * - ``large:dsg_det+engines=2``
     - 312,148
     - 0
     - +10
     - -123
     - ``u_set.sums_q[482]`` to ``u_set.step_q[234]``
   * - ``large:dsg_det_set``
     - 95,431
     - 0
     - +6
     - -83
     - ``sums_q[75]`` to ``step_q[36]``

The rows of the other thirteen runs are those of ``make synth`` in the
tables of the Results section.

Servo unit
~~~~~~~~~~

``large:dsg_srv`` is laid out whole (26,553 cells, no macros). Its zone set
port carries the servo format with ``srv_weak``, and its gate input
``srv_gate`` is timed like any other channel input. The small build's unit
has no layout of its own (section How each unit is taken). It meets the
estimate by 65 ps in synthesis, with its worst ideal-clock path inside the
CORDIC stages (``u_cordic.stage[927]`` to ``u_cordic.stage[1035]``, +25 ps).

Gate-level results
~~~~~~~~~~~~~~~~~~

The netlists of ``dsg_top`` from the ``make synth`` call on commit
``e0d3934`` (see Results) were run in the simulator with the ASAP7 RVT cell
models and the RAM macro models, without timing. The large build's
``make gate-top`` ran with no synthesis beside it. The wall times are those
of a shared machine.

.. list-table::
   :header-rows: 1

   * - Step
     - Large build
     - Small build
   * - Netlist of ``dsg_top``
     - 2,289,913 cells, 187 macros, +26 ps by the estimate
     - 1,351,101 cells, 158 macros, +21 ps by the estimate
   * - ``make gate-x``
     - passed, 15 s (``GATE_BUILD=large``)
     - passed, 7 s
   * - ``make gate-top``
     - passed, 141 s (``GATE_BUILD=large``)
     - passed, 130 s

``make gate-x`` started every flop at X, held both resets for 16 clocks, and
found ``fe_phase``, ``fe_gain``, ``fe_pole``, ``wd_valid``, ``wd_nrz``,
``wd_precomp``, ``s_axis_tready``, ``m_axis_tvalid``, ``pready``,
``pslverr`` and ``irq`` known in each of the 64 clocks that it checks after
64 clocks out of reset, in both builds.

``make gate-top`` ran one servo wedge and then one sector through ``tb_top``
on each netlist, and every check passed in both builds. The netlist never
differed from a known value of the RTL copy. The servo result gave status 0,
``sam_pos`` 64, track 1445, wedge 17, the four bursts and ``amp`` 397,548
(large) and 404,470 (small), as the model expects, and the result registers
read over APB4 matched them. The sector then locked after 176 bits in the
large build and 108 in the small, was framed by SM1, and its record with
1,023 data words matched the model's over 5,493 compared clocks (large) and
10,438 (small). On ``ad474f7`` both runs had failed on the amplitude alone,
with the same values from the netlist and the RTL copy, and the
corrected closed-loop model now expects these values.

What was not run
----------------

- No build of the whole design was laid out. The top netlists of both
  builds were simulated on the RTL of commit ``e0d3934`` and never proved
  equal to their RTL as a whole.
- ``dsg_det`` was laid out only at two engines and by its set, and
  ``dsg_det_engine`` alone could not be placed. The small build's
  ``dsg_srv`` was synthesized but not laid out or proved.
- Equivalence was proved unit by unit on the routed netlists, never on the
  top-level netlist. The proofs check neither clock-domain crossings nor
  glitches on clocks and resets. Gate-level simulation runs without timing.
- Only ``large:dsg_regs`` was laid out again on ``e0d3934``. The other
  runs stand on ``ad474f7`` (``large:dsg_det_set`` on ``c99e936``), whose
  netlists are identical to those of ``e0d3934``.
