Offset correction and equalizer
===============================

The read front end runs in two units. ``dsg_dfe`` registers the ADC samples,
corrects the MR asymmetry, subtracts the DC and baseline-wander offset that its
own loop estimates, and drives the highpass-pole code. ``dsg_eq`` filters the
corrected samples with an adaptive FIR, slices each output against the levels
of the zone's 3-tap target, and forms the slicer error that the gain, timing,
offset and tap loops share. This chapter gives every computation of both units
exactly, so that you can write a bit-exact model of them without the RTL.

Conventions
-----------

Clock t is the interval between rising edges t and t+1. An input "in clock t"
is the value sampled at edge t+1. A register written "at the end of clock t"
holds its new value in clock t+1. ``L`` is the lane count (8 or 4) and ``T``
the tap count (10 or 8). Samples are numbered along the stream, so lane l of a
clock is sample k and lane 0 of the next clock is sample k+1 when l = L-1.

All arithmetic is on two's-complement integers. ``a >>> n`` is an arithmetic
right shift (floor division by 2^n) and ``sat_W(v)`` clamps v to the signed
W-bit range [-2^(W-1), 2^(W-1)-1]. Every register of both units resets to
zero, and a model starts from that state. Zone fields are read from the
active set of the clock that uses them unless a delay is stated.

``loop_ctl`` comes from ``dsg_acq`` and is aligned with the equalizer output:
its fields in clock t describe the eq output of clock t. Both units keep their
own copies of these control registers:

.. list-table::
   :header-rows: 1

   * - Register
     - Next value at the end of clock t
   * - ``gate_q``
     - ``loop_ctl.gate``
   * - ``started``
     - ``loop_ctl.gate and (started or loop_ctl.start)``
   * - ``gear_count`` (16 bits)
     - 1 if ``loop_ctl.start``, else ``min(gear_count + 1, 65535)``

A gate rise is a clock with ``loop_ctl.gate`` high and ``gate_q`` low, and a
gate fall is a clock with ``loop_ctl.gate`` low and ``gate_q`` high. A loop
uses its track gain in clock t when ``gear_count >= eq_gear``, and its acquire
gain otherwise. The gearshift therefore comes ``eq_gear`` clocks after the
start pulse, and both units use the equalizer's ``eq_gear`` because the zone
has no gearshift point of its own for the offset loop.

Offset and asymmetry correction
-------------------------------

Sample path
~~~~~~~~~~~

The unit has two stages. The port register holds ``adc_sample`` and
``adc_valid`` of clock t-1 in clock t, written x (signed 6 bits, -32 to 31) and
v. The correction stage then writes the output registers at the end of clock
t, so a sample at the port in clock n leaves as ``dfe_sample`` in clock n+2.

Per lane, with a = ``asym_a`` (signed 8 bits) of the active set in clock t-1 and
``offset_q`` the offset register of clock t:

::

   corrected  = 32 x - ((a * x * x) >>> 7) - offset_q      (14 bits)
   dfe_sample = sat_8(corrected >>> 4)
   dfe_valid  = v

The output is in units of half an ADC step, so with a = 0 and a zero offset
``dfe_sample`` is exactly 2 x. The asymmetry term a x^2 / 2^12 is in ADC steps
(a = 26 takes 1.6 steps, 10 %, off a peak of 16). The square of the 6-bit code
is a constant function of the code, at most 1,024, so the stage holds one
8-bit by 11-bit multiply and a three-input sum. The coefficient is registered
from the set, so a new set's ``asym_a`` applies from the clock after
``set_load``.

Offset loop
~~~~~~~~~~~

The offset accumulator ``offset_acc`` is signed 24 bits with 16 fraction bits
in ``dfe_sample`` units, so it spans -128 to +128 half steps. The loop sums the
slicer error over the lanes and integrates its mean:

.. list-table::
   :header-rows: 1

   * - Clock
     - Step
   * - t
     - The lane errors ``e_l = eq_erasure_l ? 0 : eq_err_l`` (signed 8
       bits) and the enable ``en = eq_valid and loop_ctl.gate and started
       and not loop_ctl.hold`` are registered. The shift s is ``dfe_trk`` if
       ``gear_count >= eq_gear`` and ``dfe_acq`` otherwise.
   * - t+1
     - Each group of four lanes of e_l is summed.
   * - t+2
     - ``step = (sum_of_all_lanes * 2^16) >>> (s + log2(L))`` is registered.
   * - t+3
     - If the update is still live, ``offset_acc = sat_24(offset_acc +
       step)``.
   * - t+4
     - ``offset_q = (offset_acc >>> 12) - 8`` is registered (13 bits). The
       constant 8 rounds the final shift of the sample path half up.
   * - t+5
     - The correction stage uses the new ``offset_q``.

An error in clock t therefore changes ``offset_acc`` in clock t+4 and
``dfe_sample`` in clock t+6. From the ADC port, a sample in clock n reaches
the slicer in clock n+6, changes ``offset_q`` in clock n+11 and moves the
samples that leave ``dsg_dfe`` in clock n+12.

A positive mean error raises the offset, which lowers the samples. The loop
gain per clock is about (DC gain of the FIR) x 2^-s, so keep s at 3 or more.
The loop does not hold during an asperity. A marked output adds nothing, and
the divide by L stays, so the loop runs at its normal gain on the unmarked
outputs once the detector stops firing.

