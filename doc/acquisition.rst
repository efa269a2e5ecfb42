Acquisition, timing and gain
============================

Three units take a sector from a rising read gate to the first sample of the
data field. ``dsg_tim`` runs the preamble correlator and tone detector on the
ADC samples and closes the timing loop. ``dsg_agc`` closes the gain loop.
``dsg_acq`` is the read-gate sequencer: it opens the capture with the sector
buffer, starts the loops from the correlator's measurement, declares lock,
searches for both sync marks, places the data field and hands it to the
buffer lane-aligned. This chapter gives their arithmetic and timing exactly,
so that you can model the closed loop bit for bit together with the
:doc:`equalizer` chapter.

The conventions are those of the :doc:`equalizer` chapter. Clock t is the
interval between rising edges t and t+1, an input "in clock t" is the value
sampled at edge t+1, and a register written "at the end of clock t" holds its
new value in clock t+1. ``L`` is the lane count and ``W = 32 / L`` the
correlator window in clocks (4 in the large build, 8 in the small one).
``a >>> n`` is an arithmetic right shift, ``sat_W(v)`` clamps to the signed
W-bit range, and ``clamp(v, lo, hi)`` clamps to [lo, hi]. Every register of
the three units resets to zero unless stated otherwise.

Overview of one sector
----------------------

In the large build, with the read gate rising at the pin in the same clock as
the first preamble sample reaches the ADC port (clock 0):

.. list-table::
   :header-rows: 1

   * - Step
     - Clocks
     - Clock reached
   * - Gate synchronizer and gate register, then ``open`` and ``accept``
     - 6
     - sequencer waits for the tone from clock 6
   * - Correlator window (port clocks 0 to 3) and its four stages
     - 8
     - window wholly in the preamble in clock 7
   * - Tone held for W/2 + 1 clocks, with ``corr.whole`` in the last
     - 1 to 3
     - ``start`` in clock 8 to 10, or in clock 7 when written data before
       the preamble passes both tests
   * - Phase step, gain step and code registers
     - 3
     - ``fe_phase`` moves in clock 10, ``fe_gain`` in clock 11
   * - Front-end model
     - 1
     - first port sample at both new codes in clock 12
   * - DFE, FIR and slicer
     - 6
     - first corrected eq output in clock 18
   * - Lock check
     - 2
     - ``loop_ctl.locked`` in clock 20 (160 bits)
   * - Sync search with the best window
     - 5
     - a mark whose first hit ends in eq clock m is found in clock m+5

The rows after the tone assume the earliest start. After an erased gap the
tone is held only in a clock whose correlator window begins with a clock of
preamble and follows samples that carry signal (``corr.whole``), which is
clock 7 at the earliest. Written data before the preamble can pass both tests
earlier, and its bits then count in both steps.
After a noise-free erased gap the start therefore comes in clock 8 or 9 in
the large build and in clock 12 or 13 in the small one, whose window is 8
clocks long.
It comes in the later clock when the four samples before the preamble's
first bit hold too little of its leading edge. The sequencer is already
waiting by then, so the path of the gate does not delay the start when the
gate is placed on the preamble's first bit. With a preamble of 200 bits, SM1 reaches
the slicer from clock 31, so the search has at least 9 clocks of margin. The
lock clock is the earliest possible one, since lock needs every lane of one
eq clock within the error threshold.

Noise and the data before the preamble move the start. In ``make lock-rate``
(21 dB, random data before the preamble) the large build started 35 of 9,000
reads in clock 7, on a window that still held data, and the others in clocks
8 to 10 (more than 90 % in clock 9 or 10). The small build started its reads
in clocks 7 to 16, 98.8 % of them in clocks 12 to 16, and locked them 76 to
120 bits after the gate's clock from a ``preamble_len`` of 88 bits on.

When the preamble follows an erased gap and begins in a later lane of its
first clock, the window of that clock is not taken, because the samples
before it are silent. The start waits for the next clock, whose window lies
wholly in the preamble.

Two-reader zones
~~~~~~~~~~~~~~~~

In a two-reader zone of the large build the steps come from the primary's
correlator in the same clocks, and the secondary's gain step moves its own
``fe_gain`` in the clock in which the primary's moves (see :doc:`two_reader`).
The secondary's samples reach the equalizer D = ``rd_delay`` bits late, so
every row after the first corrected eq output moves by W = ceil(D / 8) clocks:

.. list-table::
   :header-rows: 1

   * - ``rd_delay``
     - W
     - First corrected eq output
     - Earliest ``loop_ctl.locked``
   * - 0
     - 0
     - clock 18
     - clock 20 (160 bits)
   * - 1 to 8
     - 1
     - clock 19
     - clock 21 (168 bits)
   * - 9 to 15
     - 2
     - clock 20
     - clock 22 (176 bits)

The loop latencies of the table in section Loop latencies hold in both
modes, counted from the primary's port. The secondary's samples take D more
bits from its port to the sum, its gain loop takes the latencies of the gain
loop, and its offset loop those of the offset loop of the :doc:`equalizer`
chapter plus the four alignment registers.

Loop control
------------

``dsg_acq`` drives ``loop_ctl``. Each field in clock t describes the eq output
of clock t.

.. list-table::
   :header-rows: 1

   * - Field
     - High
   * - ``gate``
     - in states TONE, SETTLE, SEARCH, WAIT and DATA
   * - ``start``
     - in the first clock of SETTLE, one clock
   * - ``locked``
     - in states SEARCH, WAIT and DATA
   * - ``data_field``
     - in WAIT and DATA from clock D1 of section Capture
   * - ``hold``
     - ``glb.loop_freeze`` of the set, registered
   * - ``restore``
     - with a ``close`` of a sector in which no sync mark was found
   * - ``tap_hold``
     - in SETTLE and SEARCH from clock c1 + 6 of section Sync windows, so
       after SM1's window has closed without a mark taken

``dsg_tim`` and ``dsg_agc`` keep ``gate_q``, ``started`` and ``gear_count``
exactly as the :doc:`equalizer` chapter defines them, so ``gear_count`` is
t - s in clock t after a start pulse in clock s. A gate rise is a clock with
``loop_ctl.gate`` high and ``gate_q`` low. An eq output of clock m updates a
loop only when

.. code-block:: none

   en(m) = eq_valid and loop_ctl.gate and started and gear_count >= 10
           and not loop_ctl.hold and not ta_active

and it leaves the lanes that ``eq_erasure`` marks out of its sum (below).
It uses the loop's track gain when ``gear_count >= gear`` (``tim_gear``
or ``agc_gear``) and its acquire gain otherwise. The first ten clocks after
the start carry outputs sampled before the steps took effect, and the steps
already contain what those outputs would say.

Correlator and tone detector
----------------------------

The correlator in ``dsg_tim`` runs in every clock on ``adc_sample`` (signed 6
bits, x). The preamble is a tone at a quarter of the bit rate. A clock holds a
multiple of four samples, so lane l always sits at quarter phase l mod 4.

.. list-table::
   :header-rows: 1

   * - Clock
     - Stage
   * - n
     - ``adc_sample`` and ``adc_valid`` at the port
   * - n+1
     - port register
   * - n+2
     - partial sums of the clock, registered into a history of W + 1 clocks
   * - n+3
     - window sums over the history, registered
   * - n+4
     - ``corr`` registered

.. code-block:: none

   pi = sum(x_l, l mod 4 = 0) - sum(x_l, l mod 4 = 2)
   pq = sum(x_l, l mod 4 = 3) - sum(x_l, l mod 4 = 1)
   pa = sum(|x_l|)
   pg = sum(|x_l|, l >= L - 4)
   I, Q, S = pi, pq, pa summed over the last W partials
   IO, QO  = pi, pq of the oldest of those partials
   G       = pg of the clock before that oldest partial
   valid   = adc_valid in all W of those clocks
   corr.in_phase   = I
   corr.quadrature = Q
   corr.valid      = valid
   corr.tone       = valid and S >= 64 and 4 (|I| + |Q|) >= 3 S
   corr.whole      = valid and 2 (|W IO - I| + |W QO - Q|) <= S and 64 G >= 3 S

