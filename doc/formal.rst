Formal proofs
=============

The properties that simulation misses most easily are proved with SymbiYosys
on small configurations of single units. Each proof is a task file
``dv/formal/<name>.sby`` and a harness module ``dv/formal/<name>_formal.sv``
that instantiates the unit, drives its inputs freely or through a small
abstract model of its neighbours, and states the properties as immediate
assertions. The proof front end (Yosys with ``read_slang``) reads assertions
of one plain expression only, so every implication is written out in the
harness with registers that hold the previous clock.

You run every proof from the repository root with::

    python3 dv/formal/run_formal.py

The runner starts one task per core. Each task runs in its own folder under
``build/formal/`` and leaves its log next to it as ``build/formal/<task>.log``.
For every task the runner prints the engine, whether the proof is bounded
(with its depth) or unbounded, and one of four results:

.. list-table::
   :header-rows: 1

   * - Result
     - Meaning
   * - PASS
     - proved, and the model holds at least one assertion
   * - FAIL
     - a counterexample was found, its trace is in the task folder
   * - UNDECIDED
     - the engine gave no answer (an induction that does not close) or the
       task ran past ten minutes
   * - ERROR
     - the task file, the sources or a tool could not be read or run

Only PASS counts as passed. The last line is ``N passed, N failed`` and the
exit code is 1 if any task did not pass.

Proofs
------

The harness sizes are those of the small build unless the table says
otherwise. The results and times are those of the last run of the runner on
the current sources, with three tasks at a time (``--jobs 3``). A time is the
wall-clock time of one task, and the whole run took under five minutes.

