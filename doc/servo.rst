Servo demodulator
=================

``dsg_srv`` reads the servo wedges that interrupt every track. A wedge is
written at one frequency over the whole disk, so in the zone's channel clock
a servo bit spans between 4 and 16 samples, and rarely a whole number of
them. The unit therefore demodulates asynchronously. A numerically controlled
oscillator (NCO) gives every sample its position in the wedge, in servo bits,
and nothing in the front end is retimed. A DFT over the servo preamble and a
CORDIC give the preamble's amplitude and phase, and the phase places the
boundaries of the servo bits. Manchester symbols are then decided by
correlation with a template, the servo address mark (SAM) is searched, the
track and wedge numbers are decoded, and the four bursts are measured with
the same DFT and CORDIC. The result crosses to the host domain and appears
in registers and on a result port.

This chapter gives every computation of the unit exactly, so that you can
write a bit-exact model of it without the RTL. The format and ``srv_step``
travel with the active zone set, as the fields ``srv`` and ``srv_step`` of
``dsg_glb_t``. The integration of the unit also changed the read status word
(see :doc:`interface`, section Read stream).

Conventions
-----------

The conventions are those of the :doc:`equalizer` chapter. Clock t is the
interval between rising edges t and t+1, an input "in clock t" is the value
sampled at edge t+1, and a register written "at the end of clock t" holds its
new value in clock t+1. ``L`` is the lane count (8 or 4) and s the zone's
``srv_step``. ``a >>> n`` is an arithmetic right shift, ``a mod 2^n`` keeps
the n low bits, and ``a[h:l]`` is a bit field of a two's-complement value.
Every register of the unit resets to zero unless stated otherwise.

Wedge format
------------

.. list-table::
   :header-rows: 1

   * - Field
     - Servo bits
     - Content
   * - Servo preamble
     - ``srv_pre_len``, 32 to 256
     - 1, 1, 0, 0 repeated from its first bit
   * - SAM
     - 2 ``srv_sam_len``, 8 to 16 symbols
     - ``srv_sam``, symbol ``srv_sam_len`` - 1 first
   * - Track number
     - 2 ``srv_track_bits``, 1 to 24 symbols
     - Gray code, most significant symbol first
   * - Wedge number
     - 2 ``srv_wedge_bits``, 0 to 12 symbols
     - binary, most significant symbol first
   * - Gap, burst A, gap, burst B, gap, burst C, gap, burst D
     - ``srv_burst_gap`` before each burst, ``srv_burst_len`` each
     - each gap carries no transitions, and each burst 1, 1, 0, 0
       repeated; A and B half a track either side of the centre line, C and
       D shifted by half a track

Servo bits are NRZ, 1 written as +1. A Manchester symbol is two servo bits:
symbol 1 is written 1, 0 and symbol 0 is written 0, 1.

Unit structure
--------------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Module
     - Contents
   * - ``dsg_srv``
     - wedge control (gate rules, ``srv_hold``, ``srv_idle``), the phase
       of the preamble, the window and CORDIC multiplexers
   * - ``dsg_srv_nco``
     - NCO, lane positions, the delay line and the corrected positions
   * - ``dsg_srv_dft``
     - quarter-wave table, products, window flags and sums (one engine
       shared by the preamble and the bursts)
   * - ``dsg_srv_cordic``
     - vectoring CORDIC, pipelined, one input a clock
   * - ``dsg_srv_sym``
     - weak threshold, template correlation, symbol decisions, SAM search,
       Gray and binary decode
   * - ``dsg_srv_burst``
     - burst window bounds from the SAM, and the burst magnitudes
   * - ``dsg_srv_result``
     - result assembly and the hand-over to the result crossing

.. list-table:: Ports of ``dsg_srv``
   :header-rows: 1
   :widths: 20 8 22 50

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``, ``rst_n``
     - in
     - 1 each
     - channel clock and the channel core's reset
   * - ``fmt``, ``step``, ``set_valid``
     - in
     - ``dsg_srv_fmt_t``, 16, 1
     - format, ``srv_step`` and valid bit of the active set
   * - ``srv_gate``
     - in
     - 1
     - synchronized servo gate
   * - ``host_in_reset``
     - in
     - 1
     - high while the channel end of the crossings is in reset
   * - ``acq_idle``, ``wr_idle``
     - in
     - 1 each
     - idle registers of ``dsg_acq`` and ``dsg_wr``
   * - ``dfe_sample``, ``dfe_valid``
     - in
     - L x 8, 1
     - corrected samples of ``dsg_dfe``
   * - ``srv_hold``
     - out
     - 1
     - front-end hold, to ``dsg_agc``, ``dsg_tim``, ``dsg_dfe``, ``dsg_eq``,
       ``dsg_acq`` and ``dsg_wr``
   * - ``srv_idle``
     - out
     - 1
     - idle register, into ``chan_idle``
   * - ``res_send``, ``res``
     - out
     - 1, ``dsg_srv_result_t``
     - result to the crossing
   * - ``res_busy``
     - in
     - 1
     - the crossing still holds the previous result