So ``corr`` in clock c covers the port samples of clocks c-W-3 to c-4, and G
comes from the last four lanes of clock c-W-4. The history starts from zero
at reset, so G is 0 until W + 1 clocks have passed the port register. For a
sampled tone x_k = A cos(pi k / 2 + theta), I = 16 A cos(theta) and
Q = 16 A sin(theta), and ``|I| + |Q|`` equals S exactly, which is why the tone
test needs no threshold register. Random data at PW50/T 2.5 gives a ratio
between about 0.2 and 0.5.

The tone test cannot tell how much of its window is preamble. After an erased
gap the older clocks add nothing to I, Q or S, so the test passes as soon as
one clock of tone gives S >= 64. ``corr.whole`` holds the start back with two
tests, and the start waits for both (section Sequencer).

Every clock of a tone gives the same partial vector, so the first test asks
that the oldest clock's vector lie near the window's mean. A silent oldest
clock makes the left side ``2 (|I| + |Q|)``, at least 3/2 S when the tone test
passes, so the first test fails until the oldest clock carries the tone.
This test cannot see a few silent lanes at the start of the oldest clock.

The second test asks that the four samples just before the window carry at
least 3/8 of the window's mean magnitude over four samples (S / 8). Tone
there passes it, and written data usually does. Data with too little signal
in those four samples delays the start by one clock, as at one of the 32
points of ``make acquisition`` (point 24, which still locks at 176 bits). An
erased gap fails the test until the window begins inside the preamble,
because the readback of the preamble's first transition reaches only a few
bits ahead of it, at a fraction of the tone. A window that begins on the
preamble's first bit can fail it too, and then the start comes one clock
later, on a window that begins a clock into the preamble. Noise in a gap
adds to G, and it can pass the test before the window begins in the
preamble, leaving the first test to bound the error. In the model at 21 dB,
1 of 500 large-build starts and 8 of 500 small-build starts after an erased
gap measured a window that begins one sample before the preamble, and at
18 dB 16 large-build starts did, by up to 5 samples
(``make erased-gap-noise``).

Zero-phase start
----------------

The phase step turns the measured tone phase into the phase that the zone
target expects, modulo a quarter of the tone period, which is one bit or 128
phase codes. The quarter that remains is the preamble's bit alignment, which
lock finds.

Logarithm and arctangent tables
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Both steps use ``LOG(x)`` of an unsigned 16-bit x >= 1, which is log2(x) in
steps of 1/128 octave, formed from the leading one and a table. With
e = floor(log2 x) and f the six bits below the leading one (zero-filled below
bit 0), f = floor(x 2^(6-e)) - 64, and

.. code-block:: none

   LOG(x) = 128 e + LT[f]
   LT[f]  = round(128 log2(1 + (2 f + 1) / 128)),  f = 0 .. 63
   A[k]   = round(atan(2^(-k/32)) * 256 / pi),     k = 0 .. 255

``rtl/dsg_acq_table_gen.py`` writes both tables into
``rtl/dsg_acq_table_pkg.sv`` with NumPy's round (half to even). A model should
take the tables from that package rather than recompute them.

Phase of a vector
~~~~~~~~~~~~~~~~~

``PHI(X, Y)`` maps a signed vector to its angle modulo 90 degrees in codes
(0 to 127). With ``ax = |X|`` and ``ay = |Y|``, the quadrant is folded first:

.. code-block:: none

   same   = (X > 0 and Y >= 0) or (X < 0 and Y <= 0)
   u, v   = same ? (ax, ay) : (ay, ax)
   if u == 0 or v == 0:     PHI = 0
   else:
     k = min((|LOG(u) - LOG(v)| + 2) >> 2, 255)
     PHI = LOG(v) < LOG(u) ? A[k] : (128 - A[k]) mod 128

The target's own preamble vector comes from the four levels of the 1100
pattern, P0 = target_level(100), P1 = target_level(110), P2 =
target_level(011) and P3 = target_level(001) (bits newest first). The FIR
turns the tone by the angle of its response at a quarter of the bit rate, so
the vector of the zone's initial taps h[n] (``tap_init``, n = 0 .. T-1) is
taken off:

.. code-block:: none

   XT = g0 - g1 - g2          YT = g2 - g0 - g1
   XH = sum(h[n], n mod 4 = 0) - sum(h[n], n mod 4 = 2)
   YH = sum(h[n], n mod 4 = 3) - sum(h[n], n mod 4 = 1)
   phi_ref  = (PHI(XT, YT) - PHI(XH, YH)) mod 128
   phi_meas = PHI(corr.in_phase, corr.quadrature)
   d    = (phi_ref - phi_meas) mod 128, taken in -64 .. 63
   step = max(d, -63)

For (8, 16, 8) the target vector lies at 45 degrees modulo 90 (PHI = 64), and
for (6, 16, 10) at 31 degrees (44). A single center tap does not turn the tone
(PHI = 0). A code one higher samples later and turns the measured vector by
+90/128 degrees, so the step moves the tone at the FIR output onto the
target's phase. The taps that set the phase never adapt, so the initial taps
stay a good guide. The timing loop takes out what remains.

Gain step
~~~~~~~~~

.. code-block:: none

   mx, mn = max(|I|, |Q|), min(|I|, |Q|)
   M      = max(mx, mx - (mx >> 3) + (mn >> 1))
   gstep  = M == 0 ? 0 : (1025 - LOG(min(M, 65535)) + 2) >>> 2

M estimates 16 A to within -2.8 % and +0.8 %, and LOG(256) is 1025, so gstep
is 32 log2(16 / A) codes. The reference is a tone of 16 ADC steps peak, which
the zone's ``gain_init`` and initial taps are set for. On noise-free tones of
8 to 31 steps at 16 phases the unit test finds the gain step within 1.5 codes
of 32 log2(256 / sqrt(I^2 + Q^2)), and the phase step within 1.5 degrees of
the target's angle.

Timing of both steps
~~~~~~~~~~~~~~~~~~~~

Both units compute their step in every clock, from ``corr`` of the clock
before. With ``start`` high in clock s, ``dsg_acq`` saw the tone held in
``corr`` of clock s-1, and both steps come from that value. It sums the whole
correlator window, the port samples of clocks s-W-4 to s-5, so a start in
clock 8 of the large build measures port clocks 0 to 3.

.. list-table::
   :header-rows: 1

   * - Clock
     - ``dsg_tim``
     - ``dsg_agc``
   * - s-1
     - ``corr`` in; LOG(u), LOG(v) and the zero test registered
     - ``corr`` in; mx and mn registered
   * - s
     - phi_meas registered
     - M registered
   * - s+1
     - the step enters the phase accumulator
     - gstep registered
   * - s+2
     - ``fe_phase`` moves
     - the step enters the gain accumulator
   * - s+3
     -
     - ``fe_gain`` moves

The target vector (XT, YT) and the tap vector (XH, YH) are registered from
the active set, then pass through the same two registers, and phi_ref is
registered once more, so it follows a change of the set four clocks later.
A start in clock s uses phi_ref of clock s+1, so a start must come at least
three clocks after ``set_load``. ``dsg_tim`` asserts this.

The sequencer keeps that distance for every read gate. A set is loaded only
after a clock in which ``dsg_acq`` was idle with its read gate register
low, so the first gate after a load reaches ``dsg_acq`` in the
clock of ``set_load`` at the earliest. It then passes OPEN, ANSWER and TONE,
and ``start`` follows at least four clocks after the gate. The first read
gate may therefore come in the clock of ``set_load`` or any clock after it.

Timing loop
-----------

Mueller-Muller detector
~~~~~~~~~~~~~~~~~~~~~~~

The detector uses every lane, including the pair that spans two clocks. For
the eq output of clock m, y_l is ``eq_sample`` and r_l = y_l - ``eq_err``
is the reference level that the error was taken against (the known level
where ``ref_valid`` is high, the decided level elsewhere). Lane -1 is lane
L-1 of the previous clock with ``eq_valid`` high.

.. code-block:: none

   ted = sum over l = 0 .. L-1 of (y_l r_{l-1} - y_{l-1} r_l)     (20 bits)

