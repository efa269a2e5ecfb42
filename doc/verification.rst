Verification
============

The block is checked against one reference model written in Python from this
specification alone. The model lives in ``dv/model`` and uses NumPy and SciPy
only. Tests of single units drive the unit with vectors that the model wrote,
and the top-level tests run ``dsg_top`` in closed loop with a front-end model
that plays a recorded waveform at the phase and gain the block commands. The
same front end is modelled in Python with integer arithmetic, so the
testbench and the model see exactly the same samples.

Every test runs under both the simulator and Verilator, and Verilator also
measures line and branch coverage. You run one test, or all of them, with
``python3 dv/run_tests.py [--only NAME ...] [--sim sim|verilator] [--coverage]``.
Vectors are written at run time into the test's own build folder, which the
testbench receives as ``+vec=<dir>``. No vector file is committed.

The runner builds each Verilator testbench once for all of its rows. It
compiles the models of the benches whose runs last about a second
(``QUICK_BENCHES`` in the runner) without C++ optimization, which halves
their build time. For every bench with more than one row, the simulator's
compiled design is kept after the first passing run, and each later run
starts from a copy of it. The runner sizes its parallel work from the cores
it may run on, so ``taskset`` or a container that narrows them is honoured.

Reference model
---------------

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``waveform.py``
     - Lorentzian read-back waveform at 128 phases per bit
   * - ``fe_model.py``
     - integer front end (highpass, gain, sampling phase, ADC)
   * - ``code.py``
     - CRC, scrambler, LDPC encoder and the sector's fields
   * - ``eq_model.py``
     - ``dsg_dfe`` and ``dsg_eq``, bit-exact per clock
   * - ``acq_model.py``
     - ``dsg_tim``, ``dsg_agc`` and ``dsg_acq``, bit-exact per clock
   * - ``frontend.py``
     - the whole read front end in closed loop with the front-end model
   * - ``fe_vectors.py``, ``eq_vectors.py``
     - vector writers for the unit tests ``fe_model`` and ``eq``
   * - ``top_vectors.py``, ``acq_vectors.py``
     - scenarios for the top-level testbench
   * - ``asperity_vectors.py``, ``asperity_swap_21db_vectors.py``,
       ``corner_vectors.py``, ``sync_vectors.py``, ``zone_vectors.py``
     - scenarios of several reads for the front-end corner cases
   * - ``acq_sweep.py``, ``eq_target.py``
     - the acquisition and equalization targets

Expected values always come from the model or from an independent
implementation (Python's ``zlib.crc32`` for the CRC, a dense GF(2) solve for
the encoder), and never from a run of the design. Where the model and the RTL
disagree, the chapter of the unit decides which one is wrong.

Waveform generator
------------------

Channel
~~~~~~~

The channel is the Lorentzian channel of *A PRML Equalizer for Hard Disk
Drives with Low Sensitivity to Sampling Phase Variation*, section 3, equation
(5). The isolated transition response is

.. code-block:: none

   l(t) = 1 / (1 + (2 t / PW50)^2)

with t and PW50 in bits, so PW50 is the density PW50/T. NRZ bits (1 is +1,
0 is -1) become transitions d_k = (a_k - a_{k-1}) / 2, with no transition
into the first bit, and the noiseless read-back is the sum of d_k l(t - t_k).
The transition into bit k sits at t_k = k (1 + f 10^-6) for a frequency offset
of f ppm, rounded to the 1/128-bit grid. The response is truncated at 128 bits
on each side, and the first bit is taken as held for that long before the
record.

This response has no DC content, as a class-IV channel does, so an equalizer
can only reach a target whose levels sum to zero at DC (g0 + g1 + g2 = 0).
The top-level tests use the target (8, 0, -8). Without noise a 10-tap FIR
reaches it at PW50/T 2.5 within a mean squared error of 0.003 with the
symmetric taps (-1, -2, 5, -80, 199, -80, 5, -2, 0, -1) in units of 1/256,
which is the ``tap_init`` the tests program (the small build drops the
outer taps). A target such as (8, 16, 8) leaves a mean squared error of about 72
(in ``eq_sample`` units) even without noise, and sync marks are then missed.

Noise and SNR
~~~~~~~~~~~~~

SNR is the peak of the isolated transition response over the RMS of the noise
in the bit bandwidth (``|f| < 1/2T``):

.. code-block:: none

   SNR = 20 log10(V_peak / sigma)

This is the definition that *LMS Filter Adaptation in PRML Channels*, section
1, uses for its 25 dB example at PW50/T 2.0 ("over the bandwidth of
interest"), and it is used for every SNR in this project, including the 21 dB
of the acquisition target. The noise is white Gaussian at one sample per bit
with variance sigma^2, interpolated band-limited (zero-padded in frequency)
onto the 128-phase grid. Every sampling phase therefore sees variance sigma^2,
and samples one bit apart are uncorrelated.

Scale
~~~~~

Waveform values are integers in units of 1/64 ADC step at 0 dB gain. The
amplitude is set so that the 1100 preamble peaks at 16 ADC steps, over all
phases, when the front-end gain code equals the zone's ``gain_init`` and the
gain error is 0 dB. A gain error of G dB multiplies the whole waveform by
10^(G/20). At PW50/T 2.5 the preamble peak is 0.562 of the isolated peak, so
the isolated peak is about 28.5 ADC steps.

Asperities
~~~~~~~~~~

A thermal asperity adds a baseline offset that rises linearly over r bits to
its height H and then decays as H exp(-t/tau). H is given as a multiple of the
signal range, taken as twice the isolated peak. The three asperities of *LMS
Filter Adaptation in PRML Channels*, section 2.2, are a fast one of moderate
height, one of the same rates and twice the height, and one of the first
height whose rise is half as fast and whose decay is ten times slower. The
tests add a fourth at the fast rates and 2 signal ranges, the low end of the
2 to 8 times the signal range that the same section gives.

Asymmetry and defects
~~~~~~~~~~~~~~~~~~~~~

MR asymmetry bends the noiseless read-back s into s + q s^2 / V_peak, so
with q = 0.1 the positive peaks are 10 % larger than the negative ones. The
bend is applied before the noise and the asperities. The zone's ``asym_a``
that cancels it at the initial gain is round(4096 q / V), with V the
isolated peak in ADC steps (14 for q = 0.1 at PW50/T 2.5).

A defect is a burst of band-limited noise over a stretch of bits, with an
RMS given as a fraction of the isolated peak.

Files
~~~~~

A waveform is written as one 32-bit two's-complement hex word a line, 128
lines a bit, from index 0. The testbench loads it with ``$readmemh``. A random
seed is fixed in every generator, so a rerun writes the same file.

Two readers
~~~~~~~~~~~

For the two-reader rows the generator writes one waveform per reader, each
in the format above, so that each reader's front end is one instance of the
front-end model below. The slider flies over three tracks. The centre track
holds the sector and the inner and outer tracks hold random bits. The primary
reads the centre track plus a fraction of the outer track and the secondary
reads the centre track plus a fraction of the inner track, both through the
Lorentzian above at the same PW50/T. The secondary leads, so it sees the
transition into bit k at t_k - (D + f), with D whole bits and a fraction f
rounded to the 1/128-bit grid, and a zone with ``rd_delay`` = D re-aligns the
two. Its first D + f bits therefore fall before its waveform starts, and its
last bit is held to the end.

.. list-table:: Parameters of the two-reader generator
   :header-rows: 1
   :widths: 28 18 54

   * - Parameter
     - Default
     - Meaning
   * - ``neighbour``
     - 0.1, 0.1
     - Fraction of the outer track in the primary and of the inner track in
       the secondary
   * - ``lead``
     - 0, 0.0
     - Whole bits D and fraction f by which the secondary leads
   * - ``snr_db``
     - none
     - SNR of each reader, defined on its own isolated peak
   * - ``gain_ref``, ``gain_error_db``
     - 128, 0 dB
     - Each reader's scale, as for one reader (``gain_init`` and
       ``sec_gain_init`` of the zone)
   * - ``level``
     - 1.0, 1.0
     - Factor on a reader's signal but not its noise (0 for a silent reader)
   * - ``asymmetry``, ``asperities``
     - none
     - Per reader, as for one reader
   * - ``freq_ppm``
     - 0
     - Frequency offset, common to both readers

The scale of each reader is set by the centre track alone, so the crosstalk
adds to the preamble peak of 16 ADC steps. The seed is split into three
streams, for the neighbour tracks and for the noise of each reader, so the
noise of one reader does not change when the other's SNR is changed. The
one-reader generator is unchanged, and every existing waveform is written
exactly as before.

Servo wedges
~~~~~~~~~~~~

``dv/model/srv_wedge.py`` writes servo wedges as ``dsg_dfe`` delivers them,
as 8-bit integers at the zone's ratio of samples per servo bit, which need
not be a whole number (16/3 and 6.7 are used). The servo channel is
Lorentzian with PW50 of half a servo bit, as the default template assumes,
and the read-back is summed over every transition without truncation.
Sample k lies at s0 + k (1 + f 10^-6) / R servo bits from the first preamble
bit, for a start phase s0, a frequency offset of f ppm and R samples per servo
bit. The head sits a fraction of a track from a centre line, so the track
field reads the mean of the two nearest tracks' Gray patterns weighted by
that fraction, and each burst is weighted by the part of a head one track
wide that lies over it (A and B meet on every centre line, C and D on every
half-track line, and an erased track reads -1). SNR is defined as above with
the servo bit's channel clock as the bit, so the noise is white Gaussian at
one sample per channel clock with sigma = V_peak 10^(-SNR/20), and the
generator's seed is fixed.

The top-level rows render the same wedges on the channel-bit grid at 128
phases per bit, as every other waveform, so that the front-end model plays
them at the codes that the block drives. ``dv/model/srv_top.py`` places the
first preamble bit where the plan raises the servo gate, spreads each
servo bit over the zone's channel bits per servo bit (16/3 included) and
adds white noise in the bit bandwidth, with the head at an offset across
the track as above. The closed-loop model feeds the wedge's samples from
its own ``dsg_dfe`` output to the servo unit's model, holds the front end
while ``srv_hold`` is high and sends each result with the crossing free.

Front-end model
---------------

The front end turns the waveform into ADC samples at the codes that the block
drives. It is defined here once, and ``fe_model.py`` and
``dv/tb/dsg_fe_model.sv`` implement it in integer arithmetic. The unit test
``fe_model`` plays fixed code sequences (phase wraps both ways, the largest
phase steps, every gain code, every pole code across an asperity, random
codes and the end of the waveform) through both, at 8 and at 4 lanes, and
compares them sample for sample.

Play starts at a clock edge chosen by the testbench. At each edge while it
plays, the model samples ``fe_phase``, ``fe_gain`` and ``fe_pole`` and computes
the word of LANES samples that it drives, with ``adc_valid`` high, in the next
clock. The codes driven in clock n therefore apply to the samples of clock
n+1. Before play and after it ends, ``adc_valid`` is low.

State
~~~~~

.. list-table::
   :header-rows: 1

   * - Variable
     - Meaning
     - At the start edge
   * - w
     - words delivered so far
     - 0
   * - P
     - accumulated phase in 1/128 bit, unbounded
     - ``phase_offset + fe_phase``
   * - c
     - previous phase code
     - ``fe_phase``
   * - B
     - highpass state, waveform units times 2^16
     - 0

``phase_offset`` is the test's initial phase in 1/128 bit. It also sets where
in the waveform play begins.

Each edge
~~~~~~~~~

At every edge after the start edge, P takes the change of the phase code the
short way round:

.. code-block:: none

   P = P + (((fe_phase - c + 64) mod 128) - 64)
   c = fe_phase

Then, for lane l = 0 to LANES-1 in order, with q = ``fe_pole`` and
g = ``fe_gain``:

.. code-block:: none

   x = wave[128 (w LANES + l) + P]
   y = x - (B >>> 16)
   B = B + y * 2^q
   v = y * M[g mod 32] * 2^(g >>> 5)
   s = clamp((v + 2^24) >>> 25, -32, 31)

and s is lane l's sample. w then increases by one. If any index of the word
lies outside the waveform, play ends for good at that edge, and ``adc_valid``
stays low until the testbench starts play again.

The gain mantissa is M[f] = round(32768 x 2^(f/32)) for f = 0 to 31:

.. code-block:: none

   32768 33486 34219 34968 35734 36516 37316 38133
   38968 39821 40693 41584 42495 43425 44376 45348
   46341 47356 48393 49452 50535 51642 52773 53928
   55109 56316 57549 58809 60097 61413 62757 64132

so code 128 gives 2^19, which the final shift by 25 turns into a gain of one
from 1/64 steps to ADC steps, and each code is 2^(1/32) (about 0.19 dB). The
highpass is a first-order DC tracker on the sampled values, before the gain,
with a time constant of 2^(16 - q) samples, so code 0 is the lowest corner
(65,536 samples) and code 15 the highest (2 samples). The rounding is half up,
and every shift is a floor.

Closed-loop model
-----------------

``frontend.py`` runs the read front end one clock at a time, as the RTL
does. In every clock it first takes the register outputs of each unit
(``loop_ctl`` of ``dsg_acq``, the known levels of the eq output, the DFE output,
the codes of ``dsg_tim``, ``dsg_agc`` and ``dsg_dfe``), then forms the
equalizer output and its slicer error, and then advances every unit with the
inputs of that clock. The codes of the clock go to the front-end model, whose
word is the ADC input of the next clock. The read gate passes through the same
two-flop synchronizer as in ``dsg_top``, and the sector buffer is taken to
accept every ``open`` in the clock after the one in which ``open`` is seen.

