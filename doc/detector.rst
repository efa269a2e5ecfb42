Detector
========

The detector (``dsg_det``) turns the equalized samples of one buffer slot into
one 6-bit channel LLR per codeword bit. It is a windowed soft-output Viterbi
detector on a 16-state trellis, split into ``ENGINES`` engines (16 in the large
build, 8 in the small build) that run in parallel over contiguous segments of
the codeword. Each engine runs one trellis step per clock.

This page gives the algorithm exactly, so that you can write a bit-exact model
from it. In this release the reference levels are fixed from the zone target,
the noise predictor is present with all coefficients at zero, and no
statistics are gathered, so ``rsp.sums_applied`` is always low.

Pass and handshake
------------------

A pass starts when ``dsg_sbuf`` pulses ``req.start``. The detector registers
``req.slot`` and ``req.desc`` in that clock and raises ``rsp.busy`` from the
next clock. It reads the slot's samples, reads the decoder's extrinsic LLRs as
priors when ``desc.global_iter`` is not zero, and writes the 144 channel-LLR
words of the slot. ``rsp.done`` is asserted for one clock together with the
last channel-LLR write, and ``rsp.busy`` falls in the next clock.

``req.cancel`` ends the pass at once. From the clock after the cancel the
detector issues no memory request and asserts no ``rsp.done``, and
``rsp.busy`` is low from that clock on. A cancel in the clock of a start wins,
and no pass starts. The next start may come in the clock of ``rsp.done``. A
start that arrives earlier, while a pass runs, is ignored, and an assertion
flags it as a protocol error.

Trellis
-------

Bits are NRZ, with bit value 1 as +1 and 0 as -1. Let ``a[k]`` be codeword bit
``k``. The state after step ``k`` is the 4-bit value
``s = {a[k], a[k-1], a[k-2], a[k-3]}`` (bit 3 is the newest). A branch into
state ``s`` comes from predecessor ``{s[2:0], x}``, where ``x`` is ``a[k-4]``,
and covers the 5-bit pattern ``p = {s, x}`` (``p[4]`` is ``a[k]``, ``p[0]`` is
``a[k-4]``).

Reference levels
~~~~~~~~~~~~~~~~

The eight reference levels are indexed by the three bits that the target spans,
newest in bit 2. In this release level ``L[j]`` is
``target_level(g0, g1, g2, j)`` from ``dsg_pkg``, with the target taken from
``desc.target_g0``, ``desc.target_g1`` and ``desc.target_g2``. A branch with
pattern ``p`` uses ``L[p[4:2]]`` for time ``k``, ``L[p[3:1]]`` for time
``k-1`` and ``L[p[2:0]]`` for time ``k-2``.

Branch metric
-------------

Every branch metric is an unsigned integer in units of one LLR step. Let
``y[k]`` be the 7-bit signed sample of codeword bit ``k`` and ``er[k]`` its
erasure flag (sample word bits 6:0 and bit 7). The noise samples of pattern
``p`` are

* ``n0 = y[k] - L[p[4:2]]``
* ``n1 = y[k-1] - L[p[3:1]]``
* ``n2 = y[k-2] - L[p[2:0]]``

where ``n1`` or ``n2`` is taken as 0 when its sample is erased or lies before
bit ``max(b0 - 48, 0)`` of its engine (see below). The prediction error, clipped to the range -127 to
127, is

``e = clip(n0 - ((c1[p] * n1 + c2[p] * n2 + 16) >>> 5) - bias[p])``

with the predictor coefficients ``c1`` and ``c2`` signed 6-bit values in units
of 1/32 and ``bias`` a signed 8-bit value. The sample term is

``t = (e * e * ivar[p]) >> 10``

with ``ivar`` an unsigned 8-bit inverse variance in units of 1/1024. The
metric is

``bm = min(S + P, 8191)``

where ``S`` is ``t + logvar[p]`` for an unerased sample and 0 for an erased
one, ``logvar`` is an unsigned 6-bit value, and ``P`` is the prior term below.
All shifts are arithmetic and round toward minus infinity.

The tables hold, for every pattern in this release:

===========  =====
Table        Value
===========  =====
``c1``       0
``c2``       0
``bias``     0
``ivar``     64
``logvar``   0
===========  =====

So the metric is currently ``(n0 * n0) >> 4`` plus the prior term, and zero
for an erased sample apart from the prior term. For white Gaussian noise with a
standard deviation of 4 sample steps, one LLR step is then half a natural-log
unit. Note that at higher noise the LLRs come out too large and most of them
saturate at 31, until the inverse variance adapts.

