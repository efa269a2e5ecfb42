Detector
========

The detector (``dsg_det``) turns the equalized samples of one buffer slot into
one 6-bit channel LLR per codeword bit. It is a windowed soft-output Viterbi
detector on a 16-state trellis with data-dependent noise prediction, split into
``ENGINES`` engines (16 in the large build, 8 in the small build) that run in
parallel over contiguous segments of the codeword. Each engine runs one trellis
step per clock.

Every engine reads one shared set of reference levels and noise-predictor
tables for the pass. The set comes from a running set that adapts between
sectors. The first pass of each sector gathers statistics from its own hard
decisions and folds them into the running set when it completes, and later
passes of the same sector reuse the set that the first pass used.

This page gives the algorithm exactly, so that you can write a bit-exact model
from it. All shifts are arithmetic and round toward minus infinity, and
``clip(x, lo, hi)`` is ``min(max(x, lo), hi)``.

Pass and handshake
------------------

A pass starts when ``dsg_sbuf`` pulses ``req.start``. The detector registers
``req.slot`` and ``req.desc`` in that clock and raises ``rsp.busy`` from the
next clock. It reads the slot's samples, reads the decoder's extrinsic LLRs as
priors when ``desc.global_iter`` is not zero, and writes the 144 channel-LLR
words of the slot. A pass with ``desc.global_iter`` equal to 0 is a first pass,
and any other pass is a later pass.

``rsp.done`` is asserted for one clock, nine clocks after the last
channel-LLR write, once the statistics of a first pass have been applied (see
`Update`_). ``rsp.sums_applied`` is asserted together with ``rsp.done`` when
the pass was a first pass, ``desc.det_np_enable`` or
``desc.det_level_adapt`` is set and ``desc.no_sums`` is clear. It is low in
every other clock. ``desc.no_sums`` marks a sector that fell back to one
reader (see :doc:`two_reader`), and its first pass gathers and applies no
sums, so the running set is left as it was. ``rsp.busy``
falls in the clock after ``rsp.done``.

``req.cancel`` ends the pass at once. From the clock after the cancel the
detector issues no memory request and asserts no ``rsp.done``, and
``rsp.busy`` is low from that clock on. The statistics of a cancelled pass are
dropped, so the running set keeps its values. A cancel in the clock of a start
wins, and no pass starts. The next start may come in the clock of
``rsp.done``. A start that arrives earlier, while a pass runs, is ignored, and
an assertion flags it as a protocol error.

Trellis
-------

Bits are NRZ, with bit value 1 as +1 and 0 as -1. Let ``a[k]`` be codeword bit
``k``. The state after step ``k`` is the 4-bit value
``s = {a[k], a[k-1], a[k-2], a[k-3]}`` (bit 3 is the newest). A branch into
state ``s`` comes from predecessor ``{s[2:0], x}``, where ``x`` is ``a[k-4]``,
and covers the 5-bit pattern ``p = {s, x}`` (``p[4]`` is ``a[k]``, ``p[0]`` is
``a[k-4]``).

Pass set
--------

A pass uses one pass set, which holds for the whole pass:

* eight reference levels ``L[j]``, signed 10-bit in units of 1/8 sample step,
  indexed by the three bits that the target spans with the newest in bit 2
* per pattern ``p``, the predictor coefficients ``c1[p]`` and ``c2[p]``
  (signed 6-bit, units of 1/32), the bias ``bias[p]`` (signed 11-bit, units
  of 1/8 sample step), the inverse variance ``ivar[p]`` (unsigned 12-bit,
  units of 1/4096) and the log-variance term ``logvar[p]`` (unsigned 7-bit,
  units of 1/8 LLR step)

A branch with pattern ``p`` uses ``L[p[4:2]]`` for time ``k``, ``L[p[3:1]]``
for time ``k-1`` and ``L[p[2:0]]`` for time ``k-2``. `Running set`_ tells
where the pass set comes from.

Branch metric
-------------

Every branch metric is an unsigned integer in units of 1/8 LLR step, the
metric unit. Let ``y[k]`` be the 7-bit signed sample of codeword bit ``k``
and ``er[k]`` its erasure flag (sample word bits 6:0 and bit 7). The noise
samples of pattern ``p`` are, in units of 1/8 sample step,