Offset carry-over
~~~~~~~~~~~~~~~~~

The unit keeps ``offset_saved`` beside the accumulator. The first matching row
below decides the accumulator's next value at the end of clock t.

.. list-table::
   :header-rows: 1

   * - Condition in clock t
     - ``offset_acc``
     - ``offset_saved``
   * - ``set_load``
     - 0
     - 0
   * - ``loop_ctl.restore``
     - ``offset_saved``
     - unchanged
   * - gate rise
     - update as above
     - ``offset_acc``
   * - otherwise
     - update as above
     - unchanged

An update is live in clock t+3 only if neither ``set_load`` nor
``loop_ctl.restore`` was high in any clock from t to t+3.

Thermal asperities
~~~~~~~~~~~~~~~~~~

A thermal asperity offsets the head's output by about 2 to 8 times the signal
range, and the ADC then clips (*LMS Filter Adaptation in PRML Channels*,
section 2.2). The offset then decays slowly as the read stripe cools. The
detector watches the raw port samples over a window of four clocks (32 samples
in the large build, 16 in the small one). While it fires, the highpass pole is
raised to ``pole_ta``, the gain, timing and tap loops hold, and the samples
are marked as erasures. The offset loop runs again as soon as the detector
stops firing and removes the rest of the offset, while the pole and the hold
of the other loops are kept until the window has stayed quiet for a hold
time. The samples of that hold carry data and are not erased. An asperity
never outlives its read gate.

Detector
^^^^^^^^

The detector runs while ``run = glb.ta_enable and loop_ctl.gate``, both of
the clock of the update. For the port register of clock c, the clock sum S(c)
is the sum of the lane values x and the clock clip count K(c) is the number
of lanes at -32 or +31, both taken as zero when v is low. The window of clock
c covers clocks c-3 to c:

::

   W(c)   = S(c) + S(c-1) + S(c-2) + S(c-3)
   C(c)   = K(c) + K(c-1) + K(c-2) + K(c-3)
   detect = run and (|W(c)| > ta_level * 4 L
            or (ta_clip_count != 0 and C(c) >= ta_clip_count))
   quiet  = not detect and |W(c)| <= R * 4 L
   R      = ta_release if ta_release != 0, else ta_level
   H      = 64 * ta_hold / L

``ta_level`` and ``ta_release`` are therefore mean offsets in ADC steps, and
``ta_hold`` counts units of 64 samples (H is in clocks, 8 per unit in the
large build and 16 in the small one). The clock sums are taken from
``adc_sample`` before the port register, so the window of clock c updates the
asperity state at the end of clock c. For a sample at the ADC port in clock n
(port register clock n+1), ``ta_active``, ``ta_erase`` and ``fe_pole`` change
in clock n+2.

The state is ``ta_active`` (A), the erase state E, the quiet count q, the
re-trip count r, the step flag F and the return flag B. The first matching
row decides the next A, E and q at the end of clock c:

.. list-table:: Asperity state update
   :header-rows: 1
   :widths: 52 16 16 16

   * - Window of clock c
     - Next A
     - Next E
     - Next q
   * - not ``run``
     - 0
     - 0
     - 0
   * - detect
     - 1
     - 1
     - 0
   * - A high, not quiet
     - 1
     - E
     - 0
   * - A high, quiet, q < H
     - 1
     - 0
     - q + 1
   * - A high, quiet, q >= H (the release)
     - 0
     - 0
     - 0
   * - A low, no detect
     - 0
     - 0
     - 0

E is therefore high from the first detecting window until the first quiet
window, which is the first window at or below the release level, and never
outside A. A releases on the first quiet window that follows H quiet windows
in a row, and any window above the release level starts the count again. A
window above the release level but at or below ``ta_level`` keeps A and
restarts the count, but raises E again only if it detects. A ``ta_release``
of 0 sets the release level to ``ta_level``. A ``ta_hold`` of 0 releases at
the first quiet window. With both at 0 the detector has no hysteresis.
Clearing ``ta_enable`` or a fall of ``loop_ctl.gate`` releases in the next
clock, so an asperity ends with its read gate and the next gate starts with
every loop free.

``ta_active`` in clock c+1 is the A written at the end of clock c, and it
holds the gain, timing and tap loops. ``ta_erase`` in clock c+1 is the E
written at the end of clock c, and it goes to ``dsg_eq`` only.

Erasures
^^^^^^^^

A sample is marked when it is clipped or when any window that contains it
was in the erase state. For sample j of port-register clock c(j),

::

   clip_j = glb.ta_enable and v and x_j is -32 or +31
   span(c) = E'(c) or E'(c+1) or E'(c+2) or E'(c+3)
   mark_j  = clip_j or span(c(j))

where E'(c) is the E written at the end of clock c (``ta_enable`` of clip_j
is that of clock c(j)). The mark is thus widened backwards by the window in
whole clocks: every lane of the three clocks before the first detecting
window's last clock is marked as well, because those samples are in the
window that detected. Samples after the last window in the erase state are
not marked by the span, even though A is still high.