Clock 0 of the model is the clock in which the testbench starts the
front-end model. The zone set is loaded 16 clocks earlier. Only the loop
control registers depend on the exact clock of that load, and they are idle
until the read gate, so the testbench may commit the zone at any earlier
time.

Two readers
~~~~~~~~~~~

Given one waveform per physical reader, the model runs the large build's
read path of the :doc:`two_reader` chapter. Each reader has a front-end model
(the common phase code, its own gain and pole codes), a ``dsg_dfe`` in the
role that the active set gives it and a tone correlator. The secondary's
corrected samples pass the delay line into the equalizer, and the secondary
gain loop, the fallback, the joined asperity flags and the reader status are
modelled per clock. Both front ends start in one clock at one phase offset
and share ``adc_valid``, so play ends for both at the end of the shorter
waveform, and a reader without a waveform reads 0. In a one-reader zone the
primary's path gives exactly the one-reader model's outputs, whatever the
secondary's waveform is. ``rd_model.py`` holds the units that exist only with
two readers.

.. list-table:: Two-reader entry points of the closed-loop model
   :header-rows: 1
   :widths: 34 66

   * - Call
     - Use
   * - ``frontend.run(cfg, zone, glb, [wave0, wave1], ...)``
     - one sector, the arguments otherwise as for one reader
   * - ``frontend.run_plan(cfg, zone, glb, clocks, plays, ...)``
     - several reads, each play being (clock, [wave0, wave1], offset)
   * - ``frontend.sector_readers(records)``
     - per sector record, its reader status and ``no_sums``