* ``n0 = 8 * y[k] - L[p[4:2]]``
* ``n1 = 8 * y[k-1] - L[p[3:1]]``
* ``n2 = 8 * y[k-2] - L[p[2:0]]``

where ``n1`` or ``n2`` is taken as 0 when its sample is erased or lies before
bit ``max(b0 - 48, 0)`` of its engine (see below). Each noise sample lies from
-1,023 to 1,016. The prediction error is

``e = clip(n0 - ((c1[p] * n1 + c2[p] * n2 + 16) >> 5) - bias[p], -255, 255)``

which limits it to just under 32 sample steps, and the sample term is

``t = (e * e * ivar[p]) >> 15``

The metric is

``bm = min(S + P, 16383)``

where ``S`` is ``t + logvar[p]`` for an unerased sample and 0 for an erased
one, and ``P`` is the prior term below. Because ``t`` is at most 8,126,
``logvar`` at most 127 and ``P`` at most 256, the limit is reached only in
the postamble.

Prior term
~~~~~~~~~~

Let ``lam[k]`` be the prior LLR of bit ``k``: the decoder's extrinsic LLR from
the slot when ``desc.global_iter`` is not zero and ``k`` is below 36,864, and 0
otherwise. A positive LLR favours bit 0. The prior term of a branch is
``8 * max(lam[k], 0)`` when ``p[4]`` is 1 and ``8 * max(-lam[k], 0)`` when
``p[4]`` is 0. The metric of a 1 branch minus that of the matching 0 branch
therefore grows by exactly ``8 * lam[k]``, which is ``lam[k]`` LLR steps.

Postamble
~~~~~~~~~

Steps 36,864 and above lie in the postamble, whose bits are 1, 1, 0, 0
repeated: bit ``k`` is 1 when ``(k - 36864) mod 4`` is 0 or 1. In these steps
every branch whose ``p[4]`` differs from the postamble bit gets the metric
16,383, which takes it out of contention.

Add, compare, select
--------------------

For each state ``s`` the two candidates are
``c0 = pm[{s[2:0], 0}] + bm[{s, 0}]`` and
``c1 = pm[{s[2:0], 1}] + bm[{s, 1}]``. The decision is ``d = 1`` when
``c1 < c0`` and ``d = 0`` otherwise (ties select ``x = 0``). The new metric is
the smaller candidate, and the step's reliability in LLR steps is
``delta = min(|c0 - c1| >> 3, 63)``. The shift rounds the reliability down,
which takes a little off the soft output's overconfidence, and the decoder
does better with it than with rounding to the nearest step.

Path metrics are 18-bit unsigned registers. After each step the detector
checks whether every metric has bit 17 set, and if so clears bit 17 of every
metric on its way into the step after next. The check is registered, so it
sits outside the add-compare-select loop. A branch metric is at most 16,383
and every state can be reached from every other in four steps, so the spread
of the metrics stays below 65,536 and no metric or candidate ever reaches
2^18. Normalization therefore never changes a decision or a reliability, and a
model can use unbounded integers with no normalization at all.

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
of the best state, the hard decision of bit ``b`` is ``hb``, and its total LLR
is ``rel`` when ``hb`` is 0 and ``-rel`` when ``hb`` is 1. The channel LLR
written to the slot is the extrinsic value ``clip(total - lam[b], -31, 31)``.
The value -32 is never written.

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

Running set
-----------

The detector keeps one running set, from which every first pass takes its pass
set. It holds the values below with more fraction bits than the pass set
needs, so that small updates accumulate. Each value saturates at the limits in
the table and never wraps.

.. list-table:: Running set
   :header-rows: 1

   * - Value
     - Count
     - Format
     - Limits
     - Pass-set value
   * - ``level[j]``
     - 8
     - signed 15-bit, units of 1/256 sample step
     - -16,384 to 16,383
     - ``L[j] = min((level[j] + 16) >> 5, 511)``
   * - ``coef1[p]``, ``coef2[p]``
     - 32 each
     - signed 16-bit, units of 1/32,768
     - -32,768 to 32,767
     - ``c1[p] = min((coef1[p] + 512) >> 10, 31)``, and ``c2[p]`` the same
       of ``coef2[p]``
   * - ``offset[p]``
     - 32
     - signed 16-bit, units of 1/256 sample step
     - -32,768 to 32,767
     - ``bias[p] = min((offset[p] + 16) >> 5, 1023)``
   * - ``var[p]``
     - 32
     - unsigned 16-bit, units of 1/16 square sample step
     - 16 to 65,535
     - through ``ivar[p]`` and ``logvar[p]`` below

