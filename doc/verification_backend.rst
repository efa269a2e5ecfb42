Back-end verification
=====================

The back end (sector code, detector, decoder, records and the two streams) is
checked against the Python model in ``dv/model``. The model was written from
:doc:`interface`, :doc:`detector`, :doc:`decoder`, :doc:`buffer` and
:doc:`write_path`, from the types in ``dsg_pkg`` and from ``base_matrix()`` of
the code generator, which the model loads at run time. No RTL body was read
to write it. Where the model and the RTL disagree, the chapter of the unit
decides.

Models
------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Module
     - Contents
   * - ``code.py``
     - CRC-32, scrambler, PRBS-7 gap sequence, sync-mark and tone fields,
       the encoder by forward substitution down the dual diagonal, the
       syndrome, a dense H and a GF(2) elimination solve, and
       ``sector_bits(host_words, zone, glb)``, which returns the channel bits
       of one sector from preamble to postamble
   * - ``ldpc_model.py``
     - ``decode(chn, iter_local, offset)``, the layered offset min-sum
       decoder of :doc:`decoder`, bit-exact, with the termination rule and
       the write-back convergence test. With ``fixed=False`` the same
       schedule runs in floating point with no saturation.
   * - ``det_model.py``
     - the windowed noise-predictive soft-output Viterbi detector of
       :doc:`detector`, bit-exact, with every engine's warm-up window, the
       start state from ``sm_tail``, erasures, priors and the postamble.
       ``DetectorSet(engines)`` holds the running set and its tag.
       ``run_pass(samples, erasures, prior, desc, slot, cancel)`` runs one
       pass from a descriptor dictionary and returns the channel LLRs and
       ``sums_applied``. A first pass reloads the set when the tag differs,
       keeps its pass set for the slot, gathers the statistics from its hard
       decisions and applies the update. A later pass runs on the slot's
       copy. A cancelled pass returns no LLRs and applies nothing, but still
       reloads on a new tag. ``reset()`` clears the tag and ``state()``
       returns the running set. ``det_pass`` is the pass of a zone whose
       detector fields are all zero, and with ``fixed=False`` it runs in
       floating point with no rounding and no limit on metrics,
       reliabilities or LLRs. ``det_bits_to_samples`` gives the clean
       samples of a codeword.
   * - ``backend.py``
     - ``Backend(engines)`` carries one detector set across sectors, which
       you feed in the order their first passes start. ``sector`` runs
       detector passes and decoder runs in turn until the sector converges
       or completes its bound on global iterations. ``descriptor`` builds
       the descriptor of a sector from a zone, the global settings, the
       zone id and the buffer's reload mark. ``run_sector`` is the older entry point with
       every detector field zero.
   * - ``records.py``
     - the status word, expected records for the read-stream sink following
       the record table of :doc:`buffer` (``Scenario`` numbers the accepted
       gates and adds the filler packet of a channel reset), and sector files
       for the write-stream source
   * - ``vecio.py``
     - hexadecimal packing of LLR, result and sample words

The detector and decoder models work on whole arrays. Each has a second,
scalar implementation in ``check_backend.py`` that follows the chapter one
state or one check at a time. For the detector it runs engines 0 and 15 of
the large build with the fixed tables and with a pass set adapted over two
sectors, recomputes the statistics and the update bit by bit, and checks the
inverse variance and log-variance of every variance at every LLR scale
against the chapter's tables. It also checks that zero detector fields give
``det_pass``, that a later pass uses the slot copy and changes nothing, and
that a cancelled first pass keeps the set unless its tag is new. Both
implementations were written from the same reading of the chapters, so the
comparison checks the vector arithmetic, not the reading itself. The RTL
comparison checks the reading.

Vector writers
--------------

``ldpc_vectors.py`` and ``det_vectors.py`` write the vectors of the unit
testbenches ``tb_ldpc`` and ``tb_det`` in the formats that :doc:`decoder` and
:doc:`detector` give under "Unit test vectors". Every case is drawn from a
fixed seed.