A late sampling phase makes ted negative. A term is taken as 0 when
``eq_erasure`` marks lane l or lane l-1, so no marked output enters the sum.
The mark of lane -1 is kept with y and r of that clock.

.. list-table::
   :header-rows: 1

   * - Clock
     - Stage
   * - m
     - eq output in; y, r, en(m) and the gear flag registered (only when
       ``eq_valid``)
   * - m+1
     - the 2 L products registered
   * - m+2
     - ted registered
   * - m+3
     - phase accumulator and frequency register written
   * - m+4
     - ``fe_phase`` moves

Loop filter and phase accumulator
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The phase accumulator ``phase_acc`` is 19 bits, a phase code with 12 fraction
bits, and wraps modulo one bit. ``fe_phase`` is ``phase_acc[18:12]``. The
frequency register ``freq`` is signed 16 bits in units of 2^-12 code per
clock, so it spans plus and minus 8 codes per clock (0.78 % of the bit rate at 8
lanes). With kp and ki the
shifts in force for the eq output that produced ted:

.. code-block:: none

   p     = (ted * 2^8) >>> kp            (kp = tim_kp_acq or tim_kp_trk)
   i     = (ted + h) >>> ki              (ki = tim_ki_acq or tim_ki_trk)
   delta = clamp(run * freq + upd * p + stp * step * 2^12,
                 -63 * 2^12, 63 * 2^12)
   phase_acc = (phase_acc + delta) mod 2^19
   freq      = upd ? sat_16(freq + i) : freq

The integral step rounds half away from zero: h is 0 when ki is 0, and
otherwise 2^(ki-1) for ted of 0 or more and 2^(ki-1) - 1 for negative ted.
A floored step would let freq drift negative on noise.
``run`` is ``loop_ctl.gate and started`` in the clock of the write, ``upd``
is en(m) of the eq output whose ted is written, and ``stp`` is high in clock
s+1 after a start in clock s. The clamp keeps every change of ``fe_phase``
within 63 codes, so the front end always follows the short way round.

To keep the accumulator stage short, ``dsg_tim`` and ``dsg_agc`` select their
shifts from the zone set one or two clocks ahead of the write. This gives the
same result as a selection in the clock of the write only because the zone
set changes in the clock of ``set_load`` and nowhere else, and the updates in
flight are dropped on ``set_load``. Both units assert that rule.

Carry-over
~~~~~~~~~~

The first matching row decides the values written at the end of clock t.
An update in flight is dropped if ``set_load`` or ``loop_ctl.restore`` came in
any clock from its eq clock to its write. A load of the phase goes through the
same clamp as every other change: delta is the difference to the new value,
taken modulo 2^19 in -2^18 .. 2^18 - 1 and clamped to 63 codes, so a load
that lies exactly half a bit away ends one code short.

.. list-table::
   :header-rows: 1

   * - Condition in clock t
     - ``phase_acc``, ``freq``
     - saved copies
   * - ``set_load``
     - toward 0, ``tim_freq``
     - 0, ``tim_freq``
   * - ``loop_ctl.restore``
     - toward the saved phase, saved frequency
     - unchanged
   * - gate rise
     - update as above
     - ``phase_acc``, ``freq`` of clock t
   * - otherwise
     - update as above
     - unchanged

Gain loop
---------

The gain error of a lane is its slicer error times the sign of its decided
level, so an output larger than its level gives a positive error.

.. code-block:: none

   e_l   = eq_erasure_l ? 0 :
           eq_level_l > 0 ? eq_err_l : eq_level_l < 0 ? -eq_err_l : 0
   esum  = sum over lanes of e_l                                 (12 bits)
   dg    = (esum * 2^8) >>> k         (k = agc_acq or agc_trk)
   gain_acc = clamp(gain_acc - upd * dg + stp * gstep * 2^12, 0, 2^20 - 1)
   fe_gain  = gain_acc[19:12]

``gain_acc`` is 20 bits, a gain code with 12 fraction bits, so the code
saturates at 0 and 255. ``upd`` is en(m) of the eq output, and ``stp`` is high
in clock s+2 after a start in clock s.

.. list-table::
   :header-rows: 1

   * - Clock
     - Stage
   * - m
     - eq output in; e_l, en(m) and the gear flag registered
   * - m+1
     - esum registered
   * - m+2
     - ``gain_acc`` written
   * - m+3
     - ``fe_gain`` moves

Carry-over follows the table of the timing loop, with ``gain_init * 2^12``
loaded on ``set_load`` into ``gain_acc`` and its saved copy.

A restore comes with the ``close`` of a read that found no mark, and every
loop takes it in the same clock. The phase, frequency, gain, offset and taps
then return to the values saved at the gate rise of that read, so the next
read starts from where the previous read left the loops.

Loop latencies
--------------

.. list-table::
   :header-rows: 1

   * - Path
     - Clocks
   * - ADC port to ``corr``
     - 4 (window end)
   * - ``corr`` to ``fe_phase``, to ``fe_gain`` (through a start)
     - 3, 4
   * - eq output to ``fe_phase``
     - 4
   * - eq output to ``fe_gain``
     - 3
   * - ``fe_phase`` change to the first eq output sampled with it
     - 7
   * - Timing loop, code to code
     - 11
   * - Gain loop, code to code
     - 10

Sequencer
---------

The sequencer in ``dsg_acq`` takes ``read_gate`` and ``write_gate`` from the
top level's synchronizer and registers each of them once more, in
``read_gate_reg`` and ``write_gate_reg``. It acts only on these gate
registers, one clock after the synchronized gates. It also keeps
``gate_q``, the read gate register of the previous clock. All three reset
to 1, so a gate that is high at the port of ``dsg_acq`` when the channel
reset ends is taken only after it falls and rises again.

.. list-table::
   :header-rows: 1

   * - State
     - In clock t
     - Next
   * - IDLE
     - ``read_gate_reg`` and not ``gate_q``: latch the refusal reason
       (``END_ABORTED`` if ``write_gate_reg``, else ``END_NO_ZONE`` if
       ``zone_busy`` or not ``set.valid``, else none)
     - OPEN
   * - OPEN
     - ``cap_req.open`` is high
     - ANSWER
   * - ANSWER
     - ``refuse``, or neither answer
     - IDLE
   * -
     - ``accept`` with a refusal reason: ``close`` with that reason in
       clock t+1
     - IDLE
   * -
     - ``accept``
     - TONE
   * - TONE
     - ``read_gate_reg`` low, or no tone after the limit: ``close`` with
       ``END_NO_TONE`` and ``restore``
     - IDLE
   * -
     - tone held: ``start`` in clock t+1
     - SETTLE
   * - SETTLE
     - ``read_gate_reg`` low: ``close`` with ``END_GATE_DROP`` and ``restore``
     - IDLE
   * -
     - SM2's window closed: ``close`` with ``END_SYNC_TIMEOUT`` and
       ``restore``
     - IDLE
   * -
     - lock
     - SEARCH
   * -
     - ``lock_timeout`` clocks after the start: ``close`` with
       ``END_SYNC_TIMEOUT`` and ``restore``
     - IDLE
   * - SEARCH
     - ``read_gate_reg`` low: ``close`` with ``END_GATE_DROP`` and ``restore``
     - IDLE
   * -
     - a mark found
     - WAIT
   * -
     - SM2's window closed: ``close`` with ``END_SYNC_TIMEOUT`` and
       ``restore``
     - IDLE
   * - WAIT
     - ``read_gate_reg`` low: ``close`` with ``END_GATE_DROP``
     - IDLE
   * -
     - the first beat is formed (``first`` in clock t+1)
     - DATA
   * - DATA
     - ``read_gate_reg`` low: ``close`` with ``END_GATE_DROP``
     - IDLE
   * -
     - the last beat is formed (``last`` in clock t+1)
     - IDLE

The rows of a state are tried in the order given. Every output named in the
table is a register written at the end of clock t, so it is seen in clock
t+1, in which the state is already the next one.

The tone is held in clock t when ``corr.valid`` and ``corr.tone`` are high in
clock t and in the W/2 clocks before it (3 clocks in all in the large build,
5 in the small one), in any state, and ``corr.whole`` is high in clock t.
The tone limit is ``(preamble_len >> log2(L)) + 16`` clocks: a tone not held in the clock in
which the TONE counter (0 in the first TONE clock) equals the limit ends the
sector.

