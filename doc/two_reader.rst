Two-reader combining
====================

The large build reads with two readers on one slider, for two-dimensional
magnetic recording. Each reader has its own analog front end and ADC, and
both ADCs sample on one clock at one phase. The block therefore takes one
sample bus per reader, gives one phase code to both front ends, and gives a
gain code and a pole code to each. The configuration field ``readers`` sets
the count (2 in the large build, 1 in the small build). Every reader-indexed
port has that size, while the register map and the header are the same in
both builds, and a one-reader build reads every two-reader field as 0.

This chapter adds to the :doc:`equalizer` and :doc:`acquisition` chapters,
whose rules hold unchanged for a one-reader zone. It uses their
conventions (clock t, ``L`` lanes, ``T`` taps, ``a >>> n``, ``sat_W``).

Modes and roles
---------------

The zone bit ``two_reader`` chooses the mode and the zone bit ``primary``
names the primary reader (0 or 1). Firmware makes the lagging reader, the one
that a bit passes last, the primary, so only the secondary's samples are
delayed. The other reader is the secondary.

With ``two_reader`` clear, the block reads from the primary reader exactly as
the one-reader channel does, bit for bit, whichever reader that is. The
secondary's path is held: its gain code is the zone's ``sec_gain_init``, its
pole code is the zone's ``pole_code``, its offset stays 0, its asperity
detector has no effect, and nothing of its samples reaches the equalizer,
the loops or the servo demodulator.

With ``two_reader`` set, the equalizer filters both readers and sums the two
FIR outputs of each lane before the slicer, so there is one equalized stream,
one slicer error and one decided level per lane, and ``dsg_acq``, the buffer
and the back end see one stream as before.

Everything that belongs to a physical reader stays with it whatever its role:
its port register, its ``dsg_dfe`` (offset state, asperity detector and pole
code), its tone correlator and its gain code. The roles are applied after the
DFEs, where a selection that changes only with the active set feeds one
reader's corrected samples into the primary path and the other's into the
secondary path, and hands each loop the error of the role that its reader
has. Zone fields named for a role apply to whichever reader has that role.

.. list-table:: What each role takes from the zone
   :header-rows: 1
   :widths: 30 35 35

   * - Item
     - Primary
     - Secondary
   * - Asymmetry coefficient
     - ``asym_a``
     - ``sec_asym_a``
   * - Gain code loaded by a commit
     - ``gain_init``
     - ``sec_gain_init``
   * - Taps loaded by a commit (two-reader zone)
     - ``comb_tap_pri``
     - ``comb_tap_sec``
   * - Taps loaded by a commit (one-reader zone)
     - ``tap_init``
     - 0
   * - Asperity thresholds and pole codes
     - the zone's
     - the zone's
   * - Servo demodulator input
     - yes
     - no

Loops of both modes
-------------------

Two loops that adapt on one error along one direction drift against each
other, so every loop has an error of its own:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Loop
     - Error
   * - Timing
     - Mueller-Muller on the combined output, one phase code for both
       readers
   * - Primary gain
     - combined slicer error times the sign of the decided level
   * - Primary offset
     - mean combined slicer error
   * - Secondary gain
     - one step from its own tone amplitude at the start, then its mean
       absolute corrected sample against ``sec_amp_target``
   * - Secondary offset
     - mean of its own corrected samples
   * - Taps of both readers
     - h_r(k+1) = h_r(k) - mu e(k) x_r(k), with the combined error

The secondary's scale within the combination is set by its taps, so a
decision-directed loop on its gain would fight them and it has none.

Delay line
----------

The secondary's corrected samples and their erasure flags pass through a
delay line of D = ``rd_delay`` bits (0 to 15). With q = D >>> log2(L) and
r = D mod L, lane l of clock t carries

::

   l >= r:  lane l - r of the secondary's dfe output of clock t - q
   l <  r:  lane l - r + L of the secondary's dfe output of clock t - q - 1