The pass-set values are rounded to the nearest step, halves up, and the
``min`` keeps the largest running values inside the pass set's width. A
``loaded`` flag beside the set is cleared by reset and set by the first
reload. The running ``ivar[p]`` and ``logvar[p]`` are derived from
``var[p]`` and ``desc.det_llr_scale`` whenever ``var[p]`` is loaded or
updated.

Every pass forms its pass set from a source set (see below) and its own
descriptor. ``L[j]`` is the source's ``L[j]`` when ``desc.det_level_adapt``
is 1, and ``8 * target_level(g0, g1, g2, j)`` otherwise, with
``target_level`` from ``dsg_pkg`` and the target from ``desc.target_g0``,
``desc.target_g1`` and ``desc.target_g2``. When ``desc.det_np_enable`` is 1,
``c1``, ``c2``, ``bias``, ``ivar`` and ``logvar`` are those of the source. When
it is 0, the pass set holds ``c1 = c2 = bias = 0``, ``ivar = 256`` and
``logvar = 0`` for every pattern.

Zone fields
~~~~~~~~~~~

The zone's detector fields reach the detector in the descriptor. A zone whose
fields below are all zero gives a fixed detector with the target's levels, no
prediction, ``ivar = 256`` and ``logvar = 0``, which gathers nothing and never
asserts ``rsp.sums_applied``.

.. list-table:: Detector zone fields
   :header-rows: 1

   * - Field
     - Meaning
   * - ``det_np_enable``
     - enables the predictor, the adaptive variances and their updates
   * - ``det_level_adapt``
     - seeds the levels from ``det_level`` instead of the target and enables
       their updates
   * - ``det_level[j]``
     - signed 7-bit initial level ``j`` in sample steps
   * - ``det_var_init``
     - initial noise variance of every pattern, in units of 1/16 square
       sample step
   * - ``det_mu_coef``
     - right shift of the coefficient and bias sums (0 to 15)
   * - ``det_mu_level``
     - right shift of the level sums (0 to 15)
   * - ``det_mu_var``
     - right shift of the variance sums (0 to 15)
   * - ``det_llr_scale``
     - LLR steps per half natural-log unit of noise likelihood, in units of
       1/8 (8 gives one step per half unit)

Reload and slot copies
~~~~~~~~~~~~~~~~~~~~~~

A first pass reloads the running set from its descriptor before it uses it
when the descriptor carries the reload mark (``desc.reload`` is 1), or when
``loaded`` is low after a reset:

* ``level[j] = det_level[j] << 8`` when ``det_level_adapt`` is 1, and
  ``target_level(g0, g1, g2, j) << 8`` otherwise
* ``coef1[p] = coef2[p] = offset[p] = 0``
* ``var[p] = max(det_var_init, 16)``

A first pass without the mark uses the running set as it stands, whatever its
zone id, and a later pass ignores the mark. The reload happens in the clock
after the start, even when a cancel follows, so a marked first pass that is
cancelled has already reloaded the set and the next first pass continues from
it.

The buffer sets the mark on the first sector after each commit that starts a
first pass (see the buffer chapter, section Reload mark). The detector
therefore loads every zone set that reaches a first pass exactly once, whether
its commit brought a new zone or the same zone again.

The detector keeps one slot copy per buffer slot. The source set of a first
pass is the running set after any reload, and the pass stores the source's
pass-set values (``L``, ``c1``, ``c2``, ``bias``, ``ivar`` and ``logvar`` of
the table above) in the copy of its slot. The source
set of a later pass is the copy of its slot, and a later pass gathers no
statistics and leaves the running set untouched. A later pass
carries the same descriptor fields as its sector's first pass, so it uses
exactly the pass set of that first pass. Because first
passes start in sector order, the running set depends only on the sequence of
sectors, and the results do not depend on how the passes are scheduled.