In SETTLE, with the start in clock s, the sector times out in the first clock
t with t - s >= ``lock_timeout``, so ``lock_timeout`` ends only a read whose
preamble never locks. A search in SEARCH has no timeout of its own. It ends
when SM2's window has closed (section Sync windows), and the sequencer knows
this from clock c2 + 5 on, in SETTLE as well as in SEARCH.

In the clock in which it takes the read gate (clock g, in IDLE), the sequencer
starts counting clocks, and every window of the sync search is placed by that
count.

Every rising read gate in IDLE sends ``open``, so the buffer gives every taken
gate its sequence number and record. A rising gate in any other state is not
taken. A write gate that rises while a read sector is open is the write path's
to refuse, and the read sector goes on.

Lock
----

The lock check looks at eq outputs of clocks m in SETTLE with
``gear_count >= 10``. With the preamble levels P0 to P3 of the zero-phase
start and ``eq_err_thresh`` of the zone:

.. code-block:: none

   err_ok   = |eq_err_l| <= eq_err_thresh for every lane
   match_q  = eq_level_l == P[(l + q) mod 4] for every lane, q = 0 .. 3
   hit      = eq_valid and err_ok and (any match_q)
   q_lock   = the lowest q with match_q

``hit`` and ``q_lock`` are registered at the end of clock m. The sequencer
sees them in clock m+1 and is in SEARCH in clock m+2, so ``locked`` rises in
clock m+2.

From lock until the preamble ends, the eq outputs carry the preamble's known
levels. Lane l gets P[(l + q_lock) mod 4], and every lane of the eq output of
clock t+1 has a known level when the sequencer is in SEARCH in clock t and
stays there, and ``eq_level`` matched that pattern in at least L-1 lanes in
every clock from the first SEARCH clock through clock t. The first clock that
misses ends the preamble levels for the sector, so they stop within a clock of
the preamble's end and never reach the gap. The clock after the last matching
clock may carry the first bits of SM1, and there the levels are the
preamble's.

Sync search
-----------

The search runs in ``dsg_acq_sync``. It compares the equalized samples
(``eq_sample``), not the slicer's decided levels, with the sample values that
each mark should produce through the zone target. A decided level is wrong
about once in ten samples at 21 dB, which a 16-bit mark with a tolerance of
one or two does not survive, while a sample rarely lies far from its
expected value.

Expected samples
~~~~~~~~~~~~~~~~

A mark of n = ``glb.sm_len`` bits is sent from bit n-1 to bit 0. Number its
bits by their distance from the mark's last sample, b[j] = mark[j] for
j = 0 .. n-1, and extend it with the two known bits sent before it, b[n] (the
newer) and b[n+1]. Before SM1 these are the last two preamble bits, which
are both 0 because ``preamble_len`` is a multiple of four. Before SM2 they are
the gap's bits ``gap_len``-1 and ``gap_len``-2, taken from the PRBS-7
sequence (bit i of the gap is bit i mod 127 of the sequence). Then

.. code-block:: none

   exp[j] = target_level(g0, g1, g2, {b[j], b[j+1], b[j+2]}),  j = 0 .. n-1

``target_level`` is the signed 7-bit level of the equalizer's slicer. Both
expected vectors, and the bounds exp[j] - ``sync_margin`` and exp[j] +
``sync_margin``, follow the active set through registers, and the set changes
only between sectors.

Errors and counts
~~~~~~~~~~~~~~~~~

``dsg_acq_sync`` keeps the ``eq_sample`` history of the last L + 32 samples,
with the ``eq_erasure`` flag of each, written at the end of every clock with
``eq_valid`` high. h[a] is the sample a samples before the newest, so h[0] is
lane L-1 of the newest eq clock, and x[a] is its erasure flag. For every end
lane o = 0 .. L-1 of eq clock m and both marks:

.. code-block:: none

   err[o][j]  = j < n and (x[(L - 1 - o) + j]
                           or |h[(L - 1 - o) + j] - exp[j]| > sync_margin)
   count[o]   = sum over j = 0 .. 31 of err[o][j]
   hit[o]     = count[o] <= sync_tol

The difference is taken at full width, without saturation. count[o] belongs
to the window whose last sample is lane o of clock m. A sample exactly
``sync_margin`` from its expected value is not an error, and one a code
farther is. A marked sample is an error whatever its value.

Positions are counted in samples from lane 0 of the clock of the first hit,
m. Position e stands for the window that ends at lane e mod L of eq clock
m + (e >> log2(L)), and C(e) is its count. e may exceed L - 1.

Sync windows
~~~~~~~~~~~~

Each mark is searched only inside its own window, which the sequencer places
by counting clocks from the clock g in which it takes the read gate. The eq
sample of lane o in eq clock t stands at the gate position

.. code-block:: none

   q(t, o) = (t - g) L + o - A

which counts bits from the bit that reached the ADC port in lane 0 of the
clock in which the gate rose at the pin, when the synchronizer's first stage
resolves at once. A is the sync latency in bits, 27 in the large build and
14 in the small one. It is the sample pipeline up to the compared samples
less the path of the gate to the sequencer (synchronizer and gate register),
which the count already contains. The
equalizer's main cursor lies on tap C (section Constrained taps of the
:doc:`equalizer` chapter), so the eq sample that carries a bit as its newest
one comes C - 1 samples after it:

.. list-table:: Sync latency
   :header-rows: 1

   * - Stage
     - Large build, bits
     - Small build, bits
   * - ADC port to ``dfe_sample``, 2 clocks
     - 16
     - 8
   * - ``dfe_sample`` to the eq output, which the search compares, 4 clocks
     - 32
     - 16
   * - Main cursor of the equalizer, C - 1 samples
     - 3
     - 2
   * - Read gate at the pin to the clock in which the sequencer takes it
       (two-flop synchronizer and gate register, 3 clocks), subtracted
     - -24
     - -12
   * - Sync latency A
     - 27
     - 14

With n = ``glb.sm_len`` and w = ``sync_window``, a mark's end position is the
gate position of its last sample. SM1 is expected to end at Q1 and SM2 at Q2:

.. code-block:: none

   Q1 = preamble_len + n - 1
   Q2 = Q1 + gap_len + n
   SM1 window:  Q1 - w  .. Q1 + w
   SM2 window:  max(Q2 - w, Q1 + w + 1)  ..  Q2 + w

SM2's window starts after SM1's has closed, also when a wide window and a
short gap would make them overlap, so SM2 alone is searched there. A hit of
a mark counts only at an end position inside that mark's window and in an eq
clock in which the search flag is high, so each window is searched from lock
or from its opening, whichever comes later. A read that locks after SM1's
window has closed is searched in SM2's window only. No position of the
preamble, the gap or the data field outside the two windows is ever looked
at, and after SM1 has been taken only the five positions of section SM2
window after SM1 are.

The eq clocks that hold the last position of each window are

.. code-block:: none

   c1 = g + ((Q1 + w + A) >> log2(L))
   c2 = g + ((Q2 + w + A) >> log2(L))

The decisions of eq clock c1 reach the sequencer in clock c1 + 5. If it takes
no SM1 there, SM1's window has closed without a hit, and ``loop_ctl.tap_hold``
is high from clock c1 + 6 while the sequencer stays in SETTLE or SEARCH. The
decisions of eq clock c2 reach it in clock c2 + 5. If it is in SEARCH in that
clock and takes no mark, it ends the sector with ``END_SYNC_TIMEOUT``, so
``cap_req.close`` carries that reason in clock c2 + 6. A read that is still
in SETTLE in clock c2 + 5 or later ends in the first such clock in the same
way, and one that is still in TONE ends in the first SETTLE clock. A gate
drop in the same clock wins over the timeout, and a mark found in clock
c2 + 5 wins over it.

