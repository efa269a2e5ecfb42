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
       zone id and the epoch. ``run_sector`` is the older entry point with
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
       zone 7 committed again (new epoch, level adaptation only, new
       seeds), and two of zone 12, whose first sector never reached the
       detector
   * - ``cancel``
     - first passes of zone 3 cancelled 1,200 and 2,000 clocks after the
       start between complete ones, then a first pass of a new tag
       cancelled one clock after the start and the next sector of that tag
   * - ``global``
     - two sectors whose later passes (global iterations 1 and 2) run after
       other sectors' first passes have moved the set on, one later pass
       cancelled mid-pass
   * - ``epoch_wrap``
     - two sectors of zone 3, then two more after the zone has been
       committed sixteen times with new values (level adaptation off, a new
       variance seed and LLR scale), so the tag is unchanged and the set is
       not reloaded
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

The detection target compares the fixed-point detector and decoder with the
floating-point model of the same algorithm over the same 200 sectors. Each
sector is random host data, encoded, mapped through the target (8, 16, 8)
with white Gaussian noise of 6.75 sample steps RMS added to the equalizer
output, and rounded to the 7-bit sample range. The front end is not in this
loop, so the run measures the back end's arithmetic alone. Both models run 16
engines, 4 local and 4 global iterations with offset 1. A sector fails when
its decoded data differ from the host words. The target is met when the
fixed-point failures are at most twice the floating-point failures.

You run it with ``python3 dv/model/detection.py``. The CI test
``detection_small`` runs the first 8 of the same sectors.

.. list-table:: Detection run, 200 sectors
   :header-rows: 1

   * - Model
     - Failed sectors
     - Mean global iterations
   * - fixed point
     - 3
     - 3.56
   * - floating point
     - 23
     - 3.12

The target is met. Note that the floating-point model fails more often than
the fixed-point one. The detector's metric is scaled for a noise variance of
8 (``(n0 * n0) >> 4``), which is well below the variance at this operating
point, so its reliabilities are too large. The fixed-point model clips them
(reliabilities at 63, channel LLRs at 31, check messages at 15), and the
floating-point model, which clips nothing, passes them on at full size. The
comparison therefore bounds the loss of the fixed-point arithmetic against
the same algorithm, and says nothing about the loss against a detector whose
metric is matched to the noise.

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
     - detection target on 8 sectors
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

The iteration counts of the status word are printed but not compared,
because :doc:`interface` does not fix them for a sector that converges in
its first pass. The write-path error cases (underrun, misplaced ``TLAST``,
dropped gate, refusal) are run only in ``wr`` and ``wr_small``, not through
``dsg_top``.