``dfe_erasure`` leaves with ``dfe_sample`` and carries clip_j alone. The span
reaches ``dsg_eq`` through ``ta_erase``, and ``dsg_eq`` widens the mark
forwards by the FIR span, in samples. For the eq output of sample k,

::

   eq_erasure_k = mark_{k-i} for any i = 0 .. T-1

over the same samples x_{k-i} that the FIR used for that output, so an
output is marked when any sample it was filtered from is marked. Samples
before the first valid clock are unmarked, as they are zero in the FIR.
``eq_erasure`` is a copy of the flags that travels through the FIR pipeline
with its samples, and it marks the ``eq_sample`` of the same clock (a delay
of 0). It goes with the sample into the capture and the buffer. The
detector runs ahead of the sample path, so the widening needs no extra
delay: the window of clock c is known at the end of clock c, and the output
of the oldest sample it marks (port-register clock c-3) is written at the
end of clock c+1.

In ``dsg_eq`` the span of the output's own clock is formed at the output
stage from ``ta_erase`` of clocks m to m+3 for ``dfe_sample`` of clock m (the
span of port-register clock m-1). The spans of the two previous clocks with
``dfe_valid`` high are kept beside it, because with T-1 <= 2 L an output
reaches back at most two valid clocks: lane l takes the previous clock's
span when l < T-1 and the one before when l < T-1-L. The clip flags are
widened over the FIR input window in the first stage and travel with the
products.

Pole code
^^^^^^^^^

``fe_pole`` is a register that follows the active set's ``pole_code``
outside an asperity and carries ``pole_ta`` while A is high. Every zone
reads with its ``pole_code`` outside an asperity, the asperity zone
included. The pole returns to ``pole_code`` at once at a release, unless the
asperity has re-tripped. It then steps toward ``pole_code`` one code at a
time.

A re-trip is a detection that raises A within ``ta_retrip`` x H clocks of a
release at which the pole returned at once. The re-trip count r is loaded
with ``ta_retrip`` x H at such a release and counts down by one in every
clock in which A stays low. A detection that raises A while r > 0 sets the
step flag, and the flag stays set until ``run`` falls. With the flag set,
every later release of the same gate steps the pole instead of returning it,
one code toward ``pole_code`` at the release and one more every H clocks.
A ``ta_retrip`` of 0, or H of 0, never steps in the gate.

When ``run`` falls in an asperity, or while the pole steps after a re-trip,
the pole steps toward ``pole_code`` one code every G = 2^(2 + ``ta_gap_step``)
clocks, and the return flag B marks these steps. A zone swap in the gap does
not stop them, and they go toward the ``pole_code`` of the active set. In
the first clock with ``run`` high the pole takes ``pole_code`` if the steps
have not reached it, so the next gate always starts from the normal pole.
Outside these steps a change of ``pole_code`` (after reset or a
``set_load``) is followed at once.

The step count n (10 bits, saturating at 1,023) counts clocks since the
pole's last step. The first matching row decides the next ``fe_pole``, n,
r, the step flag F and B at the end of clock c. "Step"
moves ``fe_pole`` one code toward ``pole_code`` (down or up) if n + 1 >= I
and then sets n to 0, and otherwise leaves ``fe_pole`` and sets n to
min(n + 1, 1023).

.. list-table:: Pole code update
   :header-rows: 1
   :widths: 36 20 10 14 10 10

   * - Condition in clock c
     - Next ``fe_pole``
     - Next n
     - Next r
     - Next F
     - Next B
   * - next A high
     - ``pole_ta``
     - 1023
     - 0
     - 1 if F or (A low and r > 0), else 0
     - 0
   * - not ``run``, A or F or B high, and ``fe_pole`` !=
       ``pole_code``
     - step with I = G
     - step
     - 0
     - 0
     - 1
   * - not ``run``
     - ``pole_code``
     - 0
     - 0
     - 0
     - 0
   * - A high and F low (the release without a re-trip)
     - ``pole_code``
     - 0
     - ``ta_retrip`` x H
     - 0
     - 0
   * - F high and ``fe_pole`` != ``pole_code``
     - step with I = H
     - step
     - 0
     - 1
     - 0
   * - otherwise
     - ``pole_code``
     - 0
     - r - 1 if r > 0, else 0
     - F
     - 0

The rows after the third see ``run`` high and the next A low, so the fourth
row is the release. At the release with F set, n is still 1,023 from the
clock in which A was last high, so the first step comes at once. After the gate falls in the
middle of an asperity, the pole is at ``pole_ta`` with n at 1,023 and the
first step again comes at once. The ``pole_code`` and ``pole_ta`` of clock c
and the set's ``ta_retrip``, ``ta_hold`` and ``ta_gap_step`` are read in
clock c. Up to the first detection, and after any release without a re-trip,
``fe_pole`` follows a new set's ``pole_code`` one clock after ``set_load``.
The pole code rises in clock c+1 after the first detecting window c of an
asperity.

The hold must outlast the part of the decay that the highpass at
``pole_code`` would pass as an offset above ``ta_level`` after the release,
because the detector would otherwise fire again. The samples of the hold are
not erased, so a long hold costs no code margin, but the loops stay held
over it. For a slow decay, ``ta_retrip`` lets the pole come down one code
per hold time after the first re-trip.