A zero ``sync_window`` searches each mark at its expected end position alone.
The window must cover the synchronizer's one-clock spread and the error with
which the drive places the read gate. With the gate rising at the pin in
clock 0 and the preamble's first bit reaching the ADC port d bits after lane
0 of clock 0 (d is negative when the preamble comes first), the sequencer
takes the gate in clock 3, or in clock 4 when the synchronizer's first stage
resolves late, so SM1's last sample stands at position Q1 + d or Q1 + d - L.
Both lie inside SM1's window, and SM2's at the same offset inside its own,
when

.. code-block:: none

   L - w  <=  d  <=  w

which needs w of at least L/2 (4 in the large build, 2 in the small one),
and each further bit of w widens the range by one bit at each end. In the
simulator the first stage never resolves late, so there the range is -w to w.

Shortest read preamble
~~~~~~~~~~~~~~~~~~~~~~

A read locks on the preamble only if every lane of the first eq output that
the lock check looks at still carries a preamble level. That output is the
one of eq clock s + 10, which carries the port samples of clock s + 4, where
s is the clock of the start. With the gate rising at the pin in clock 0, the
preamble's first bit d bits after lane 0 of clock 0, and the sequencer
taking the gate in clock g (3, or 4 after a late first stage), the start
comes no earlier than

.. code-block:: none

   s = g + 4

which is the gate's path through IDLE, OPEN, ANSWER and TONE. No read can
lock on its preamble when

.. code-block:: none

   preamble_len < (g + 9) L - d

The start usually waits for the tone as well, which is held once the
correlator window begins with a clock that carries the preamble in every
lane, in clock ceil(d / L) + W + 4 (clock 8 in the large build and 12 in the
small one for d = 0), or one clock later after an erased gap (section
Correlator and tone detector). That clock is not a bound, because the tone
test and ``corr.whole`` can also pass on a window that still holds written
bits from before the preamble. In ``make lock-rate`` two large-build reads at
``preamble_len`` 96 started in clock 7 in this way, locked in clock 19 and
were framed by SM1.