Prior term
~~~~~~~~~~

Let ``lam[k]`` be the prior LLR of bit ``k``: the decoder's extrinsic LLR from
the slot when ``desc.global_iter`` is not zero and ``k`` is below 36,864, and 0
otherwise. A positive LLR favours bit 0. The prior term of a branch is
``max(lam[k], 0)`` when ``p[4]`` is 1 and ``max(-lam[k], 0)`` when ``p[4]``
is 0. The metric of a 1 branch minus that of the matching 0 branch therefore
grows by exactly ``lam[k]``.

Postamble
~~~~~~~~~

Steps 36,864 and above lie in the postamble, whose bits are 1, 1, 0, 0
repeated: bit ``k`` is 1 when ``(k - 36864) mod 4`` is 0 or 1. In these steps
every branch whose ``p[4]`` differs from the postamble bit gets the metric
8191, which takes it out of contention.

Add, compare, select
--------------------

For each state ``s`` the two candidates are
``c0 = pm[{s[2:0], 0}] + bm[{s, 0}]`` and
``c1 = pm[{s[2:0], 1}] + bm[{s, 1}]``. The decision is ``d = 1`` when
``c1 < c0`` and ``d = 0`` otherwise (ties select ``x = 0``). The new metric is
the smaller candidate, and the step's reliability is
``delta = min(|c0 - c1|, 63)``.

Path metrics are 17-bit unsigned registers. After each step the detector
checks whether every metric has bit 16 set, and if so clears bit 16 of every
metric on its way into the step after next. The check is registered, so it
sits outside the add-compare-select loop. Because a branch metric is at most
8191 and every state can be reached from every other in four steps, the
spread of the metrics stays below 49,152 and no metric or candidate ever
reaches 2^17. Normalization therefore never changes a decision or a
reliability, and a model can use unbounded integers with no normalization at
all.

Soft output
-----------

Each state carries a survivor history of 45 entries. Entry ``j`` (0 to 44)
holds the decision ``h`` of bit ``a[k-4-j]`` and its reliability ``r``, an
unsigned value from 0 to 63. After the step into state ``s`` with decision
``d``, where ``q = {s[2:0], d}`` is the survivor's predecessor and
``o = {s[2:0], !d}`` the competitor's:

* ``h'[s][0] = d`` and ``r'[s][0] = delta``
* for ``j`` from 1 to 44, ``h'[s][j] = h[q][j-1]``, and ``r'[s][j]`` is
  ``min(r[q][j-1], delta)`` when ``h[q][j-1]`` differs from ``h[o][j-1]``
  and ``r[q][j-1]`` otherwise

This is the Hagenauer update over the whole history. Every history entry
starts at ``h = 0`` and ``r = 0`` when the engine starts. Entry 44 after step
``k`` belongs to bit ``b = k - 48``.

After step ``k`` the best state is the one with the smallest path metric, the
lowest state number winning a tie. With ``hb`` and ``rel`` taken from entry 44
of the best state, the total LLR of bit ``b`` is ``rel`` when ``hb`` is 0 and
``-rel`` when ``hb`` is 1. The channel LLR written to the slot is the
extrinsic value ``clip(total - lam[b], -31, 31)``. The value -32 is never
written.

Segments and windows
--------------------

Engine ``e`` owns bits ``b0 = e * SEG`` to ``b0 + SEG - 1``, with
``SEG = 36864 / ENGINES`` (2,304 or 4,608, which is 9 or 18 block columns). It
runs steps ``k = b0 - 48`` to ``b0 + SEG + 47``, numbered with the step index
``i = k - b0 + 48`` from 0 to ``SEG + 95``, and emits bit ``k - 48`` in each
step from ``i = 96`` on.

All path metrics start at 0, except in engine 0, which starts from the state
that the end of the second sync mark fixes. There ``desc.sm_tail`` holds the
last four bits before codeword bit 0, with bit 0 the newest, so the start state
is ``{sm_tail[0], sm_tail[1], sm_tail[2], sm_tail[3]}``. That state starts at
metric 0 and the other 15 at 16,384. Engine 0 runs the same step indices as
the others, but the 48 steps with ``k`` below 0 leave its metrics and history
untouched, and ``y``, ``er`` and ``lam`` are not defined there.

The last engine ends 48 steps into the postamble, which the postamble rule
above ties to the known pattern.

Memory access schedule
----------------------

Step ``i`` of engine ``e`` is fetched in clock ``t0 + e + i``, where ``t0`` is
the clock after ``req.start``. The engine issues these requests in its fetch
clock:

* a sample read of word ``k >> 5`` when ``i`` is 0 or ``k mod 32`` is 0, and
  ``k`` is not negative
* an extrinsic read of block column ``k >> 8`` when ``desc.global_iter`` is
  not zero, ``i`` is 0 or ``k mod 256`` is 0, and ``k`` is from 0 to 36,863

The first word of an engine other than engine 0 is entered at sample 16 and
LLR 208, because ``b0 - 48`` is 16 samples into a sample word and 208 LLRs
into a block column. Both kinds of request leave the detector through a
register, so the data reaches the engine two clocks after its fetch clock.

Engine ``e`` presents block column ``c`` for writing in clock
``t0 + e + i + 16``, where ``i`` is the step index of the column's last bit
plus 48. Requests of one kind from different engines therefore fall in clocks
whose offsets modulo 32 (samples) or 256 (LLRs) differ, so no two meet, and an
assertion checks this. The clock of ``rsp.done`` comes ``ENGINES + SEG + 111``
clocks after the clock of ``req.start``, which is 2,431 clocks in the large
build and 4,727 in the small build.

Pipeline
--------

Each engine is a fixed pipeline with one step in every stage. Clocks are
counted from the step's fetch clock.

=====  ====================================================================
Clock  Work
=====  ====================================================================
0      step counter, sample and extrinsic requests
1      request register towards the slot memories
2      sample and prior taken from the returned word or the shift register
3-9    branch metric unit: noise, predictor product, rounding and bias,
       clipping, square, inverse variance, variance and prior terms
10     add, compare, select and normalization
11     history exchange, best state of each group of four
12     best state, oldest history entries registered
13     soft output and prior removal
14     shift into the assembly register
15     complete word offered to the write port register
16     channel-LLR write at the port
=====  ====================================================================

The prior of a bit is held in a 58-stage delay line from clock 3 of its own
step to clock 13 of the step 48 later.

Checks
------

Assertions in the RTL check that no two engines request the same memory in one
clock, that no memory request or ``rsp.done`` follows a cancel, that every
write stays inside the engine's own segment, and that no path metric sum
reaches 2^17. The last property is also written as a clocked assertion of one
plain expression and is proved for free branch metrics by the formal job
``dv/formal/det_acs.sby``.

Measured results
----------------

The pass times below are measured by the unit testbench. The size and timing
come from synthesis of ``dsg_det`` alone in the large build at the ASAP7 slow
corner, before placement, so the slack is an estimate.

==============================  ==============  ==============
Figure                          Large build     Small build
==============================  ==============  ==============
Pass, ``req.start`` to done     2,431 clocks    4,727 clocks
Budget                          2,470 clocks
Cells                           665,709
Registers                       159,822
Slack at 450 MHz                36 ps
==============================  ==============  ==============

The latest path runs from the path metrics through the first level of the best
state search.

Unit test vectors
-----------------

The unit testbench ``tb_det`` (large build) and ``tb_det_small`` (small build)
read their vectors from the folder given by the ``+vec=<dir>`` plusarg. The
model ``dv/model/det_model.py`` provides ``det_pass(samples, erasures, prior,
target, sm_tail, global_iter, engines)``, which returns the 36,864 channel
LLRs as integers, and ``det_bits_to_samples(bits, target, sm_tail)``, which
returns the clean samples of a codeword and postamble. The prep script
``dv/model/det_vectors.py`` writes two subfolders, ``e16`` for the large
build and ``e8`` for the small one, each with the same file set:

``cases.txt``
   One case name per line.

``<case>.desc``
   One line of decimal integers: ``g0 g1 g2 sm_tail global_iter``.

``<case>.smp``
   1,154 lines, one sample word per line as 64 hexadecimal digits, most
   significant digit first, exactly as stored in the slot.

``<case>.pri``
   144 lines, one extrinsic LLR word per line as 384 hexadecimal digits, most
   significant first. All zero when ``global_iter`` is 0.

``<case>.llr``
   144 lines in the same format as ``.pri``, holding the expected channel-LLR
   words.

``<case>.bits``
   144 lines of 64 hexadecimal digits. Bit ``i`` of line ``c`` is the written
   codeword bit ``256c + i``.

The cases cover a clean sector, noisy sectors, a sector with erasures
(including bursts across segment boundaries) and noisy sectors with nonzero
priors. The testbench compares every written word bit for bit, prints the pass
time in clocks, and cancels the first case in mid-pass before running it again.
Ahead of the model's cases it runs three clean sectors of its own, two of them
with erased samples on both sides of every segment boundary and in every 997th
position, and checks that every hard decision equals the written bit.