Loops during an asperity
^^^^^^^^^^^^^^^^^^^^^^^^

No marked sample enters an adaptation sum. The offset loop takes the errors
of unmarked outputs only and has no hold of its own, so it runs again with
the first unmarked output after the detector stops firing. The tap loop (see
Freezes), the gain and timing loops (the Acquisition chapter) hold while
``ta_active`` is high and leave marked outputs out of their sums at all
times. The detector's level and predictor sums leave out every bit whose
noise terms involve an erased sample (the Detector chapter, section
Statistics). An assertion in each unit with a sum checks that the sum takes
no term of a marked sample:

.. list-table:: Asperity assertions
   :header-rows: 1
   :widths: 25 75

   * - Unit
     - Assertion
   * - ``dsg_dfe``
     - the offset loop's registered lane errors are zero for marked lanes
   * - ``dsg_dfe``
     - E implies A, A implies ``fe_pole`` = ``pole_ta``, A rises only on a
       detection and falls only on a release or a fall of ``run``
   * - ``dsg_dfe``
     - A is low in the clock after ``loop_ctl.gate`` is low, and
       ``fe_pole`` equals ``pole_code`` in the clock after a gate rise
       without a detection
   * - ``dsg_dfe``
     - ``fe_pole`` changes, other than to ``pole_ta`` or ``pole_code``,
       move it by exactly one code
   * - ``dsg_eq``
     - the LMS lane errors are zero for marked lanes, and a marked
       ``dfe_erasure`` marks the next T outputs of its lane's stream
   * - ``dsg_agc``
     - the registered gain errors are zero for marked lanes
   * - ``dsg_tim``
     - the registered detector products are zero where either sample of
       the pair is marked
   * - ``dsg_det_stats``
     - no sum takes a bit whose samples y[b], y[b-1] or y[b-2] are erased


Equalizer
---------

FIR
~~~

Each tap is held in an accumulator ``acc[i]`` (i = 0 to T-1), signed 24 bits
with 14 fraction bits below the 10-bit tap. The tap that the FIR uses is
``h[i] = acc[i] >>> 14`` (signed 10 bits), a tap of 256 being a gain of one.
For sample k, taken in clock m,

::

   y_k = 128 + sum over i = 0 .. T-1 of h[i] * x_{k-i}     (22 bits)

where x is ``dfe_sample`` and h is the tap value in clock m. Lanes of clock m
reach back into the samples of earlier clocks. The history of the last T-1
samples shifts only in clocks with ``dfe_valid`` high, and samples before the
first valid clock are zero. The FIR is causal, so tap 0
multiplies the newest sample.

.. list-table::
   :header-rows: 1

   * - Clock
     - Stage
   * - m
     - ``dfe_sample`` in, products h[i] x (10 by 8 bits) registered, each
       the sum of five rows that the radix-4 digits of h[i] select
   * - m+1
     - first sum: products in groups of four (taps 0-3, 4-7, 8 and up, the
       constant 128 in the last group)
   * - m+2
     - second sum: the groups summed to y_k
   * - m+3
     - slicer, output registers and ``eq_err`` written
   * - m+4
     - ``eq_sample``, ``eq_level``, ``eq_err``, ``eq_erasure`` and
       ``eq_valid`` (``dfe_valid`` of clock m) are out

::

   eq_sample = sat_7(y_k >>> 8)

The constant 128 rounds half up.

Slicer
~~~~~~

The slicer decides the nearest of the eight target levels
``target_level(g0, g1, g2, bits)`` of ``dsg_pkg``, where
target_level(g0, g1, g2, {b0, b1, b2}) = g0 s(b0) + g1 s(b1) + g2 s(b2), with
b0 the newest bit, s(1) = +1 and s(0) = -1. Because the level set is
symmetric about zero, the slicer sorts the magnitudes once and compares
against the positive half. With P >= Q >= R the sorted magnitudes of the
zone's ``target_g0``, ``target_g1`` and ``target_g2``, the non-negative
levels are

::

   S7 = P + Q + R     S6 = P + Q - R     S5 = P - Q + R     S4 = |P - Q - R|

and S4 <= S5 <= S6 <= S7. The thresholds are t45 = S4 + S5, t56 = S5 + S6 and
t67 = S6 + S7. For an output e = ``eq_sample``:

::

   e >= 0:  level = S7 if 2e > t67, else S6 if 2e > t56, else S5 if 2e > t45,
            else S4
   e <  0:  level = -S7 if 2e < -t67, else -S6 if 2e < -t56,
            else -S5 if 2e < -t45, else -S4

A sample exactly halfway between two levels takes the level nearer zero, and
zero takes +S4. The magnitudes of g0, g1 and g2 must add up to 63 or less. The
thresholds come from the set through three pipeline registers, so the output
of sample k in clock m+4 uses the target of the set in clock m.

Slicer error
~~~~~~~~~~~~

``dsg_acq`` drives ``ref_valid``, ``ref_level`` and ``ref_preamble`` in clock
m+3, one clock ahead of the output they apply to (see :doc:`acquisition`,
section Known levels at the equalizer). At the end of clock m+3 the unit
registers, for each lane, the flag ``known`` and the error of the output of
clock m+4:

::

   known  = read_gate and (ref_valid or (ref_preamble and eq_valid and
            eq_level equals ref_level in at least L-1 lanes))
   eq_err = sat_8(eq_sample - (known ? ref_level : eq_level))

In the first line every signal is that of clock m+3. In the second,
``eq_sample`` and ``eq_level`` are those of clock m+4 and ``ref_level`` that
of clock m+3, so ``eq_err`` leaves a register with the output it belongs to.

Tap adaptation
~~~~~~~~~~~~~~

The taps follow the delayed LMS update h(k+1) = h(k) - mu e(k) x(k) of
*LMS Filter Adaptation in PRML Channels*, section 1, equation (1). The error
is data-directed where ``dsg_acq`` supplies the known level (the preamble and
the gap) and decision-directed on the data field, where the slicer supplies
it. The update of one clock sums the gradient over all lanes.

For an eq output in clock t (the error clock), the enable and the lane mask
are

::

   en   = eq_valid and loop_ctl.gate and started and not loop_ctl.hold
          and not loop_ctl.tap_hold and not glb.eq_freeze and not ta_active
          and not runaway and not tone
   keep_l = (known_l or loop_ctl.data_field) and not eq_erasure_l
   e_l  = keep_l ? eq_err_l : 0
   mu   = (gear_count >= eq_gear) ? eq_mu_trk : eq_mu_acq

So the taps hold on the sync marks and wherever neither a known level nor the
data field applies.

.. list-table::
   :header-rows: 1

   * - Clock
     - Step
   * - t
     - e_l, en and mu are registered together with the FIR input window of
       the output (the samples x_{k-i} of every lane and tap, as used in
       clock t-4)
   * - t+1
     - products p[i][l] = e_l * x_{k_l - i}, registered
   * - t+2
     - each group of four lanes summed
   * - t+3
     - ``g[i] = sum over lanes``, ``u[i] = (g[i] * 2^10) >>> mu``
       registered, and ``leak[i]`` registered from the accumulator
   * - t+4
     - if the update is live, ``acc[i] = sat_24(acc[i] - u[i] - leak[i])``
       for every tap outside the constrained set

The large build (``CFG.lms = LMS_FULL``) uses the full product of the 8-bit
error and the 8-bit sample. The small build (``LMS_SIGN_SIGN``) uses
p[i][l] = sgn(e_l) sgn(x), with sgn(0) = 0, which is the sign-sign update of
*A PRML Equalizer for Hard Disk Drives with Low Sensitivity to Sampling Phase
Variation*, section 2.2, equation (4). The two share the rest of the
pipeline. The step is mu = 2^-(12 + ``eq_mu``) in units of tap gain (a tap
of 256) per unit of the product e x.

``leak[i]`` is ``acc[i] >>> (eq_leak + 8)`` of the accumulator in clock t+3,
or 0 when ``eq_leak`` is 0, so leakage pulls each adapted tap toward zero
with a time constant of 2^(eq_leak + 8) updating clocks. The floor makes a
positive accumulator below 2^(eq_leak + 8) stop leaking, while a negative one
leaks to zero.

An error in clock t changes the taps in clock t+5. From the ADC port, a sample
in clock n reaches the slicer in clock n+6 and changes the taps in clock n+11,
and the first output filtered with them leaves in clock n+15.

Constrained taps
~~~~~~~~~~~~~~~~

The center tap C = (T - 1) / 2, rounded down (4 in the large build, 3 in the
small one), and the pair C-1 and C+1 around it never adapt and never leak.
The center tap is left to the gain loop, and the difference of the pair,
which sets the phase, is left to the timing loop, so the FIR does not fight
either. The zone's ``tap_init`` must place the main cursor on tap C, and then
the output of sample k carries the target level of bits
(a_{k-C+1}, a_{k-C}, a_{k-C-1}), newest first.

Saturation
~~~~~~~~~~

Every accumulator saturates at -2^23 and 2^23 - 1, so a tap sticks at -512 or
+511 and never wraps. An assertion checks on every tap that the accumulator
never moves against the sign of the applied change.

Freezes
~~~~~~~

The taps hold while ``glb.eq_freeze``, ``loop_ctl.hold``,
``loop_ctl.tap_hold`` or ``ta_active`` is high. ``loop_ctl.tap_hold`` is high
after SM1's window has closed without a hit until SM2 frames the sector
(see :doc:`acquisition`, section Tap hold after a missed SM1), because the
gap is known data only where SM1 has placed it. The gain, timing and
baseline loops do not see it. A lane whose output is marked in
``eq_erasure`` adds nothing to the gradient at any time. Two guards of their
own watch the data field.

The runaway guard counts decision errors, because decision errors can run LMS
away (*LMS Filter Adaptation in PRML Channels*, section 3). In clock t a lane
counts when ``eq_valid``, ``loop_ctl.data_field`` and not ``eq_erasure`` hold
and ``|eq_err| > eq_err_thresh``. The counts are registered (clock t+1),
summed over lanes (n, registered at the end of clock t+1) and then, in clock
t+2, with ``data_field`` and ``eq_valid`` delayed alongside:

::

   if not data_field:  window = 0, count = 0
   else if valid:      next = (window == 0 ? 0 : count) + n
                       count = next, window = (window + 1) mod 64
                       runaway is set if next > eq_err_limit

``runaway`` is written at the end of clock t+2 and clears in any clock with
``set_load`` or with ``loop_ctl.gate`` low. Windows are 64 valid clocks of the
data field. At the gate fall that ends a sector in which ``runaway`` was set,
the taps return to their saved values. Only the taps return, and the offset,
gain and timing loops keep the values they reached.

The tone guard freezes decision-directed adaptation while the decided levels
repeat, because a single-frequency pattern drives LMS toward a bandpass
response (*LMS Filter Adaptation in PRML Channels*, section 2.1). At the
operating SNR of 21 dB the slicer decides a few percent of the samples of a
tone wrongly, so the guard does not ask for every decision to repeat. It
counts, over a window of ``tone_window`` valid clocks of the data field, the
lane decisions that differ from the decision 8 samples earlier (a miss), and
judges each full window against two thresholds in units of 1/64 of the
window's ``tone_window`` x L decisions:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Use
   * - ``tone_window``
     - Window length in valid clocks of the data field (1 to 255). 0 turns
       the guard off.
   * - ``tone_miss``
     - The guard holds after a window whose misses are at most
       ``tone_miss``/64 of its decisions. 0 holds only after a window in
       which every decision repeats.
   * - ``tone_hyst``
     - The guard releases after a window whose misses exceed
       (``tone_miss`` + ``tone_hyst``)/64 of its decisions. A window between
       the two thresholds keeps the guard as it is. 0 gives no hysteresis, so
       the guard releases after the first window that would not hold it.

Periods 1, 2, 4 and 8 all divide 8, so one compare covers them, while a
tone whose period does not divide 8 (1/3 of the bit rate, say) is not held.
Random data on a three-level target repeats a decision 8 samples later with
probability 3/8, so it misses about 40/64 of its decisions, while a tone
misses only where the slicer decides wrongly. You should therefore set
``tone_miss`` well below 40 and ``tone_miss`` + ``tone_hyst`` above the miss
rate of the tones you expect. ``tone_window`` 32, ``tone_miss`` 20 and
``tone_hyst`` 12 are the recommended values, and the testbenches use them
wherever a zone does not set the thresholds.

The guard is a pipeline of five stages. The level history shifts and the
window counts only in valid clocks.

.. list-table::
   :header-rows: 1

   * - Clock
     - Step
   * - t
     - ``miss_l = eq_valid and (eq_level_l != level 8 samples earlier)``,
       registered with ``data_field`` and ``eq_valid``
   * - t+1
     - misses of each group of four lanes, registered
   * - t+2
     - ``n`` = misses of the clock, registered
   * - t+3
     - window position and count, below
   * - t+4
     - decision, below

::

   t+3: if not data_field or tone_window == 0:  pos = 0, count = 0
        else if valid:
          next  = (pos == 0 ? 0 : count) + n
          count = next
          if pos == win_last:  pos = 0, window_misses = next, done = 1
          else:                pos = pos + 1
   t+4: if not data_field or tone_window == 0:  held = 0
        else if done:
          if 64 window_misses <= hold_lim L:     held = 1
          else if 64 window_misses > rel_lim L:  held = 0
   tone = loop_ctl.data_field and tone_window != 0 and held
                                                (in the current clock)

``done`` is high for one clock after the last clock of a window, and
``data_field`` and ``valid`` are the values of clock t delayed alongside.
The limits are registered from the active set: ``win_last = tone_window - 1``
(8 bits) and ``hold_lim = tone_miss * tone_window`` one clock late, and
``rel_lim = (tone_miss + tone_hyst) * tone_window`` two clocks late, because
the sum and the product take a clock each. So ``tone`` rises or falls in
clock t+5 for a window whose last decision leaves the eq in clock t. Counting
the first data clock as 0, a tone that starts with the data field is held
from clock ``tone_window`` + 4, or from clock 2 ``tone_window`` + 4 if its
first window falls short. A tone that starts later is held no more than
2 ``tone_window`` + 4 clocks after its start, and release takes as long after
random data return.

The guard never acts on the preamble or the gap, because it needs the data
field. On random data at 21 dB it must never hold. ``make tone-guard`` runs
20 random sectors of each build at 21 dB through the closed-loop model with
the recommended values and measures the fraction of data clocks in which the
guard holds. It also gives the fewest misses that any window after the first
saw, to show the margin to ``tone_miss``.

.. list-table:: Tone guard on random data at 21 dB (``make tone-guard``)
   :header-rows: 1

   * - Build
     - Data clocks held
     - Fewest misses in a window
     - Target
   * - Large
     - 0 of 92,440
     - 33.2/64
     - 0
   * - Small
     - 0 of 184,760
     - 28.5/64
     - 0

The taps adapt on a tone only until the guard holds, and not at all from 5
clocks after that (the LMS latency) until it releases. On the 0.125, 0.375
and 0.25 tone sequence at 21 dB, with ``eq_mu_trk`` 8 and the recommended
values, an adapted tap must move by at most 2 tap units (128/64) from the
start of the data field to the end of the tones. The bound leaves room for
the LMS jitter of the up to 2 ``tone_window`` + 9 clocks that adapt at that
step before the taps freeze.