.. list-table:: Decoder cases
   :header-rows: 1
   :widths: 22 78

   * - Case
     - Content
   * - ``clean``
     - a codeword with channel LLRs of magnitude 8 to 32, one iteration
   * - ``noisy``
     - a binary-input AWGN codeword at Eb/N0 4.2 dB, several iterations
   * - ``last_flip``
     - a noisy codeword whose decisions first form a codeword in an
       iteration that also changed a decision, decoded with that iteration
       as the limit, so it ends converged with ``local_iters`` at the limit
   * - ``no_converge``
     - Eb/N0 2.8 dB, limit 3, not converged
   * - ``zero_limit``
     - limit 0, which runs one iteration
   * - ``offset0``, ``offset7``
     - the two extreme offsets
   * - ``saturate``
     - LLRs scaled by 8, so that APP values reach their limits
   * - ``cancel_load``, ``cancel_iter``
     - a cancel 60 and 700 clocks after the start (before the write-back)
   * - ``cancel_writeback``
     - a cancel in the clock of the sixth write-back write, which must be
       ignored

The test ``ldpc_cancel`` runs ``tb_ldpc`` on the cases of
``ldpc_cancel_vectors.py``, which place a decoder cancel on each of the seven
clocks from 152 to 146 before the end of a run, from four clocks before the
first write-back write to two clocks after it. The bench is
the decoder's own testbench, so the outcome of every cancel is that of
``dsg_ldpc``. The buffer testbench's decoder stand-in has a write-back only
as long as its scaled entries and cannot show it.

.. list-table:: Cancels near the end of a run
   :header-rows: 1
   :widths: 22 78

   * - Case
     - Content
   * - ``cancel_end152`` to ``cancel_end146``
     - one noisy codeword (Eb/N0 4.2 dB, limit 8, four iterations), run once
       without a cancel to find the clock of its ``rsp.done`` and once with
       ``req.cancel`` 152 to 146 clocks before that clock

The expected outcome comes from the schedule model of :doc:`buffer`, never
from the decoder. For each distance the writer replays four sectors of the
large build that fill the slots and keep iterating, and a fifth whose first
beat reclaims sector 0 in the clock before the cancel, once on the sector's
first run and once on its second. The model ends the run when the cancel
comes 149 to 152 clocks before its ``done``. The testbench then expects
``rsp.done`` with ``rsp.aborted`` in the clock after the cancel and no write,
and in the model the sector leaves with no data (first run) or with the
decisions of its first run and ``partial`` set (second run). The model lets
the run finish when the cancel comes 146 to 148 clocks before its ``done``.
The testbench then expects the run to end in the clock of the uncancelled
``rsp.done`` with every extrinsic and result word equal to the decoder model,
and in the model the sector leaves with the decisions of that run and
``partial`` set. The testbench checks the decoder's side of each outcome. The
sector's record is the model's and is not simulated in this test. The
testbench also fails if the cancel is not placed at its distance, and it
prints the clocks from the rise of ``rsp.writeback`` to ``rsp.done``, 148 in
every complete run.

.. list-table:: Detector single-pass cases (large and small build)
   :header-rows: 1
   :widths: 22 78

   * - Case
     - Content
   * - ``clean``
     - noiseless samples of the symmetric target (8, 16, 8)
   * - ``noisy``
     - the asymmetric target (6, 18, 10) with noise of 5 sample steps RMS
   * - ``very_noisy``
     - noise of 8 steps RMS, about 2,000 wrong hard decisions
   * - ``erasures``
     - erasure bursts across the segment boundaries of both builds, at bit
       0 and across the end of the data field, and 40 single erasures
   * - ``random_prior``
     - uniform random priors from -31 to 31 with ``global_iter`` 2
   * - ``decoder_prior``
     - the decoder's extrinsic LLRs after a first pass and two iterations,
       as the second pass sees them

These cases have every detector zone field zero. The runs below exercise the
running set. Their sectors have levels stretched by 1.2 on the positive side
and 0.9 on the negative side and moved by +2 steps on a transition and -1
otherwise, with correlated noise (taps 1, 0.6 and -0.2) of 4.5 steps on
transitions and 3 elsewhere. Each later pass takes the decoder's extrinsic
LLRs after two iterations on the sector's previous pass. Slots rotate over
the build's slot count.