.. list-table::
   :header-rows: 1

   * - Property
     - Unit
     - Task
     - Engine
     - Kind
     - Time (s)
     - Result
   * - Every slot part and result entry has one owner or none, records leave
       in order, no record is lost or duplicated, a reclaim takes the oldest
       iterating sector of its clock, grants put first passes and runs ahead
       and hold later passes while a first pass is pending, and first passes
       start in gate order
     - ``dsg_sbuf``
     - ``sbuf_bmc``
     - smtbmc bitwuzla
     - bounded, depth 20
     - 35
     - PASS
   * - Reclaim, cancels, refusals, a failed allocation, a release, a later
       pass, a later pass held back and a detector held back behind a
       draining slot are reachable in the buffer harness
     - ``dsg_sbuf``
     - ``sbuf_cover``
     - smtbmc bitwuzla
     - cover, depth 20
     - 219
     - PASS
   * - Every sector leaves within its bound of global iterations
     - ``dsg_sbuf``
     - ``sbuf_iter_prove``
     - smtbmc yices
     - unbounded, k-induction
     - 5
     - PASS
   * - A sector that has used its last global iteration gets no further
       detector pass or decoder run
     - ``dsg_sbuf``
     - ``sbuf_iter_last_run``
     - smtbmc bitwuzla
     - bounded, depth 24
     - 42
     - PASS
   * - Path metrics never overflow after normalization
     - ``dsg_det_acs``
     - ``det_acs_prove``
     - abc pdr
     - unbounded
     - 7
     - PASS
   * - Detector running values saturate and never wrap
     - ``dsg_det_update``
     - ``det_acs_update_prove``
     - smtbmc bitwuzla
     - unbounded (combinational)
     - 5
     - PASS
   * - LMS taps saturate and never wrap (one reader, sign-sign, 4 lanes,
       8 taps)
     - ``dsg_eq``, ``dsg_eq_lms``
     - ``eq_taps_sign_sign``
     - smtbmc bitwuzla
     - unbounded, k-induction
     - 14
     - PASS
   * - LMS taps saturate and never wrap (one reader, full LMS, 2 lanes,
       6 taps)
     - ``dsg_eq``, ``dsg_eq_lms``
     - ``eq_taps_full_lms``
     - smtbmc bitwuzla
     - unbounded, k-induction
     - 5
     - PASS
   * - The taps of both readers saturate and never wrap (full LMS, 2 lanes,
       6 taps)
     - ``dsg_eq``, ``dsg_eq_lms``
     - ``eq_taps_two_reader``
     - smtbmc bitwuzla
     - unbounded, k-induction
     - 34
     - PASS
   * - The taps of both readers saturate and never wrap (large build)
     - ``dsg_eq``, ``dsg_eq_lms``
     - ``eq_taps_large``
     - smtbmc bitwuzla
     - unbounded, k-induction
     - 81
     - PASS
   * - Updates that saturate at either limit and an update between them are
       reachable for both readers (2 lanes, 6 taps)
     - ``dsg_eq``, ``dsg_eq_lms``
     - ``eq_taps_cover``
     - smtbmc bitwuzla
     - cover, depth 16
     - 51
     - PASS
   * - The zone set changes only with ``set_load``, and ``set_load`` only
       follows a clock with ``chan_idle`` high
     - ``dsg_regs_chan``
     - ``regs_set``
     - smtbmc yices
     - unbounded, k-induction
     - 6
     - PASS
   * - The read and write sequencers are idle only between sectors, and the
       zone set stays fixed while either has a sector open
     - ``dsg_acq``, ``dsg_wr_frame``, ``dsg_regs_chan``
     - ``chan_idle``
     - smtbmc yices
     - unbounded, k-induction
     - 9
     - PASS
   * - Every servo gate that is taken or refused gives exactly one result,
       the results leave in gate order, an ignored gate gives none, a
       refused gate's result has status ``SRV_REFUSED`` and a taken gate's
       has not, ``srv_hold`` is high only after a counted gate, and the unit
       is idle only after its result is sent and exactly when the gate rules
       say
     - ``dsg_srv``
     - ``srv_order_prove``
     - abc pdr
     - unbounded
     - 2
     - PASS
   * - Results of each status, a refused gate, an ignored gate, a third
       result and a result written while the crossing is busy are reachable
       in the servo harness
     - ``dsg_srv``
     - ``srv_order_cover``
     - smtbmc bitwuzla
     - cover, depth 60
     - 15
     - PASS
   * - The delayed gate of the symbol stage is low from a reset to the first
       clear, and once low after the symbol path has started it stays low
       until the next clear
     - ``dsg_srv``
     - ``srv_sym_gate_prove``
     - smtbmc yices
     - unbounded, k-induction
     - 5
     - PASS
   * - A fall of the delayed gate in the symbol path followed by a clear, and
       a start of the symbol path with the delayed gate high, are reachable
     - ``dsg_srv``
     - ``srv_sym_gate_cover``
     - smtbmc bitwuzla
     - cover, depth 70
     - 38
     - PASS

Iteration bound
---------------

The harness ``sbuf_iter_formal`` runs ``dsg_sbuf`` with two slots, three
result entries and sectors of two beats. The capture source opens, closes and
sends beats in any legal order. The detector and the decoder are abstract: a
pass or a run ends after any number of clocks, a decoder run may write back or
be cancelled, and its converged flag and local count are free. The output side
takes, sends and releases records at free times. Reset is held in the first
clock and is free afterwards.

The zone set offers a free ``iter_global`` in every clock, and its zone number
is made equal to that bound. Every descriptor and every record therefore shows
the bound its sector was opened with. ``set_load`` is free in every clock in
both harnesses of the buffer, so the reload marks take any value. The bound in force is
``max(iter_global, 1)``, because the first pass and run always take place. The
proof checks that every detector pass and decoder run starts with a global
iteration count below the bound, that every descriptor carries the bound of its
zone, and that every record reports no more global iterations than the bound.
The induction is closed by invariants of the buffer read through the hierarchy:
the per-slot bound check that ``dsg_sbuf`` itself asserts, slot indices in
range, and the bound carried in every slot, descriptor, stored record and
record in the register of finished records.