Types and constants are in ``dsg_srv_pkg``: the format ``dsg_srv_fmt_t``
(every global field, the template table included), the result
``dsg_srv_result_t`` and the status ``dsg_srv_status_e``. The quarter-wave
table, the CORDIC angles and the default template are constants in
``dsg_srv_table_pkg``, which ``rtl/dsg_srv_table_gen.py`` generates from the
formulas of this chapter (``--check`` compares the committed package with
it).

Taking a wedge
--------------

The top level synchronizes ``servo_gate`` with ``dsg_gate_sync``, as it does
the read gate, and gives the unit the synchronized gate ``srv_gate``. The
unit registers it once more in its gate register ``srv_gate_reg`` and keeps
``gate_q``, the gate register of the previous clock. The servo stages of
the synchronizer, ``srv_gate_reg`` and ``gate_q`` all leave a reset at 1.
``srv_gate_reg`` and ``gate_q`` are also written 1 at the end of every clock
in which ``host_in_reset`` is high, which the top level drives while the
channel end of the crossings is in reset (``chan_xing_rst_n`` low). A gate
that is high when a channel or host reset ends, or that rises within two
clocks of its end, is therefore taken only after it has fallen and risen
again, whatever the zone set. The :doc:`interface` chapter, section Gates
after a reset, gives the rule from the pins.

The rise clock c0 is a clock in which the unit is idle, ``srv_gate_reg`` is
high and ``gate_q`` is low. With the gate rising at the port in clock 0, c0
is clock 3, or clock 4 when the synchronizer's first stage resolves late.
In c0 the unit:

* ignores the gate, with no result, if ``set.valid`` is low;
* refuses it if ``acq_idle`` or ``wr_idle`` is low in c0, which means that
  the read or write gate is high or a read or write sector is still being
  captured or written. The refused result is written at the end of c0;
* otherwise takes the wedge, and registers the format and ``srv_step`` of
  the active set at the end of c0. They stay fixed for the whole wedge.

The unit registers ``dfe_sample`` once more in its sample register, and
wedge clock j is clock c0 + j at that register. Sample k of the wedge is
lane l of the sample register in clock c0 + j (``dfe_sample`` of clock
c0 + j - 1), with k = L j + l. If the gate is placed on the first bit of
the servo preamble, sample 0 is the first preamble sample, because the gate
(synchronizer and gate register) and the samples (``dsg_dfe`` and the
sample register) both take three clocks. A late capture by the synchronizer
moves sample 0 one clock (L samples, at most 2 servo bits) into the
preamble. The
front end must deliver samples in every clock while the servo gate is high
(``adc_valid`` high), and the unit does not look at ``dfe_valid``.

Front end during a wedge
~~~~~~~~~~~~~~~~~~~~~~~~

``srv_hold`` is written at the end of clock t as ``srv_gate_reg(t) and
(taken(t) or srv_hold(t))``, so it is high from c0 + 1 up to and including
the first clock in which the gate register is low. In every clock with
``srv_hold`` high:

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Unit
     - Behaviour
   * - ``dsg_agc``
     - ``fe_gain`` is written with the set's ``srv_gain`` at the end of the
       clock, and the gain accumulator holds. When ``srv_hold`` falls,
       ``fe_gain`` returns to the accumulator's code in the next clock.
   * - ``dsg_tim``
     - the phase and frequency accumulators hold, so ``fe_phase`` holds.
   * - ``dsg_dfe``
     - ``offset_acc`` holds and ``offset_q`` is still subtracted. The
       asperity detector's state, ``fe_pole`` and the pole's step count,
       re-trip count and flags hold, so the detector neither detects nor
       releases, and a step back after a read gate's fall resumes where it
       stopped when ``srv_hold`` falls.
   * - ``dsg_eq``
     - the taps and every adaptation hold.

With c0 = 3 (gate and first sample at the ports in clock 0), ``fe_gain``
carries ``srv_gain`` from clock 5 and the first sample at that gain leaves
``dsg_dfe`` in clock 8, which is wedge clock 6. The samples of wedge clocks
0 to 5 are therefore at the previous gain, so ``srv_settle`` must cover six
wedge clocks (12 servo bits at 4 samples per servo bit in the large build,
6 in the small build) and the gate's placement error.

NCO and lane positions
----------------------

A position is unsigned, 28 bits, with 16 fraction bits, in servo bits, and
wraps modulo 2^28. The NCO register ``acc`` is written 0 at the end of c0 and
``acc + L s`` at the end of every later clock, so in clock c0 + 1 + j it
holds the position of lane 0 of wedge clock j (``L s`` is a shift). The
lane constants ``ls_l = l s`` for l = 0 to L-1 are registered at the end of
c0 from the active set's ``srv_step``, together with the step itself. The position of sample k is therefore exactly ``(k s) mod 2^28``,
and its servo bit is ``n = pos[27:16]``. No wedge that the format allows
reaches 4,096 servo bits before its result.

.. list-table:: Stages of the undelayed path
   :header-rows: 1
   :widths: 16 84

   * - Clock
     - Registers
   * - c + 1
     - ``x_l`` = lane l of the sample register in clock c, ``g`` = the gate
       bit of clock c, ``acc``
   * - c + 2
     - ``pos_l = (acc + ls_l) mod 2^28`` and ``x_l``, ``g``, into the DFT
       engine (preamble)