Tap carry-over
~~~~~~~~~~~~~~

The unit keeps ``saved[i]`` beside each accumulator. The first matching row
decides the next value at the end of clock t:

.. list-table::
   :header-rows: 1

   * - Condition in clock t
     - ``acc[i]``
     - ``saved[i]``
   * - ``set_load``
     - ``tap_init[i] * 2^14``
     - ``tap_init[i] * 2^14``
   * - ``loop_ctl.restore``, or a gate fall while ``runaway`` is set
     - ``saved[i]``
     - unchanged
   * - gate rise
     - update as above
     - ``acc[i]``
   * - otherwise
     - update as above
     - unchanged

An update is live in clock t+4 only if none of these three events (set load,
restore, runaway revert) came in any clock from its error clock t to t+4.

Pipelines and loop latencies
----------------------------

.. list-table::
   :header-rows: 1

   * - Path
     - Clocks
   * - ADC port to ``dfe_sample``
     - 2
   * - ``dfe_sample`` to eq outputs
     - 4
   * - ``eq_err`` to ``offset_acc``, to ``dfe_sample``
     - 4, 6
   * - ``eq_err`` to the taps, to the eq output they shape
     - 5, 9
   * - ADC port to the offset register, to the taps
     - 11, 11
   * - ADC port to ``ta_active``, ``ta_erase`` and the asperity pole code
     - 2
   * - ``eq_erasure`` to the ``eq_sample`` it marks
     - 0
   * - set to ``fe_pole``
     - 1
   * - set to slicer levels (as seen by the eq output)
     - 4

Converged error
---------------

``make equalization`` measures the converged output MSE on one sector of each
build at PW50/T 2.0 and 25 dB SNR, over the second half of the data field,
and compares it with the Wiener optimum for the same tap count. That optimum
is the least-squares FIR of T free taps (no tap is held and no output is
rounded) that SciPy solves on the same FIR input windows and target levels.
The run also checks that the RTL front end equals the model in every clock.

Because taps C-1, C and C+1 never adapt, the converged error can come close
to the optimum only if the zone's ``tap_init`` brings their shape. The
script therefore takes ``tap_init`` from the Wiener taps of a training sector
with its own seed and data at the same PW50/T and SNR, rounded to whole
codes, as a zone table for a real channel would be prepared. The measured
sector is never used to choose the taps.

.. list-table:: Converged MSE over the Wiener optimum (``make equalization``)
   :header-rows: 1

   * - Build
     - ``tap_init``
     - Converged MSE
     - Wiener MSE
     - Excess
     - Limit
   * - large
     - -6, 8, -17, -42, 173, -41, -18, 10, -8, 3
     - 4.613
     - 4.371
     - +0.23 dB
     - 0.5 dB
   * - small
     - 4, -12, -44, 175, -42, -16, 8, -5
     - 4.792
     - 4.525
     - +0.25 dB
     - 0.5 dB

``dv/model/eq_excess.py`` splits the excess on the model by removing one
effect at a time, in this order: output rounding and saturation (the MSE of
the unrounded FIR sum with the taps in use), tap motion (the taps in use
against their mean over the window), the mean taps against the best taps
with the three center taps held, tap quantization to 1/256, and the held
center taps against the free optimum. Leakage is off in this zone
(``eq_leak`` = 0), so it adds nothing. Figures are in dB over the Wiener MSE.

.. list-table:: Parts of the excess
   :header-rows: 1

   * - Part
     - Large, PR4 taps
     - Small, PR4 taps
     - Large, training taps
     - Small, training taps
   * - Output rounding and saturation
     - 0.08
     - 0.08
     - 0.08
     - 0.08
   * - Tap motion (LMS misadjustment)
     - 0.00
     - 0.00
     - 0.00
     - 0.00
   * - Mean taps off the held-center optimum
     - 0.00
     - 0.00
     - 0.06
     - 0.08
   * - Tap quantization
     - 0.00
     - 0.00
     - 0.00
     - 0.00
   * - Held center taps
     - 0.76
     - 0.60
     - 0.09
     - 0.09
   * - Total
     - 0.85
     - 0.67
     - 0.23
     - 0.25

With the textbook PR4 taps (-62, 197, -62 at the center) almost all of the
excess comes from the held center taps, whose side pair is deeper than the
channel wants. Note that the outer taps move by less than two codes over a
sector at ``eq_mu_trk`` = 12, so the adaptation contributes almost nothing to
either figure, and the figure rests on ``tap_init``.

Two readers
~~~~~~~~~~~

In a two-reader zone the converged MSE of the combined output must come
within 0.5 dB of the two-input Wiener optimum. That optimum is the
least-squares FIR of 2 T free taps, T on the primary's ``dfe_sample`` and T on
the delay line's secondary samples with the zone's ``rd_delay``, solved by
SciPy on the same windows and target levels as the model's outputs.

``make equalization-two-reader`` measures it on the large build in the
closed-loop model, on one sector at PW50/T 2.0 and 25 dB SNR per reader. The
channel is the two-reader generator's (see :doc:`verification`, section Two
readers) with 0.1 of one neighbour track in each reader and the secondary
8.375 bits ahead, so ``rd_delay`` is 8 and its FIR absorbs the remaining
0.375 bit. The RTL front end is not compared by this target.