The second task checks that, after a decoder run that was not cancelled ends
with the count at the bound, no later pass or run carries that sector's
sequence number until its record has been taken. An induction would need the
sequence numbers of every holder of a sector, so this task is bounded. With two
beats per sector, a sector can finish its last allowed run by clock 12, and
depth 24 leaves room for the grants that would follow it.

Path metrics
------------

The harness ``det_acs_formal`` runs one ``dsg_det_acs`` with a known start
state (the configuration of engine 0). The 32 branch metrics are free at their
full width of 14 bits (up to 16,383, the noise-predictive limit) in every
clock, and ``init``, ``start_state`` and ``step`` are free. The property is
``dsg_det_acs``'s own: no candidate metric reaches the top bit of the 19-bit
sum in a clock that steps the trellis. The engines with an unknown start state
(all metrics zero at ``init``) are not proved separately.

The harness ``det_acs_update_formal`` leaves every running level, coefficient,
bias and variance and every shifted step (18 bits wide, as the detector limits
it before the update) free, and checks each new value of ``dsg_det_update``
against the clipped sum computed in 64-bit arithmetic. Every value therefore
takes the exact sum or the limit on its side, and never wraps. The unit is
combinational, so the proof needs one step. The limit of the steps to 18 bits
is not proved here. It changes no result because every running value is 16
bits wide or less, so a step at the limit already moves it to its own limit.

Equalizer taps
--------------

The harness ``eq_taps_formal`` runs ``dsg_eq`` with every input free, and
reset free after the first clock. The free inputs include the zone set, the
secondary samples and erasures, ``fallback_start`` and ``fallback``. Each
reader's taps are checked by their own instance of ``eq_taps_check``, which
reads the update, the leakage and the accumulators of that reader's
``dsg_eq_lms`` through the hierarchy. For every tap that adapts, the check
asserts the property of ``dsg_eq_lms`` (a positive change never lowers the tap
and a negative change never raises it) and also the exact result. The
accumulator takes the sum of its old value, the update and the leakage, or the
limit on the side it crossed. The primary's center tap and its two neighbours
must not change in a clock that adapts. The secondary has no held tap, so the
saturation check applies to every one of its taps. The servo hold is free as
well, and a clock with it high does not adapt. Because the update and leakage
are read at the accumulator stage, the proof covers the saturation and not the
arithmetic of the gradient pipeline.

The tasks differ in their build:

.. list-table::
   :header-rows: 1

   * - Task
     - Readers
     - LMS
     - Lanes
     - Taps
     - Kind
   * - ``eq_taps_sign_sign``
     - 1
     - sign-sign
     - 4
     - 8
     - k-induction, depth 3
   * - ``eq_taps_full_lms``
     - 1
     - full
     - 2
     - 6
     - k-induction, depth 3
   * - ``eq_taps_two_reader``
     - 2
     - full
     - 2
     - 6
     - k-induction, depth 3
   * - ``eq_taps_large``
     - 2
     - full
     - 8
     - 10
     - k-induction, depth 3
   * - ``eq_taps_cover``
     - 2
     - full
     - 2
     - 6
     - cover, depth 16

The first and last rows are the small and large builds. The large task holds
100 assertions (five per tap for 20 taps) and closes within the ten-minute
limit, so the reduced two-reader task is a faster check of the same
properties rather than a stand-in for the large one. The cover task shows
that the checks are not vacuous. For tap 0 and the last tap of each reader it
reaches an update that saturates at the upper limit, one that saturates at
the lower limit and a rising update between the limits, all within 12 clocks.

The set is free in every clock, so ``two_reader`` can change without
``set_load``, which the register file never allows. The proof holds without
that restriction. The fallback rules of ``dsg_eq`` (the secondary taps
cleared in a one-reader zone and held in a fallback) are checked only by its
concurrent assertions in simulation.

Zone set changes
----------------