Statistics
~~~~~~~~~~

A first pass gathers statistics when ``det_np_enable`` or ``det_level_adapt``
is set. Each engine gathers from the bits ``b`` of its own segment from
``b0 + 4`` to ``b0 + SEG - 1`` whose samples ``y[b]``, ``y[b-1]`` and
``y[b-2]`` are all unerased. Let ``a`` be the engine's own hard decisions and
``p = {a[b], a[b-1], a[b-2], a[b-3], a[b-4]}``. With the pass set, the
detector forms

* ``n0 = 8 * y[b] - L[p[4:2]]``, ``n1 = 8 * y[b-1] - L[p[3:1]]``,
  ``n2 = 8 * y[b-2] - L[p[2:0]]``
* ``e = clip(n0 - ((c1[p] * n1 + c2[p] * n2 + 16) >> 5) - bias[p], -255, 255)``

and adds, over all engines, the sums

* ``SL[p[4:2]] += n0``
* ``S1[p] += e * n1`` and ``S2[p] += e * n2``
* ``SB[p] += e``
* ``SV[p] += e * e - 4 * var[p]``, with ``var[p]`` of the running set

The noise and error are in units of 1/8 sample step, so ``SL`` and ``SB``
are in units of 1/8 step and ``S1``, ``S2`` and ``SV`` in units of 1/64
square step. The sums are exact (``SL`` fits in 27 bits, ``SB`` in 25 bits,
and ``S1``, ``S2`` and ``SV`` in 35 bits, all signed). Each engine sums its own segment,
and the engines' sums are added after the pass.

Update
~~~~~~

When a first pass that gathered statistics completes, the running set is
updated from the sums in the clock before ``rsp.done``, and
``rsp.sums_applied`` is asserted with ``rsp.done``. The set registers the
engines' sums as they arrive and shifts them a clock later, so that the sums
reach the update from a register of their own. Every new value is formed
from the old values and the sums:

* when ``det_level_adapt`` is 1,
  ``level[j] = clip(level[j] + (SL[j] >> (det_mu_level + 3)), -16384, 16383)``
* when ``det_np_enable`` is 1,
  ``coef1[p] = clip(coef1[p] + (S1[p] >> (det_mu_coef + 6)), -32768, 32767)``,
  ``coef2[p] = clip(coef2[p] + (S2[p] >> (det_mu_coef + 6)), -32768, 32767)``,
  ``offset[p] = clip(offset[p] + (SB[p] >> (det_mu_coef + 3)), -32768, 32767)``
  and ``var[p] = clip(var[p] + (SV[p] >> (det_mu_var + 2)), 16, 65535)``

The extra shifts take the sums to whole sample steps, so a shift field gives
the same step size as it would for sums of whole steps.

The new ``ivar[p]`` and ``logvar[p]`` come from the new ``var[p]``.

Inverse variance and log-variance
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With ``sigma2 = var / 16`` square sample steps and ``s = det_llr_scale / 8``,
the ideal values are ``ivar = 4096 * s / sigma2`` and
``logvar = 8 * s * ln(sigma2)``, which make one LLR step ``1 / (2 s)``
natural-log units. The detector forms them without a divider. Let ``E`` be the
position of the leading one of ``var`` (4 to 15) and ``f = var[E-1:E-4]`` the
four bits below it. Then

* ``ivar = min((det_llr_scale * R[f]) >> (E - 1), 4095)``
* ``logvar = min((det_llr_scale * ((E - 4) * 256 + G[f]) * 355 + 2^16) >> 17, 127)``

with the tables ``R[f] = round(2^17 / (33 + 2 f))`` and
``G[f] = round(256 * log2((33 + 2 f) / 32))``, rounding halves up:

=====  ====  ====  =====  ====  ====
``f``  R     G     ``f``  R     G
=====  ====  ====  =====  ====  ====
0      3972  11    8      2675  157
1      3745  33    9      2570  172
2      3542  54    10     2473  186
3      3361  73    11     2383  200
4      3197  92    12     2300  213
5      3048  109   13     2222  226
6      2913  126   14     2149  238
7      2789  142   15     2081  250
=====  ====  ====  =====  ====  ====