.. list-table:: Bound below which no read can lock on its preamble (gate on the preamble's first bit, early capture)
   :header-rows: 1

   * - Build
     - Earliest start
     - First lock eq clock
     - ``preamble_len`` bound
     - Range over the default window (w = 12, both captures)
   * - Large
     - 7
     - 17
     - 96
     - 84 to 108 for d = -4 .. 12
   * - Small
     - 7
     - 17
     - 48
     - 36 to 60 for d = -8 .. 12

Each clock by which the start or the lock comes later than the earliest adds
L bits to these lengths. Below the bound the lock check can still pass later
on the bits that follow the preamble, on the first bits of SM1 where they
continue the 1100 pattern or on the data field. Such a read is framed only
if the lock comes before the mark's window closes, and the bit-exact model
decides each case. The lock rate below gives how often this happens.

Reads that never lock
~~~~~~~~~~~~~~~~~~~~~

A read that never locks stays in SETTLE from its start in clock s. It ends
in the first clock t in which either t - s >= ``lock_timeout`` or SM2's
window has closed (t >= c2 + 5 of section Sync windows), whichever comes
first, and ``cap_req.close`` carries ``END_SYNC_TIMEOUT`` in clock t + 1.
Both timeouts give the same reason, and ``restore`` comes with the close.
For example, with ``preamble_len`` 64, a 16-bit mark, ``gap_len`` 1,024, the
default window and the gate on the preamble's first bit, the large build
reaches c2 + 5 in clock 152, so a ``lock_timeout`` below 152 - s ends such a
read before SM2's window closes. That is 144 for a start in clock 8, and most
reads of ``make lock-rate`` at that length started in clock 9 or 10. In the same clock a
gate drop wins over both timeouts, SM2's window closing wins over a lock,
and a lock wins over the lock timeout.

Lock rate
~~~~~~~~~

Between the bound and the preamble length at which every read locks, the
noise and the initial phase and gain decide whether a read locks, and the
bit-exact model decides each read. ``make lock-rate`` measures the share of
reads that lock against ``preamble_len`` at 21 dB and PW50/T 2.5, with at
least 100 reads per length, a random initial phase and a gain error of up
to 6 dB either way, in both builds.

The run takes the zone of the acquisition sweep with the trained taps of
each build, ``gap_len`` 64 and ``lock_timeout`` 400, and plays 500 reads at
every ``preamble_len`` from 64 to 200 bits in steps of 8. The gate rises at
the pin in the clock in which the preamble's first bit reaches lane 0 of
the ADC port (d = 0), and the initial phase, drawn from 0 to 127 codes,
moves the sampling instant by up to one bit. A read counts as locked when
``loop_ctl.locked`` rises, and as framed by the mark that ``sm2_framed`` of
its first beat names.

.. list-table:: Lock rate at 21 dB, 500 reads per length (``make lock-rate``)
   :header-rows: 1

   * - ``preamble_len``
     - Large, locked
     - Large, framed by SM1
     - Small, locked
     - Small, framed by SM1
     - Small, framed by SM2
   * - 64
     - 21
     - 0
     - 499
     - 20
     - 466
   * - 72
     - 20
     - 0
     - 500
     - 217
     - 276
   * - 80
     - 14
     - 0
     - 500
     - 473
     - 26
   * - 88
     - 20
     - 0
     - 500
     - 500
     - 0
   * - 96
     - 23
     - 2
     - 500
     - 500
     - 0
   * - 104
     - 38
     - 20
     - 500
     - 500
     - 0
   * - 112
     - 171
     - 154
     - 500
     - 500
     - 0
   * - 120
     - 356
     - 351
     - 500
     - 500
     - 0
   * - 128
     - 494
     - 493
     - 500
     - 500
     - 0
   * - 136
     - 497
     - 497
     - 500
     - 500
     - 0
   * - 144
     - 500
     - 500
     - 500
     - 500
     - 0

Every read locked from 144 bits on in the large build and from 72 bits on
in the small one, and every read was framed by SM1 from 144 and 88 bits on.
No read of the large build was framed by SM2. From 144 bits on, 6 of the
4,000 large-build reads locked after 200 bits, at 208 bits and one at 216
bits (``preamble_len`` 200), and each was framed by SM1. From 80 bits on,
one small-build read locked after 200 bits, at 204 bits with a
``preamble_len`` of 80, and was framed by neither mark. A read that was framed by
neither mark was closed with ``END_SYNC_TIMEOUT`` when SM2's window closed,
from SETTLE when it had not locked and from SEARCH when it had, and
``lock_timeout`` never came first. One read of the small build at 64 bits
was framed by SM2 more than six bits from its place.

Below 96 bits, the reads of the large build that locked did so 224 to 280
bits after the gate's clock, on data bits that matched the 1100 pattern
after SM2 had passed, and none of them was framed. At 96 bits two reads
locked at 152 bits (clock 19) and were framed by SM1. In both, the tone
test passed from clock 4 on, on a correlator window that held one clock of
preamble and three clocks of the bits before it, and ``corr.whole`` passed
in clock 6 on a window whose oldest clock still held those bits. The tone
was therefore held when the sequencer reached TONE in clock 6, and the start
came in clock 7, the earliest that the gate's path allows.

SM1 can frame a read at its place only if lock comes no later than the eq
clock of SM1's last sample, because the search starts at lock. That eq clock
is 3 + ((Q1 + A) >> log2(L)), and the earliest lock is in clock 20 in the
large build and 24 in the small one, so SM1 can frame a read only when
``preamble_len`` + n - 1 >= 109 (large) or >= 70 (small). For every mark
length from 16 to 32 the length at which a read locks at all is the longer
one:

.. list-table:: Shortest preamble_len at which SM1 can frame a read, gate on the preamble's first bit
   :header-rows: 1

   * - Mark length n
     - Large build
     - Small build
   * - 16
     - 104
     - 68
   * - 24
     - 104
     - 68
   * - 32
     - 104
     - 68

A read whose lock comes after SM1 has passed is framed by SM2. While its lock
still comes before SM1's window closes, the remaining positions of that
window are searched and can only be taken for SM1 by chance, which then
places the data field wrongly. Keep ``preamble_len`` at or above the value of
the table for the zone's lock time.

Stages
~~~~~~

.. list-table::
   :header-rows: 1

   * - Register written at the end of clock
     - Content
   * - m
     - history, with the eq output of clock m, and the lanes of clock m that
       lie inside each mark's window
   * - m+1
     - err of both marks, every end lane and position
   * - m+2
     - counts of clock m
   * - m+3
     - hits of clock m inside their windows, the search flag of clock m and
       a copy of the counts of clock m (the counts of clock m+1 are written
       in the same clock)
   * - m+4
     - the best-window choice, from the hits of clock m, the counts of clock
       m and the counts of clock m+1 with their window lanes, and whether
       clock m held the last position of SM1's or SM2's window

The search flag of clock m is high when ``eq_valid`` is high and the
sequencer is in SEARCH in clock m. Hits of a clock whose flag is low are
ignored, and so are hits at end positions outside their mark's window. The
window lanes of clock m are registered from the clock count and the window
constants of the active set, which are themselves registered, so no count is
compared with a sum in the stage of a mark decision. The stages after the
history are written in every clock.

First hit and the best window
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A window one bit early or late differs from the samples by one level spacing
in some positions, and the margin lets some of those pass, so the first hit
is not taken at once. In clock m+4, for the first mark below that has a hit
in clock m inside its window:

1. SM1, if any SM1 hit of clock m is set.
2. Otherwise SM2, if any SM2 hit of clock m is set.

the first hit is p = the lowest o with a hit. The candidates are those of p,
p+1 and p+2 that lie inside the mark's window. The chosen window is the
candidate with the fewest errors, the earliest of those on a tie:

.. code-block:: none

   chosen = p + d,  d = the lowest candidate offset with C(p+d) = min of C over the candidates

p+1 and p+2 may lie in clock m+1, whose counts are used whatever the
sequencer's state in that clock. A position beyond the window's last
position takes no part, so a first hit at the window's last position is
taken as it is, and one a position before it is compared with that last
position alone. The windows before p take no part. Those that were searched
were not hits, so they have more errors than p. A window after p with fewer
errors than p is itself a hit. When both marks hit in clock m, SM1 is chosen
and SM2 is not looked at.

The sequencer takes the choice in clock m+5 if it is still in SEARCH, and
a gate drop in that clock wins over it. A mark whose first hit ends in eq
clock m is therefore found in clock m+5, one clock later than a search
without the best window. Decisions of later clocks are ignored once the
sequencer has left SEARCH.

SM2 window after SM1
~~~~~~~~~~~~~~~~~~~~

When SM1 is found at position s1, SM2 should end at E = s1 + ``gap_len`` + n.
SM2 is searched only at the five positions E-2 to E+2. With c2 = m + ((E + 2)
>> log2(L)) the eq clock of the last of them, the counts of clocks c2-1 and
c2 hold all five in clock c2+3, and the choice is registered at the end of
that clock:

.. code-block:: none

   found2 = some e in E-2 .. E+2 with C2(e) <= sync_tol
   s2     = the e in E-2 .. E+2 with C2(e) <= sync_tol and the fewest errors,
            the lowest such e on a tie

where C2 is the SM2 count. The sequencer takes it in clock c2+4 if it is
still in WAIT, and a choice that it does not take is dropped. Because
``gap_len`` is at least 32 and n at least 16, the five windows are always
counted after SM1 has been found. A copy of SM2 elsewhere in the gap or the
data field is never looked at.

Data-field start
~~~~~~~~~~~~~~~~

r is the sample of codeword bit 0, counted from lane 0 of eq clock m.

.. list-table::
   :header-rows: 1

   * - Case
     - r
     - ``sm2_framed``
   * - SM1 found at s1, SM2 found at s2 in its window
     - s2 + 1
     - 0
   * - SM1 found at s1, SM2 not found in its window
     - s1 + ``gap_len`` + n + 1
     - 0
   * - SM1 not found in its window, SM2 found at s2 in its own window
     - s2 + 1
     - 1

SM2's position therefore corrects an SM1 placed one or two bits off, and a
missed SM1 costs nothing if SM2 is seen in its window. Because neither mark
is looked for outside its window, a window of the gap or of the data field
can be taken for a mark only within ``sync_window`` bits of that mark's
place, whatever the gap length. If neither mark is found, the sector ends
with ``END_SYNC_TIMEOUT`` in the clock of section Sync windows.

Every sample that ``eq_erasure`` marks counts as an error. The samples of an
asperity swing through every level, so a window inside them would otherwise
be taken for a mark by chance. An asperity on SM1 therefore costs SM1, and
SM2 frames the sector.

Gap levels after SM1
~~~~~~~~~~~~~~~~~~~~

Once SM1 is found at s1 in clock m+5, the gap and SM2 are known. For eq
clocks t from m+7 on, lane l holds sample i = (t - m) L + l - s1 - 1
counted from the first gap bit, and

.. code-block:: none

   bit(i)       = i < gap_len ? prbs[i mod 127] : sm2[n - 1 - (i - gap_len)]
   ref_valid_l  = i < gap_len + n
   ref_level_l  = target_level(g0, g1, g2, {bit(i), bit(i-1), bit(i-2)})

where prbs[i] is output bit i of the PRBS-7 generator of the sector format.
The levels follow SM1's position, and SM2's window does not move them. When
SM2 frames the data field no gap levels are driven. A read gate that is low
in clock t ends the gap levels from the eq output of clock t+1 on.

Tap hold after a missed SM1
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The gap is known data only once SM1 has placed it, so it is used for
data-directed adaptation only after an SM1 hit. When SM1's window closes
without one, ``loop_ctl.tap_hold`` rises in clock c1 + 6 and stays high while
the sequencer is in SETTLE or SEARCH. It falls in the clock after SM2 is
taken, in which ``data_field`` rises, and after a close. The equalizer's taps
hold while it is high (see :doc:`equalizer`, section Freezes), and the gain,
timing and baseline loops go on decision-directed. Between the preamble's
end and c1 + 6 no known level applies and the data field has not started,
so there the taps take a zero error and move by leakage alone.

Known levels at the equalizer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``dsg_acq`` drives the known levels one clock ahead of the eq output they
apply to, and ``dsg_eq`` takes the last decision in the clock before that
output, so that no input of either unit reaches one of its outputs in the
same clock. In clock t, for the eq output of clock t+1:

.. list-table::
   :header-rows: 1

   * - Signal
     - Source
     - Content
   * - ``ref_level``
     - register
     - the preamble pattern P[(l + q_lock) mod 4] before SM1 is taken, the
       gap level of the output of clock t+1 after it
   * - ``ref_valid``
     - register
     - the gap's ``ref_valid_l`` of the output of clock t+1, low outside the
       gap
   * - ``ref_preamble``
     - register and the found flag of ``dsg_acq_sync``
     - the sequencer is in SEARCH with the preamble levels running, takes no
       mark and does not time out in clock t

Lane l of the output of clock t+1 has a known level when the equalizer's
``read_gate`` is high in clock t and either ``ref_valid_l`` is high, or
``ref_preamble`` and ``eq_valid`` are high and ``eq_level`` equals
``ref_level`` in at least L-1 lanes in clock t. These are the known levels of the two sections above, in
the same clocks. The top level drives the equalizer's ``read_gate`` from a
register of the synchronized read gate, so it equals the sequencer's
``read_gate_reg`` in every clock.

Capture
-------

The capture interface (``cap_req``, ``cap_rsp``) connects ``dsg_acq`` to
``dsg_sbuf``. ``dsg_acq`` keeps six clocks of eq outputs (``eq_sample`` and
``eq_erasure``) and forms each beat from two consecutive clocks, so that lane
0 of the first beat is codeword bit 0. With D = m + (r >> log2(L)) the eq
clock of codeword bit 0 and a = r mod L:

* beat k (k = 0 .. N-1, N = 36,928 / L) is driven in clock D + 7 + k;
* its lanes 0 .. L-a-1 are lanes a .. L-1 of eq clock D + k, and its lanes
  L-a .. L-1 are lanes 0 .. a-1 of eq clock D + k + 1;
* ``cap_sample`` lane l is {``eq_erasure``, ``eq_sample``} of that sample;
* beat 0 carries ``first`` and ``sm2_framed``, beat N-1 carries ``last``.

Beat 0 comes one clock later than it would without the best window and the
SM2 window, because SM2's window is decided as late as clock D + 5. N is
4,616 in the large build and 9,232 in the small one.

``data_field`` is high in clocks t >= D1 of states WAIT and DATA. D1 is
m + ((s1 + ``gap_len`` + n + 1) >> log2(L)), the clock of codeword bit 0 as
SM1 places it, when SM1 is found, and D when SM2 frames the data field. SM2's
window does not move ``data_field``, because it is decided after D1.

A read gate that is low in any clock t in WAIT or DATA stops the beats from
clock t+1, in which ``close`` carries ``END_GATE_DROP``. With P the clock in
which the last postamble sample reaches the ADC port, the last beat is driven
in clock P+13 (P+12 when a > 0), so you must keep the read gate high at the
pin through clock P+10.

``idle`` is high in a clock in which the state is IDLE and
``read_gate_reg`` is low. It is a register, written from the next state and
from the synchronized ``read_gate``, which ``read_gate_reg`` shows one clock
later. It is therefore already low in the clock in which the sequencer
takes a rising gate, and it is low in the first clock after reset.

Acquisition sweep
-----------------

``make acquisition`` runs the large build on 32 points, every 1/16 bit of
initial phase at gain errors of -6 and +6 dB, at PW50/T 2.5 and 21 dB SNR
with a preamble of 200 bits. Every point must lock and find SM1 within 200
bits of preamble, and the RTL front end must equal the model in every clock.

.. list-table:: Acquisition sweep (``make acquisition``)
   :header-rows: 1

   * - Result
     - Value
   * - Points that lock and are framed by SM1
     - 32 of 32
   * - Lock time, best and worst
     - 168 and 192 bits
   * - Points equal to the model in every clock
     - 32 of 32

The zone of the sweep takes ``tap_init`` from the Wiener taps of a training
sector with its own seed and data at the same PW50/T and SNR (-9, 16, -29,
-30, 138, -27, -32, 20, -13, 4), and keeps the default marks, ``sync_tol`` of
2 and ``sync_margin`` of 12. With the PR4 taps of the default zone (-80, 199,
-80 at the center, ``make acquisition ACQUISITION_FLAGS=--pr4``), every point
is framed by SM1 and equals the model in every clock, but one point (phase
24/128 bit, +6 dB) locks at 216 bits, so that sweep misses the lock target.
The three center taps never adapt, and the PR4 taps hold them far from the
shape that this channel wants, so the sample error on SM1 is larger with
them. Lock does not depend on the sync search.

Two readers
~~~~~~~~~~~

In a two-reader zone every point must also lock and find SM1 within 200 bits
of preamble, at PW50/T 2.5 and 21 dB SNR per reader. ``make
acquisition-two-reader`` runs the large build in the closed-loop model at
``rd_delay`` 0, 8 and 15, every 1/32 bit of initial phase, and each of the
four pairs of -6 and +6 dB gain error of the primary and the secondary, 384
points in all. The channel is the two-reader generator's with 0.1 of one
neighbour track in each reader, and the secondary leads by ``rd_delay`` plus
0.375 bit. Each delay has its own zone, prepared from a training sector as in
the :doc:`equalizer` chapter, section Converged error, with ``sec_gain_init``
equal to ``gain_init``, ``sec_agc_shift`` 8 and ``sec_ofs_shift`` 9. The RTL
front end is not compared by this target.

.. list-table:: Two-reader acquisition sweep (``make acquisition-two-reader``)
   :header-rows: 1

   * - ``rd_delay``
     - W
     - Points that lock and are framed by SM1
     - Lock time, best and worst
   * - 0
     - 0
     - 128 of 128
     - 160 and 184 bits
   * - 8
     - 1
     - 128 of 128
     - 160 and 192 bits
   * - 15
     - 2
     - 128 of 128
     - 176 and 200 bits

The target is met at every point, and no point fell back to one reader. At
``rd_delay`` 15 the wait W of two clocks adds 16 bits to every update, and 11
points lock at exactly 200 bits, so that delay has no margin left against the
target.

Sync marks
----------

The default marks are SM1 ``0xd273`` and SM2 ``0x5a66`` of 16 bits, with
``sync_tol`` 2, ``sync_margin`` 12 and ``sync_window`` 12 for the default
target (8, 0, -8). ``make sync-defaults`` runs
``dv/model/mark_false_match.py``, which chose them and writes them, with its
tables, to ``dv/model/sync_defaults.py``, from which the model and the
register map take them. It measures the sample error from 32 samples before
SM1 to the end of SM2 in the closed-loop model of the default zone (128 reads
of each build at the points of the sweep, RMS 3.7 to 7.0 codes a read), and
takes the positions of a read as independent Gaussian errors with that read's
mean and RMS.

The margin and SM1 come from a search over every shift. For every margin
from 8 to 15 it computes the chance that a window at each shift from a mark's
place is a hit, over the preamble, both marks, a 64-bit gap and random data,
and picks the best SM1 and then the best SM2 for that margin. Of the margins
that keep the chance of a miss at a mark's place under 0.2 % it took the one
with the fewest reads framed more than two bits off or not at all, 12 with
SM1 ``0xd273``, before the search was confined to windows. The windows give
no reason to change them, so the generator keeps them. Its search over every
shift picks among marks whose figures lie close together, and on the windowed
model it prefers SM1 ``0xd866`` at the same margin (8.8e-5 reads framed more
than two bits off or not at all, against 6.8e-5 for ``0xd273`` when it was
chosen).

SM2 and the window are then chosen from the windows that the windowed search
looks at. For SM1 these are the end of the preamble and the start of the gap.
For SM2 they are the end of the gap at every ``gap_len`` from 32 to 1,024 bits
in steps of 8, because the gap is a prefix of the PRBS-7 sequence and its last
bits change with its length, and the start of the data field. SM2's five
positions after an SM1 hit count as well. A read's windows may lie anywhere
from ``sync_window`` bits before to ``sync_window`` bits after the marks'
places, and the figures below are for the worst such offset and the worst
``gap_len``. Every hit off a mark's place counts as a wrong framing, also one
within two bits that the best window or SM2's five positions might correct.
The SM2 that was chosen over every shift, ``0x5866``, has a window 10 bits
before its place at a ``gap_len`` of 400 that is taken for it in 7.5 % of the
reads that search SM2 alone, so SM2 was chosen again. Of the 32 best of the
4,096 best marks on the default gap, ``0x5a66`` frames the worst read wrongly
least often at a window of 12. The generator keeps it unless a mark of that
shortlist does better, because the shortlist itself moves with small changes
of the measured sample error.

.. list-table:: Windowed search at 21 dB, model estimate (``make sync-defaults``)
   :header-rows: 1

   * - ``sync_window``
     - Wrong framing, worst read
     - Its ``gap_len``
     - SM2 alone, worst ``gap_len``
   * - 4
     - 5.6e-6
     - 248
     - 3.2e-3
   * - 8
     - 3.0e-5
     - 400
     - 3.5e-3
   * - 12
     - 3.6e-5
     - 584
     - 1.0e-2
   * - 16
     - 4.1e-5
     - 592
     - 1.9e-2
   * - 20
     - 4.2e-5
     - 592
     - 1.9e-2

"SM2 alone" is a read that SM2's window frames alone, centred on SM2, as in a
zone whose preamble is too short for SM1. The chance of a miss is 1.6e-3 for
each mark at its place, at every ``gap_len``, and both marks are missed in
2.5e-6 of the reads, which then end with ``END_SYNC_TIMEOUT``. A window of
random data is taken for a mark with a chance of 1.1e-3, about five times as
often as a window of decided levels was at the same tolerance, because a
sample one level spacing away from its expected value passes a margin of 12
codes about one time in five at 21 dB. Wrong framings therefore come mostly
from reads that miss SM1 and take a window of the gap's end or of the data
field for SM2.

The default ``sync_window`` of 12 is the smallest that covers the large
build's one-clock spread of 8 bits together with a gate placed up to 4 bits
either side of the preamble's first bit. The wrong framings grow with the
window, fastest below 8, so a wider window buys placement range with more
wrong framings, and a narrower one leaves no range for the gate's placement
error. At 12 the worst read is framed wrongly with a chance of 3.6e-5, about
one read in 28,000.

``make sync-reads`` runs 1,000 reads of each build in the model, with 16-bit
marks and the default marks, margin and window, at the points of the sweep in turn,
at PW50/T 2.5 and 21 dB. Each read plays the preamble, both marks, the gap
and the first 512 data bits, and the first 256 captured samples are compared
with the written data field at shifts of up to six bits. No read may miss
both marks or place its data field wrongly, and no more than 10 may miss SM1
at its place. The zone takes the taps of the training sector of its build
(the large build's above, and 11, -24, -31, 141, -31, -29, 18, -10 for the
small one). No target is stated for the PR4 taps.

.. list-table:: Sync marks over 1,000 reads (``make sync-reads``)
   :header-rows: 1

   * - Build and taps
     - SM1 missed
     - Both missed
     - Data field misplaced
   * - Large, trained taps
     - 0
     - 0
     - 0
   * - Small, trained taps
     - 0
     - 0
     - 0
   * - Large, PR4 taps
     - 10
     - 1
     - 0
   * - Small, PR4 taps
     - 2
     - 0
     - 0

Every SM1 missed with the PR4 taps was missed at a read whose sample error on
SM1 had an RMS of 7.2 to 11.2 codes, and every such read but one was framed
by SM2 at its place. The read of the large build that missed both marks
captured no data field. No read took SM1 off its place. The count of
errors meets the targets, so the sum of absolute distances was not built.

Resets
------

A channel reset returns all three units to their reset state at once: the
sequencer to IDLE with both gate registers and ``gate_q`` high, the
accumulators to zero and the saved copies to zero. The loop states are not valid again until the next
``set_load``, which the register block sends when it has copied the zone set
again.

Assertions
----------

Each unit carries concurrent assertions that are checked in simulation:

* ``dsg_tim``: ``fe_phase`` never moves by 64 codes or more in one clock,
  ``corr.tone`` implies ``corr.valid``, the frequency register never
  wraps, the zone set never changes without ``set_load``, and no start
  comes in the clock of ``set_load`` or in the two clocks after it.
* ``dsg_agc``: the gain accumulator never moves against the sign of an
  update (it saturates and never wraps), it holds in every clock without
  an update, a step, a restore or a set load, and the zone set never
  changes without ``set_load``.
* ``dsg_acq``: an ``open`` is answered by exactly one of ``accept`` and
  ``refuse`` in the next clock; ``open``, ``close`` and ``beat`` are never
  high together; ``first`` and ``last`` come only with ``beat``; every
  accepted sector ends with exactly one ``close`` or ``last``; N beats lie
  between ``first`` and ``last``; ``start`` comes only with ``gate``;
  ``idle`` equals the idle state with ``read_gate_reg`` low, and with the
  synchronized ``read_gate`` of the clock before low.
* ``dsg_acq_sync``: a found mark is taken only in SEARCH, at most one mark
  is taken per sector, the SM2 window is armed only by a taken SM1 and
  decided only in WAIT, a chosen position lies within two bits after the
  first hit and inside its mark's window, every count is at most the mark
  length, a marked position within the mark length is always counted as an
  error, and the closing of SM2's window reaches the sequencer exactly five
  clocks after the eq clock of its last position.
* ``dsg_acq``: besides the above, a close with ``END_SYNC_TIMEOUT`` from
  SEARCH follows a clock in SEARCH with SM2's window closed and no mark
  found, and ``tap_hold`` is high only in SETTLE and SEARCH after SM1's
  window has closed.

Unit tests
----------

.. list-table::
   :header-rows: 1

   * - Test
     - What it covers
   * - ``acq_sync``
     - ``dsg_acq`` with ``dsg_acq_sync``, both builds. Generated sectors
       with ``eq_sample`` and ``eq_level`` driven from the zone target: both
       targets (8, 16, 8) and (6, 16, 10), tolerance 0 and above, errors
       inside a mark, each mark at every lane offset, SM1 missed with SM2
       found, copies of SM2 in the gap after SM1, both missed, the timeout
       clock, each mark at both edges of its window and one bit beyond each,
       the best window at a window's last position, a lock after SM1's
       window, a late tone that must hold, a gate dropped in each state, a
       busy zone, an invalid set, both gates together, a refused open, and a
       channel reset in mid-data with the gate held high. Vector cases from
       the model, each against the model's expected results: samples exactly
       at the margin and one code beyond it, tolerance 0 and above, every
       mark length, a window one bit early and one late under noise, an SM1
       hit corrected by SM2, the preamble's 1100 pattern running into the
       mark, samples marked in ``eq_erasure`` (marked samples at their
       expected values as a window's only errors, at the tolerance, under and
       over it, a marked run over SM1, and a marked copy of SM2 in its
       window), each mark at the first and last position of its window and
       one bit beyond each at every lane offset and at every mark length,
       windows of 0 and 63 bits, SM2's window opening where SM1's closes, a
       lock inside SM1's window and after it, no lock with SM2's window
       closing in SETTLE, ``lock_timeout`` of 0 and 20, and the best window
       when its first hit lies at or one position before a window's last
       position
   * - ``tim_agc``
     - ``dsg_tim`` and ``dsg_agc`` alone with a driven input: the 63-code
       limit, both gain rails, the gearshift at the zone's count, restore and
       ``set_load``, lanes marked in ``eq_erasure`` at random, and both steps
       against a model of this chapter. Every
       start comes at least three clocks after ``set_load``

The vector cases of ``acq_sync`` are read from ``sync_<build>.txt`` in the
test's vector folder (``large`` or ``small``). Each case is four header lines
followed by one line per clock:

.. code-block:: none

   case <name> <clocks>
   zone <g0> <g1> <g2> <preamble_len> <gap_len> <sync_tol> <sync_margin>
        <lock_timeout> <sync_window> <eq_err_thresh>
   marks <sm1> <sm2> <sm_len>
   expect <mark> <lock> <found> <s1> <s2> <start> <sm2_framed> <close> <reason>
          <tap_hold>
   <gate> <tone> <eq_sample> <eq_level> <eq_erasure>

The zone line and the expect line are each one line in the file. Numbers are decimal except ``sm1``,
``sm2``, ``eq_sample`` and ``eq_level``, which are hexadecimal.
``eq_sample`` and ``eq_level`` hold L signed 7-bit values, lane l at bits
7l+6 .. 7l, and ``eq_erasure`` holds L flags, lane l at bit l, in
hexadecimal. Clock 0 is the first stimulus line, and sample index c L + l is
lane l of clock c. The testbench resets the unit before every case, makes
the set valid at least four clocks before clock 0 with every other zone and
global field 0, and drives ``read_gate`` and ``corr.tone`` (with
``corr.valid``) from the line, ``eq_valid`` high, ``eq_err`` as
``eq_sample`` - ``eq_level``, ``eq_erasure`` from the line, ``write_gate``
low, and
accepts every ``open`` in the next clock. After the last line it holds the
gate low for 8 clocks. In ``expect``, ``mark`` is 0 (none), 1 or 2 for the
mark taken in SEARCH, ``lock`` is the first clock with ``loop_ctl.locked``,
``found`` the clock in which the sequencer takes the mark, ``s1`` and ``s2``
the sample indices of the chosen ends of SM1 and SM2, ``start`` the sample
index of codeword bit 0, ``close`` the clock of ``cap_req.close`` and
``reason`` its code, and ``tap_hold`` the first clock with
``loop_ctl.tap_hold`` high. An entry that does not occur is -1, except that
``sm2_framed`` is always 0 or 1 and ``reason`` is 0 without a close. The
testbench also checks that beat 0 comes in clock (``start`` >> log2(L)) + 7
and that every beat up to the close holds the samples from ``start`` on.

The line's gate is the synchronized ``read_gate`` at the port of
``dsg_acq`` and its samples are the eq outputs. A gate that rises in line
clock r is taken by the sequencer in clock g = r + 1, and sample index i
stands at gate position i - g L - A of section Sync windows. A case that
places a mark at a given position therefore puts its last sample at sample
index g L + A plus that position.