so sample k of the delayed stream is sample k - D of the secondary's own
stream. The line is made of whole-clock registers and a lane rotation across
two consecutive words. It adds no clock beyond D bits, and a sample that the
line takes from before the first clock after a reset is 0. The history
registers shift only in clocks with ``dfe_valid`` high, like the FIR's own
history. The fraction of a bit that remains after D whole bits is absorbed by
the secondary's FIR. In a one-reader zone the equalizer's secondary input is
0 and its erasure flags are 0.

Equalizer
---------

Each reader r has T tap accumulators, ``acc_p[i]`` for the primary and
``acc_s[i]`` for the secondary, with the width, fraction and tap value
``h = acc >>> 14`` of the :doc:`equalizer` chapter, section FIR. For sample k
taken in clock m,

::

   y_k = 128 + sum over i of h_p[i] * xp_{k-i} + sum over i of h_s[i] * xs_{k-i}

where xp is the primary path's ``dfe_sample`` and xs is the delayed
secondary input. The 2 T products of a lane are summed in a carry-save tree
with one final adder, which keeps the FIR's stage table unchanged (products in
clock m, the first sum in m+1, y_k in m+2, the slicer in m+3 and the outputs
in m+4). Saturation, slicer, slicer error, freezes, guards and latencies are
those of the :doc:`equalizer` chapter. The large build sums a one-reader zone
in the same tree, with the secondary's products at zero, and the small build
keeps the groups of four of that chapter. The equalizer acts on
``fallback_start`` and ``fallback`` only in a two-reader zone, so a one-reader
zone reads as before whatever these inputs carry.

Every tap of both readers adapts with the combined error:

::

   p_p[i][l] = e_l * xp_{k_l - i}        p_s[i][l] = e_l * xs_{k_l - i}

and the rest of the pipeline (lane sums, ``u[i] = (g[i] * 2^10) >>> mu``,
``leak[i]`` and ``sat_24``) is applied to each accumulator alike. The
primary's constrained taps (C and C +- 1) neither adapt nor leak, as in a
one-reader zone. The secondary has no constrained tap, because its taps must
form the fractional delay that D leaves, so every secondary tap adapts and
leaks. A secondary update is live only in a two-reader zone and when no
fallback is in force (below), besides the one-reader rules. Both conditions
are taken in the error clock, with the enable. The sign-sign
product of the small build would apply to both readers alike, but the small
build has one reader.

Carry-over follows the :doc:`equalizer` chapter, section Tap carry-over, for
both sets, with these loads:

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - Condition in clock t
     - ``acc_p[i]``, ``saved_p[i]``
     - ``acc_s[i]``, ``saved_s[i]``
   * - ``set_load``, two-reader zone
     - ``comb_tap_pri[i] * 2^14``
     - ``comb_tap_sec[i] * 2^14``
   * - ``set_load``, one-reader zone
     - ``tap_init[i] * 2^14``
     - 0
   * - fallback start (below)
     - ``acc_p = tap_init[i] * 2^14``, ``saved_p`` unchanged
     - ``acc_s = 0``, ``saved_s`` unchanged
   * - gate fall with ``fallback`` set
     - ``acc_p = saved_p``
     - ``acc_s = saved_s``

The set load, restore and runaway rows keep their priority above these. A
fallback start and the restore at a gate fall with ``fallback`` set also end
every update in flight, as a set load does, so no update of the fallback
sector reaches the restored taps. Between
commits the taps carry over from sector to sector, so a two-reader read
starts from the combination's taps or from those that the zone's last
two-reader sector ended with.

Start, wait and lock
--------------------

The primary's correlator sets the phase step and the primary gain step and
passes the tone test, as in the :doc:`acquisition` chapter. Each reader has a
correlator of its own on its own port samples, with the same stages, so the
secondary's ``corr`` of clock s-1 is known in the start clock s as well.

Both ADCs take the steps in the same clock, but the secondary's samples
reach the sum D bits later, so for W = ceil(D / L) clocks after the steps the
sum pairs corrected primary samples with uncorrected secondary ones. In a
two-reader zone, W is added to every wait that counts from the start:

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Rule
     - One-reader zone
     - Two-reader zone
   * - Timing and gain updates, ``en(m)``
     - ``gear_count >= 10``
     - ``gear_count >= 10 + W``
   * - Lock check
     - ``gear_count >= 10``
     - ``gear_count >= 10 + W``
   * - Offset updates of both readers
     - ``started``
     - ``started and gear_count >= W``