The gate bit ``g`` is the value that ``srv_hold`` takes at the end of clock c,
so it is low from the first clock in which ``srv_gate_reg`` is low to the end
of the wedge, and a gate that rises again within the wedge adds no samples.

The NCO does not follow the wedge's frequency. The wedge may differ from the
NCO by 200 ppm, and rounding ``srv_step`` to 16 fraction bits adds at most
2^-17 / s, which is 122 ppm at 16 samples per servo bit. Because the
preamble's phase places the servo bits, the error grows from the centre of
the DFT window, and at a servo bit d servo bits later it is at most
322 d / 10^6 servo bits. With burst D ending within 300 servo bits of the
DFT window's centre it stays under a tenth of a servo bit, and
``srv_burst_edge`` (at least 1) keeps it inside the burst.

DFT
---

One engine, ``dsg_srv_dft``, computes every window of the wedge in turn:
first the preamble on the undelayed samples and positions, then bursts A to D
on the delayed samples and corrected positions. A window is a range
[first, end) of servo bits. The engine takes the lanes' samples, positions
and gate bit of its input clock u and works in four stages.

Table and products
~~~~~~~~~~~~~~~~~~

The phase index of a sample is ``phi = pos[17:10]``, 256 steps to the tone's
period of 4 servo bits. The quarter-wave table holds 64 unsigned 8-bit
entries:

::

   S[i] = round(255 sin(2 pi (i + 0.5) / 256)),   i = 0 to 63

so each step stands for its centre. With ``qd = phi[7:6]`` and
``i = phi[5:0]``, ``sinv(phi)`` is ``S[i]``, ``S[63-i]``, ``-S[i]`` and
``-S[63-i]`` for ``qd`` = 0, 1, 2 and 3, and
``cosv(phi) = sinv((phi + 64) mod 256)``. The engine forms

::

   pi_l = win_l ? x_l * cosv(phi_l) : 0      (signed 16 bits)
   pq_l = win_l ? x_l * sinv(phi_l) : 0      (signed 16 bits)

where ``win_l`` is high when the lane's servo bit n lies in [first, end) and
the gate bit of the clock is high. ``|x S|`` is at most 32,640, so the
products never overflow.

Stages and sums
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Clock
     - Step, registered at the end of the clock
   * - u
     - ``win_l``, ``sinv``, ``cosv``, ``x_l``, the close and first flags
       are registered
   * - u + 1
     - the products
   * - u + 2
     - two levels of the adder tree (8 to 2 lanes, or 4 to 1)
   * - u + 3
     - the last level (large build) and the accumulation:
       ``I = (first ? 0 : I) + sum_i`` and the same for Q, 26 bits signed
   * - u + 4
     - I, Q and ``done`` are valid

The first flag marks the first clock of a window with a lane in it, and the
sums start from zero there. A window closes in the first clock u after it
opened in which lane 0 lies at or past ``end`` and the gate bit is high. That
clock adds nothing, and its ``done`` reaches the CORDIC with the sums in
clock u + 4. A window holds at most 64 servo bits of 16 samples, so
``|I|`` and ``|Q|`` stay below 2^25 and no sum saturates or rounds.

Preamble window
~~~~~~~~~~~~~~~

The preamble window is [``srv_settle``, ``srv_settle`` + ``srv_dft_len``) on
the undelayed positions, with u = c + 2. Its samples must all lie in the
preamble at the new gain, so ``srv_settle`` must cover six wedge clocks
(12 servo bits at 4 samples per servo bit in the large build, 6 in the
small build) and the gate's placement error. The registers refuse a
``srv_settle`` below 12. A gate that falls before the
window closes leaves the wedge with no amplitude and no phase. If the
preamble window closes in engine clock u_p, and c_p = u_p - 2 is the wedge
clock after the window's last clock, the preamble sums reach the CORDIC in
c_p + 6.

With amplitude A (in ``dfe_sample`` units) and N samples in the window, the
preamble's magnitude is about 1.6468 x 127.5 N A.

CORDIC
------

``dsg_srv_cordic`` works in vectoring mode and takes one (I, Q) pair in each
clock, with a 3-bit tag that says which window it belongs to. X and Y are
signed 28 bits and z is 20 bits in units of 2^-20 of a turn, wrapping modulo
2^20.

Pre-rotation, so that X is never negative:

.. list-table::
   :header-rows: 1

   * - Input
     - X, Y
     - z
   * - I >= 0
     - I, Q
     - 0
   * - I < 0, Q >= 0
     - Q, -I
     - 2^18 (a quarter turn)
   * - I < 0, Q < 0
     - -Q, I
     - -2^18

Iterations i = 0 to 15, with d = +1 if Y >= 0 and -1 otherwise (so Y = 0
counts as positive):

::

   X = X + d (Y >>> i)
   Y = Y - d (X >>> i)          (both from the values before the step)
   z = (z + d ATAN[i]) mod 2^20
   ATAN[i] = round(2^20 atan(2^-i) / (2 pi))
           = 131072, 77376, 40884, 20753, 10417, 5213, 2607, 1304,
             652, 326, 163, 81, 41, 20, 10, 5