The harness ``regs_set_formal`` runs ``dsg_regs_chan`` with a free
``chan_idle``, a free commit handshake and a free set. It proves that the
output set differs from that of the previous clock only when ``set_load`` is
high, and that ``set_load`` is high only in the clock after one in which
``chan_idle`` was high. The harness compares the whole ``dsg_set_t``, so every
zone field is covered, the two-reader fields included (``two_reader``,
``primary``, ``rd_delay``, ``comb_tap_pri``, ``comb_tap_sec``,
``sec_gain_init``, ``sec_asym_a``, ``sec_amp_target``, ``sec_agc_shift`` and
``sec_ofs_shift``).

The harness ``chan_idle_formal`` joins ``dsg_regs_chan``, ``dsg_acq`` and
``dsg_wr_frame`` as ``dsg_top`` does, with ``chan_idle`` formed from both idle
outputs. The synchronized gates are free inputs of the sequencers, and the
proof's gates follow them by one clock, as the sequencers' gate registers do,
which the reset sets to 1. The commits, equalizer outputs,
correlator result, reader status (``rd_info`` and ``fallback``) and write data
are free. The servo hold is driven as
``dsg_srv`` drives it from a free servo gate: it rises only in the clock after
one in which both sequencers were idle and stays high while the gate does.
The buffer answers every open with accept or refuse in the next
clock. A read sector is open while the read gate is high, and from the
accepted open until ``cap_req`` carries ``close`` or ``last``. A write sector is
open while the write gate is high, and from ``enc_start`` until its status is
reported. The proof checks that neither sequencer is idle while its
gate is high or its sector is open, that the read sequencer is not idle while
its loops run or in the middle of the beats, that the write framer produces no
valid bits in the two clocks after an idle clock, and that the zone set does
not change while either sector is open. The write framer stands in for
``dsg_wr``, whose idle output is the framer's, so the host stream and its
clock crossing are not part of the proof.

Like ``regs_set``, this proof compares the whole zone set, the two-reader
fields included. The harness uses the small build, which has one reader.
Neither sequencer reads the build's reader count, and the reader status
reaches only the capture requests, so a free commit set with ``two_reader``
set exercises the same sequencer logic as a two-reader build would. The
two-reader start wait of the timing and gain loops is not part of this proof.

Servo results
-------------

The harness ``srv_order_formal`` runs ``dsg_srv`` at the small build. Reset
is held in the first clock only. ``srv_gate`` is a register of a free input,
as the gate synchronizer gives it, and ``host_in_reset`` is free. The set's
valid bit, ``acq_idle``, ``wr_idle``, the format, the step and the samples are
free in every clock. The crossing is abstract: ``res_busy`` rises in the clock
after every ``res_send`` and falls at a free time, so it can hold a result for
any number of clocks, and its value in the first clock is free.

The datapath is abstracted at its module boundaries. The proof front end
flattens the unit, and the task then cuts with ``cutpoint`` every net that
``dsg_srv_nco``, ``dsg_srv_dft``, ``dsg_srv_cordic``, ``dsg_srv_sym`` and
``dsg_srv_burst`` drive into ``dsg_srv``, so these outputs are free in every
clock. The gate rules, the wedge end events with their delay and drop
counters, and ``dsg_srv_result`` are the RTL. A wedge can therefore end with
any status in any clock that its datapath outputs allow, and the proof holds
for every such order of events.

The properties are those of the checker ``dsg_srv_order_check``, which is
bound to the unit. It keeps the gate rules of the Servo demodulator
chapter (sections Taking a wedge and Ending a wedge) from the ports alone: a
rise of ``srv_gate`` while the unit is idle is counted if the set is valid and
is marked refused if ``acq_idle`` or ``wr_idle`` is low, and the unit is idle
again from the clock after the later of the result's send and a low gate. The
checker counts the counted gates and the sent results with 3-bit tags. A send
must find a result owed and carry the tag after the last one sent, no result
may be owed once the tags agree, a refused gate's result must have status
``SRV_REFUSED`` and any other must not, ``srv_hold`` must be low while the
checker's unit is idle, and ``srv_idle`` must be high exactly when the
checker's unit is idle and the gate is low, from the second clock after the
reset.