In a one-reader zone W is 0 whatever ``rd_delay`` holds. In the large build
W is 0, 1 or 2, so the earliest lock moves from clock 20 of the
:doc:`acquisition` chapter's overview to clock 20 + W.

Secondary gain
~~~~~~~~~~~~~~

The secondary's gain accumulator ``sec_gain_acc`` has the width and fraction
of ``gain_acc``. Its gain step ``sec_gstep`` is formed from the secondary's
``corr`` by the primary's formula (section Gain step) in the same clocks,
and enters ``sec_gain_acc`` in clock s+2, the clock in which the primary's
step enters ``gain_acc``, so both gain codes move in clock s+3. The slow loop
then runs on the secondary's own corrected samples, taken through the same
four registers as the offset loop below so that sample and ``loop_ctl`` stay
aligned:

::

   a_l    = sec_erasure_l ? 0 : |sec_sample_l| - sec_amp_target
   asum   = sum over lanes of a_l                               (12 bits)
   dg     = (asum * 2^8) >>> sec_agc_shift
   sec_gain_acc = clamp(sec_gain_acc - upd * dg + stp * sec_gstep * 2^12,
                        0, 2^20 - 1)

``upd`` is the primary gain loop's ``en(m)`` with no fallback in force, and
``stp`` is the primary's ``stp`` with no fallback started in clock s.
``sec_amp_target`` is unsigned, in the units of ``dfe_sample`` (half ADC
steps). The pipeline is that of the gain loop (registered in m, ``asum`` in
m+1, the accumulator in m+2, the code in m+3), and carry-over follows it with
``sec_gain_init * 2^12`` loaded on ``set_load``.

Both conditions are taken with the enable, ``upd`` in clock m and ``stp`` in
clock s, and both are 0 in a one-reader zone. A servo wedge holds
``sec_gain_acc``, and the secondary's gain code keeps its value during the
wedge, because only the primary's front end takes the servo gain.

Secondary offset
~~~~~~~~~~~~~~~~

The secondary's ``dsg_dfe`` runs the offset loop of the :doc:`equalizer`
chapter, section Offset loop, with two changes. Its lane errors are its own
corrected samples, ``e_l = sec_erasure_l ? 0 : sec_sample_l``, where
``sec_sample`` and ``sec_erasure`` are its ``dfe_sample`` and
``dfe_erasure`` of clock t-4, and its shift is ``sec_ofs_shift`` in both
gears. A positive mean therefore raises its offset and lowers its samples,
with a time constant of about 2^``sec_ofs_shift`` clocks. Its enable is that
of the primary's offset loop with the wait above, and it holds while a
fallback is in force. The fallback and the zone mode are taken in clock t
with the enable. In a one-reader zone the secondary's asperity detector is
held idle, so its pole code stays at ``pole_code`` and it takes no pole steps.

Fallback to one reader
----------------------