The zone is prepared from a training sector with its own seed and data. It is
first read by the primary alone in a one-reader zone, which gives the
one-reader taps as in the one-reader figure and ``sec_amp_target`` as the
primary's mean absolute ``dfe_sample`` over the data field. It is then read
by both readers with those taps on the primary and 0 on the secondary, and
the two-input Wiener taps of that read, rounded to whole codes, become
``comb_tap_pri`` and ``comb_tap_sec``. ``sec_agc_shift`` is 8 and
``sec_ofs_shift`` is 9.

.. list-table:: Converged MSE of two readers (``make equalization-two-reader``, large build)
   :header-rows: 1

   * - Item
     - Value
   * - ``comb_tap_pri``
     - -4, 7, -17, -4, 61, -4, -16, 7, -2, -2
   * - ``comb_tap_sec``
     - 2, -5, 10, -35, 55, 38, -39, 17, -10, 5
   * - ``sec_amp_target``
     - 15
   * - Converged MSE
     - 2.225
   * - Two-input Wiener MSE
     - 2.090
   * - Excess
     - +0.27 dB
   * - Limit
     - 0.5 dB
   * - Wiener MSE of the primary alone, same samples
     - 5.632

The target is met. The crosstalk of the neighbour track is what the second
reader removes, so the primary alone on the same samples is 4.3 dB worse than
the combination. The same target also prints the optimum on the generator's
waveforms sampled once a bit without the ADC and the loops, for four sampling
phases, with the decision delay chosen freely.

.. list-table:: Wiener MSE on the generator's waveforms, 10 taps per reader
   :header-rows: 1

   * - Sampling phase
     - Both readers
     - Primary alone
   * - 0
     - 1.915
     - 3.370
   * - 0.25 bit
     - 2.093
     - 3.823
   * - 0.5 bit
     - 2.021
     - 5.407
   * - 0.75 bit
     - 1.847
     - 3.821

Unit test vectors
-----------------

The unit test ``eq`` runs both builds, one after the other (``DSG_LARGE``
and ``DSG_SMALL``), from vectors that ``dv/model/eq_vectors.py`` writes into the
folder given as ``+vec=<dir>``. Its model is ``dv/model/eq_model.py``, whose
entry point is ``run(cfg, sets, stimulus)``, returning one expected record per
clock. Every value is a decimal integer (negative values with a minus sign),
and fields are separated by single spaces.

``sets.txt`` holds one zone set per line, referenced by its line number from
0. Fields absent here are zero in the testbench.

::

   g0 g1 g2 eq_mu_acq eq_mu_trk eq_leak eq_gear eq_err_thresh eq_err_limit
   tone_window tone_miss tone_hyst eq_freeze tap_init[0] ... tap_init[9]

``stim_large.txt`` and ``stim_small.txt`` hold one line per clock from the
first clock after reset, with L lanes:

::

   set set_load gate start locked data_field hold restore tap_hold
   ta_active ta_erase dfe_valid erasure[0..L-1] sample[0..L-1]
   ref_valid[0..L-1] ref_level[0..L-1]

``exp_large.txt`` and ``exp_small.txt`` hold the matching line per clock:

::

   eq_valid erasure[0..L-1] eq_sample[0..L-1] eq_level[0..L-1]
   eq_err[0..L-1] acc[0..T-1] tone runaway

``ref_valid`` and ``ref_level`` of a line are the known levels of the eq
output of that clock. The testbench drives them one clock ahead, with
``read_gate`` high and ``ref_preamble`` low, and drives the rest of each
stimulus line in its clock. It compares ``eq_valid``,
every ``acc[i]`` and the two guard flags in every clock, and compares the sample fields only where
``eq_valid`` is 1. ``eq_err`` is compared in the same clock, after the
stimulus of that clock is applied. The vectors should cover both LMS modes,
saturation at both rails, the constrained taps, leakage, the gearshift, every
freeze (``loop_ctl.tap_hold`` among them), the tone guard's hold and release, restore, the runaway revert,
``set_load``, and erase spans from ``ta_erase`` with and without
``ta_active``, across clocks without a valid sample.

Directed checks
---------------

The unit test ``eq`` also runs, before the vectors, an identity equalizer (the
center tap at 256) on both builds with six targets, including asymmetric ones
and one whose largest term is g2. It checks that every output equals the input
delayed by C samples, that the level is the nearest target level by the tie
rule above (found by searching all eight ``target_level`` values), that the
error follows the known or decided level, and that ``eq_valid`` follows
``dfe_valid`` by four clocks.

The unit test ``dfe`` checks both builds for these, from the formulas of this
chapter: a = 0 gives exactly 2 x, two nonzero asymmetry coefficients, a
two-clock latency with random gaps in ``adc_valid``, the offset and sample
latency of one error pulse (4 and 6 clocks), removal of a DC step of 6 ADC
steps through a stand-in equalizer, hold, restore and ``set_load``, and two
asperities (a slow positive and a fast negative one) with detection on and off,
against a reference detector in the testbench that follows the state and pole
tables of this chapter, including a re-trip with pole steps in the gate and
pole steps after a gate fall.