The proof does not show that a result is sent at all, because a wedge whose
gate stays high with no end event runs on. Reset within a wedge is not part
of it, and nor are the result fields other than the status and the timing of
the end events, which the unit tests compare with the model.

Symbol gate
-----------

The harness ``srv_sym_gate_formal`` runs ``dsg_srv`` at the small build with
the reset, the gate synchronizer and the free inputs of ``srv_order_formal``,
and ``res_busy`` free in every clock. It restates ``assert_sym_gate_low`` of
``dsg_srv`` with its own registers, which follow ``start_q``, ``sym_start``
and ``dly_gate``. The two mutants of the Mutant table that this rule covers
(M46 and M50) are proved equal under it.

Here only the data is cut: the samples, the DFT sums, the CORDIC magnitude and
angle, and the products, sums and threshold of ``dsg_srv_sym``. Every valid,
window, tag and gate pipeline is the RTL. A cut at the module boundaries, as
in ``srv_order_formal``, makes the rule fail, because a free SAM miss or burst
result can end a wedge before its preamble result has left the CORDIC, which
then starts the symbol path of the next wedge while the delay line still
carries the earlier gates.

The rule alone is not inductive, and ``abc pdr`` gave no answer on it in 25
minutes. The harness therefore adds checks of its own, each an assertion
proved in the same run, that tie the unit's pipelines to the wedge state:

* The harness's registers equal ``phased`` and ``fallen`` of
  ``dsg_srv_sym``, and the stage's pipeline up to ``sam_found`` and
  ``sam_missed`` is empty until the symbol path starts.
* ``srv_hold`` equals the gate bit at the input of the delay line, and
  ``pre_gate`` the bit of its first stage.
* While ``lead`` is not zero, the first gate bit of the wedge is
  ``SRV_DELAY + 1 - lead`` stages past the line's input, the bit ahead of it
  is low, and the wedge's own bits fall at most once on their way to
  ``dly_gate``. Every gate bit of the line is low once ``fell_q`` is set and
  in every clock that the rule covers.
* Every window result between the DFT's table stage and the CORDIC output
  belongs to the running wedge, so it is never read in the next one. No end
  event comes while a result is short of the CORDIC output, because a gate
  drop counts out only once every burst window closed before the fall has
  reached the CORDIC output, a SAM miss never follows a found SAM, and burst
  D closes last.
* The preamble result is the only one from its close to ``sym_start``, its
  gate bit travels beside it in the line, and ``lead`` reaches zero no later
  than ``sym_start``.

With these checks the task is k-induction with ``smtbmc yices`` at depth 2.
It passed in 4 s of processor time, and the cover task in 24 s, in one run of
``python3 dv/formal/run_formal.py --only srv_sym_gate_prove
srv_sym_gate_cover``. The proof is made at the small build with the reset in
the first clock only. The large build's unit and a reset after the first
clock are not part of it, and for those the rule rests on
``assert_sym_gate_low`` in the servo simulations.

Concurrent assertions
---------------------

The properties of the units also stand as concurrent assertions at the end of
each module, which the simulator checks wherever the unit is simulated:
``slot_iteration_bound``, ``global_iter_bound`` and ``victim_current`` in the
buffer,
``metric_no_overflow`` in the add-compare-select, ``assert_sym_gate_low`` in
the servo unit, ``assert_tap_no_wrap_up`` and ``assert_tap_no_wrap_down`` in
both tap loops of the equalizer (``dsg_eq_lms``), ``assert_constrained_held``
in the primary's,
``set_changes_only_on_load`` and ``load_only_when_idle`` in the register
file, and the checker ``dsg_srv_order_check`` with the servo unit, which
``srv`` and ``srv_small`` bind to ``dsg_srv``. The checks that exist only in the harnesses have no concurrent form
yet: the bound carried by descriptors and records, the last-run check, the
exact saturated tap value, and the idle checks of the read and write
sequencers.