The constant 355 is ln 2 in units of 1/512. For example ``var = 256``
(``sigma2 = 16``) at ``det_llr_scale = 8`` gives ``E = 8``, ``f = 0``,
``ivar = 248`` and ``logvar = 22``.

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
register, and the buffer registers the word it has read before it drives
``smp_data`` or ``ext_data``, so the data reaches the engine three clocks
after its fetch clock.

Engine ``e`` presents block column ``c`` for writing in clock
``t0 + e + i + 17``, where ``i`` is the step index of the column's last bit
plus 48. Requests of one kind from different engines therefore fall in clocks
whose offsets modulo 32 (samples) or 256 (LLRs) differ, so no two meet, and an
assertion checks this. The clock of ``rsp.done`` comes ``ENGINES + SEG + 122``
clocks after the clock of ``req.start``, which is 2,442 clocks in the large
build and 4,738 in the small build.

Pipeline
--------

Each engine is a fixed pipeline with one step in every stage. Clocks are
counted from the step's fetch clock.

=====  ====================================================================
Clock  Work
=====  ====================================================================
0      step counter, sample and extrinsic requests
1      request register towards the slot memories
2      slot memory read, read data register of the buffer
3      sample and prior taken from the returned word or the shift register
4-10   branch metric unit: noise, predictor product, rounding and bias,
       clipping, square, the products of the square with the low and high
       halves of the inverse variance, and their sum with the variance and
       prior terms
11     add, compare, select and normalization
12     history exchange, best state of each group of four
13     best state, oldest history entries registered
14     soft output and prior removal, hard decision into the statistics
15     assembly register, statistics pattern and noise samples
16     complete word offered to the write port register, predictor products
17     channel-LLR write at the port, prediction error
18     statistics products of the low and high halves of the noise samples
       and of the error
19     statistics products, pattern decode
20     statistics sums
21     sums of the engine before added in (last step only)
=====  ====================================================================

The prior and the sample of a bit are held in 58-stage delay lines from clock
4 of their own step to clock 14 of the step 48 later. The sums of the last
engine are complete in clock 22 of its last step, and the set registers them
in that clock. They are shifted in clock 23, added to the running values and
clipped in clock 24, and the new variances are normalized in clock 25. In
clock 26 the inverse variances and log-variances are formed and the running
set is written, so ``rsp.done`` follows in clock 27.

The pass set is formed from the running set or the slot copy in the second
clock after the start, and the slot copy is written in the same clock. Engine
0 first reads the pass set three clocks later. Each engine also keeps its own
copy of the inverse variances, loaded in clock 4 of its first step, so that
the fan-out of the pass set to every engine is not in the clock of the
weighting multiply.

Checks
------

Assertions in the RTL check that no two engines request the same memory in one
clock, that no memory request or ``rsp.done`` follows a cancel, that every
write stays inside the engine's own segment, and that no path metric sum
reaches 2^18. The last property is also written as a clocked assertion of one
plain expression and is proved for free branch metrics up to 16,383 by the
formal job ``dv/formal/det_acs.sby``. The job ``dv/formal/det_acs_update.sby``
proves for free running values and free steps that every new running value is
the exact sum or the limit on its side.

Measured results
----------------

The pass times below are measured by the unit testbench (``tb_det`` and
``tb_det_small``, run by ``make test``). The size and timing come from the
unit step of ``make synth`` on ``dsg_det`` alone
(``bash tools/synth.sh <build> dsg_det``), at the ASAP7 slow corner and before
placement. The estimate covers wires, clock tree and buffers, and the
ideal-clock slack times the netlist as written.

==============================  ==============  ==============
Figure                          Large build     Small build
==============================  ==============  ==============
Pass, ``req.start`` to done     2,442 clocks    4,738 clocks
Budget                          2,470 clocks
Cells                           1,826,936       941,337
Registers                       325,350         169,908
Slack at 450 MHz, estimate      +42 ps          +34 ps
Slack at 450 MHz, ideal clocks  -64 ps          -67 ps
==============================  ==============  ==============