The outputs are ``mag = X[26:0]`` after iteration 15, unsigned, with the
CORDIC gain K = 1.646760 left in it (firmware's ratios cancel it), and
``angle = ((z + 8) >>> 4) mod 2^16``, the angle of (I, Q) in 2^-16 of a turn.
X never decreases through the iterations, so ``mag`` is never negative, and
X and Y stay below 2^27 for inputs below 2^25.

The pre-rotation fixes every boundary. On the positive I axis (Q = 0,
I > 0) d is +1 in iteration 0, and the angle converges to 0 from above or
below within a few units. On the negative I axis (Q = 0, I < 0) the second
row applies and the angle ends near 2^15, which is the half turn modulo
2^16. On the Q axis (I = 0) the first row applies. I = Q = 0 gives
``mag = 0`` and the angle that the iterations leave (d is +1 throughout),
which the unit uses without a check.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Clock
     - Step
   * - v
     - I, Q, tag valid at the input
   * - v + 1
     - pre-rotation registered
   * - v + 2 to v + 17
     - iteration i registered at the end of clock v + 1 + i
   * - v + 18
     - ``mag``, ``angle`` and the tag valid

Each stage holds one 28-bit add per coordinate, which closes at 450 MHz.
One engine feeds the CORDIC and finishes one window at a time, and a window
closes only in a clock after its last sample. Two closes are therefore at
least ``(srv_burst_len + srv_burst_gap) / 2``, so 8, clocks apart, and the
CORDIC never gets two inputs in one clock.

Servo bit boundaries
--------------------

The tone's angle places the servo bits. For the Lorentzian servo channel the
readback of a 1, 1, 0, 0 group peaks at the group's first bit boundary, so
the DFT's angle a, times 4 servo bits a turn, is the position of a group's
start modulo 4. ``srv_phase_ofs`` is the angle of the group start for the
channel in use (0 for the Lorentzian default). In clock c_p + 24, when the
preamble's CORDIC output is valid, the unit registers

::

   beta  = sext16((angle - srv_phase_ofs) mod 2^16) * 4    (signed, 16 fraction bits)

where ``sext16`` reads the 16-bit difference as two's complement, so
``beta`` lies in [-2, 2) servo bits, the correction nearest to zero that
places a group start on a multiple of 4. In the next clock the unit forms the
lane offsets ``off_l = (ls_l - beta) mod 2^28``, which are valid from clock
c_p + 26. The corrected position of a sample is ``qpos = (pos - beta) mod
2^28``, so the servo bits of the wedge begin at integer ``qpos`` and every
group of the tone begins at a multiple of 4. The SAM search relies on this
(see `SAM search`_). Nothing is divided.

Delay line
----------

The phase is known only 26 clocks after the wedge clock c_p, which in the
large build at 4 samples per servo bit is 52 servo bits. The samples that
feed the symbol and burst stages therefore pass through a delay line of
``SRV_DELAY`` = 26 clocks. It holds, for each clock, ``x_l`` of every lane,
``acc`` and the gate bit g of stage c + 1, so the output in clock
e = c + 27 carries wedge clock c - c0 with its own gate. The lane positions
are formed after the delay:

::

   qpos_l = (acc + off_l) mod 2^28      registered at the end of clock e

The samples of wedge clock c_p - 1, the last one in the preamble window,
reach this adder in clock c_p + 26, the first clock in which ``off_l`` is
valid. Every sample after the window is therefore placed with the phase,
and the fixed DFT-to-phase latency costs no preamble.

The gate's fall is delayed with the samples. The symbol and burst stages,
the SAM search and the gate-drop rule all see the delayed gate, so a
decision is never based on a sample that the gate did not cover.

The shortest preamble
~~~~~~~~~~~~~~~~~~~~~

The symbol path begins with wedge clock c_p - 1, whose lane 0 lies less
than 2 servo bits (one clock) before the window's end, and drops the symbol
that holds that lane. The phase moves a corrected position by less than 2
servo bits either way, so that lane lies before the window's end + 2 in
corrected positions. Symbols begin at positions of one parity, and every
symbol that starts 2 servo bits or more after the window is therefore
decided. The earliest SAM candidate begins at
P - 4 K (see `SAM search`_), so a format needs

::

   srv_pre_len >= srv_settle + srv_dft_len + 4 K + 2
   K = floor((srv_sam_window + 2) / 4)

The 2 servo bits are all that the DFT-to-phase latency still costs. The
registers do not check this rule. If you break it, the first candidates are
never evaluated, and a SAM that lies at one of them is missed.

``srv_sam_window`` must cover the gate's placement error and one clock of
the synchronizer (L s servo bits, 2 at 4 samples per servo bit in the large
build). The delay line exists for the large build at 0.9 Gb/s, 4 samples
and so 2 servo bits a clock, with ``srv_pre_len`` 32. There
``srv_settle`` 12, ``srv_dft_len`` 12 and ``srv_sam_window`` 5 (K = 1, a
gate placed to within 3 servo bits) fit, because 12 + 12 + 4 + 2 = 30.
Without the delay line the phase would come 52 servo bits after the window,
after half of an 8-symbol SAM had passed.

Symbols
-------

``dsg_srv_sym`` decides symbols at one alignment, a = ``srv_pre_len`` mod 2,
so that the SAM's first symbol begins on a symbol boundary. Symbol m covers
servo bits 2 m + a and 2 m + a + 1 of the corrected positions. For lane l,
with ``r = (qpos_l - a 2^16) mod 2^28``, the symbol index is ``r[27:17]``
and the template index, the position within the symbol in 32 steps, is
``t = r[16:12]``.

The template is 32 signed 8-bit entries ``srv_template[t]``, the expected
readback of symbol 1 at the centre of step t. The product is
``x_l * srv_template[t]`` (signed 16 bits), and a symbol's sum is the sum of
the products of its samples (signed 21 bits, at most 32 samples). Symbol 1 is
decided when the sum is greater than zero, and a zero sum decides 0.

A symbol is complete in the clock that holds the first sample past its end.
A clock spans at most 2 servo bits, so at most one symbol completes a clock,
and the lanes of a clock split into the symbol of lane 0 and at most one
next symbol.

.. list-table:: Stages of the symbol path, from delay output clock e
   :header-rows: 1
   :widths: 16 84

   * - Clock
     - Step, registered at the end of the clock
   * - e
     - ``qpos_l``
   * - e + 1
     - template entries and the next-symbol flags
   * - e + 2
     - products
   * - e + 3
     - two tree levels, the symbol of lane 0 and the next symbol apart
   * - e + 4
     - last level and accumulation, giving the completed symbol's sum
   * - e + 5
     - decision, weak flag and symbol index (valid in e + 6)
   * - e + 6
     - SAM comparison and partial error counts
   * - e + 7
     - error counts against ``srv_sam_tol`` and the candidate's place
   * - e + 8
     - SAM found or missed (valid in e + 9)
   * - e + 9
     - the field decoder takes the decision, three clocks after it was
       valid, so that the SAM is known first
   * - e + 10
     - a field whose last symbol was taken in e + 9 is valid

In the first delayed clock of the symbol path, e_0 = c_p + 26, the symbol
that holds lane 0 is dropped, because part of it came before the phase.
Decisions begin with the next symbol.

Weak symbols
~~~~~~~~~~~~

A symbol whose sum is small against the preamble's amplitude is weak. The
weak threshold of a wedge is

::

   thr = (amp * srv_weak) >> 16

where ``amp`` is the preamble magnitude (27 bits, the result's ``amp``
field) and ``srv_weak`` the 12-bit register field, so ``thr`` is unsigned
and below 2^23. A symbol is weak when ``-thr < sum < thr``. With
``srv_weak`` 0 no symbol is weak.

The threshold is formed once a wedge, from the amplitude that is valid from
clock c_p + 25:

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Clock
     - Step, registered at the end of the clock
   * - e_0 + 1
     - the six products of ``amp[8:0]``, ``amp[17:9]`` and ``amp[26:18]``
       with ``srv_weak[5:0]`` and ``srv_weak[11:6]``
   * - e_0 + 2
     - the three products of each part of ``amp`` with ``srv_weak``
   * - e_0 + 3
     - ``thr``, the sum of the three products at their places shifted right
       by 16
   * - e_0 + 4
     - ``-thr`` (``thr`` and ``-thr`` valid from e_0 + 5)

The first decision is formed in clock e_0 + 6 at the earliest, so every
decision of the wedge sees the wedge's own threshold.

At alignment a every symbol of the preamble covers a pair 1, 1 or 0, 0,
which correlates to almost nothing with the template, so it is weak when
``srv_weak`` suits the template and ``srv_dft_len``.

SAM search
~~~~~~~~~~

The SAM is expected at servo bit P = ``srv_pre_len`` of the corrected
positions. The positions are counted from the gate, and the phase places
them on the tone, whose period is 4 servo bits. A gate placed e servo bits
off therefore puts the SAM the whole number of tone periods nearest to e
from P, and never a fraction of a period. A gate error of up to
``srv_sam_window`` servo bits moves the SAM by up to
``srv_sam_window`` + 2 servo bits, so the search looks only at the
2 K + 1 places

::

   b = P + 4 k,   k an integer,   |k| <= K = floor((srv_sam_window + 2) / 4)

The other alignment is never searched. There a symbol written inverted reads
as the symbol one servo bit later, and the tone reads as alternating
symbols.

After each decision, the last ``srv_sam_len`` decisions are compared with
``srv_sam``: decision m - ``srv_sam_len`` + 1 + i with pattern bit
``srv_sam_len`` - 1 - i, for i = 0 to ``srv_sam_len`` - 1. This candidate's
first servo bit is b = 2 (m - ``srv_sam_len`` + 1) + a, and the candidate is
evaluated only when all its symbols were decided in this wedge. Its errors
are the symbols that are weak or differ from the pattern bit. A weak symbol
counts as one error whatever its sign, so a candidate that overlaps the
preamble by more than ``srv_sam_tol`` symbols cannot hit.

An evaluated candidate hits when b is one of the places above and its errors
are at most ``srv_sam_tol``. At most one candidate is evaluated a clock, and
the first hit ends the search with the SAM found. The first evaluated
candidate with b >= P + 4 K that does not hit ends the search with the SAM
missed, if no hit came before it. With a format that keeps the rule of `The
shortest preamble`_ this is the candidate at P + 4 K. If the last symbol of
the deciding candidate completes in delayed clock e, the SAM is found or
missed in clock e + 9, and a miss ends the wedge with ``SRV_SAM_MISSED``.
The result's ``sam_pos`` is b of the found candidate, in servo bits from the
gate.

The SAM compared with its own shift by 2 k symbols overlaps it in
``srv_sam_len`` - 2 k symbols. The format registers therefore refuse a
window, length and tolerance for which that overlap cannot carry
2 ``srv_sam_tol`` + 1 mismatches at every shift of the search (see
:doc:`interface`, section Servo registers). The rule does not choose the
pattern. The default SAM, tolerance, window and ``srv_weak`` are chosen
against the SAM shifted by whole symbols, inverted and shifted, overlapping
the preamble or random track numbers, damaged beyond ``srv_sam_tol`` at its
own place, and read with ``srv_phase_ofs`` off by one and by two servo bits.
If you load your own SAM, check it against the same cases.

The defaults are ``srv_sam`` 0x0F31 (16 symbols, written 0000111100110001),
``srv_sam_tol`` 1, ``srv_sam_window`` 8 and ``srv_weak`` 1024.
``make servo-defaults`` chooses them and writes them to
``dv/model/srv_defaults.py``. No SAM of 8 to 15 symbols keeps two or more
errors at every wrong place with window 8 and tolerance 1, so the default is
16 symbols long. The run estimates, from the symbol sums of the bit-exact
model's noiseless wedge with Gaussian noise on each sum at 21 dB, the chance
per wedge of each outcome below. Both builds give the same figures.

.. list-table:: Chance per wedge at 21 dB (``make servo-defaults``)
   :header-rows: 1

   * - Case
     - 4 samples per servo bit
     - 16/3
     - 8
     - 16
   * - SAM missed at its place
     - 1.6e-7
     - 1.5e-10
     - 1.7e-17
     - below 1e-30
   * - Wrong place taken with an OK status: SAM as written, inverted, damaged
       beyond ``srv_sam_tol``, or ``srv_phase_ofs`` off by one or two servo
       bits
     - below 1e-30
     - below 1e-30
     - below 1e-30
     - below 1e-30
   * - Wrong place taken with an OK status: inverted SAM read with
       ``srv_phase_ofs`` one servo bit high
     - 4.3e-8
     - below 1e-30
     - below 1e-30
     - below 1e-30

Track and wedge numbers
~~~~~~~~~~~~~~~~~~~~~~~

The symbols that follow the SAM are the track field (``srv_track_bits``
symbols) and then the wedge field (``srv_wedge_bits``). Each takes the
symbol's decision, 1 when its sum is greater than zero, whether or not the
symbol is weak. The track's Gray symbols g_0, g_1, ... decode as they
arrive:

::

   bit_0 = g_0
   bit_i = bit_(i-1) xor g_i
   track = sum of bit_i 2^(srv_track_bits - 1 - i)

The wedge number is binary, most significant symbol first. Each field is
valid in the clock after its last symbol reaches the decoder. With
``srv_wedge_bits`` 0, the wedge field is empty and is valid, with the value
0, in the same clock as the track number.
Between two tracks the head reads a mix of both, and the Gray code, whose
neighbours differ in one symbol, makes the track one of the two.

Bursts
------

``dsg_srv_burst`` places the bursts from the SAM's first servo bit b:

::

   start_A = b + 2 srv_sam_len + 2 srv_track_bits + 2 srv_wedge_bits
             + srv_burst_gap
   start_(k+1) = start_k + srv_burst_len + srv_burst_gap

The window of burst k is [start_k + ``srv_burst_edge``,
start_k + ``srv_burst_len`` - ``srv_burst_edge``) on the corrected
positions, with engine clock u = e + 1. The windows are set from the SAM
register, so if the SAM was completed in delayed clock e_s the engine sees
the samples of delayed clocks e_s + 9 onwards. The four windows are served in
order, the engine moving to the next window at the end of the clock that
closes one. Because burst A's samples up to 18 servo bits after the SAM's
end may come before the windows are set, its window must begin at least 20
servo bits after the SAM ends:

::

   2 srv_track_bits + 2 srv_wedge_bits + srv_burst_gap + srv_burst_edge >= 20

A format that breaks this rule loses the samples of burst A's window that
came before the windows were set, and burst A reads low.

Each window's sums go to the CORDIC with the tag of the burst, and the
magnitude is the burst's value. Firmware forms the position error signal
from them, (A - B) / (A + B) and (C - D) / (C + D).

Ending a wedge
--------------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Event
     - Result
   * - the gate is refused
     - written at the end of c0, status ``SRV_REFUSED``, no field valid
   * - burst D's magnitude leaves the CORDIC in clock v + 18
     - written at the end of that clock, status ``SRV_OK``, every field
       valid
   * - the SAM is missed (in clock e + 9 of the search)
     - written at the end of that clock, status ``SRV_SAM_MISSED``, only
       the preamble amplitude valid
   * - the delayed gate is first low in clock e_f, before burst D's window
       has closed
     - written at the end of clock e_f + 22, status ``SRV_GATE_DROP``,
       with every field completed before the fall

At a gate drop, a symbol or window counts only if it was completed in a clock
whose delayed gate bit was high. From the first clock whose delayed gate bit
is low, nothing opens and no symbol is decided, even if the gate rises again
before the result is written. The 22 clocks let a window that closed just
before the fall finish in the CORDIC. The preamble amplitude is valid if its
window closed, and the other fields as they were completed. A gate that
falls after burst D's window has closed is not a drop. A window closes in an
engine clock u = e + 1, so burst D's window has closed before the fall if it
closed in an engine clock up to and including e_f, and such a wedge ends with
``SRV_OK``. e_f counts only delayed clocks that carry wedge clock 0 or a later
one. The first of the events in the table ends the wedge, so a SAM missed
before e_f + 22 gives ``SRV_SAM_MISSED``.

The unit then waits until its result has been handed to the crossing and the
gate register is low before it is idle again. It is idle from the clock
after the one in which ``res_send`` is high, or after the first later clock
in which ``srv_gate_reg`` is low. ``srv_idle`` is a register written from
the next state and from the value that ``srv_gate_reg`` takes at the same
edge (``srv_gate``, or 1 while ``host_in_reset`` is high), so it is high in
exactly the clocks in which the unit is idle and ``srv_gate_reg`` is low.
It leaves a reset low while ``srv_gate_reg`` leaves it high, so the rule
holds in the first clock after a reset too.

Results
-------

.. list-table:: ``dsg_srv_result_t``
   :header-rows: 1
   :widths: 18 10 72

   * - Field
     - Bits
     - Content
   * - ``reader``
     - 1
     - the reader whose samples were demodulated, the primary of the active
       set (0 with one reader, see :doc:`two_reader`)
   * - ``status``
     - 3
     - ``dsg_srv_status_e`` (below)
   * - ``valid``
     - 8
     - one bit each: amplitude, SAM, track, wedge, bursts A to D
   * - ``sam_pos``
     - 12
     - b, the SAM's first servo bit from the gate
   * - ``track``
     - 24
     - track number
   * - ``wedge``
     - 12
     - wedge number
   * - ``burst``
     - 4 x 27
     - burst magnitudes, A first
   * - ``amp``
     - 27
     - preamble magnitude

A field that is not valid is 0. ``reader`` is the most significant field, and
it is set in every result, a refused one included.

.. list-table:: Status
   :header-rows: 1

   * - Code
     - Name
     - Meaning
   * - 0
     - ``SRV_OK``
     - every field decoded
   * - 1
     - ``SRV_REFUSED``
     - the gate rose while a read or write gate was up or a sector was in
       progress, and the data sector went on
   * - 2
     - ``SRV_SAM_MISSED``
     - no SAM within the window
   * - 3
     - ``SRV_GATE_DROP``
     - the gate fell before burst D's window closed

``dsg_srv_result`` holds the result until ``dsg_cdc_bundle`` is free and
sends it in the next clock. ``res_send`` is a register, high in the clock
after a clock in which a result is written or still held and ``res_busy`` is
low, and the result is handed to the crossing in the clock with ``res_send``
high. The register keeps every path from the ``res_busy`` input to the
``res_send`` output outside the unit. The host side writes the servo result
registers, sets ``INT_STATUS`` bits 7 and (for any status but ``SRV_OK``)
8, increments ``SRV_COUNT``, and raises ``srv_valid`` for one host clock with
``srv_result`` stable from that clock until the next result. Every gate that
is taken gives exactly one result, in gate order. A gate that rises before
the previous result has been sent is not taken, so keep the servo gate low
for at least 64 channel clocks between wedges, which covers a round trip of
the crossing.

Pipeline
--------

With the servo gate and the first preamble sample at the ports in clock 0 and
an early capture by the synchronizer (a late one adds a clock to every row).
Wedge clock c is clock c0 + c at the sample register:

.. list-table::
   :header-rows: 1
   :widths: 50 20 30

   * - Step
     - Clock
     - Relative to
   * - ``srv_gate`` high
     - 2
     - port
   * - ``srv_gate_reg`` high, rise clock c0
     - 3
     - port
   * - ``srv_hold`` high; a refused result
     - 4
     - port
   * - ``fe_gain`` at ``srv_gain``
     - 5
     - port
   * - first sample at ``srv_gain`` on ``dfe_sample``
     - 8 (wedge clock 6)
     - port
   * - lane positions into the engine
     - c + 2
     - wedge clock c
   * - preamble sums at the CORDIC
     - c_p + 6
     - clock c_p after the window
   * - preamble ``mag`` and ``angle``
     - c_p + 24
     - c_p
   * - ``beta``, lane offsets
     - c_p + 25, c_p + 26
     - c_p
   * - delay line output
     - c + 27
     - wedge clock c
   * - symbol decided
     - c + 33
     - clock c of the first sample past it
   * - SAM found or missed
     - c + 36
     - clock c of the first sample past the SAM
   * - track or wedge number valid
     - c + 37
     - clock c of the first sample past the field
   * - burst magnitude
     - c + 50
     - clock c of lane 0 first past the window
   * - result sent (burst D, bundle free)
     - c + 51
     - same
   * - ``srv_valid`` and the result registers
     - 3 to 5 host clocks
     - after the channel clock of the send

The fixed DFT-to-phase latency is 26 clocks, from the wedge clock after the
preamble window (c_p) to the first use of the lane offsets, and the delay
line is 26 clocks long.

Gates that meet
---------------

Servo and data never overlap on the disk, so the gates are exclusive.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Case
     - Outcome
   * - Servo gate rises while the read or write gate is high or a read or
       write sector is in progress
     - refused, with a result of status ``SRV_REFUSED``; the data sector
       goes on
   * - Servo gate and a data gate rise in the same clock
     - the servo gate is refused and the data gate is taken
   * - Read gate rises while ``srv_hold`` is high
     - a record with no data, reason ``END_SERVO``
   * - Write gate rises while ``srv_hold`` is high
     - refused by the write path: ``refused`` status and interrupt, no word
       taken. The controller must repeat the refused gate for the same
       sector before it moves on
   * - Servo gate falls before burst D's window has closed
     - ``SRV_GATE_DROP`` with the fields completed so far
   * - Zone set commit during a wedge
     - waits, because ``chan_idle`` also needs ``srv_idle``
   * - Servo gate rises while the set is not valid
     - ignored, no result
   * - Channel reset
     - a wedge in progress is dropped without a result, and a result still
       in the crossing is lost. A gate that is high when the reset ends, or
       rises within two clocks of its end, is ignored until it has fallen
       and risen again
   * - Host reset
     - the same, with the gate registers held at 1 until the crossings are
       released, and the gate is also ignored until a zone set is loaded. A
       result that the host side has not yet taken is discarded, so no stale
       result appears on ``srv_result``

The read sequencer and the write path apply these rules in the clock in
which their gate registers rise. Every gate takes the same three clocks from
its pin to the gate register of its unit, so gates that rise at the pins in
the same clock rise at the units in the same clock, unless a synchronizer
resolves late. A data gate that rises in c0 or
earlier makes the unit refuse the servo gate. One that rises from c0 + 1 up
to and including the first clock in which the synchronized servo gate is low
finds ``srv_hold`` high and is refused. A data gate that rises after that
clock is taken as usual, even while the unit is still working on the
wedge's delayed samples. A read gate refused during a wedge keeps the
reasons that come first in every case: ``END_ABORTED`` when the write gate
is also high, and ``END_NO_ZONE`` when a commit is pending. A refused write
gate is handled as one refused for a pending commit, so the write path
writes its ``refused`` status at the end of the rise clock and waits for the
gate to fall.

Default template
----------------

The template's reset value is the expected readback of symbol 1 on a
Lorentzian channel with PW50 of half a servo bit, averaged over the
neighbouring symbols and with its mean removed. With
h(u) = 1 / (1 + (2 u / 0.5)^2), u in servo bits from the symbol's start,

::

   r(u)   = h(u) / 2 - h(u - 1) + h(u - 2) / 2
   r_t    = r((t + 0.5) / 16),   t = 0 to 31
   d_t    = r_t - mean(r_0 .. r_31)
   tpl[t] = round(127 d_t / max |d_t|)

which gives 96, 86, 72, 57, 45, 34, 24, 15, 6, -5, -19, -36, -57, -83,
-109, -127 for t = 0 to 15 and the same values in reverse order for t = 16
to 31. The half weights at u = 0 and u = 2 are the transitions that the
neighbours write one time in two. Load your own table when the servo
channel differs, and set ``srv_phase_ofs`` to match (a quarter turn,
16,384, when the readback of a 1, 1, 0, 0 group peaks in the middle of
its first 1).

Registers
---------

The servo format registers, ``SRV_STEP`` and the template are
taken with the global settings at every commit, so a change takes effect at
the next ``ZONE_SEL`` write. The register map, every field's range and the
rule that ``SRV_SAM`` checks are in :doc:`interface`, section Servo
registers. The rule of `The shortest preamble`_ ties fields of two registers
and is not checked, so keep it when you write ``SRV_PRE`` or ``SRV_SAM``.

Assertions
----------

* ``dsg_srv``: every taken gate gives exactly one result; ``dfe_valid`` is
  high in every clock of a taken wedge while the gate is high; ``srv_hold`` is
  high only after a taken gate; the format and step never change during a
  wedge; ``srv_idle`` is low in every clock with ``srv_hold``; the gate
  register and ``gate_q`` are 1 in the clock after one with
  ``host_in_reset`` high.
* ``dsg_srv_dft``: ``done`` never comes in two consecutive clocks; a window
  never holds a sample outside [first, end).
* ``dsg_srv_cordic``: X never decreases through the iterations and never
  leaves 28 bits.
* ``dsg_srv_sym``: at most one symbol completes a clock; at most one SAM
  decision per wedge; a SAM is found only at a place ``b = P + 4 k`` with
  ``|k| <= K``; a weak symbol never counts as a match in the SAM compare; the
  threshold is valid before the first decision; the fields decode only after
  a SAM.
* ``dsg_regs_srv``: the format registers never hold a SAM length, window and
  tolerance outside the rule of ``SRV_SAM``.
* ``dsg_srv_result``: a result is sent only while the bundle is not busy.