.. list-table:: Detector runs (large and small build)
   :header-rows: 1
   :widths: 22 78

   * - Run
     - Passes
   * - ``adapt``
     - five first passes of zone 3 with prediction and level adaptation,
       the third sector with the erasure bursts above
   * - ``zones``
     - two sectors of zone 3, two of zone 7 with prediction only, two of
       zone 7 committed again (a new mark, level adaptation only, new
       seeds), and two of zone 12, whose first sector never reached the
       detector
   * - ``cancel``
     - first passes of zone 3 cancelled 1,200 and 2,000 clocks after the
       start between complete ones, then a marked first pass of zone 7
       cancelled one clock after the start and the next sector of zone 7,
       which runs on the set that the cancelled pass loaded
   * - ``global``
     - two sectors whose later passes (global iterations 1 and 2) run after
       other sectors' first passes have moved the set on, one later pass
       cancelled mid-pass
   * - ``epoch_wrap``
     - two sectors of zone 3, then two more after the zone has been
       committed sixteen times with new values (level adaptation off, a new
       variance seed and LLR scale). The first of them carries the mark and
       must reload although its zone id is unchanged, and the prep script
       fails unless dropping that mark would change the channel LLRs
   * - ``limits``
     - three sectors of a zone with every shift 0, a variance seed of 0 and
       LLR scale 15, which drive the levels, coefficients, offsets,
       variances and inverse variances to both of their limits

Closed loop at 21 dB
~~~~~~~~~~~~~~~~~~~~