A list of waveforms selects the two-reader model. Its per-clock records hold
every field of the one-reader records, with ``fe_gain`` and ``fe_pole``
taken from reader 0, and add ``fe_gain_rd`` and ``fe_pole_rd`` (one code per
reader), ``adc_sample_rd``, ``corr_rd``, ``sec_sample`` and ``sec_erasure``
(the delay line's output), ``fallback_start``, ``fallback`` and ``rd_info``.
A servo result also names its ``reader``. The status dict has the keys
``amp0``, ``amp1``, ``primary``, ``two_reader`` and ``fallback`` that the
register map model turns into ``LAST_READERS``.

The model has no secondary port of its own for the servo unit, and the
secondary's gain code holds through a wedge instead of taking ``srv_gain``,
because the servo demodulator never reads the secondary.

``check_rd_loop.py`` checks the model without the RTL. A one-reader zone
with either reader as the primary must match the one-reader model clock for
clock while the other reader plays a noisy shifted copy. Two-reader reads at
25 dB with leads of 3, 8.375, 5 (reader 1 primary) and 15.25 bits must lock
within 200 bits of the first preamble bit, find SM1 and decode. A silent
secondary, a railing one and one that clips with a tone must fall back in the
start clock, decode, report ``fallback`` and ``no_sums``, and leave the
secondary's taps at 0 until the gate falls and at ``comb_tap_sec`` after it.

The two-reader writer puts each sector's ``no_sums`` into its descriptor, and
the back-end model then applies none of that sector's sums to the running
set and expects ``sums_applied`` 0. ``top_two_reader_fallbacks_adapt`` runs
the three fallback causes between two-reader sectors with prediction and
level adaptation on, and its writer checks that every fallback sector leaves
the running set as it found it and that applying those sums would change a
later record.

Front-end testbench
-------------------

``dv/tb/tb_frontend.sv`` wires ``dsg_dfe``, ``dsg_eq``, ``dsg_tim``,
``dsg_agc`` and ``dsg_acq`` as ``dsg_top`` does, behind the same gate
synchronizer, with the front-end model. It drives the zone set and
``set_load`` itself, 16 clocks before clock 0 exactly as the model does, and
answers every ``open`` with ``accept`` in the next clock. It reads the same
scenario folders as the top-level testbench (without the register script)
and compares the same fields in every clock. With ``+debug_from`` and
``+debug_to`` it prints the DFE and equalizer lanes, the slicer errors,
``ref_valid`` and ``loop_ctl`` of each clock in that range.

Top-level testbench
-------------------

The four testbenches of ``dsg_top`` (``tb_top``, ``tb_loopback``,
``tb_corner`` and ``tb_throughput``) reach it through one harness,
``dv/tb/dsg_top_harness.sv``. The harness instantiates ``dsg_top`` as
``u_dut``, the front-end models (``FE_MODELS`` of them, the last one started
driving the ADC port), the read-stream checker and the write-stream source.
``WRITE_SOURCE`` 0 leaves out the source, and the write stream then comes
from the testbench's own ports. The seeds and ready and valid rates of the
stream models are parameters, so every testbench keeps its own stalls. A
testbench reaches the models by hierarchical name, for example
``u_harness.g_fe[0].u_fe``, ``u_harness.u_sink`` and
``u_harness.g_source.u_source``.

The harness also holds ``dv/tb/dsg_host_edge_check.sv``, which checks the
host side's timing in every top-level test. While ``host_rst_n`` is high,
neither a host-domain output (``pready``, ``prdata``, ``pslverr``, the read
stream, ``s_axis_tready``, ``irq``, ``srv_valid`` and ``srv_result``) nor
``dsg_top``'s ``host_xing_rst_n`` may change between two rising edges of
``host_clk``. Every change is judged in a later time step against the last
host clock edge, so an edge and a change in the same time step pass in
either order. The APB outputs may also change in a time step in which an
APB input moved, because the testbenches drive the setup phase of the first
access after a channel reset at the release. For every channel reset alone
the check also requires ``host_xing_rst_n`` still high when sampled at the
second host clock edge after the fall (E2), and ``host_xing_rst_n`` and
``s_axis_tready`` low when sampled at the third (E3), as the interface
chapter's section Reset bridge gives them. The count of errors is added to
the testbench's own. At gate level the harness reads ``host_xing_rst_n``
from the RTL shadow.

``dv/tb/tb_top.sv`` runs ``dsg_top`` of the build that its file list selects
(``tb_top_large.f`` or ``tb_top_small.f``) with the front-end model, an APB
driver, the read-stream checker ``dsg_axis_sink`` and a write-stream driver
that sends the host words of the plan's write sectors. The channel clock runs at 450 MHz and the host clock at
180 MHz unless ``+clk_half_ps`` and ``+host_half_ps`` say otherwise. A test
folder lists its scenarios in ``scenarios_<build>.txt``, and each scenario
folder holds:

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``meta_<build>.txt``
     - waveform length, phase offset, clocks compared, gate rise and fall,
       drain limit, whether records are checked, and the clock of the first
       preamble sample at the port
   * - ``wave_<build>.hex``
     - the waveform
   * - ``apb_<build>.txt``
     - the register script: ``W addr data``, ``R addr value mask`` and
       ``P addr value mask limit`` (poll)
   * - ``loop_<build>.txt``
     - per clock: the three codes, ``cap_req`` (open, beat, first, last,
       close, reason, sm2_framed), ``loop_ctl`` (locked, gate, start,
       data_field, restore), the known-level lanes of the eq output
       (``known`` of ``dsg_eq``) as a lane mask and the capture
       lanes
   * - ``zone_<build>.txt``
     - the zone set as name and value lines, for the front-end testbench
   * - ``records_<build>.txt``
     - the records the read stream must carry

A scenario of several reads adds ``plan_<build>.txt``, whose lines are
``P clock file words phase_offset`` (start the front-end model on that
waveform), ``G rise fall`` (a read gate), ``A clock end script`` (run a
register script from that clock), ``E seq clock`` (the status word of
record ``seq`` must not leave before that clock) and ``F count`` (the writer
found that many failed checks in the model, and the scenario fails after it
has run). The codes are not
compared from ``clock`` to ``end`` of a register script, because the commit
it carries becomes active in a clock that the crossing chooses, and the
script must have ended by ``end``. The model loads the set in the middle of that window. Between
reads the front end does not play, so the clock of the load changes nothing
else. ``+scenarios=NAME`` selects the list ``NAME_<build>.txt`` in place of
``scenarios_<build>.txt``.

A line ``X clock domain hold end`` pulls ``rst_n`` (domain ``chan``) or
``host_rst_n`` (domain ``host``) low at that clock for ``hold`` clocks of its
own domain. No loop field is compared from ``clock`` to ``end``, because the
set comes back in a clock that the crossing chooses, and the model starts
its loop afresh at ``clock`` and loads the set again within that window. A
host reset clears ``srv_result``, so the testbench then expects 0 on it
until the next ``srv_valid``. A commit that the plan writes during a wedge
reaches the model in the window as well, and the model holds it until the
servo unit is idle.

A line ``S rise fall words written bits`` raises the write gate from ``rise``
to ``fall``. The testbench streams the host words of every such line from the
scenario's start, takes every bit and precompensation code that the write
port drives, and at the scenario's end compares them with the ``bits`` bit
and code pairs of the written files, in one burst of ``wd_valid`` per
sector. The closed-loop model has no write path, so a plan with a write
sector plays nothing under the write gate, and a servo gate raised in the
sector goes to the servo unit's model alone, with ``wr_idle`` low.

The servo reset rows run in ``tb_top`` and not in ``tb_corner``, although
``tb_corner`` holds the other reset tests. ``tb_top`` already drives wedges
and checks every servo result, its registers and every clock against the
closed-loop model, and it needed only the ``X`` line. ``tb_corner`` ties
``servo_gate`` low and has no closed-loop model of the read front end.

Each scenario starts from a reset of both domains. After the register script
the testbench starts the front-end model and, in every clock, drives the read
gate and compares the codes, the capture requests and the captured samples
with the model. The capture interface is probed on ``cap_req`` and
``cap_sample`` of ``u_harness.u_dut``, and lock on its ``loop_ctl``. Lock time is counted
in bits from the clock in which the first preamble sample is at the ADC port
to the first clock with ``locked`` high.

Throughput testbench
--------------------

``dv/tb/tb_throughput.sv`` runs ``dsg_top`` of either build
(``tb_throughput_large.f`` or ``tb_throughput_small.f``) through a stream of
sectors at the top zone, with the channel clock at 450 MHz. Each sector is
played from a waveform of its own by one of six front-end models, and the next
model is started in the clock in which the previous gate falls, so the block
sees the sectors back to back and its loops carry over from sector to sector.
The closed-loop model swaps its front end in the same clock. The scenario
writer ``dv/model/throughput_vectors.py`` runs the closed-loop model over the
whole schedule, then the back-end model over every captured sector, and keeps
the decisions, counts and CRC result of every global iteration. It picks the
build from the test's name (``throughput_small`` gives the small build), and
``--full`` gives the full-length cases. ``--jobs N`` builds N cases side by
side in processes of their own, each of over a gigabyte. The tests build one
case after another, because the runner's time-out ends only the writer's own
process.

The read stream is checked twice. ``dsg_axis_sink`` compares every record whose
content is fixed with the model, word for word. A monitor in the testbench
checks the records that depend on timing. A record with data must carry the
local iterations, convergence flag, CRC result and data words (compared as a
digest of the 1,023 words) of the model's global iteration that its
``global_iters`` names, with reason ``END_OK``. With ``partial`` clear, that
must be the sector's last iteration. A record with no data must have zero
counts and reason ``END_RECLAIMED`` (or ``END_NO_SLOT`` where the case allows
it). The monitor also prints, for every record, the
channel clock of its ``TLAST`` and the latency from the clock in which the
sector's last postamble sample reached the ADC port. After the drain the
testbench reads ``OVERRUN_COUNT``, ``RECORD_COUNT`` and ``ERROR_COUNT``.

The zone is the one of the top-level tests (target (8, 0, -8), 200-bit
preamble, 64-bit gap, 16-bit marks) with ``iter_local`` 4 and
``iter_global`` 6. Its detector fields stay 0. The waveform is PW50/T 2.5 at
30 dB SNR, and 128 random bits precede every preamble. The gate falls eleven
clocks after the last postamble sample, so the sector period at the read gate
is 4,680 clocks in the large build and 9,349 in the small build, against T of
4,608 and 9,216. The sink holds ``TREADY`` high except where a case stalls it.

The hard sector has a stretch of its data field, from data bit 9,000, written
with other random bits, which the loops take as ordinary data. The writer
tries stretch lengths from a list until the model needs exactly six global
iterations of four local iterations on the captured sector, and stops if none
does. The lengths found are 800 bits (large) and 778 bits (small). The
sectors of the exhaustion case carry a 3,000-bit stretch, which the model
never corrects in eight global iterations.

.. list-table:: Throughput cases
   :header-rows: 1
   :widths: 16 16 68

   * - Case
     - Gates (CI, full)
     - What it shows
   * - ``stream``
     - 6, 16
     - Back-to-back sectors that converge in one pass. Every sector is
       captured and decoded once, records leave in order at the gate period,
       and the latency does not grow.
   * - ``hard``
     - 12, 56 (small 10, 30)
     - The third sector needs six global iterations among neighbours that
       converge in one pass. In the large build it gets all six and its
       record shows them, no neighbour is dropped or reclaimed, and every
       record is exact. The latency of the following records shows the
       backlog and its drain. In the small build the CI form expects the
       schedule model's outcome (below): exact records for the sectors it
       keeps and ``END_NO_SLOT`` for those it loses. The full form of the
       small build accepts any legal end from the hard sector on, and
       ``make throughput`` compares the sectors that end without a slot with
       the model.
   * - ``hard4``, ``hard5``
     - 10, 16 (small build only)
     - The same with a hard sector of four and of five global iterations.
   * - ``exhaust``
     - 6, 8
     - Every sector exhausts ``iter_global`` 8. Each capture with the slots
       full reclaims the oldest sector, whose record carries the decisions
       and counts of one complete global iteration with ``partial`` set, or
       no data. The last four (small build three) sectors, which no later
       capture reclaims, end normally with eight iterations and exact data.
   * - ``backpressure``
     - 23, 23
     - ``TREADY`` stays low through 20 gates. Once the result entries are
       held, captures end with ``END_NO_SLOT``, and once 16 records are
       outstanding the gates are ignored and counted in ``OVERRUN_COUNT``.
       After the release every record drains in order, then a sector, a gate
       of 24 clocks that falls before the sync mark (its record has no data
       and reason ``END_GATE_DROP``) and a last sector follow.

The tests ``throughput`` and ``throughput_small`` run the CI forms of the
first four cases at a 180 MHz host clock under both simulators, and
``throughput_iter_small`` and ``throughput_iter`` run ``hard4`` and
``hard5`` in the small and the large build. ``make throughput``
runs the full forms of every case at a 450 MHz host clock and ``stream`` and
``hard`` again at 125 MHz, and prints each figure against its requirement.
For the small build it adds the cases ``hard4`` and ``hard5``. It runs the
simulator unless ``THROUGHPUT_SIM=verilator`` is given, and its logs and
vectors are in ``build/throughput``.

The expected end of every sector in ``hard``, ``hard4`` and ``hard5`` comes
from the schedule model of the buffer chapter, replayed over the scenario.
Each sector has the first beat that the closed-loop model gives it, each
detector pass the budget, and each decoder run the budget for the local
iterations that the back-end model gives that run. A record takes 1,024
words at the test's host clock. The writer replays each case a second time
with the pass and run lengths measured by ``det_small``, ``det`` and
``ldpc`` and stops if a sector's end changes, so that no expected end rests
on a few clocks. It also stops if the model reclaims a sector in these
cases, or drops a neighbour in the large build. The testbench prints every
allocation and every start and ``done`` of the detector and the decoder with
the sector's sequence number and the channel clock, so that a run can be
compared with the model grant by grant.

Measured throughput
~~~~~~~~~~~~~~~~~~~

The figures below were measured by ``make throughput`` in the simulator, with
the channel clock at 450 MHz. Latencies run from the clock in which a
sector's last postamble sample reaches the ADC port to its record's
``TLAST``. The backlog has drained at the first record after the hard one
whose latency is within 2 % of T of the worst latency before the hard
sector. The references in the right-hand column are those of the interface
and buffer chapters, where they are computed from the budgets.

.. list-table::
   :header-rows: 1
   :widths: 30 12 12 12 12 22

   * - Figure
     - Large, host 450 MHz
     - Large, host 125 MHz
     - Small, host 450 MHz
     - Small, host 125 MHz
     - Requirement or reference
   * - Sector period at the read gate (clocks)
     - 4,680
     - 4,680
     - 9,349
     - 9,349
     - at least T (4,608 or 9,216 clocks)
   * - Interval between records, least and most (clocks)
     - 4,680 and 4,680
     - 4,677 and 4,681
     - 9,349 and 9,349
     - 9,346 and 9,351
     - the sector period, with no sector dropped or stalled
   * - Worst latency of a sector that converges in one pass (clocks)
     - 4,386
     - 7,057
     - 6,682
     - 9,354
     - steady from sector to sector
   * - Global iterations of the hard sector
     - 6
     - 6
     - 6
     - 6
     - 6
   * - Latency of the hard sector
     - 7.3 T
     - 7.9 T
     - 6.6 T
     - 6.9 T
     - done about 10 T after capture
   * - Records with data and with ``END_NO_SLOT`` in ``hard``
     - 56 and 0
     - 56 and 0
     - 28 and 2
     - 28 and 2
     - every sector decoded
   * - Backlog drain after the hard record
     - 2.8 T
     - 24.1 T
     - 0.6 T
     - 3.3 T
     - about 3 T (450 MHz) and 40 T (125 MHz)

The hard sector is done sooner than the budgets predict, because a detector
pass and a decoder run of four local iterations take 2,442 and 2,659 clocks
in the unit testbenches against budgets of 2,470 and 2,890, and its
neighbours converge in one local iteration. Its backlog is therefore about
seven records instead of ten, and it drains at the rate the buffer chapter
gives.

In the small build the hard sector also gets six global iterations, and its
three slots are enough, since no sector is reclaimed. The six result entries
are not. The hard sector and the sectors after it hold every entry, so two
later sectors end with ``END_NO_SLOT``. ``make throughput`` also runs the
small build with a hard sector of four (``hard4``) and five (``hard5``)
global iterations among 15 neighbours at a 450 MHz host clock. Four keeps
every neighbour, with the hard record 4.5 T after the sector's last sample,
and five loses one, so four global iterations is the most that the small
build gives one sector at its top zone without losing a neighbour, as the
interface chapter states. These two cases were not run at 125 MHz. The
sectors that end without a slot in ``hard``, ``hard4`` and ``hard5`` are the
ones that the schedule model predicts, in every case run. The table was
measured on the RTL of commit ``2f1031e``.

The CI forms of the small build, ten sectors at a 180 MHz host clock, end as
the schedule model predicts in both simulators:

.. list-table::
   :header-rows: 1

   * - Hard sector
     - Test
     - Sectors ending with ``END_NO_SLOT``
   * - four global iterations
     - ``throughput_iter_small`` (``hard4``)
     - none
   * - five global iterations
     - ``throughput_iter_small`` (``hard5``)
     - sector 8
   * - six global iterations
     - ``throughput_small`` (``hard``)
     - sectors 8 and 9

In the large build (``throughput_iter``) every one of the ten sectors keeps
its slot with a hard sector of four and of five global iterations, as the
schedule model predicts.

Given the pass and run lengths of the RTL in place of the budgets, the
schedule model starts every detector pass and decoder run of these three
runs in the same clock as the RTL.

In ``exhaust`` the full case reclaimed four sectors in the large build and
five in the small build, each with a partial record after one or two complete
global iterations, and the rest ended with eight. In ``backpressure`` the
large build sent 12 records with data and 4 with ``END_NO_SLOT`` before the
release and ignored 4 gates (6, 10 and 4 in the small build), as the buffer
chapter predicts.

Design review row 1 is covered by ``hard`` in the large build (``throughput``
and ``make throughput``). Every sector captured while the hard sector
iterates holds a result entry until its record has streamed, and none is
dropped. Row 7 is covered at the top level by ``exhaust``, where every
reclaimed record must carry the decisions of exactly one complete global
iteration of the model. At the sector rate no capture reclaimed a sector
before its first decoder run ended, so a reclaimed record without data did
not occur. That record and captures timed into the decoder's write-back run
in the ``sbuf`` unit test alone, because their timing cannot be placed from
the ports. Row 15 is covered by ``hard`` at a 125 MHz host clock in
``make throughput``.

Targets
-------

The acquisition target is measured on the large build at PW50/T 2.5 and
21 dB SNR with a 200-bit preamble, random data before the sector, and the
read gate rising in the clock in which the first preamble sample reaches the
port. A point meets the target when lock comes within 200 bits and the data
field is framed by SM1. The zone uses the target (8, 0, -8), ``sync_tol`` 2
and ``eq_err_thresh`` 10. Both measurements run on the front-end testbench,
which also checks every clock against the model. The test ``acquisition``
runs four points, and ``python3 dv/model/acq_sweep.py build/acq`` runs every
1/16 bit of initial phase at -6 dB and +6 dB and prints a table with the
worst case.

The equalization target compares the mean squared error of the converged
equalizer output, over the second half of the data field and against the
true levels, with the Wiener optimum of the same tap count. The Wiener filter
is solved with SciPy from the same ``dfe_sample`` stream and the written
codeword, with the output aligned as the sync mark frames it. The scenario is
PW50/T 2.0 at 25 dB SNR. ``python3 dv/model/eq_target.py [DIR]`` measures it
on the closed-loop model of both builds and then runs the front-end
testbench on the same scenario, so the figure holds for the RTL only when
the testbench finds it equal to the model in every clock.

The servo targets are measured in the model alone by ``make servo-wedges``:
1,000 wedges of each build at 21 dB, a quarter of them at each of 4, 16/3, 8
and 16 samples per servo bit, with the head spread evenly across the track,
a start phase within one servo bit before the gate and a frequency offset of
up to 200 ppm, in the default format. A SAM must be found and the wedge
number must be exact in every wedge, and the track number must be exact
wherever the head lies within a quarter track of a centre line and one of
the two nearest tracks elsewhere. No wedge may end with ``SRV_OK`` and a
wrong track or wedge number. 100 further wedges of each build carry the SAM
written inverted and 100 carry it damaged at ``srv_sam_tol`` + 1 symbols,
and each of them must end with ``SRV_SAM_MISSED``. In both builds every
target was met: the SAM was found in 1,000 of 1,000 wedges, no wedge of
1,200 ended OK with a wrong number, and 200 of 200 wrong SAMs were missed.
The position error (A - B) / (A + B), measured on 200 further wedges of each
build with the head on a centre line, has a standard deviation of 0.022 in
the large build and 0.026 in the small, from 0.028 to 0.032 at 4 samples per
servo bit down to 0.014 at 16. It has no target.

``make servo-defaults`` chooses the default SAM, ``srv_sam_len``,
``srv_sam_tol``, ``srv_sam_window`` and ``srv_weak`` and writes them with
their figures to ``dv/model/srv_defaults.py``. It takes the symbol sums of
the model's noiseless wedges with Gaussian noise on each sum, at every gate
placement the window covers, four sample phases and random track fields.
With the defaults, the chance per wedge at 21 dB that a wrong place is taken
with an OK status is below 10^-30 for the SAM as written, inverted, damaged
at two symbols and read with ``srv_phase_ofs`` off by one or two servo bits,
and 4.3 x 10^-8 at 4 samples per servo bit for an inverted SAM read with
``srv_phase_ofs`` one servo bit high. The chance that the SAM is missed at
its place is 1.6 x 10^-7 at 4 samples per servo bit, 1.5 x 10^-10 at 16/3
and below 10^-16 at 8 and 16, the same in both builds.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - Test
     - Covers
     - Expected values
   * - ``fe_model``
     - front-end model in the testbench against ``fe_model.py``: phase
       wraps both ways, steps of +63, -64 and 64, every gain code, every pole
       code across two asperities, clipping, end of play, 8 and 4 lanes
     - ``fe_model.py``
   * - ``code_model``
     - CRC, scrambler, encoder and sector layout of the Python model
     - ``zlib.crc32``, dense GF(2) solve
   * - ``eq``
     - ``dsg_eq`` of both builds: FIR, slicer, slicer error, both LMS modes,
       saturation, constrained taps, leakage, gearshift, freezes, restore,
       runaway revert, ``set_load``
     - ``eq_model.py``
   * - ``frontend``, ``frontend_small``
     - one sector at 21 dB through the five front-end units in closed loop:
       every code, ``loop_ctl`` field and ``ref_valid`` lane in every clock,
       the zero-phase start, lock, the sync search, the gap levels, the
       framing and every captured sample
     - ``frontend.py``
   * - ``top_loop``, ``top_loop_small``
     - one sector at 30 dB through ``dsg_top``: the register script (identity,
       zone entry written and read back, commit, poll for the active set),
       the same per-clock comparison, then the record on the read stream with
       its status and all 1,023 data words
     - ``frontend.py``, ``code.py``
   * - ``top_loop_slow``
     - ``top_loop`` with the channel clock at 112.5 MHz and the host clock at
       125 MHz, the slowest pair the interface allows
     - ``frontend.py``, ``code.py``
   * - ``acquisition``
     - the acquisition target at four points (design review row 11)
     - ``frontend.py``
   * - ``eq_target``
     - the equalization target on both builds
     - SciPy's solve of the Wiener equations
   * - ``srv``, ``srv_small``
     - ``dsg_srv`` of both builds behind the servo bit of ``dsg_gate_sync``,
       ``srv_hold``, ``srv_idle`` and ``res_send`` in every clock and the
       result in the clock it is sent: the NCO at 4, 16/3, 8, 16 and 6.7
       samples per servo bit with offsets of up to 200 ppm, the SAM at every
       place of the search and 1, 2 and 3 servo bits and one tone period
       beyond, at windows 0, 3, 8 and 15, the gate placed at each end of the
       window and 2.5 servo bits late with window 3, ``srv_sam_tol`` 0 to 3
       against 0 to 4 symbol errors at the default window, the SAM inverted,
       damaged at ``srv_sam_tol`` + 1 symbols and read with
       ``srv_phase_ofs`` one servo bit either way and two servo bits off (each
       missed), SAM symbols whose sums lie on the weak threshold and one step
       inside it, ``srv_weak`` 0 and 4095, every Gray bit between
       neighbouring tracks with the head between them, symbol sums of
       exactly 0, samples on each burst window's first servo bit and end
       (``srv_phase_ofs`` set so that ``beta`` is 0 or 4), a burst window
       that begins in the clock closing the one before, burst A at and
       inside the 20 servo bits of its rule, the shortest preamble and one
       two servo bits shorter, the CORDIC at every octant boundary and at
       I = Q = 0, the gate dropped in each field, in the clock that completes
       each field and in the clock after it, and in the clock that would
       close burst D, refused and ignored gates, channel resets in a wedge
       and with a result held by ``res_busy``, the gate held high through a
       core reset, through one with ``host_in_reset`` held four clocks past
       it and through a long host reset state, and rising in each clock
       around the end of each with the set valid throughout, and noisy
       wedges at 21 dB. Whether each rise after a reset is taken is checked
       against the rule of the interface chapter, section Gates after a
       reset
     - ``srv_model.py``
   * - ``srv_model``
     - the servo model's tables against the chapter, its CORDIC against
       floating point (at most 2 units of angle and a gain error below
       10^-4 for vectors of 2^16 and more, octant boundaries included), a
       preamble tone's magnitude against 1.6468 x 127.5 N A, the rule of
       ``SRV_SAM`` over every length, window and tolerance, the reset values
       against it and against the shortest preamble, and the SAM at the
       nearest whole tone period for gate errors across the default window
     - ``math.atan2``, the chapter's figures and rules
   * - ``srv_random``, ``srv_random_small``
     - ``dsg_srv`` of both builds as in ``srv``, on 24 random formats a
       build within the register ranges, the rule of ``SRV_SAM`` and the
       rules between fields, random ``srv_weak``, steps that need not
       divide 65,536, random templates and ``srv_phase_ofs`` in some, noise,
       early gate falls, gates that rise again within a wedge, idle and
       valid inputs that fall after the rise clock, and round trips of 1 to
       11 clocks in the crossing
     - ``srv_model.py``
   * - ``srv_top_sectors``, ``srv_top_sectors_small``
     - nine reads at the top zone with a wedge after the eighth, every clock
       compared as in ``top_loop`` (``fe_gain`` at ``srv_gain`` included),
       every servo result on ``srv_result`` and in the servo registers with
       ``INT_STATUS`` bits 7 and 8, and the writer's check that the records
       equal those of the same reads without the wedge
     - ``frontend.py``, ``srv_model.py``
   * - ``srv_top_rates``, ``srv_top_rates_small``
     - wedges at 4 samples per servo bit in the inner zone with the shortest
       preamble, ``srv_pre_len`` 32 with ``srv_settle`` 12 (large) or 10
       (small), ``srv_dft_len`` 12 and ``srv_sam_window`` 5, and at 16/3
       samples per servo bit, at start
       phases of 0.1 to 0.9 servo bit and offsets of 200 ppm either way,
       between reads
     - ``frontend.py``, ``srv_model.py``
   * - ``srv_top_track``, ``srv_top_track_small``
     - the head stepped in eighths across a whole track, the track number
       and bursts against the model and the position error
       (A - B) / (A + B), formed by the testbench, rising at every step
     - ``frontend.py``, ``srv_model.py``
   * - ``srv_top_cases``, ``srv_top_cases_small``
     - a SAM written as symbols 0 (missed), a servo
       gate rising in a read's data field (refused, the read decodes), a
       read gate rising during a wedge (``END_SERVO``) and a servo gate
       dropped in burst B, each followed by a read, then a servo gate rising
       with a read gate (refused) and read gates rising in the last clock of
       ``srv_hold`` (``END_SERVO``) and in the clock after it (taken)
     - ``frontend.py``, ``srv_model.py``
   * - ``srv_top_swap``, ``srv_top_swap_small``
     - a zone swap written once the result of a wedge at 16/3 samples per
       servo bit has been read, to a zone of 4 samples per servo bit whose
       wedge and read follow
     - ``frontend.py``, ``srv_model.py``
   * - ``srv_top_commit``, ``srv_top_commit_small``
     - a ``ZONE_SEL`` write 50 clocks into a wedge at 16 samples per servo
       bit: ``ZONE_STATUS`` read at once shows ``busy`` with the old zone
       and epoch still active, the poll after the result shows the new zone
       and epoch 2, and a wedge at 4 samples per servo bit and a read in the
       new zone follow. The writer checks that the model loads the set only
       after the wedge's result is sent and that the result equals that of
       the same wedge without the commit
     - ``frontend.py``, ``srv_model.py``
   * - ``srv_top_resets``, ``srv_top_resets_small``
     - four scenarios of three wedges each. A channel reset of 20 clocks in
       the middle of the second wedge with its gate held high through it,
       or 2 clocks after the second wedge's result was sent and while it is
       in the crossing, and a host reset of 8 host clocks at the same two
       points. The reset wedge's result never appears on ``srv_valid``.
       After a channel reset ``INT_STATUS`` bit 6, ``SRV_COUNT`` and the
       result registers of the first wedge are read back unchanged and the
       set is polled until it is back with epoch 2. After a host reset the
       result registers, ``SRV_COUNT``, the servo format registers,
       ``SRV_STEP``, ``CTRL``, ``SM_LEN``, ``ZONE_SEL`` and ``ZONE_STATUS``
       are read at their reset values, ``srv_result`` must stay 0, and the
       format, step, globals and zone are written and committed again with
       epoch 1. Where the wedges leave room, a servo gate of 40 clocks rises
       before the set is back and must give no result. The third wedge rises
       64 clocks after the cut gate falls or about 16 clocks after the set is
       back, whichever is later, and its result and registers are checked
       against the model with ``SRV_COUNT`` 2 after a channel reset and 1
       after a host reset
     - ``frontend.py``, ``srv_model.py``
   * - ``srv_top_write``, ``srv_top_write_small``
     - ``loopback`` with a wedge between the two writes and a write gate
       inside it: no bit written, ``WR_STATUS`` ``refused``, ``WR_COUNT``
       and ``INT_STATUS`` bits 3, 4 and 7, the wedge's result against the
       model, and the same sector written whole at the next gate and read
       back
     - ``frontend.py``, ``srv_model.py``, ``write_model.py``
   * - ``srv_top_sam``, ``srv_top_sam_small``
     - the SAM search at the default format: an inverted SAM (missed, only
       the amplitude valid), the gate early and late by a quarter servo bit
       less than ``srv_sam_window``, the gate 2.5 servo bits late with
       window 3, the widest window that ``SRV_SAM`` takes, and
       ``srv_phase_ofs`` off by one and by two servo bits (every wedge
       missed). The writer requires each found SAM on a candidate place
       within 4 servo bits of where the gate put it, with the right track
       and wedge numbers
     - ``frontend.py``, ``srv_model.py``
   * - ``srv_top_reset_gates``, ``srv_top_reset_gates_small``
     - a channel reset of 20 clocks and a host reset of 8 host clocks, each
       once with a wedge's gate held high through it and once for each of
       the first five clocks after the reset input rises with a servo gate
       rising there. Every such gate stays high until 80 clocks after the
       set is back and gives no result, and the wedge 64 clocks after its
       fall reads
     - ``frontend.py``, ``srv_model.py``
   * - ``srv_top_asperity``, ``srv_top_asperity_small``
     - an asperity of four signal ranges in the last 300 bits of a sector,
       with ``ta_gap_step`` 3, so that the pole still steps back when the
       next wedge comes. The writer checks in the model that ``fe_pole``
       holds under ``srv_hold`` and that the next step comes one interval
       after the last one, the hold not counted, and the testbench compares
       ``fe_pole`` in every clock, the wedge's result and the next read
     - ``frontend.py``, ``srv_model.py``
   * - ``srv_top_commit_gates``, ``srv_top_commit_gates_small``
     - a ``ZONE_SEL`` write during a wedge whose set lands when the unit is
       idle again, and a read gate or a servo gate rising in each clock
       from three before to three after that landing, one scenario each.
       The new set has another zone index and a ``srv_step`` 300 ppm off,
       so the record or result shows which set it ran on, and the writer
       requires every gate after the switch to run on the new set
     - ``frontend.py``, ``srv_model.py``
   * - ``srv_top_write_sector``, ``srv_top_write_sector_small``
     - a servo gate raised 400 clocks into a write sector: the result
       ``SRV_REFUSED``, the sector written whole with ``WR_STATUS``
       ``done``, then read back and a wedge after it
     - ``srv_model.py``, ``write_model.py``, ``frontend.py``
   * - ``top_commit_write``, ``top_commit_write_small``
     - a ``ZONE_SEL`` write 500 clocks into a write sector, which holds the
       commit pending until its gate falls, and the next write gate rising
       in each clock from three before to three after the landing, one
       scenario each. The writer works the landing and the set that each
       gate takes from the rule of the interface chapter, section Committing
       a zone, and the gate timing of the write path chapter. The new set
       has ``preamble_len`` 264 against 200, ``gap_len`` 128 against 64 and
       another code in every entry of ``precomp``, so each written bit and
       code shows the set. ``ZONE_STATUS`` shows ``busy`` with the old set
       during the first sector, the poll after the second shows the new
       zone and epoch 2, ``WR_COUNT`` reads 2 with ``WR_STATUS`` ``done``,
       and the second sector is read back on the new set
     - ``write_model.py``, ``frontend.py``
   * - ``top_erased_gap``, ``top_erased_gap_small``
     - noise-free reads whose preamble follows 48 clocks of DC-erased medium
       at the ADC port, at gain errors of -6, -4.6, -3, 0, +3, +3.3, +4.6
       and +6 dB and initial phases across the bit, with the gate on the
       preamble's first bit or 5 bits before it. Each entry is committed
       again before each read, so that every read starts from ``gain_init``.
       In the large build the secondary plays in the one-reader zone too,
       and a second scenario reads a two-reader zone (``rd_delay`` 3,
       secondary 3.25 bits ahead) with primary 0 and then primary 1, both
       readers after the gap. The writer checks that the start comes in the
       clock whose correlator window begins with the first clock that
       carries the preamble in every lane (clock 8 in the large build and
       12 in the small one after the gate's clock with the gate on the
       preamble's first bit, one clock later with the gate 5 bits early),
       or in the clock after it when the four samples before that window
       fail 64 G >= 3 S (acquisition chapter, section Correlator and tone
       detector). G and S are taken from the primary's samples at the ADC,
       which the front-end model gives from the waveform at the codes held
       before the start. It also checks that the start's window lies
       in the preamble, each gain step against 32 log2(16 / A) within 2.3
       codes and each amplitude of ``LAST_READERS`` (both readers in the
       large build) against min(M >> 1, 255), where A and M come from the 32
       samples of that window as the front-end model gives them from the
       waveform. Every read must be framed by SM1 and decode, and ``tb_top``
       reads ``LAST_READERS`` after every record
     - ``frontend.py``, ``code.py``, ``fe_model.py``

Front-end corner cases
~~~~~~~~~~~~~~~~~~~~~~

These tests run the corner cases of the read front end through ``dsg_top``
in closed loop, at PW50/T 2.5 and 30 dB (``top_asperity_21db``,
``top_asperity_swap_21db`` and ``top_corner_21db`` at 21 dB), with several
reads in one scenario. Every clock is compared as in ``top_loop``: the
three codes (so the pole code rises, steps and falls, and the gain and timing
loops hold, exactly as the model says), ``loop_ctl``, ``ref_valid``, the
capture requests and every captured sample with its erasure flag. Each record
is the one that the back-end model (``backend.py``) gives for the samples
that the model captured, with all its status fields and its 1,023 data words,
decoded or not. Each writer also checks the model itself and stops if a case
does not show what it is meant to show. The asperity writers instead write
the count of their failed checks into the plan (an ``F`` line), so that
``tb_top`` still compares the design in every clock and then fails the
scenario. Every test runs on both builds (a ``_small`` row for the small
one). Five of them also run at 21 dB (see below).

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - Reads and what the writer checks in the model
   * - ``top_asperity``
     - Five reads with ``ta_enable`` set, ``ta_level`` 16, ``ta_clip_count``
       8, ``ta_release`` 8, ``ta_hold`` 16, ``ta_retrip`` 1, ``ta_gap_step``
       1, ``pole_ta`` 12 and the normal ``pole_code`` 4 of every other zone:
       the slow asperity (4 signal ranges, rise 40 bits, decay 2,000 bits)
       from bit 12,000 of the data field, the fast one (4 ranges, 20 and 200
       bits) in the gap, the tall one (8 ranges, 20 and 200 bits) from 8
       bits before SM1, the fast one again from bit 48 of the preamble, and
       the low one (2 ranges, 20 and 200 bits) from bit 4,000 of the data
       field, with a 512-bit gap. In each read the pole code rises to
       ``pole_ta`` once and returns to ``pole_code`` at once, except the slow
       asperity, which re-trips once and then returns one code per hold
       time (see below). ``ta_erase`` is high only with ``ta_active``, the
       asperity ends before the gate falls, no error clock with
       ``ta_active`` moves the taps or the gain (other than the gain step of
       the acquisition start), every sector decodes, and the read with the
       asperity on SM1 is framed by SM2. The writer prints each read's
       ``ta_active`` and ``ta_erase`` clocks, its unerased hold, its pole
       codes and its erased samples, and ``tb_top`` prints the erasures of
       each captured sector as the design wrote them.
   * - ``top_asperity_21db``
     - The reads of ``top_asperity`` at 21 dB, with the detector's
       prediction and level adaptation on as in ``top_loop_21db`` and the
       levels seeded from the target, and the same checks. Each read is
       followed by 16,000 idle clocks, so that every sector finishes its
       global iterations before the next capture and is never reclaimed.
       The records come from the model's running set carried over the five
       reads.
   * - ``top_asperity_swap_21db``
     - At 21 dB, with prediction and level adaptation on in both zones, a
       read of the asperity zone (zone 3 here) carries the slow asperity
       from 900 bits before the end of its sector, so that the gate falls
       in the middle of its hold. A commit to zone 4 (250 ppm,
       ``gain_init`` 136, ``pole_code`` 5, asperity fields of its own)
       follows, then a clean read of zone 4. The writer checks that the
       pole is still raised in the last clock with the gate high, that
       ``ta_active`` falls with the gate, that the pole then steps down one
       code every 8 clocks to zone 3's ``pole_code`` before the commit, that
       the second gate rises with ``ta_active`` low and zone 4's
       ``pole_code``, and that the clean sector decodes.
   * - ``top_corner``
     - The data field of one read carries the 0.125, 0.375 and 0.25 tones
       (a third of the field each), with ``tone_window`` 32, a 512-bit
       preamble and a fast step (``eq_mu_trk`` 8). The guard holds in at
       least 90 % of the data clocks and never on known levels, where the
       taps adapt. The taps drift less than half as far as in a run without
       the guard, and the ordinary read after it decodes. A second pair of
       reads has a noise burst in the data field (1,500 bits from bit 8,000,
       RMS half the isolated peak) with ``eq_err_limit`` 60 and
       ``eq_mu_trk`` 8: the runaway guard freezes the damaged taps, the gate
       fall returns them exactly to the values saved at the gate rise, and
       the next read decodes.
   * - ``top_corner_21db``
     - The tone sequence at 21 dB, with the detector's prediction and level
       adaptation on (the detector fields of ``top_loop_21db``), a 512-bit
       preamble, ``eq_mu_trk`` 8, ``tone_window`` 32 and the recommended
       thresholds. The tones fill the first three quarters of the data field
       (a quarter each) and the sector's own data follows. The guard must be
       high from clock 2 ``tone_window`` + 4 of the first tone to the end of
       the third, release within 2 ``tone_window`` + 4 clocks of the data
       after the tones and stay low for the rest of the field, and never hold
       on known levels. No adapted tap may move by more than 2 tap units
       (128/64) from the start of the data field to the end of the tones, or
       at all from 5 clocks after the guard first holds. The random read
       after it, also at 21 dB, must decode. The guard holds in 96.9 %,
       100 % and 100 % of the clocks of the three tones in the large build
       and in 98.4 %, 100 % and 100 % in the small build, and releases 36
       clocks into the data after them. The adapted taps move by 65/64
       (large) and 0/64 (small) of a tap unit, all of it before the guard
       first holds.
   * - ``top_sync``
     - A read with SM1 inverted in the waveform (framed by SM2, record with
       ``sm2_framed``), a read with both marks inverted (record
       ``END_SYNC_TIMEOUT`` when SM2's window closes, and a restore), and a
       normal read after it. A second scenario has 10 % MR asymmetry with
       ``asym_a`` 14: the read decodes, and its slicer error is smaller than
       without the correction.
   * - ``top_zone_inner``, ``top_zone_middle``
     - One read each at -300 ppm (zone 0, channel clock 112.5 MHz) and
       +250 ppm (zone 12, 225 MHz), with ``tim_freq`` seeded to the offset.
       The small build carries 0.45 Gb/s in zone 0.
   * - ``top_zone_swap``
     - A read in zone 3, a commit of zone 31 between the reads, and a read
       in zone 31 at +400 ppm and 450 MHz. Zone 31 differs from zone 3 in the
       target (10, 0, -10), the initial taps and gain, every loop gain and
       gearshift, ``tim_freq``, the preamble and gap lengths, ``sync_tol``,
       the asperity settings and pole codes, and the tone guard fields. Both
       entries are written before the first read, and the commit's poll
       checks epoch 2.
   * - ``top_zone_swap_np``
     - The same swap with the detector's prediction and level adaptation on
       in both zones, the levels seeded from each zone's target. The records
       come from the model's running set carried over both reads, so the
       second read's record shows the set reloaded on the mark of the
       second read, the first after the commit of zone 31.
   * - ``top_zone_swap_busy``
     - The zones of ``top_zone_swap_np``, with up to six global iterations
       in zone 3. Three reads of zone 3 come back to back, zone 31 is
       committed while they still iterate, and then come a read of zone 31
       with both marks inverted, which ends with a sync timeout and is cut
       short soon after it, and two reads of zone 31 at 22 dB. The reads of
       zone 3 run at 21, 20 and 20 dB in the large build and at 22, 22 and
       20 dB in the small build, because its three slots hold only one hard
       sector of zone 3 without a reclaim. The writer stops unless a sector of zone 3 iterates across
       the commit and a later pass of zone 3 starts after the first pass of
       zone 31 has reloaded the running set.

The writer of ``top_zone_swap_busy`` finds the overlap by replaying the
buffer's schedule with ``schedule.py`` over the captured sectors. The replay
takes the first beats from the closed-loop model, a detector pass of
``ENGINES + SEG + 122`` clocks from ``req.start`` to ``rsp.done``, and a decoder run of 299 + 590 L clocks for
the L local iterations that the back-end model gives each run. It prints the
passes and runs of every sector, the sectors that still iterate over the
commit window, the read that is not captured and the later passes of zone 3
that start after the reload. Both overlaps must hold with 500 clocks to
spare, and the replay must neither reclaim nor refuse a sector. In the small
build the only later pass of zone 3, read 2's second pass, becomes ready while
the first read of zone 31 is still being captured. The hold of later passes
keeps it off the detector until that read's first pass has reloaded the set,
so the writer also counts a later pass that becomes ready 500 clocks after
that read's first beat when no detector pass ends before the reload. The writer
then runs the passes on one detector set in the replayed order and checks
that they give the records of the sector order. It also checks that each of
two faults would change a record: a running set that is not reloaded for
zone 31, and later passes of zone 3 that take the running set in place of
their slot copy. The testbench fails a record whose status word leaves more
than 500 clocks before its sector ends in the replay. In both builds the
record of the sector that iterates longest leaves about 3,300 clocks after
that end, which is the time it takes to stream.

Asperity results
~~~~~~~~~~~~~~~~

The figures below are the writers' model runs (``asperity_vectors.py`` and
``asperity_21db_vectors.py``, printed in each test's vector log) with the
sync search on the equalized samples, which counts every marked sample as an
error. In every run, the design equalled the
model in every clock, so ``tb_top`` printed the same erasures for each
captured sector. Each cell gives the equalizer outputs that the asperity
marked over the read, then the erased samples of the slot (the data field
and postamble). The slot also holds single clipped samples, each marking T
outputs.

.. list-table:: Marked outputs and slot erasures per asperity
   :header-rows: 1
   :widths: 24 19 19 19 19

   * - Asperity
     - 30 dB, large
     - 30 dB, small
     - 21 dB, large
     - 21 dB, small
   * - slow, data field
     - 241, 241
     - 162, 162
     - 247, 247
     - 159, 159
   * - fast, gap
     - 133, 0
     - 109, 0
     - 163, 10
     - 110, 0
   * - tall, SM1
     - 385, 0
     - 325, 0
     - 337, 0
     - 341, 8
   * - fast, preamble
     - 105, 0
     - 99, 0
     - 175, 30
     - 123, 8
   * - low, data field
     - 105, 105
     - 71, 71
     - not captured
     - 87, 87

At 30 dB the erase state of the fast and low asperities lasts 9 clocks
(large) or 13 to 14 clocks (small), and that of the tall one 42 or 69 clocks
in two runs. ``ta_active`` then stays high for 128 to 152 clocks (large) or
279 to 328 clocks (small) without erasures. The slow asperity's first span
erases samples 11,981 to 12,101 of the slot (large, 30 dB), from 19 samples
ahead of the asperity. No fast, tall or low asperity re-trips: the pole code
rises to ``pole_ta`` once and returns to 4 at the release.

The read with the tall asperity on SM1 is framed by SM2 and decodes in all
four runs. Every sample that the asperity marks counts as a sync error, so
no window inside the asperity is taken for a mark. At 21 dB the reads with
the asperity in the preamble are framed by SM2 as well, in both builds, and
decode.

The slow asperity cannot return at once to ``pole_code`` 4. With ``pole_ta``
12 the highpass has followed the offset by the release, and at code 4 it
then lets through up to about half of the offset left at the release. Even
with the longest hold, ``ta_hold`` 63 (4,032 samples), and ``ta_retrip`` 0
the detector re-trips 2,664 samples after the release (large, 30 dB). With
``ta_level`` 24 and the same hold it does not re-trip, but the clipped samples
of the residual offset leave 1,151 slot erasures at 30 dB and 1,613 at 21 dB,
where the sector fails (large build, search on decided levels). The tests
therefore set ``ta_retrip`` 1, and the slow asperity re-trips once and
returns one code per hold time (pole codes 4, 12, 4, 12, 11 to 4), with 247
slot erasures at 21 dB (large), and decodes. The writer requires exactly that
sequence for the slow asperity and a single rise and return for the others.

In the large build at 21 dB the fifth read is not captured. The search misses
SM1, which comes long before the asperity, and takes a false SM1 match 61
clocks after the true one, near the end of the gap. SM2 is not found where that
match puts it, so the data field is placed 62 clocks late and the gate falls
56 beats before the capture ends (``END_GATE_DROP``). ``tb_top`` runs all five reads and compares them, and
then fails the row on the writer's failed checks.

The five reads on the waveforms of seed base 9600 (``make asperity-seeds``,
model only, 21 dB) give one failure. In the large build the slow asperity's
sector fails to decode with 236 slot erasures (the same read without its
asperity decodes in two global iterations, search on decided levels). The
other nine reads decode, the read with the asperity on SM1 framed by SM2 in
both builds.

In ``top_asperity_swap_21db`` the gate falls 110 clocks (large) and 215
clocks (small) into the hold, with the pole at 12. ``ta_active`` falls with
the gate, the pole steps down one code every 8 clocks and reaches 4 after 57
clocks, and the read of zone 4 starts at its ``pole_code`` 5 with every loop
free. Its clean sector decodes in both builds. The sector with the asperity
decodes in the large build and fails in the small build with 87 slot
erasures. The same small-build sector without the asperity decodes only in
its second global iteration (search on decided levels).

Design review row 3 (the tone guard acts on decision-directed data only) is
covered at the top level by ``top_corner`` and ``top_corner_small`` at
30 dB and by ``top_corner_21db`` and ``top_corner_21db_small`` at 21 dB, and
row 21 (the release of the asperity detector) by ``top_asperity``,
``top_asperity_21db`` and their small-build rows, which also cover the
limited erasures, and the asperity that ends with its gate by
``top_asperity_swap_21db`` and its small-build row. The
runaway freeze of damaged taps and their restore at the gate fall are
covered by the same two tests, and a restore after a sync timeout by
``top_sync`` and ``top_sync_small``.

Corner cases at 21 dB
~~~~~~~~~~~~~~~~~~~~~

The following tests repeat corner cases at the operating SNR of 21 dB, with
the detector's prediction and level adaptation on. The detector fields are
those of ``top_loop_21db``, and the levels are seeded from each zone's
target. Each test has a ``_small`` row, and every clock and record is
compared as in the 30 dB runs. The writers (``sync_21db_vectors.py``,
``zone_21db_vectors.py``, ``swap_busy_21db_vectors.py`` and
``loopback_21db_vectors.py``) call the 30 dB writers with the other SNR and
zone fields, and they stop on the same checks of the model except where the
table says otherwise.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Reads and differences from the 30 dB run
   * - ``top_sync_21db``
     - The reads of ``top_sync``. The small build takes the seeds of base
       9620, because with those of the 30 dB run its read without SM1 ends in
       a sync timeout and its normal read does not decode. Either mark may
       frame the normal read, because the 16-bit SM1 with ``sync_tol`` 2 is
       often missed at 21 dB.
   * - ``top_zone_inner_21db``
     - The read of ``top_zone_inner`` at 112.5 MHz.
   * - ``top_zone_swap_21db``
     - The swap of ``top_zone_swap_np``. The read of zone 31 takes the next
       seed and may be framed by either mark, because at 21 dB its 16-bit SM1
       with ``sync_tol`` 1 is often missed, and with the seed of the 30 dB
       run the large build finds neither mark.
   * - ``top_zone_swap_busy_21db``
     - The reads of ``top_zone_swap_busy``, with the three reads of zone 31
       at 21 dB in place of 22 dB. The reads of zone 3 keep their SNRs,
       because with all three at 21 dB no later pass of zone 3 starts after
       the reload in the large build.
   * - ``loopback_21db``
     - The write-then-read loopback with its reads at 21 dB, described with
       ``loopback`` in :doc:`verification_backend`.

Resets and zones at the top level
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``dv/tb/tb_corner.sv`` runs ``dsg_top`` of the build that its file list
selects (``tb_corner.f`` or ``tb_corner_small.f``) with the front-end model,
an APB driver, the read-stream checker ``dsg_axis_sink`` and the write-stream
source ``dsg_axis_source``. The source sends the test's write sectors one
after the other, so a sector that a reset discards or drops is followed by
the next one on the list. A prep script writes a step file,
``steps_<build>.txt``, and the testbench runs it from the top.

.. list-table:: Steps
   :header-rows: 1
   :widths: 30 70

   * - Step
     - Action
   * - ``apb NAME``, ``records NAME``
     - run a register script, or give the sink the records it must see next
   * - ``write S``
     - wait until sector S has 24 words on the stream, raise the write gate,
       and compare every bit and precompensation code on the port with
       ``write_model.py``, and the first bits' latency with the write-path
       chapter
   * - ``write_swap S NAME``
     - ``write S`` with the register script NAME (a commit) started 200
       clocks into the sector
   * - ``write_cut S CLOCKS KIND HOLD GATES A V M``
     - ``write S`` cut by a channel or host reset after CLOCKS clocks, then
       as ``chan_reset`` or ``host_reset``. The bits before the cut are
       compared
   * - ``read W``, ``read_pulse W CLOCK``
     - play waveform W under the read gate, with a 300 ps channel reset pulse
       in read clock CLOCK for ``read_pulse``
   * - ``chan_reset HOLD GATES A V M``, ``host_reset HOLD GATES A V M``
     - hold the reset for HOLD clocks (0 for a 300 ps pulse), then in the
       first clocks after it raise GATES (``read``, ``write``, ``read_write``
       or ``none``), read register A and compare it with V under M, and
       check both streams in the first host clock. The gates rise at the
       release, so the first clock edge of the channel after it sees them.
       After a channel reset the host side is live, so the read's setup
       phase is also driven at the release and meets the first host clock
       edge, and the read must complete without a wait state
   * - ``read_host_reset W CLOCK HOLD A V M``
     - play waveform W under the read gate and hold the host reset for HOLD
       host clocks from read clock CLOCK, then read register A and check both
       streams as ``host_reset`` does. The gate must be high for 16 channel
       clocks before the reset falls, through the reset, and for 16 channel
       clocks after its release, so the channel sees the reset under the gate
       at any clock phase
   * - ``write_host_reset S CLOCKS HOLD HELD A V M``
     - ``write S`` with the host reset held for HOLD host clocks after CLOCKS
       clocks, the write gate kept high under the same rule and for HELD
       clocks after the release. The bits before the reset are compared, and
       no bit may follow them
   * - ``host_reset_offer HOLD``
     - with the source stopped between sectors, hold the host reset for HOLD
       host clocks while the source stays out of it and offers the next
       sector's first word, then check that the word is not accepted in the
       first host clock after the release
   * - ``chan_reset_apb HOLD NAME LIMIT``
     - hold the channel reset for HOLD clocks and run the register script
       NAME inside it, which must end within LIMIT clocks
   * - ``host_commit ZONE DELAY HOLD GATES``
     - write ``ZONE_SEL`` and assert the host reset DELAY clocks into the
       access phase
   * - ``stall``, ``wait_beats N``, ``filler W``, ``drain``
     - stop the read-stream sink, wait until N beats of a packet are out,
       expect the next packet filled after the data of waveform W, and wait
       for every expected record
   * - ``hold_beats N``
     - let the sink take a packet until N beats are out, then stop it, so
       that the packet stays part-way out
   * - ``phase_reset KIND ARG COUNT PHASE LENGTH A V M VE ME``
     - drop ``rst_n`` alone PHASE thousandths of a host period after a
       rising edge of ``host_clk`` and hold it for LENGTH (``150ps``,
       ``3h`` for host clocks or ``3000c`` for channel clocks). KIND sets the
       traffic: ``read`` (only the packet on the read stream), ``write``
       (``write ARG`` with the reset COUNT clocks into the sector), ``tlast``
       (``write ARG`` with the reset in the host clock whose edge takes the
       beat COUNT beats from the end of the sector on the write stream, 1 for
       its ``TLAST`` beat) or ``commit`` (a ``ZONE_SEL`` write of zone ARG
       with the reset COUNT host clocks into its access phase). After a
       ``TLAST`` beat taken at the first edge the source offers nothing up to
       the second edge. The step requires a packet part-way out if a
       ``filler`` is armed and a write-stream sector part-way in, and then
       reads register A and checks both streams as ``chan_reset`` does. A
       read that starts before the third host clock edge after the fall (E3)
       is compared with VE under ME instead, because ``ZONE_STATUS`` then
       still reads as before the reset. The read is left out when the
       ``ZONE_SEL`` write still waits at the release, and the step waits for
       that write to complete instead
   * - ``clock HALF``, ``enable``, ``wait N``
     - change the channel clock's half period between sectors, let the source
       start new sectors or not, and wait N clocks

In every clock the testbench also checks that ``s_axis_tready`` is low while
``rst_n`` is low, that ``PREADY`` is low while ``host_rst_n`` is low, and that
``wd_valid`` is low while either reset is low (for the host reset, from the
host clock after it falls). After a channel reset alone the write stream
still takes beats at the first two host clock edges after the fall (E1 and
E2), so ``s_axis_tready`` is checked from the third on, and a beat taken in
the first host clock after a reset that ends before E2 is reported, not
flagged. A filled packet must keep exactly the words that reached the read
stream's output register by E2 (the beats taken up to E2, and one more when
``m_axis_tvalid`` is high just after it). The sink and the source check ``m_axis_tvalid`` and ``s_axis_tready``
in the host reset. Every expected value comes from ``write_model.py``,
``records.py`` and ``regmap.py``. In the zone tests the prep script also
runs ``frontend.py`` over each read until the marks and requires SM1 to frame
the data field, and the records expect every sector decoded. The iteration
counts of decoded records are not checked.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Covers
   * - ``reset``, ``reset_small``
     - A channel reset while a record streams and a write sector is half
       received: the packet filled with 0 and its aborted status, the next
       record lost, the set resent with a new epoch, a read gate in the first
       clock (``END_NO_ZONE``, sequence 0) and another after the set is
       reloaded (decoded, sequence 1), the rest of the write sector discarded
       and the next one written. A channel reset while a sector is on the
       write port, with a read gate and a write gate just after it. A
       channel reset after the sector on the port has passed its ``TLAST``,
       after which the next sector is taken whole. A host reset while a
       record streams, a host reset while a sector is on the write port, and
       a host reset in the access phase of a ``ZONE_SEL`` write, which then
       commits with the reset values of the global settings. A ``ZONE_SEL``
       write during a channel reset, which completes at once and becomes
       active after it with the next epoch. A 300 ps channel reset pulse
       under a read gate that stays high, and a 300 ps host reset pulse while
       a record streams. A write stream that runs dry at word 300, and a
       channel reset so short that the filled packet is still open after it.
       After each reset: an APB read, a write-stream beat that is not
       accepted yet, the read stream, and a gate in the first clock, then the
       registers, counters and epochs
   * - ``reset_host_gate``, ``reset_host_gate_small``
     - A host reset in mid-capture with the read gate high through it and
       long after it: the sector gives no record, the gate counts as one
       that rises after the release and gives a record with no data
       (``END_NO_ZONE``, sequence 0), and the sector read again after the
       commit is decoded with sequence 1. A host reset in mid-sector with the
       write gate high through it and for 200 clocks after it: the bits
       before the reset match the model, nothing is written after it, the
       gate is refused (``WR_COUNT`` 1, ``refused``) and the next sector is
       written whole. After each reset the registers read their reset values,
       and the first APB read waits for the slave's release
   * - ``reset_first_write``, ``reset_first_write_small``
     - a write gate in the first channel clock after a channel reset and
       after a host reset, each refused with its status, and a write-stream
       word offered through a host reset by a source that is not reset with
       the host side, which waits for the stream to open and starts a sector
       that is then written whole
   * - ``write_dry``, ``write_dry_small``
     - a write gate before any word of its sector has arrived, alone and
       while the host side still discards the sector that a channel reset
       cut: zeros from the data field on, the late words discarded up to
       their ``TLAST``, and the next sector written whole
   * - ``write_dry_overlap``, ``write_dry_overlap_small``
     - a write gate that rises while the rest of an underrun sector is still
       discarded: that sector's words stay out of the next one, which runs
       dry at word 0, and the sector after it is written whole
   * - ``reset_host_phase``, ``reset_host_phase_small``,
       ``reset_host_phase_fast_host``, ``reset_host_phase_fast_host_small``
     - sixteen channel resets alone, each dropped at its own phase of the host
       period (3 to 999 thousandths) and held for 150 ps to 3,000 channel
       clocks, with a packet part-way out on the read stream and a
       write-stream sector part-way in at each. Four of them cut a sector on
       the write port, four fall in the host clock of a ``TLAST`` beat or the
       beat before it, four come 0 to 30 host clocks into the access phase
       of a ``ZONE_SEL`` write, and four have only the read stream moving.
       After each reset: an APB read in the first host clock, the filled
       packet with the cut record's sequence number 0, the set sent again
       and polled with its epoch (two steps after a ``ZONE_SEL`` write),
       ``INT_STATUS`` bit 6, the counters, and the next sector written whole.
       A sector is read and decoded after the last reset. The ``_fast_host``
       rows run the channel clock at 112.5 MHz and the host clock at
       450 MHz, the others 450 MHz and 180 MHz
   * - ``reset_host_phase_status``, ``reset_host_phase_status_small``
     - five channel resets alone at 180 MHz host clock, two that end before
       E1, two between E1 and E2 and one of three host clocks, each followed
       by a ``ZONE_STATUS`` read in the first host clock after it. The four
       reads that start before E3 must find the set as it was before the
       reset (valid, not busy, its zone and epoch), and the last one must
       find it not valid and busy
   * - ``zones``, ``zones_small``
     - a sector written and read back in zone 0 with the channel clock at
       112.5 MHz (0.9 Gb/s in the large build), zone 14 at 225 MHz and
       zone 31 at 450 MHz, each with its own frequency register, preamble and
       gap lengths, precompensation table and sync marks, and a waveform with
       the matching frequency offset
   * - ``zone_swap``, ``zone_swap_small``
     - three sectors back to back, with the next zone committed in the middle
       of each. The sector being written uses none of the new values and the
       next sector uses all of them (preamble and gap lengths,
       precompensation, ``SM1``, ``SM2`` and ``SM_LEN`` of 16, 24 and 32),
       while the target, which the write path does not use, changes too

The channel clock changes only between sectors with both gates low and no
reset. Design review row 9 (stream framing on a write underrun and on each
reset in mid-packet, and a transfer in the first clock after each reset) is
covered at the top level by ``reset``, ``reset_first_write``,
``write_dry`` and ``write_dry_overlap``, each on both builds, and at the unit
level by ``wr`` and ``wr_small``. Row 10 (channel reset in mid-traffic, a
read gate in the first clock after it and another after the set is reloaded)
is covered by ``reset`` and ``reset_small``. ``reset_first_write`` and
``write_dry_overlap`` failed on both builds until the write path kept its
status through the first clocks after a reset and counted pending discards,
and both pass now.

Random start state
~~~~~~~~~~~~~~~~~~

Eight tests run a second time with every flop and memory word of the design
under test started from a random value. Each one reads the same vectors and
makes the same checks as the test it repeats.

.. list-table::
   :header-rows: 1
   :widths: 30 30 20 20

   * - Test
     - Repeats
     - Random module
     - Seed
   * - ``top_loop_random``
     - ``top_loop``
     - ``dsg_top``
     - 101
   * - ``top_loop_small_random``
     - ``top_loop_small``
     - ``dsg_top``
     - 102
   * - ``loopback_random``
     - ``loopback``
     - ``dsg_top``
     - 103
   * - ``reset_random``
     - ``reset``
     - ``dsg_top``
     - 104
   * - ``sbuf_random``
     - ``sbuf``
     - ``dsg_sbuf``
     - 105
   * - ``det_random``
     - ``det``
     - ``dsg_det``
     - 106
   * - ``ldpc_random``
     - ``ldpc``
     - ``dsg_ldpc``
     - 107
   * - ``srv_top_sectors_random``
     - ``srv_top_sectors``
     - ``dsg_top``
     - 108

A row of ``dv/tests.list`` asks for a random start with ``random=MODULE`` and
fixes its own seed with ``seed=N``, which the runner's ``--seed`` does not
change. The simulator then runs every instance of the named module, with all
that lies below it, in two states from a random value drawn from that seed,
and leaves the testbench in four states. Verilator is built with
``--x-initial unique`` and ``--x-assign unique`` for every test, and a
random-start row runs it with ``+verilator+rand+reset+2`` and
``+verilator+seed+N``. Verilator randomizes the testbench's variables that
have no initial value as well.

Control state is reset, so the design needs no allowance for the start,
but one effect of the simulation must be known. An asynchronous reset is
modelled by its falling edge, and a reset net that a flop drives (the
outputs of the reset bridge) can start low and then never falls. The flops
behind it clear at the first clock edge of the reset, whereas silicon clears
them as soon as the reset is low, so a check that samples that first edge
sees the random state. The testbenches therefore enter reset by a falling
edge 1 ps after time zero, which reaches the reset bridge's own flops at
once, and the ``wd_valid`` check of ``tb_corner`` and the ``TVALID`` check
of the read-stream sink skip the first clock of the run. Four concurrent
assertions of the RTL (the tap check of ``dsg_eq``, the two range checks of
the decoder's datapath and the address check of the single-port RAM
wrapper) passed in four states only because their antecedent was unknown in
that clock. They are now disabled while their reset is low, and the RAM
wrapper and the two decoder stages have a reset input that only these checks
read.

Design review rows
~~~~~~~~~~~~~~~~~~

Row 11 (acquisition within 200 bits) is covered by ``acquisition`` in CI and
by the sweep of ``acq_sweep.py`` outside it. The closed-loop tests also
confirm, clock for clock, the parts of rows 2 and 10 that the front end sees:
the sync search frames the data field in every sector, and the
zone set is loaded from the register script before the first gate. Rows 8
and 19 (the detector's reload after a commit) are also run at the top level
by ``top_zone_swap_busy`` and ``top_zone_swap_busy_small``, with sectors of
the old zone still iterating and a first read of the new zone that is never
captured. The other rows are covered by the unit tests that the design review
table names.

Cover points
~~~~~~~~~~~~

The cover points of the test plan are ``cover property`` statements in
modules of their own (``dv/tb/dsg_cover_*.sv``), which ``bind`` places in the
units that they watch. They read only unit ports and the nets between the
units in ``dsg_top`` and ``dsg_front``, never a unit's internal state, and no point lives in
the RTL. Every testbench file list carries the modules of the units that it
elaborates, so each point is counted wherever its unit runs, in the
simulator and in Verilator alike. ``make coverage`` sums each point over its
instances, both builds and every test (see `Coverage`_).

A record is ended either by a ``close`` of the read sequencer after its
``accept``, which fixes the reason of a record without beats, or when the
buffer hands it to the output (``rec_valid`` with ``rec_take``). Both count
for the same point. The points of the detector and the decoder watch their
request and response ports and the reload mark of the descriptor (buffer
chapter, section Reload mark). The sync points compare the ``eq_sample``
history of ``dsg_acq`` with the expected SM1 samples and the sync margin of
the acquisition chapter on their own.

The servo points watch the ports of ``dsg_srv`` and, for a result written
while the crossing is busy, the net ``end_valid`` between the unit's control
and ``dsg_srv_result``. A point that needs the wedge's format or step reads them in
the clock in which ``srv_hold`` rises, because they stay fixed for the wedge.
The field in which a dropped gate fell is read from the valid bits of its
result, and the SAM's alignment from the parity of ``sam_pos``.

.. list-table::
   :header-rows: 1
   :widths: 26 50 24

   * - Point
     - Reached when
     - Test
   * - ``record_end_ok``
     - a record is ended with ``END_OK``
     - ``sbuf``, ``top_loop``
   * - ``record_end_no_tone``
     - a record is ended with ``END_NO_TONE``
     - ``acq_sync``, ``sbuf``
   * - ``record_end_sync_timeout``
     - a record is ended with ``END_SYNC_TIMEOUT``
     - ``acq_sync``, ``sbuf``, ``top_sync``
   * - ``record_end_gate_drop``
     - a record is ended with ``END_GATE_DROP``
     - ``acq_sync``, ``sbuf``
   * - ``record_end_no_zone``
     - a record is ended with ``END_NO_ZONE``
     - ``acq_sync``, ``sbuf``, ``reset``
   * - ``record_end_no_slot``
     - a record is ended with ``END_NO_SLOT``
     - ``sbuf``, ``throughput``
   * - ``record_end_reclaimed``
     - a record is ended with ``END_RECLAIMED``
     - ``sbuf``
   * - ``record_end_both_gates``
     - a record is ended with ``END_ABORTED`` because both gates were high
     - ``acq_sync``
   * - ``record_filled``
     - the read stream's status word carries ``aborted`` after a channel
       reset
     - ``fmt``, ``reset``
   * - ``reclaim_partial``
     - a reclaimed record leaves with ``partial`` set
     - ``sbuf``, ``throughput``
   * - ``global_iters_1``, ``global_iters_2``, ``global_iters_3``,
       ``global_iters_4``, ``global_iters_5``, ``global_iters_6``
     - a record with data leaves after 1, 2, 3, 4, 5 or 6 global
       iterations, large build only
     - ``sbuf`` (1 to 4 and 6), ``throughput``, ``throughput_iter`` (1, 4
       and 5)
   * - ``early_stop_1``, ``early_stop_2``, ``early_stop_3``
     - a decoder run converges and stops after 1, 2 or 3 local iterations,
       below its limit
     - ``ldpc``
   * - ``early_stop_4_or_more``
     - the same after 4 or more local iterations, below the limit
     - ``ldpc``
   * - ``grant_first_pass``, ``grant_later_pass``
     - the buffer starts a detector pass with ``desc.global_iter`` 0, or
       above 0
     - ``sbuf``
   * - ``grant_first_run``, ``grant_later_run``
     - the buffer starts a decoder run with ``desc.global_iter`` 0, or
       above 0
     - ``sbuf``
   * - ``later_pass_held``
     - a later pass starts after it waited on an idle detector while a first
       pass was granted ahead of it (small build only)
     - ``sbuf_small``
   * - ``read_stream_backpressure``, ``write_stream_backpressure``
     - ``TVALID`` is high and ``TREADY`` low on the read stream, or on the
       write stream once it has opened after a reset
     - ``fmt``, ``wr``, ``throughput``
   * - ``read_fifo_full``, ``write_fifo_full``
     - the stream FIFO (16 words for the read stream, 32 for the write
       stream) refuses a word once its crossing has opened
     - ``fmt``, ``wr``
   * - ``read_fifo_empty``, ``write_fifo_empty``
     - the FIFO has held a word and its read side sees none
     - ``fmt``, ``wr``
   * - ``sync_sm1_found``
     - the first beat of a sector is framed by SM1
     - ``acq_sync``, ``top_loop``
   * - ``sync_sm2_found``
     - the first beat carries ``sm2_framed``
     - ``acq_sync``, ``top_sync``
   * - ``sync_timeout``
     - the sequencer closes a sector with ``END_SYNC_TIMEOUT``
     - ``acq_sync``, ``top_sync``
   * - ``sync_sm1_at_tolerance``
     - SM1 frames the sector and its first hit had exactly ``sync_tol``
       wrong levels, with ``sync_tol`` above 0
     - ``acq_sync``
   * - ``asperity_preamble``
     - ``ta_active`` is high under the gate before lock
     - ``top_asperity``
   * - ``asperity_sm1``
     - ``ta_active`` was high between lock and the data field, and SM2
       frames the sector
     - ``top_asperity``
   * - ``asperity_data``
     - ``ta_active`` is high in the data field
     - ``top_asperity``
   * - ``tone_hold``, ``tone_release``
     - the tone guard's ``tone`` rises, or falls inside the data field
     - ``top_corner``
   * - ``runaway_restore``
     - the gate falls while ``runaway`` is set
     - ``top_corner``
   * - ``zone_swap_reads``, ``zone_swap_writes``
     - a read gate, or a write gate, is taken in another zone than the one
       before it, with no reset between
     - ``top_zone_swap``, ``zone_swap``
   * - ``read_gate_busy``, ``write_gate_busy``
     - a read gate, or a write gate, rises while ``zone_busy`` is high
     - ``acq_sync``, ``wr``
   * - ``pslverr_unaligned``, ``pslverr_unlisted``, ``pslverr_sm_len``
     - an APB transfer ends with ``PSLVERR`` at an address that is not a
       multiple of 4, at an unlisted address, or on a bad ``SM_LEN`` write
     - ``regs``
   * - ``det_reload_zone``, ``det_reload_same_zone``
     - a first pass with the reload mark starts with another zone id than
       the first pass before it, or with the same zone id
     - ``det``
   * - ``det_reload_unreached``
     - a first pass with the reload mark belongs to a later sector than the
       first one opened after the last ``set_load``
     - ``top_zone_swap_busy``
   * - ``det_reload_cancelled``
     - a first pass starts after a first pass with the reload mark was
       cancelled
     - ``det``
   * - ``chan_reset_gate``, ``chan_reset_stream``
     - the channel reset alone is asserted with a gate high in the clock
       before, or with a packet open on either stream
     - ``reset``
   * - ``host_reset_gate``, ``host_reset_stream``
     - the same for the host reset alone
     - ``reset_host_gate``, ``reset`` (``host_reset_stream``)
   * - ``chan_first_apb``, ``chan_first_write_beat``
     - ``PSEL``, or ``s_axis_tvalid``, in the first host clock after the
       channel reset alone
     - ``reset``, ``reset_first_write``
   * - ``chan_first_read_gate``, ``chan_first_write_gate``
     - a read gate, or a write gate, in the first channel clock after the
       channel reset alone
     - ``reset``, ``reset_first_write``
   * - ``host_first_apb``, ``host_first_write_beat``
     - ``PSEL``, or ``s_axis_tvalid``, in the first host clock after the
       host reset alone
     - ``reset`` (``PSEL``), ``reset_first_write`` (``s_axis_tvalid``)
   * - ``host_first_read_gate``, ``host_first_write_gate``
     - a read gate, or a write gate, in the first channel clock after the
       host reset alone
     - ``reset``, ``reset_first_write``
   * - ``srv_status_ok``, ``srv_status_refused``,
       ``srv_status_sam_missed``, ``srv_status_gate_drop``
     - a servo result is sent with each status
     - ``srv``, ``srv_small``, ``srv_random``, ``srv_random_small``
   * - ``srv_sam_align_even``, ``srv_sam_align_odd``
     - a result with a valid SAM is sent whose first servo bit is even, or
       odd, which is the alignment that found it
     - ``srv``, ``srv_small``, ``srv_random``, ``srv_random_small``
   * - ``srv_sam_window_low``, ``srv_sam_window_high``
     - a result is sent whose SAM lies on the lower, or the upper, edge of
       its window
     - ``srv``, ``srv_small``, ``srv_random``, ``srv_random_small``
   * - ``srv_drop_preamble``, ``srv_drop_sam``, ``srv_drop_track``,
       ``srv_drop_wedge``, ``srv_drop_burst_a``, ``srv_drop_burst_b``,
       ``srv_drop_burst_c``, ``srv_drop_burst_d``
     - a result with status ``SRV_GATE_DROP`` is sent whose valid fields
       end just before that field
     - ``srv``, ``srv_small``
   * - ``srv_result_held``
     - a servo result is written while ``res_busy`` is high
     - ``srv``, ``srv_small``, ``srv_random_small``
   * - ``srv_take_first_idle``
     - a wedge is taken in the first clock in which the servo unit is idle
       again
     - ``srv``, ``srv_small``, ``srv_random``, ``srv_random_small``
   * - ``srv_nco_4``, ``srv_nco_16``
     - a wedge is taken with ``srv_step`` at 4, or at 16, samples per servo
       bit
     - ``srv``, ``srv_small``
   * - ``one_reader_start``, ``one_reader_start_reader1``
     - a start in a one-reader zone of the large build, and one whose primary
       is reader 1
     - ``top_loop``, ``top_two_reader_rewrites``
   * - ``two_reader_start``
     - a start in a two-reader zone that does not fall back
     - ``top_two_reader_b2b``
   * - ``fallback_no_tone``
     - a fallback start whose secondary shows no tone
     - ``top_two_reader_fallbacks``
   * - ``fallback_asperity_with_tone``
     - a fallback start whose secondary has a tone and an active asperity
       detector in the start clock
     - ``top_two_reader_fallbacks``
   * - ``fallback_asperity_before_start``
     - a fallback start whose secondary has a tone and a detector that fired
       after the gate rose but is quiet in the start clock
     - ``top_two_reader_fallbacks``
   * - ``two_reader_delay_0``, ``two_reader_delay_15``
     - a two-reader start with ``rd_delay`` 0, or 15
     - ``top_two_reader_delays``
   * - ``two_reader_primary_swap``
     - a two-reader start whose primary differs from that of the previous
       two-reader start
     - ``top_two_reader_primary_swaps``
   * - ``asperity_secondary_alone``, ``asperity_both_readers``
     - in a two-reader read with no fallback, the secondary's asperity
       detector is active alone, or together with the primary's
     - ``top_two_reader_asperities``

Known issues
~~~~~~~~~~~~

``dv/known_issues.list`` carries every test that fails and every target that
is missed, each with its reason. A test listed there still runs, and the
runner reports it apart from the failures that nobody has explained.

Mutant table
------------

A mutant is a deliberate bug of one line. ``dv/mutants/run.py`` applies it to
a copy of the RTL under the build folder, never to the product, and runs the
test that the row names under the simulator. The mutant is killed when that
test fails by a check, an assertion or the testbench's cycle watchdog. A
build error or a wall-clock time-out is not a kill. A mutant that survives
must be proved equal to the original by Yosys's equivalence passes, by eqy
or by a SymbiYosys miter (``dv/mutants/prove_equivalent.py`` and
``equivalent.list``) or waived in
``waived.list``, and the table allows two waivers in all.

``make mutants`` runs the proofs first, five at a time within 2,400 s each,
and then the rows, one per core at a time, each within 900 s, because run
beside the rows the longest proofs did not finish within their limit. The
proofs of M22 and M28 name the partitions that abc pdr proves faster than
the default SAT attempt, and M28's splits the wide cells of ``dsg_ldpc_wb``
before partitioning, which took it from about 2,000 s to 180 s of processor
time. M22 and M57 read the whole equalizer (``dsg_eq_fir.sv``,
``dsg_eq_lms.sv`` and ``dsg_eq.sv``) and name the 160 product partitions of
both readers under ``u_fir``, because SAT does not decide them in time.
With one eqy thread and beside other work, M22's proof took 1,438 s
(1,144 s of processor time) over 10,415 partitions.

M20, M27, M38 and M39 are proved first with Yosys's own equivalence passes
(``equiv_make``, ``equiv_simple``, ``equiv_induct`` and ``equiv_status
-assert``) on the gold and gate scripts of their eqy files. Both copies are
flattened, and every black box is removed with its inputs made outputs, which
are compared, and its outputs made inputs, which both copies share. On two
cores eqy took 727 s for M27 and 497 s for M20 (wall-clock, with the nine
proofs five at a time), and these passes took 36 s and 26 s (two at a
time). Only a full proof counts. Any other end, the 180 s
limit included, is no verdict, and eqy then runs as for the other rows. As a
check that these passes do find a difference, they were run once on the
killed rows M02, M06 and M18 with M27's reading and on M23 with M20's, and
reported unproven matches in each. They were not used for M13, M22 and M28,
whose arithmetic they did not prove within several minutes. A row takes its test's vectors from the cache in
``build/vectors`` that ``make test`` fills, as long as the writer's sources
and every file and environment variable that it read are unchanged in the
row's copy. Otherwise the row runs the writer again. A row whose vectors
cannot be written has not run its test, which is no kill, and a waiver covers
only a row whose test ran and passed.

``dv/mutants/draw.py`` draws the rows with ``shuf`` from the lines of the
units' logic, outside assertions and comments, half from control lines
(conditions, state, handshakes and counters) and half from the datapath. Each
line takes the first operator of a fixed list that applies to it (``==`` to
``!=``, ``<`` to ``<=``, ``&&`` to ``||``, ``1'b0`` to ``1'b1``, a dropped
``!`` and others). Rows are drawn once and kept. The first thirty rows
(M01 to M31, without M19, whose line is gone) were drawn over every unit. The
rows M32 to M42 were drawn with ``--files`` over the detector's statistics,
set, update and engine, the loop tracker and the equalizer guard. M41 left
the table before any run, because the shift operator turned ``>>>`` into
text that does not compile, and M42 was drawn in its place. The rows M43 to
M48 were drawn with ``--files`` over the servo unit's seven modules, whose
test is ``srv``. M47 and M48 left the table when the SAM search was reduced to
one alignment, which removed their lines, and M49 and M50 were drawn over
``dsg_srv_sym`` in their place. The first draw for M50 turned a part-select
into one past its vector, which the proof front end and the lint refuse, so
it left the table before any committed run and M50 was drawn again.

The rows M51 to M60 were drawn with ``--since`` over the lines that the
two-reader work added or changed since the last release, in the same halves
of control and datapath lines. The tone correlator is drawn with the timing
and gain loops (``tim_agc``), and the read sequencer and the delay line with
the two-reader top-level tests. After the draw, a row whose line only the
second reader or the top level reaches was given the test that exercises it
(``eq_two_reader`` for M57, ``top_two_reader_fallbacks`` for M52 and M58).

A row whose line moves is pointed at the new file and line, and its old and
new text stay as drawn. After the two-reader changes, seventeen rows moved.
M21 and M22 now sit in ``dsg_eq_lms``, where the split equalizer keeps the
delayed LMS, and each moved row was run again with the verdict it had
before. Every proof of ``equivalent.list`` was also run again on the
two-reader RTL and passed.

.. list-table::
   :header-rows: 1
   :widths: 26 12 18 12 12 20

   * - Rows
     - Killed
     - Proved equivalent
     - Waived
     - Survived
     - Measured by
   * - M01 to M31 (30 rows)
     - 24
     - 5
     - 1 (M09)
     - 0
     - ``make mutants``
   * - M32 to M42 (10 rows)
     - 8
     - 2 (M38, M39)
     - 0
     - 0
     - ``make mutants`` (its row step, ``dv/mutants/run.py``)
   * - M43 to M50 (6 rows)
     - 4
     - 2 (M46, M50)
     - 0
     - 0
     - ``dv/mutants/run.py --ids M43 M44 M45 M46 M49 M50`` and
       ``dv/mutants/prove_equivalent.py --ids M46 M50``
   * - M51 to M60 (10 rows)
     - 9
     - 1 (M57)
     - 0
     - 0
     - ``dv/mutants/run.py --ids M51 ... M60`` and
       ``dv/mutants/prove_equivalent.py --ids M57``
   * - All 56 rows
     - 45
     - 10
     - 1
     - 0
     -

The equalizer-guard and tracker rows M32 to M35 are killed by ``eq`` and the
detector rows M36, M37, M40 and M42 by ``det``. M38 adds a lane pass that
reads and writes past the arrays, and M39 changes only the lint sink of the
tracker's unused loop-control fields, so neither can change an output.

The servo rows M44 (a gate drop started whether or not the gate fell), M45
(the DFT's product stage held in reset) and M49 (the SAM candidate flag set by
the clear) are killed by ``srv``. M43 sets the reset value of ``sam_valid``
in ``dsg_srv_sym`` to 1. It is killed by ``srv`` through the assertion
``a_sam_valid_searched`` (the SAM flag is set only together with the
search's decision), which fails in the first clock after the reset.

M46 sets the reset value of ``phased`` in ``dsg_srv_sym`` to 1, and M50 never
sets ``fallen``. Both survive ``srv`` and are proved equal to the original.
The two registers are read only where the symbol path decides whether a clock
is live, and that clock must also have the delayed gate high. The servo unit
gives the stage a delayed gate that keeps this rule:

* it is low from a reset to the first clear (``start_q``, the clock after a
  taken rise);
* once it is low in a clock in which the symbol path has started, it stays
  low until the next clear.

Under this rule the changed value of ``phased`` sets only ``fallen`` before
the first clear, which undoes it, and ``fallen`` is never set while the gate
is high, so neither mutant changes an output. eqy cannot show this, because
it compares ``dsg_srv_sym`` at its own ports with a free gate and gives the
unmatched registers a free initial value. ``dv/mutants/sby/M46.sby`` and
``M50.sby`` therefore prove a miter, ``srv_sym_miter``, that holds the original
and the mutated copy of ``dsg_srv_sym`` at the small build on shared inputs,
resets both in the first clock and assumes the rule above. It asserts that
every output of the two copies is equal, and it strengthens the induction
with the equality of every other register of the two copies. The proof is
k-induction with ``smtbmc yices`` at depth 4 and takes a few seconds for
each mutant. Without the assumption the same miter fails on M50 in its third
clock.

The rule itself is the concurrent assertion ``assert_sym_gate_low`` at the
end of ``dsg_srv``, which every simulation of the servo unit checks, and the
formal task ``srv_sym_gate_prove`` (see the Formal proofs chapter, section
Symbol gate) proves it unbounded for the whole unit at the small build. The
miters are made at the small build too, so M46 and M50 are proved equal there.
At the large build the rule is checked only by the servo simulations.

The two-reader rows M51 and M53 hold two stages of the secondary gain loop
(``dsg_agc_sec``) in reset and are killed by ``tim_agc``. M54 holds the
gradient sums of ``dsg_eq_lms`` in reset and M55 the products of
``dsg_eq_fir``, M59 sets the reset value of ``fir_valid_2``, M56 moves the
low bit of the Booth digits of every tap and M60 takes the wrong operand of
the carry-save tree, and ``eq`` kills each of them. M58 joins the
secondary's asperity flags during a fallback and is killed by
``top_two_reader_fallbacks``.

M57 widens the secondary tap accumulators ``acc_s`` in ``dsg_eq`` by two
entries. The port of ``u_secondary_taps`` drives only the lower entries and
nothing reads the upper two, so the mutant survives ``eq_two_reader``.
``dv/mutants/eqy/M57.eqy`` proves it equal to the original in 999 s with
two eqy threads.

M52 passes the reader status and ``no_sums`` to the capture request only in
a clock that both closes the sector and carries a beat, which never happens,
so every request carries zeros. It first survived
``top_two_reader_fallbacks``, because the testbench compared both fields
only in a close clock and a sector that runs to its last beat was never
checked. The testbench now compares both in every clock against the model,
which gives them at every beat and close, and reads ``LAST_READERS`` after
each fallback record, so the row kills the mutant at the first beat of the
first sector.

Coverage
--------

Verilator measures line and branch coverage of the RTL in every Verilator
run of ``make test``. Each testbench is built with ``--coverage-line
--coverage-user``, and each run writes ``coverage.dat`` into its own folder,
``build/test/<test>/verilator``. You then run:

.. code-block:: none

   make coverage

It checks the file of every Verilator test in ``dv/tests.list``, merges them
with ``verilator_coverage`` and prints the line and branch figures of each
file in ``rtl/`` and their totals. The merged data, a copy of the sources
annotated with their counts and the list of points never reached are written
to ``build/coverage``. The script tests carry no coverage.
``make test COVERAGE=0`` builds without coverage, and ``make coverage`` then
fails for want of data.

What is counted
~~~~~~~~~~~~~~~

Verilator places a point on every block of statements (the body of a
process, function, task or loop) and on every arm of a decision. The arms
are the then and else arms of an ``if`` (an ``if`` without ``else`` still has
its empty else arm), each arm of an ``else if`` chain, each ``case`` item and
both arms of the conditional operator. Each point spans the source lines of
its statements. Continuous assignments carry no point.

.. list-table::
   :header-rows: 1
   :widths: 16 44 40

   * - Figure
     - Counts
     - Reached when
   * - Lines
     - every source line that some point spans
     - a point that spans the line is reached
   * - Branches
     - every arm, once per source position
     - the arm is taken

The counts of one source position are summed over its instances, both builds
and every test, so a line of a module that is placed sixteen times counts
once. Only the design's files in ``rtl/`` are counted. The testbenches and
their models, the RAM macro models in ``rtl/asap7`` and the formal harnesses
are not. Code that no build elaborates carries no point and counts neither
way. The target is 90 % for each of the two totals.

Each testbench is also built with ``--coverage-user``, so the cover points
of the test plan (`Cover points`_) are counted from the same files. Verilator
5.052 ignores covergroups, so the points are ``cover property`` statements,
and ``make coverage`` reads their counts from the merged data by the label of
each statement. It reads the point names from the table of that section,
prints the count of each point and writes them to
``build/coverage/cover_points.txt``. The RTL holds no SVA cover property of
its own, and the ``cover`` statements in ``dv/formal`` belong to the proofs
(``doc/formal.rst``).

``make coverage`` fails when either total is under 90 %, when a point of the
test plan is never reached and not excluded, when no run carries a point that
the plan names, when a run carries a point that the plan does not name, when
a Verilator test has no ``coverage.dat`` or one older than the RTL or the
cover modules, when ``verilator_coverage`` is missing or fails, when a line
of a coverage file cannot be read, and when an exclusion has no reason or
holds no point. A test listed in ``dv/known_issues.list`` that writes no
file is reported as KNOWN and left out. A missed line or branch target is
reported as KNOWN, with its figures, only while ``coverage`` is listed there.

To look at the runs of a few tests only, you run
``python3 dv/coverage/report.py --only NAME ...`` after running them with
``--coverage``. It checks and merges only those tests' files, prints the same
figures and the points those runs did not reach, and ends with ``PARTIAL``
instead of a verdict, so it never stands in for ``make coverage``.

Verilator 5.052 never counts an ``if`` arm or a ``case`` item whose body is
a ``return`` statement, although the function runs, as a small module
confirms. The fifteen arms of this kind in ``dsg_regs_host`` (all eight items
of ``word_mask``), ``dsg_eq``, ``dsg_tim`` and ``dsg_det_pkg`` therefore stay
unreached, and they are not excluded, because they can run.

Exclusions
~~~~~~~~~~

``dv/coverage/exclusions`` lists every excluded line range with its reason.
A point is excluded when the line it starts on lies in a range, and so is
every line of the range. Only code that can never run in a build, or that
exists only for the simulation checks, may be excluded. A range must be
moved whenever its file is edited, because a range that holds no point fails
the check. A cover point of the test plan is excluded by a row
``cover NAME REASON``, which must name a point of the plan. An excluded point
that no test reaches is reported with its reason and does not fail the check.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Lines
     - Reason
   * - ``dsg_ram_1rw.sv`` 32-49, ``dsg_ram_1r1w.sv`` 32-49
     - ``pick_kind`` is a constant function that chooses the macro shape at
       elaboration (compiled only in ``ram_map``), so it never runs
   * - ``dsg_det_pkg.sv`` 188-194
     - ``ln_table`` is a constant function that fills ``LN_TABLE`` at
       elaboration, so it never runs in a simulation
   * - ``dsg_dfe.sv`` 468, ``dsg_eq_lms.sv`` 136
     - both builds have whole groups of four lanes, so ``lane < LANES``
       always holds and the empty else arm never runs
   * - ``dsg_sbuf.sv`` 229-438
     - the ownership and order invariants feed only the assertions and the
       formal properties, and their failing arms run only on a design error

Measured coverage
~~~~~~~~~~~~~~~~~

The figures below were measured by ``make coverage`` after ``make test`` on
seed 1, on commit ``3639451``.

.. list-table::
   :header-rows: 1
   :widths: 34 14 32 20

   * - Figure
     - Target
     - Measured
     - Make target
   * - Lines of the RTL
     - 90 %
     - 99.2 %
     - ``make coverage``
   * - Branch arms of the RTL
     - 90 %
     - 98.0 %
     - ``make coverage``
   * - Cover points of the test plan, both builds
     - every point reached or excluded
     - 95 of 95 reached, none excluded
     - ``make coverage``

``host_reset_gate`` is reached by ``reset_host_gate`` and
``reset_host_gate_small``, which hold a gate high on both sides of a host
reset.

Of the 41 line and branch points never reached on that commit, 15 are the ``return`` arms
above. The list below was last read point by point before the sync search
moved into ``dsg_acq_sync``, whose mark-length and ``mod127`` arms now
appear there too, as do the points of later changes, and ``build/coverage/missed.txt`` gives every current
point. The others are:

- saturation arms that no test drives to their limit: the corrected sample
  in ``dsg_dfe``, the frequency register in ``dsg_tim``, the branch metric in
  ``dsg_det_bmu``, the tone magnitude in ``dsg_agc``, the mark length and the
  second fold of ``mod127`` in ``dsg_acq``, and the negative fourth target
  level in ``dsg_eq``
- the sync timeout of ``dsg_acq``'s settle state and its state default
- the column guard of ``dsg_ldpc_wb``
- the lane guard of ``dsg_eq_guard``, which never fails because both builds
  have whole groups of four lanes, and a tone clock of the guard without a
  valid sample
- a capture close while ``dsg_sbuf_sched`` drops a sector, a reclaimed record
  without data, and the reclaim of a marked sector still waiting for its
  first pass, whose mark is then carried to the next first pass
- the commit of ``dsg_regs_host`` waiting for a busy crossing, and an active
  set whose epoch is not the commit's

The lowest files are ``dsg_det_pkg`` (88.6 % of lines and 60.0 % of arms,
both missed arms being ``return`` arms), ``dsg_regs_host`` (92.8 % of arms),
``dsg_ldpc_wb`` (94.1 %) and ``dsg_tim`` and ``dsg_eq_guard`` (95.1 %).

The first count of the cover points over the whole suite left three points
unreached: ``chan_first_apb``, ``host_first_write_beat`` and
``host_first_write_gate``. The testbench had started those accesses one clock
edge after the release, and its write-stream source is reset with the host
side. ``tb_corner`` now raises the gates and drives the APB setup phase at the
release, and ``reset_first_write`` runs a host reset during which the source
is kept out of reset (``host_reset_offer``). The large-build row
``throughput_iter`` reaches ``global_iters_5`` with its hard sector of five
global iterations.