By the synthesis log's rough count, 31 % of the gates of the large build are
in the per-engine statistics (``dsg_det_stats``). By the estimate the latest
path in both builds runs from an engine's merge flag through the adders of
its statistics sums. With ideal clocks the large build's latest path is the
weighting multiply of the branch metric unit, from the engine's copy of the
inverse variances, and the small build's the product of the prediction error
and a past noise sample in the statistics. The log-variance product of the
apply clock missed the clock by 42 ps by the estimate until the logarithm
``((E - 4) * 256 + G[f]) * 355`` was moved into the normalization, so the
apply clock now only multiplies it by ``det_llr_scale``. The earlier run at
whole-step values gave 1,635,179 cells and 303,338 registers in the large
build and 851,192 cells and 158,081 registers in the small build.

The cell, register and slack rows come from the run before the statistics
products and the weighting multiply were split into partial products, which
added a clock to the pass. ``dsg_det`` was not synthesized again after that
change.

Each wide sum of an engine (``S1``, ``S2`` and ``SV``, 35 bits each) is held
as a 15-bit high part, a 20-bit low part and a pending carry of -1 to +1 into
the high part, so that no adder spans a whole sum. The shifted sums are
limited to 18 bits before the update, which changes no result because a step
of that size already takes every value to its limit.

Two readers
~~~~~~~~~~~

The detection target has a two-reader form on the large build. Over 200
sectors under the detection target's conditions (see :doc:`verification_backend`,
section Detection target), a two-reader zone must fail no more than
half as many sectors as the better reader alone in a one-reader zone, and its
fixed-point model no more than twice its floating-point model.

``make detection-two-reader`` writes every sector on the centre track of
three, with random data on the inner and outer tracks. Each track has its own
transition jitter, which both readers see, and each reader has its own
electronic noise at 18 dB and 0.1 of one neighbour track. The secondary leads
by 8.375 bits and the zone's ``rd_delay`` is 8. Every sector is read three
times through the closed-loop model: by both readers combined and by each
reader alone as the primary of a one-reader zone. Each read has its own
running set, and a seed that any of the three reads does not capture is
replaced in all of them, so that every model decodes the same sectors. A
training sector ahead of the first seed gives each reader alone the rounded
Wiener taps of its own read as ``tap_init``, and gives the two-reader zone its
combination as in the :doc:`equalizer` chapter, section Converged error.
Both readers combined run in fixed and floating point, and each reader alone
in fixed point.

``make detection-two-reader`` was run to its end on commit ``86087c1`` with
three processes in 1,934 s (base seed 93000). Both readers combined failed
none of the 200 sectors in either model, while each reader alone failed all
200, so the target is met.

.. list-table:: Two-reader detection, 200 sectors at 18 dB per reader, base seed 93000 (``make detection-two-reader``)
   :header-rows: 1

   * - Read
     - Model
     - Failed sectors
     - Mean global iterations
   * - Both readers combined
     - fixed point
     - 0
     - 1.07
   * - Both readers combined
     - floating point
     - 0
     - 1.00
   * - Primary alone
     - fixed point
     - 200
     - 6.00
   * - Secondary alone
     - fixed point
     - 200
     - 6.00

The noise at the detector (samples less the target's levels of the written
bits) has a variance of about 13 square steps with both readers and about 26
with either reader alone, against 43.7 for the one-reader target with the
default zone's taps. Each reader alone is nevertheless past the decoder's
limit here, because 0.1 of a neighbour track adds interference that its own
taps cannot cancel, while its noise correlation of -0.29 leaves the
prediction less to remove than the -0.60 of the one-reader target. The
comparison with either reader alone therefore shows only that combining
decodes where one reader cannot, not by how much it beats one reader near
the decoder's limit.

Unit test vectors
-----------------

The unit testbench ``tb_det`` (large build) and ``tb_det_small`` (small build)
read their vectors from the folder given by the ``+vec=<dir>`` plusarg. The
model ``dv/model/det_model.py`` computes the passes, and the prep script
``dv/model/det_vectors.py`` writes two subfolders, ``e16`` for the large build
and ``e8`` for the small one, each with the same file set. The test
``det_engines2`` runs ``tb_det`` on two engines of the large build
(``tb_det_engines2.f`` defines ``DSG_DET_ENGINES``), the size of the reduced
layout run, from an ``e2`` subfolder that ``dv/model/det_engines2_vectors.py``
writes. ``dsg_det`` refuses at elaboration an engine count that does not
divide the 36,864 code bits. Hexadecimal lines give the most significant digit
first.