``top_21db_vectors.py`` runs the top-level scenario of ``top_vectors.py``
at 21 dB with the detector fields of zone 3 set for that operating point:
prediction and level adaptation on, every pattern's variance seeded at 336
(21 square sample steps, the noise of the model's equalizer output),
``det_llr_scale`` 8 and shifts of 3 (coefficients and bias), 5 (levels) and
11 (variances). The expected record comes from ``Backend.sector`` on the
samples that the front-end model captures, and every field of the status
word is compared, the iteration counts and ``sums_applied`` included.

Stream components
-----------------

The top-level testbench connects ``dv/tb/dsg_axis_sink.sv`` to the read
stream and ``dv/tb/dsg_axis_source.sv`` to the write stream. Both draw their
random stalls from a 32-bit xorshift generator of their own, seeded by the
``SEED`` parameter or the ``reseed`` task, so the simulator and Verilator see
the same stalls. You load their files with the ``load`` task.

.. list-table:: Read-stream sink
   :header-rows: 1
   :widths: 22 78

   * - Item
     - Behaviour
   * - ``READY_PCT``
     - percentage of clocks with ``TREADY`` high; ``stall`` forces it low
   * - checks
     - every packet is the status word alone or 1,023 words and the status
       word, ``has_data`` matches the length (a packet marked ``aborted``
       has 1,023 filler words and ``has_data`` 0), ``error`` equals not
       (``has_data`` and ``crc_ok`` and ``converged``), ``TVALID`` is low in
       reset, and ``TDATA`` and ``TLAST`` hold while stalled
   * - comparison
     - each packet against the next expected record, the status word under
       the record's mask and the data words when the record gives them
   * - ``load``
     - reads an expectation file and restarts the comparison at its first
       record, so that after a reset which loses records you load the file
       of the records that follow
   * - outputs
     - ``records_checked``, ``errors`` and ``all_seen``

The expectation file has one header line per record,
``R words check_data status mask``, with the status and mask in hexadecimal.
``words`` is 1023, 0, or -1 where either length is allowed. When
``check_data`` is 1, 1,023 hexadecimal data lines follow. ``records.py``
writes it, and masks what the model cannot predict. A sector ended by
reclaim, for example, has its length, reason, iteration counts, ``partial``,
``crc_ok``, ``converged`` and ``error`` masked, and its data unchecked.

.. list-table:: Write-stream source
   :header-rows: 1
   :widths: 22 78

   * - Item
     - Behaviour
   * - ``VALID_PCT``
     - percentage of clocks in which a new word is offered
   * - ``enable``
     - a new sector starts only while it is high
   * - ``hold``
     - no new word is offered while it is high (an offered word stays until
       taken)
   * - reset
     - a sector cut by reset is dropped and counted in ``sectors_dropped``,
       and ``TREADY`` high in reset is an error
   * - outputs
     - ``sectors_sent``, ``in_sector``, ``all_sent`` and ``errors``

The sector file has one header line per sector,
``S words tlast_at stall_at stall_len``, and then one hexadecimal line per
word. ``tlast_at`` is -1 for ``TLAST`` on the last word, -2 for no ``TLAST``,
or the index of the one word that carries it. With ``stall_at`` not -1,
``TVALID`` stays low for ``stall_len`` clocks before that word, which is how a
test makes the write FIFO run dry mid-sector.

Detection target
----------------

The detection target compares the fixed-point detector and decoder with a
floating-point model of the same algorithm over the same 200 sectors. The
fixed point is the bit-exact pair ``det_model.DetectorSet`` and
``ldpc_model.decode``. The floating point is ``det_float.DetectorSet`` and
``ldpc_float.decode``, written from :doc:`detector` and :doc:`decoder`. With
the fixed release's tables and no limits its trellis gives the same LLRs as
the floating-point mode of the earlier ``det_pass``, and without the extrinsic
limit its decoder gives the same values as ``ldpc_model.decode`` with
``fixed=False``.

Channel
~~~~~~~

Every sector is random host data, encoded and laid out by
``code.sector_bits`` and written onto a Lorentzian channel by
``det_channel.py``. Each transition is moved by a Gaussian offset, and
electronic noise in the bit bandwidth is added as ``waveform.py`` adds it. The
waveform is then read by the closed-loop front-end model of the large build
(``frontend.run``: front end, DFE, equalizer with its LMS loop, gain and
timing loops and read sequencer) with the zone values of the top-level test,
and the slot receives the capture beats of the read sequencer. The detector
therefore sees the equalizer's colored noise and the jitter noise, whose
variance follows the transitions. Over the 200 sectors, ``make detection``
measures a variance of 43.7 square sample steps and a correlation of -0.60
between neighbouring samples for the samples less the target's levels of the
written bits.

.. list-table:: Operating point
   :header-rows: 1

   * - Setting
     - Value
   * - Density
     - PW50/T 2.5
   * - Electronic noise
     - 18 dB, isolated-transition peak over RMS noise in the bit bandwidth
   * - Transition jitter
     - 0.08 bit RMS
   * - Target and equalizer
     - (8, 0, -8), the top-level test's initial taps, LMS on
   * - Preamble, sync marks
     - 512 bits, marks ``0xA5C3F00D`` and ``0x3C5A0FF1`` of 32 bits,
       ``sync_tol`` 6
   * - Engines
     - 16 (large build)

At this noise the slicer of the front end errs too often for a 16-bit mark
at ``sync_tol`` 2, so the longest preamble and longer marks are used. The
detection target measures the back end, and a sector that the front end does
not capture would fail in every model alike. A seed whose sector is not
captured is therefore replaced by the next seed, and the run prints how many
were replaced.

Back end
~~~~~~~~

Each model runs its own running set through the sectors in order, as the
detector does. A sector's first pass takes the running set and applies its
sums after the pass, and its later passes use the slot copy of that first
pass. The detector pass and the decoder run then alternate until the decoder
converges or the sector has had ``iter_global`` passes. A sector fails when
its 32,768 decided information bits after its last decoder run differ from
the written bits.

.. list-table:: Zone values of the back end
   :header-rows: 1

   * - Field
     - Value
   * - ``iter_local``, ``iter_global``, ``ldpc_offset``
     - 4, 6, 1
   * - ``det_np_enable``, ``det_level_adapt``
     - 1, 1
   * - ``det_level``
     - the levels of the target
   * - ``det_var_init``
     - 400 (25 square sample steps)
   * - ``det_mu_coef``, ``det_mu_level``, ``det_mu_var``
     - 2, 6, 11
   * - ``det_llr_scale``
     - 8 (one LLR step per half natural-log unit)

Four local iterations are what the throughput budget allows for every sector,
and six global iterations are the most that the buffer carries for one
sector. The shifts were set from the expected statistics, before any
detection run: with about 1,150 bits per pattern in a sector, one sector's
sums move the predictor coefficients about a fifth of the way to their
optimum, the biases about once the mean error (a shift of 1 would make this
step unstable), the levels about a quarter and the variances about half.

The running set starts from the zone values, with every coefficient zero, so
the first sectors are detected without prediction. Ten sectors ahead of the
200 only train the running set (first pass only) and are not counted. Every
model sees the same ten.

Floating-point model
~~~~~~~~~~~~~~~~~~~~

The floating-point model drops the quantization and keeps the limits that
shape the algorithm's output.

.. list-table::
   :header-rows: 1

   * - Kept
     - Dropped
   * - reliability cap of 63, channel-LLR clip at 31, extrinsic-LLR clip at
       31, decoder offset, variance floor of one square sample step, the
       schedules, windows, postamble rule and termination rules
     - integer levels, coefficients, biases, inverse variances and
       log-variances of the pass set, every rounding shift, the prediction
       error clip, the branch-metric limit, the running set's limits and
       fraction widths, the 4-bit check-message magnitude

Results
~~~~~~~

You run the three measurements with ``make detection``,
``make detection-float`` and ``make detection-noprediction``. Each prints the
operating point, every failed sector and the requirement's limit, and takes
``DETECTION_JOBS`` processes (3 by default). Captured sectors are kept in
``build/detection`` under a key of the operating point, the base seed and the
front-end model sources, so that the three targets read the same samples.
Without prediction the descriptor has ``det_np_enable`` and
``det_level_adapt`` at 0, which is the fixed detector of the target's levels,
and the same ten sectors still lead in.

The 200 sectors of the requirement are those of base seed 93000, the default
of ``DETECTION_SEED``. You measure another set of 200 with, for example,
``make detection DETECTION_SEED=193000``.

.. list-table:: Detection runs, 200 sectors at 18 dB, base seed 93000
   :header-rows: 1

   * - Make target
     - Model
     - Failed sectors
     - Mean global iterations
   * - ``make detection``
     - fixed point
     - 5
     - 3.54
   * - ``make detection``
     - floating point
     - 4
     - 3.31
   * - ``make detection-noprediction``
     - fixed point without prediction
     - 200
     - 6.00

The requirement allows at most 8 failed sectors (twice the floating-point 4),
so the target is met. The fixed point fails sectors 0, 45, 58, 175 and 179,
and the floating point the same sectors but 58. The figures of ``make
detection`` are from the current front-end model, with its sample-domain sync
search and asperity detector. ``make detection-noprediction`` was not run
again on it, so its row is from the earlier front end, which searched the
marks on decided levels. Without prediction the fixed inverse variance of
256/4096 suits a noise variance of 16 square steps, while the noise that
reaches the detector has a variance of about 43. The figure without prediction is a measurement, and the requirement
binds only the detector with prediction.

Two more sets of 200 sectors show how much the verdict depends on the set.

.. list-table:: ``make detection`` on other sets of 200 sectors at 18 dB
   :header-rows: 1

   * - ``DETECTION_SEED``
     - Fixed point
     - Floating point
     - Limit
     - Verdict
   * - 193000
     - 4
     - 3
     - 6
     - met
   * - 293000
     - 3
     - 5
     - 10
     - met

With so few floating-point failures, one sector more or less moves the
verdict. On the earlier front end the set of base seed 193000 missed the
target by one sector (5 against 2, limit 4), and the set of base seed 293000
met it (7 against 4). On the current front end all three sets meet it, but
the failures gather right after the training sectors. Sectors 0 to 4, which
are 2.5 % of the sectors, hold 7 of the 12 fixed-point failures of the three
sets (sectors 0, 1, 2 and 4 of base seed 193000, 0 of 93000, and 1 and 2 of
293000) and 3 of the 12 floating-point ones (0 of 93000, 1 and 2 of 293000).
The other failures are sectors 45, 58, 175 and 179 of 93000 and 106 of
293000 in fixed point, and sectors 45, 175 and 179 of 93000, 7, 38 and 101
of 193000 and 137, 161 and 190 of 293000 in floating point. The next section
gives the cause, and the weakness is listed as a known issue.

The operating point was first 18.5 dB, where ``make detection`` measured no
failed sector in either model, so the noise was raised to 18 dB for a
measurable floating-point rate. Note that the extrinsic-LLR limit matters to
the floating-point model. Before it was kept, ``make detection-float`` at
18.5 dB failed 4 sectors with 2.77 mean global iterations, because unlimited
extrinsic values from the decoder outweigh the channel evidence in the next
detector pass.

Sectors after training
~~~~~~~~~~~~~~~~~~~~~~

``make detection-training`` follows the running sets of both models through
the ten training sectors and the first ten measured sectors of a set
(``DETECTION_SEED``, 193000 below). It decodes each of these sectors on its
own model's set and on the other model's set, and again after 25 more
training sectors from seeds past the set.

The fixed-point running set tracks the floating-point one closely. Over the
20 sectors the two differ by at most 0.044 sample step in a level, 0.016 in a
predictor coefficient and 0.19 step in a bias, within two steps of the pass
set, and by 0.64 square step in a variance of 23 to 31 square steps. Because
the update shifts round toward minus infinity, the fixed-point levels sit
0.01 step and its variances 0.04 square step lower on average. No prediction
error reaches the clip, the largest shifted sum is 5,061 against the 18-bit
limit of 131,071, and no running value reaches a limit. The two models make
the same first-pass hard decisions within 1.5 % (9,579 fixed-point and 9,441
floating-point wrong decisions over the ten measured sectors).

The first measured sectors are hard for both models because ten training
sectors leave the predictor short of its optimum. The two past noise samples
of a pattern are correlated (-0.60 between neighbours), so at
``det_mu_coef`` 2 one sector moves the coefficients 0.60 of the way to the
optimum along the fast direction of their moments but only 0.15 along the
slow one (0.11 to 0.19 by pattern), and a fifth of the slow part is left
after ten sectors. The mean ``c1`` is -0.60 when the first measured sector
starts and -0.81 after 35 training sectors, in both models. The floating-point model needs 6, 5, 6 and 6 passes
on sectors 0, 1, 2 and 4, against 3 or 4 on most later sectors, so these
sectors are marginal, and the small differences between the two running sets
decide them differently.

.. list-table:: First ten sectors of base seed 193000 (``make detection-training DETECTION_SEED=193000``)
   :header-rows: 1

   * - Detector and decoder
     - Running set
     - Failed sectors
     - Passes
   * - fixed point
     - own, after 10 training sectors
     - 4 (0, 1, 2, 4)
     - 45
   * - floating point
     - own, after 10 training sectors
     - 1 (7)
     - 44
   * - fixed point
     - floating point's, rounded to the pass set
     - 1 (2)
     - 47
   * - floating point
     - fixed point's
     - 1 (0)
     - 45
   * - fixed point
     - own, after 35 training sectors
     - 0
     - 36
   * - floating point
     - own, after 35 training sectors
     - 0
     - 32

On the other model's set each model fails one of the ten sectors, and with
longer training neither fails any. The loss right after training is
therefore neither a fault of precision nor of rounding in the statistics or
their update. It comes from the short training, which leaves marginal
sectors, and on a marginal sector the fixed point loses a little more than
the floating point through its written LLRs (see the next section). The ten
training sectors and the zone's shifts belong to the measurement and are
kept.

Choice of the fixed-point formats
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The detector's first release held whole-step levels and biases in the pass
set, taken from the running set by a right shift that rounds down, and
metrics and sample terms in whole LLR steps. ``make detection`` then failed
43 sectors in fixed point against 4 in floating point. The formats of the
:doc:`detector` chapter come from runs of a variant of the fixed-point model
with adjustable fraction widths. That variant is a modified copy of
``det_model.py`` and is not kept in the project. Every run below used the
back end and sectors of this section, and the formats were chosen from these
results, so the sets of base seed 93000 and 193000 were both used in the
choice. The set of base seed 293000 was run once, after the formats were
fixed.

.. list-table:: Failed sectors of 200, fixed point, by pass-set format
   :header-rows: 1

   * - Levels and biases
     - Metrics
     - Reliability
     - Seed 93000
     - Seed 193000
   * - whole steps, rounded down
     - whole LLR steps
     - whole
     - 43
     -
   * - whole steps, rounded
     - whole LLR steps
     - whole
     - 51
     -
   * - 1/2 step
     - 1/2 LLR step
     - rounded
     - 24
     -
   * - 1/4 step
     - whole LLR steps
     - whole
     - 20
     -
   * - 1/4 step
     - 1/4 LLR step
     - rounded
     - 13
     -
   * - 1/8 step
     - 1/8 LLR step
     - rounded
     - 7
     - 10
   * - 1/16 step
     - 1/16 LLR step
     - rounded
     - 9
     -
   * - 1/8 step
     - 1/8 LLR step
     - rounded down
     - 3
     - 3

The rows from 1/4 step down also carry the inverse variance in units of
1/4096, and the rows of 1/8 step and finer the log-variance in units of 1/8
LLR step. Limiting the prediction error to just under 32 steps changed no
sector. Holding the reliability with one fraction bit and rounding only the
written LLR gave 11 at base seed 93000. A ``det_llr_scale`` of 12 instead of
8 made both models much worse (33 fixed and 38 floating point), because the
reliability cap and the LLR clip then stand for fewer natural-log units.

With the pass set at 1/8 step, the fixed-point trellis makes the same
first-pass hard decisions as the floating point, give or take a few bits: on a
running set trained in floating point and rounded to the pass-set formats, a
script outside the project counted 18,633 wrong first-pass decisions over 20
sectors at base seed 193000 against 18,641 in floating point. The remaining
loss was in the written LLRs. Runs of the floating-point detector at base seed 193000,
with its channel LLRs quantized before its own decoder, failed 8 sectors with
rounding to the nearest whole step, 6 with steps centred on half steps and 0
with rounding toward zero, against 2 unquantized. Rounding toward zero damps
the overconfident soft output, which suits the offset min-sum decoder, so the
detector rounds each reliability down. The last row of the table is a variant
that differs from the final model only in the rounding of the variance sum,
and the final model measured 4 and 5 on the two sets with the earlier front
end.

The CI test ``detection_small`` runs 6 sectors after 2 training sectors at
20 dB, so that it shows within two minutes that the measurement runs and
decides. Its figures are not the target's. Both models decode all 6 sectors.
Before the formats above it failed the first sector in fixed point.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 20 50 30

   * - Test
     - Covers
     - Expected values
   * - ``code_model``
     - CRC, scrambler, PRBS-7, encoder (16 sectors, H c = 0, linearity,
       single-bit flips), sector layout
     - ``zlib.crc32``, bit-by-bit scrambler and PRBS-7, dense GF(2) solve
   * - ``backend_model``
     - detector engines 0 and 15 with erasures and priors, fixed and
       adapted, the statistics and update, the inverse variance, two
       decoder iterations
     - scalar detector, update and decoder
   * - ``detection_small``
     - detection target on 6 sectors at 20 dB
     - floating-point model
   * - ``ldpc``
     - ``dsg_ldpc`` against ``ldpc_vectors.py`` (cases above)
     - ``ldpc_model.py``
   * - ``det``, ``det_small``
     - ``dsg_det`` of both builds against ``det_vectors.py`` (cases and
       runs above)
     - ``det_model.py``
   * - ``top_loop_21db``, ``top_loop_21db_small``
     - ``dsg_top`` of both builds, one sector at 21 dB through the closed
       loop
     - front-end model, ``backend.py`` and ``records.py``
   * - ``axis_loop``
     - the two stream components in loopback, with stalls, masked fields,
       an aborted filler packet, a channel-reset renumbering and one planted
       wrong word that the sink must report
     - ``records.py``

Top-level plan
~~~~~~~~~~~~~~

The rows below are run in the top-level testbench with the stream
components. Expected records come from ``records.Scenario``, and the data of
each captured sector from ``backend.run_sector`` on the samples that the
equalizer model writes into the slot.

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - Case
     - Stimulus
     - Checked
   * - Records in order
     - back-to-back sectors at the top zone, random ``TREADY``
     - every record's data and status, sequence order, no stall
   * - No-data records
     - sync timeout, gate dropped in the data field, no zone set, both gates
       high
     - status word alone with the reason of :doc:`interface`
   * - Reclaim
     - a buffer full of sectors that all exhaust their iterations, with
       captures timed into the decoder write-back and before the first run
       ends
     - one complete iteration's data or no data, masked counts, order kept
   * - Six global iterations
     - one hard sector among sectors that converge in one pass
     - every neighbour decoded, records in order, cycles per sector
   * - Zone swap
     - two zones alternating while sectors of the old zone still iterate
     - data and iteration counts against the model
   * - Channel reset mid-packet
     - channel reset while a record is part-way out, then a read gate in
       the first clock after reset
     - filler packet marked aborted, numbering from 0, ``END_NO_ZONE``
       before the set is reloaded
   * - Host reset mid-packet
     - host reset on both streams mid-sector
     - ``TVALID`` and ``TREADY`` low in reset, next record and sector whole
   * - Write-stream errors
     - FIFO run dry mid-sector, early and late ``TLAST``, write gate dropped
     - written bits against ``code.sector_bits``, write status flags

Write path and loopback
-----------------------

The write port is checked against ``write_model.py``, which was written from
:doc:`write_path`. It takes the host words, the zone and the global settings,
builds the sector with ``code.sector_bits``, and gives each bit its
precompensation code from the zone's ``precomp`` table by the rule in the
"Write-precompensation" section of :doc:`write_path`, with the bits outside
the sector taken as 0. The mark length is the stored ``SM_LEN``, which holds
16, 24 or 32. ``wr_vectors.py`` takes both
the bits and the codes of its sectors from this model.

The loopback test closes the loop through the channel model. Its prep script,
``loopback_vectors.py``, models two sectors of random host words and turns the
modelled bits, behind 400 random bits (large build) or 208 (small build), into
a Lorentzian waveform at PW50/T 2.5 and 30 dB with ``waveform.py``. The
testbench programs zone 3 over APB with the register script of ``regmap.py``
(target (8, 0, -8), the zone values of the top-level test and a precompensation
table with eight different codes), queues both sectors on the write stream
with ``TVALID`` low in 20% of host clocks, and writes them with two write
gates four clocks apart. Each captured sector must match the model bit for
bit, so the waveform that is read back is the one that was written. Each
waveform is then played through the front-end model at the codes that the
block drives, and each read starts at the sampling instant of the first read.

.. list-table::
   :header-rows: 1
   :widths: 24 46 30

   * - Test
     - Stimulus
     - Checked
   * - ``wr``, ``wr_small``
     - ``dsg_wr`` alone, 14 sectors with a bursty host, underrun, early and
       missing ``TLAST``, a dropped gate, refused gates and resets
     - bits and precompensation codes against ``write_model.py``, write
       status flags
   * - ``loopback``, ``loopback_small``
     - ``dsg_top`` of each build at 450 MHz with a 180 MHz host clock, two
       sectors written back to back and read back from their waveforms
     - every bit and code on the write port, one ``wd_valid`` burst per
       sector, the first bits taken at the sixth clock edge after the gate
       is set (two for the synchronizer, three for the write path and one
       for the capture), ``WR_COUNT`` 2, ``WR_STATUS`` ``done`` only,
       ``INT_STATUS`` bit 3 set and bit 4 clear, both records' 1,023 words,
       ``seq``, ``zone_id`` and ``reason`` ``END_OK``, ``has_data``,
       ``crc_ok`` and ``converged`` set, ``partial``, ``sm2_framed``,
       ``aborted`` and ``error`` clear, then ``RECORD_COUNT`` 2,
       ``ERROR_COUNT`` 0 and ``LAST_STATUS``
   * - ``loopback_slow_host``
     - as ``loopback``, with a 125 MHz host clock and ``TVALID`` high in
       every host clock
     - as ``loopback``, so the write stream keeps ahead of the top zone at
       the slowest host clock that :doc:`write_path` allows
   * - ``loopback_21db``, ``loopback_21db_small``
     - as ``loopback``, with the waveforms at 21 dB and the detector's
       prediction and level adaptation on (the fields of ``top_loop_21db``,
       levels seeded from the target)
     - as ``loopback``, but each record and ``LAST_STATUS`` in every field,
       from the models

At 30 dB the iteration counts of the status word are printed but not
compared, because :doc:`interface` does not fix them for a sector that
converges in its first pass. At 21 dB the prep script
(``loopback_21db_vectors.py``) runs the closed-loop model over both reads as
the testbench plays them, each starting one clock after the last one's play
window with its phase offset moved by the code's change since the first
read, then the back-end model with the running set carried from the first
sector to the second. The testbench loads the second waveform one clock
before it starts it while the first still plays, and the model plays that
clock from the new waveform too. The script stops unless both sectors
decode in the model. The write-path error cases (underrun, misplaced ``TLAST``,
dropped gate, refusal) are run only in ``wr`` and ``wr_small``, not through
``dsg_top``.