A sector of a two-reader zone falls back to one-reader mode when, in the
start clock s, the secondary shows no tone (its ``corr.tone`` of clock s-1 is
low, while the primary's was high because s is a start), or the secondary's
asperity detector is active in clock s or was active in any clock since
``loop_ctl.gate`` rose. The asperity detector includes its clip count, so a
secondary that clips with a tone falls back as well.

The fallback start is clock s. The equalizer then loads the one-reader taps
into the primary accumulators and clears the secondary's (table above). The
register ``fallback`` is set at the end of clock s and cleared at the end of
any clock with ``loop_ctl.gate`` low or ``set_load``. While it is set:

- the equalizer's secondary input and erasure flags are 0, and no secondary
  tap update is live,
- the secondary's gain step of the sector is skipped and its gain and offset
  hold,
- the secondary's erasure marks and asperity holds are masked, so only the
  primary's asperity holds the loops (in the start clock itself the register
  is not yet set, so the secondary's flags of that clock still count),
- the sector's descriptor tells the detector not to apply its sums, so the
  status reports ``sums_applied`` as 0,
- the sector's reader status has its ``fallback`` bit set.

At the gate fall that ends the sector, both tap sets return to the values
saved at the gate rise, which are the combination's taps in use at the step,
so the next two-reader sector starts from them. A sector whose primary shows
no tone times out as a one-reader read does, and firmware can retry it with
the other reader as primary.

Asperities and servo wedges
---------------------------

An asperity on either reader raises that reader's pole code and, unless a
fallback masks the secondary, holds every loop of both readers and marks
erasures, because the taps were trained for the combination and one reader
under an asperity corrupts the combined output. The secondary's marks pass
the delay line and are joined with the primary's before the equalizer widens
them over the FIR span as before. The join is an OR per lane, since lane l of
both inputs carries the same bit. The secondary's erase span (its
``ta_erase``) is joined with the primary's in the clock in which its
detector writes it, without the delay, so for D > 0 the span lies up to W
clocks earlier than the secondary's samples that it belongs to. Each
reader's pole returns after its gate falls as before. A servo wedge reads the
primary's corrected samples and holds the loops of both readers, and its
result names the reader it was read from.

Reader status
-------------

Each sector carries a reader status to the host, in the register
``LAST_READERS`` of the :doc:`interface` chapter, which changes with
``LAST_STATUS``. The tone amplitude of a reader is ``min(M >> 1, 255)``,
where M is the magnitude estimate of the section Gain step formed from that
reader's ``corr`` of clock s-1 for a start in clock s. That is the value that
the steps take (section Timing of both steps of the :doc:`acquisition`
chapter), summed over the reader's whole correlator window, so a tone of A
ADC steps peak reads about 8 A. Both amplitudes are reported in a one-reader
zone too, because every reader's correlator runs. A sector that never started reads 0 in both
amplitudes and in ``fallback``, while ``primary`` and ``two_reader`` come from
the active set.

The read sequencer sends the reader status and the fallback flag on
``cap_req`` (``rd_info`` and ``no_sums``) with every beat and with the
close, and ``cap_req`` carries 0 in both fields in every other clock. The
start clock's values are passed through before their registers are written,
so a sector that closes in its start clock reports its amplitudes and its
fallback as well. ``primary`` and ``two_reader`` follow the active set,
which changes only between sectors. The buffer takes them with the first
beat and again with the last beat into the sector's descriptor and record,
and a record that ends with a ``close`` takes them from that close. A packet
that the formatter completes with filler after a channel reset reports 0.

Commits
-------

Every zone commit, of another zone or of the selected entry rewritten,
reloads the front end of both readers and marks the next sector for the
detector's reload. A retry with other reader fields or recalibrated taps
therefore starts from them.

Unit test
---------

The unit test ``eq_two_reader`` runs the large build of the equalizer's
testbench from vectors that ``dv/model/eq_two_reader_vectors.py`` writes, with
the model entry point ``Eq.step`` of ``dv/model/eq_model.py``, which takes the
delayed secondary input and the fallback flags beside the one-reader inputs.
The files follow the formats of the :doc:`equalizer` chapter, section Test
vectors, with fields appended to each line. A line of ``sets_two.txt`` ends
with

::

   two_reader primary rd_delay comb_tap_pri[0..9] comb_tap_sec[0..9]

a line of ``stim_two.txt`` with

::

   fallback_start fallback sec_erasure[0..L-1] sec_sample[0..L-1]

and a line of ``exp_two.txt`` with ``acc_s[0..T-1]``. The testbench compares
the secondary accumulators in every clock, like the primary's. The secondary
input is driven with its own data in every clock, including the clocks of a
one-reader zone and of a fallback, where it must not reach the output. The
writer fails unless every free tap of both readers reaches both rails, every
secondary tap moves, leakage runs on two readers, a fallback start and a
restore occur, and the results of the one-reader zone do not change when its
secondary input is zeroed.