``runs.txt``
   One run name per line. The testbench resets the detector before each run,
   so every run starts with an invalid running set, and then runs its passes
   in order on one detector instance.

``<run>.run``
   One line per pass, in order, of 25 decimal integers separated by spaces::

      slot cancel_at g0 g1 g2 sm_tail global_iter zone_id reload
      l0 l1 l2 l3 l4 l5 l6 l7 var_init mu_coef mu_level mu_var
      llr_scale np_enable level_adapt sums_applied

   ``slot`` is the buffer slot (below the build's slot count). ``cancel_at``
   is 0 for a pass that runs to ``rsp.done``, or the number of clocks from
   the clock of ``req.start`` to the clock of ``req.cancel`` (1 to 2,000).
   ``g0`` to ``g2`` are the target, ``l0`` to ``l7`` the signed values of
   ``det_level``, and the other fields are the descriptor fields of the same
   names without their ``det_`` prefix. ``zone_id`` is only printed, and
   ``reload`` is the mark that the buffer would set on the pass.
   ``sums_applied`` is the expected value of ``rsp.sums_applied`` with
   ``rsp.done``, and 0 for a cancelled pass.

``<run>.<n>.smp``
   Pass ``n`` (counted from 0 in the run), 1,154 lines, one sample word per
   line as 64 hexadecimal digits, exactly as stored in the slot.

``<run>.<n>.pri``
   Pass ``n``, 144 lines, one extrinsic LLR word per line as 384 hexadecimal
   digits. All zero when ``global_iter`` is 0.

``<run>.<n>.llr``
   Pass ``n``, 144 lines in the same format as ``.pri``, holding the expected
   channel-LLR words. A cancelled pass has no ``.llr`` file.

The prep script marks the first first pass of each zone set in a run, as the
buffer would. The runs cover a run in which the set adapts over several
sectors of one zone, a change of zone, a recommit of the same zone, a zone
whose first sector never reaches the detector (the next sector of that zone
carries the mark), first passes cancelled in mid-pass with and without the
mark (their statistics dropped), a sector whose later passes use the set of
its first pass while another sector's first pass changes the running set in
between, and a recommit of one zone with new values (``epoch_wrap``), which
must reload although its zone id is that of the running set. The prep script
fails unless dropping that recommit's mark would change the channel LLRs. The testbench compares every written word bit for bit and the
``rsp.sums_applied`` of every pass, checks that a cancelled pass is silent
from the clock after the cancel, and prints the time of every pass in clocks.

The single-pass cases of the fixed detector use the same folder:
``cases.txt`` lists one case name per line, and each case has a
``<case>.desc`` line ``g0 g1 g2 sm_tail global_iter`` with every new zone
field zero, and ``<case>.smp``, ``<case>.pri``, ``<case>.llr`` and
``<case>.bits`` files. Bit ``i`` of line ``c`` of ``.bits`` is the written
codeword bit ``256c + i``. The testbench runs these cases when ``cases.txt``
is present, cancels the first one in mid-pass before running it again, and
fails when neither ``cases.txt`` nor ``runs.txt`` is found.

Ahead of the model's vectors the testbench runs clean sectors of its own, two
of them with erased samples on both sides of every segment boundary and in
every 997th position, and checks that every hard decision equals the written
bit. It then runs three sectors with small noise (uniform from -2 to 2 sample
steps) on zones with the predictor and level adaptation enabled, and checks
that the decisions stay right, that ``rsp.sums_applied`` follows the rules
above, and that every variance moves down from its seed after the first pass.
It also checks that a later pass of the first sector, run after another
sector's first pass, writes exactly the words of its first pass, that the
first sector's first pass after a change of zone and back repeats its words
(the reload), and that a first pass cancelled in mid-pass leaves the running
set as it was. Each of these three checks compares both the written words and
the pass set inside the detector, and the testbench also checks that the
second sector's first pass runs on a set that differs from the seed.
