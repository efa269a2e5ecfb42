Design review
=============

The architecture was reviewed before any design work by reviewers who had
only the requirements and the plan, and it was read again later for cases
where requests meet, resets and error paths. Each row gives a failing case
found on the plan, its severity, the fix now in the design, and the test or
run that covers it. A row whose test does not exist yet says so. Row 21
was found by a top-level test and not on the plan. Rows 22 to 26 come from
a later review of the changed sync search, asperity handling and unit
constraints, made on the same terms. Rows 27 to 31 come from the review of the
sync windows and the servo demodulator, made on the same terms. Rows 32 to 37
come from the review of the corrected SAM search, the gate synchronizers and
the shortest preamble, made on the same terms. Rows 38 to 41 come from the
review of two-reader combining, made on the same terms.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - One sector takes six global iterations among neighbours that converge
       in one pass. It finishes about 10 T after capture, and with eight
       result entries the ninth newer sector finds none free and is dropped.
     - serious
     - Twelve result entries in the large build and six in the small. The
       schedule is given in the buffer chapter.
     - ``throughput`` (case ``hard``) and ``make throughput``. The small
       build drops a neighbour in the same case (see the verification
       chapter).
   * - 2
     - Sync marks matched against bit decisions cannot work, because the
       slicer decides levels and two patterns can give one level.
     - serious
     - Each mark, with the two known bits before it, is expanded through the
       zone target and matched in the level domain.
     - ``acq_sync``
   * - 3
     - A tone freeze watching for period-4 decisions fires on every preamble.
     - moderate
     - The tone guard acts on decision-directed adaptation only.
     - ``eq`` (tone guard fires on decision-directed data only); ``acquisition``
       (no freeze on the preamble); ``top_corner`` and ``top_corner_small``
       (the 0.125, 0.375 and 0.25 tone sequence on decision-directed data at
       the top level, with the taps held and the next sector decoded);
       ``top_corner_21db`` and ``top_corner_21db_small`` (the same tones at
       21 dB, held through each tone and released on the data after them)
   * - 4
     - A codeword reached in the last allowed local iteration is reported as
       not converged.
     - moderate
     - The write-back forms the full syndrome from the rotated decisions of
       all 144 block columns.
     - ``ldpc``
   * - 5
     - Levels indexed by the full 5-bit branch pattern need bits the 16-state
       trellis does not hold.
     - moderate
     - Levels are indexed by the three bits the target spans. Predictors stay
       indexed by the 5-bit pattern.
     - ``det`` and ``det_small`` (run ``adapt``: asymmetric levels and
       data-dependent noise, bit for bit against the model);
       ``top_loop_21db`` and ``top_loop_21db_small`` at the top level
   * - 6
     - A lower-triangular parity part leaves its last column with weight 1.
     - moderate
     - Dual-diagonal parity in the IEEE 802.11n form with a weight-3 first
       parity column.
     - ``code_gen`` (weights and girth)
   * - 7
     - With the buffer full of sectors that exhaust their iterations, a
       reclaim inside the decoder's write-back mixes two iterations, and one
       before the first run ends streams stale data with a good CRC.
     - serious
     - Result entries carry a valid bit. A started write-back finishes.
       Sample and LLR memories have separate owners. A sector with no valid
       entry sends its status word alone.
     - ``sbuf``; ``throughput`` (case ``exhaust``) at the top level;
       ``ldpc_cancel`` (decoder cancels from four clocks before the first
       write-back write to two clocks after it)
   * - 8
     - A zone swap reloads the detector's levels while an older sector of the
       old zone has not had its first pass.
     - serious
     - The buffer marks the first sector opened after each commit in its
       descriptor, and the detector reloads when that sector's first pass
       starts. The descriptors of sectors opened earlier carry no mark, so
       their first passes keep the running set.
     - ``sbuf`` and ``sbuf_small`` (every first pass's mark against the
       reference model's count of commits, with commits at random clocks);
       ``det`` and ``det_small`` (runs ``zones`` and ``global``: a zone
       change with later passes of the old zone on their slot copies, bit for
       bit against the model); ``top_zone_swap_np`` and
       ``top_zone_swap_np_small`` swap zones between two reads at the top
       level with prediction and level adaptation on, the records against the
       model's running set. ``top_zone_swap_busy`` and
       ``top_zone_swap_busy_small`` commit the new zone while sectors of the
       old zone still iterate, whose later passes then run on their slot
       copies after the reload. ``top_zone_swap_21db`` and
       ``top_zone_swap_busy_21db``, with their small-build rows, run both at
       21 dB
   * - 9
     - Stream framing is lost after a write underrun or a channel reset
       mid-packet.
     - serious
     - Write sectors are framed by TLAST and a broken sector is discarded up
       to it. The read stream's host side completes an open packet with
       filler and an aborted status word.
     - ``fmt`` (read stream), ``wr`` and ``wr_small`` (write stream),
       ``loopback`` and ``loopback_21db``; at the top level ``reset`` and ``reset_small`` (each
       reset in mid-packet on both streams, and a transfer in the first cycle
       after each), ``write_dry`` and ``write_dry_small`` (underrun), and
       ``write_dry_overlap`` and ``reset_first_write`` with their small-build
       rows
   * - 10
     - After a channel reset alone the active zone set is lost and never sent
       again.
     - serious
     - The set has a valid bit, and the host side sends the selected entry
       again when the channel leaves reset.
     - ``regs``; ``reset`` and ``reset_small`` (a channel reset in
       mid-traffic, a read gate in the first clock after it and another after
       the set is reloaded)
   * - 11
     - Acquisition took at least 34 clocks before SM1 could be matched,
       against 200 bits allowed.
     - serious
     - Continuous correlation on the port samples, a one-stage phase and gain
       step, lock from the slicer error and an immediate sync search. The RTL
       locks 20 clocks after the gate at the earliest, not 15, because the
       start waits until the correlator window begins with the preamble.
     - ``acquisition`` (CI points); the full sweep is ``make acquisition`` and
       misses at some points (known issues)
   * - 12
     - Engines starting together meet on one single-port slot memory.
     - serious
     - Engine e starts e clocks late, with assembly and prefetch registers.
     - ``det`` (pass of 2,431 clocks), the buffer's assertion that no memory
       sees two accesses in one clock
   * - 13
     - The decoder's APP, Q and sign memories need a read and a write per
       clock, and unplanned banks collide in half the clocks.
     - moderate
     - Banks chosen with the base matrix and the schedule, stalls counted in
       the 650-clock budget.
     - ``ldpc`` (590 clocks per iteration, one bank stall)
   * - 14
     - An APB write to the entry being copied gives a mixed set.
     - moderate
     - The write waits with PREADY low until the copy has read the entry.
     - ``regs``
   * - 15
     - At a 125 MHz host clock the backlog after the six-iteration case lasts
       about 40 T.
     - moderate
     - The buffer chapter states the drain time for each host clock.
     - ``make throughput`` (case ``hard`` at 125 MHz and 450 MHz)
   * - 16
     - A one-cycle reset of one domain is missed by the other clock, leaving
       FIFO pointers out of step and the zone set never re-sent.
     - serious
     - Each domain latches its reset event until the other acknowledges it,
       and both ends of every crossing stay in reset until the handshake
       completes.
     - ``cdc``
   * - 17
     - A gate raised just after a zone selection uses the old zone without
       any flag.
     - serious
     - The ``ZONE_SEL`` write completes only after the channel has seen the
       commit, and a gate that rises while it is pending is refused with an
       error status.
     - ``regs``; the refusals in ``acq_sync`` and ``wr``
   * - 18
     - Taps damaged in one sector carry over and block every later sector
       of the zone, including rereads.
     - serious
     - Loop states are saved at each sector's start and restored after a
       sector without sync or with the runaway freeze. A commit of the same
       zone reloads the initial values.
     - ``eq`` and ``tim_agc`` (save, restore and reload); ``top_corner`` and
       ``top_corner_small`` (a runaway freeze and the next sector read
       normally), ``top_sync`` and ``top_sync_small`` (a sync timeout and the
       next read, also at 21 dB in ``top_sync_21db`` and
       ``top_sync_21db_small``)
   * - 19
     - The detector misses a zone change when the first sector of the new
       zone is never captured.
     - moderate
     - A marked sector that is dropped before its first pass starts hands
       its mark on: to the next sector opened while it has no slot or loses
       it to a gate drop, and to the next first pass when it is reclaimed
       while waiting. The mark cannot wrap, so any number of commits between
       two first passes still reloads.
     - ``sbuf`` and ``sbuf_small`` (marks of refused, closed and dropped
       sectors handed on, against the reference model; neither build reaches
       a reclaim before a first pass); the proof tasks ``sbuf_cover`` (a
       marked sector reclaimed before its first pass, and the next first
       pass) and ``sbuf_bmc`` (that pass carries the mark);
       ``det`` and ``det_small`` (run ``zones``: a zone whose first sector
       never reached the detector, and run ``epoch_wrap``: a recommit of the
       running zone with new values that must reload); ``top_zone_swap_busy``
       and ``top_zone_swap_busy_small`` at the top level, where the first
       read of the new zone ends with a sync timeout, and
       ``top_zone_swap_busy_21db`` and ``top_zone_swap_busy_21db_small`` with
       the new zone read at 21 dB
   * - 20
     - Updating the selected entry word by word puts half-updated sets into
       use, because every write to it copied it again.
     - serious
     - Table writes never copy. Only a ``ZONE_SEL`` write commits.
     - ``regs``
   * - 21
     - The asperity detector releases a few clocks after its window falls
       below ``ta_level``. On a slow decay the residual offset that the
       highpass passes after the release crosses ``ta_level`` again, so the
       pole code toggles and the samples between the toggles are not erased.
     - moderate
     - A lower release level and a hold of quiet windows in the zone
       (``ta_release``, ``ta_hold``), described in the Offset correction and
       equalizer chapter, section Thermal asperities.
     - ``top_asperity`` and ``top_asperity_small`` at 30 dB,
       ``top_asperity_21db`` and ``top_asperity_21db_small`` at 21 dB (one
       rise and one fall of the pole code for each of five asperities);
       ``dfe`` (the release against the testbench's own detector)
   * - 22
     - Port delays are measured from a virtual clock with latency. The
       clock-tree step propagates every clock, the virtual one included, so
       from then on the ports of ``dsg_sbuf`` are again timed from the ideal
       edge. Written as source latency instead, the latency survives but is
       one value for both corners, so the fast corner shows false hold
       failures on outputs and false slack on inputs.
     - serious
     - Every port delay of the unit constraints is measured from a reference
       pin, the clock pin of a register of the unit, which is propagated at
       each corner. The Implementation chapter, section Constraints, says how
       the pin is chosen.
     - ``make pnr`` of all fourteen unit runs under the changed constraints;
       ``make pnr-report`` prints the reference pin and its insertion delay
       at each corner beside the slacks (Implementation chapter, section
       Layout results)
   * - 23
     - A 4x asperity on the data field. The moving average falls below the
       detection threshold while the offset is still about that large, so
       the erasures stop early, and neither the samples before detection nor
       the FIR outputs that a marked sample touches are marked. Tens to a
       hundred confident wrong samples per asperity reach the detector and
       its level and predictor sums.
     - serious
     - Samples are erased from detection until the average first falls below
       the release threshold, and clipped samples always. The mark is widened
       backwards by the averaging window and forwards by the FIR span on a
       copy of the flags that travels with the samples. The offset loop runs
       again once detection ends, and marked samples never enter an
       adaptation sum (Offset correction and equalizer chapter, section
       Thermal asperities).
     - ``top_asperity`` and ``top_asperity_small`` at 30 dB and
       ``top_asperity_21db`` and ``top_asperity_21db_small`` at 21 dB, each
       printing every asperity's erased span and comparing every captured
       erasure flag with the reference model (rows that fail are listed in
       the known issues with their cause); ``eq`` (erase spans driven inside
       and outside an asperity); ``make asperity-seeds`` (seed base 9600,
       model only); the assertions ``assert_offset_sum_unmarked``
       (``dsg_dfe``), ``assert_lms_sum_unmarked`` (``dsg_eq``),
       ``a_gain_sum_unmarked`` (``dsg_agc``), ``a_ted_sum_unmarked``
       (``dsg_tim``) and ``assert_sum_unerased`` (``dsg_det_stats``) in
       every test that runs those units
   * - 24
     - An asperity in the last 1,000 bits of a sector in zone 3, and the next
       sector in zone 4 back to back. The hold runs through the gap, the zone
       swap happens mid-hold, and the next gate rises with every loop held, so
       its gain and phase steps cannot act and it times out on clean media.
     - serious
     - An asperity ends with its read gate. When the gate falls, the loops
       are freed and the pole steps back to the normal code in the gap.
     - ``top_asperity_swap_21db`` and ``top_asperity_swap_21db_small``: an
       asperity in the last 1,000 bits of a sector, a zone swap and a clean
       sector back to back at 21 dB, which acquires from the normal pole with
       the loops free and decodes
   * - 25
     - Target (1, 0, -1) and a 16-bit mark. A window one bit early differs
       from the samples by one level spacing in about six positions, which a
       margin of 0.75 spacing lets through about one time in five, so with a
       tolerance of 2 a few reads in 200 are framed one bit early and fail
       their CRC after the full iteration bound.
     - serious
     - On a hit, the search takes the best window within two bits either
       side. SM2 is searched around where SM1 puts it and places the data
       field when found. Marks and margin are chosen from the false-hit
       probability at every shift (Acquisition chapter, section Sync search).
     - ``acq_sync`` (windows one bit early and one late under noise, an SM1
       placement corrected by SM2, the margin's edges, every mark length);
       ``make sync-reads`` (1,000 reads of each build at 21 dB);
       ``make acquisition`` (SM1 found in every read of the sweep). The
       default marks and margin come from ``dv/model/mark_false_match.py``
   * - 26
     - With 40% input and 40% output delays, each end of a path between two
       units may use 60% of the period. Two units that each pass alone make
       a 120% path at the top level, and a combinational feedthrough can
       reach 140%.
     - serious
     - Every input gets 40% and every output 70% of the period, so the two
       ends add up to 90% and leave 10% for the route. A path from an input
       port to an output port fails, and the ones the RTL had were removed.
     - ``make pnr`` of every unit under the changed constraints, and
       ``make pnr-synth``, whose ``ports_through.txt`` names each output that
       an input reaches through logic alone (none after the fixes in
       ``dsg_eq``, ``dsg_acq``, ``dsg_fmt`` and ``dsg_wr``)
   * - 27
     - Large build at 0.9 Gb/s, 4 samples and so 2 servo bits a clock,
       ``srv_pre_len`` 32. The DFT, its adder tree and accumulator and the
       CORDIC give the preamble's phase about 19 clocks after the gate, while
       the SAM window must open by servo bit 30, so half of an 8-symbol SAM
       passes before any symbol can be decided and every wedge misses its SAM.
     - serious
     - The samples, the NCO positions and the gate's fall pass through a
       delay line of the fixed DFT-to-phase latency (26 clocks). The servo
       chapter gives the latency and the shortest ``srv_pre_len``, now
       ``srv_settle`` + ``srv_dft_len`` + 4 K + 2 with the candidate places
       of row 34.
     - ``srv`` and ``srv_small`` (the shortest preamble and one 2 servo bits
       shorter, at 4 samples per servo bit); ``srv_top_rates`` and
       ``srv_top_rates_small`` (the inner zone at 4 samples per servo bit
       with ``srv_pre_len`` 32 through ``dsg_top``, SAM found)
   * - 28
     - Gate on the preamble's first bit, ``preamble_len`` 200, 16-bit marks,
       a window of 12 bits. The synchronizer and the sample pipeline take 2
       to 3 clocks, so counted from the clock that takes the gate SM1 ends 16
       to 24 bits before the centre of a window placed at 216, and SM2 is off
       by the same amount. Every read times out.
     - serious
     - The windows are centred on the expected place less the sync latency,
       a constant of the specification (35 bits in the large build, 18 in
       the small one, Acquisition chapter, section Sync windows). The window
       covers only the synchronizer's one-clock spread and the gate's
       placement error.
     - ``acq_sync`` (each mark at the first and last position of its window
       and one bit beyond each, at every lane offset of both builds);
       ``top_sync_window`` and ``top_sync_window_small`` (the gate at the
       earliest and latest place the window allows, SM1 at each edge of its
       window, SM1 one bit beyond each edge framed by SM2, both marks beyond
       their windows ending with ``END_SYNC_TIMEOUT``). The large-build row
       is a known issue: one of its reads misses SM2 at its place at 21 dB
   * - 29
     - ``preamble_len`` 64. SM1's window closes before lock, so every read
       takes the missed-SM1 path. If the gap were then used as known data
       placed only within the window, seven reads in eight would adapt the
       taps against a shifted PRBS-7 reference and miss SM2 on clean media.
     - serious
     - The gap is used for data-directed adaptation only after an SM1 hit.
       After a miss the taps hold (``loop_ctl.tap_hold``) until SM2 frames
       the sector, while gain and timing go on. The acquisition chapter gives
       bound below which no read can lock on its preamble (96 bits in the
       large build, 48 in the small one) and the lock rate above it from
       ``make lock-rate`` (every read locks from 144 and 72 bits).
     - ``acq_sync`` (the tap-hold clock after a missed SM1); ``eq`` (taps held
       under ``tap_hold``); ``top_sync_window`` and ``top_sync_window_small``
       (a missed SM1 with a 1,024-bit gap framed by SM2, a 32-bit gap);
       ``top_sync_window_short`` and ``top_sync_window_short_small``
       (``preamble_len`` 64, framed by SM2 and decoded). Both short rows are
       known issues: the large build cannot lock on a 64-bit preamble
   * - 30
     - Write gates for locations N and N+1 with both sectors queued. Gate N
       rises during a servo wedge, is refused and takes no words, so gate N+1
       writes sector N, and every later sector lands one place late if the
       controller does not repeat the refused gate.
     - moderate
     - None in the design. A refused gate takes no words and its sector waits
       for the next accepted gate, with a ``refused`` status and interrupt.
       The write path chapter says that the controller repeats a refused gate
       before it moves on, and the servo chapter names the servo gate among
       the causes of a refusal.
     - ``srv_top_write`` and ``srv_top_write_small`` (a write gate during a
       wedge is refused with no word taken, and the same sector is written
       whole at the next gate)
   * - 31
     - Host reset held for 200 us at the top zone, a wedge every eight
       sectors. Two wedges are taken while the host side accepts nothing, so
       a result is dropped or the unit stalls, and after the reset a result
       up to 200 us old pulses ``srv_valid`` as if current.
     - serious
     - The servo gate comes under the host-reset rule like the other gates: a
       wedge in progress is dropped, the gate is ignored until the reset has
       ended and a zone set is loaded, and a result that the host side has
       not taken is discarded.
     - ``srv_top_resets`` and ``srv_top_resets_small`` (a channel reset and a
       host reset alone, each in mid-wedge and with a result in the
       crossing, then a wedge in the first clocks the rules allow, no stale
       result); ``srv_top_commit`` and ``srv_top_commit_small`` (a commit
       during a wedge waits for its end); ``srv_order`` (one result per taken
       gate, in gate order, proved at the unit)
   * - 32
     - SAM 11000011 (8 symbols), tolerance 2, window 8, searched at one
       alignment on whole tone periods. Written inverted, the candidate 8
       servo bits early holds four preamble symbols and then the inverted
       first half, which equals the second half, so it hits whenever two of
       the four preamble decisions agree, in 11 of 16 wedges, with an OK
       status and the track read 8 servo bits early.
     - serious
     - A symbol whose correlation is below a threshold from the preamble's
       amplitude (``srv_weak``, register ``SRV_WEAK``) is weak and counts as
       an error in the SAM compare, and every preamble symbol is weak at the
       searched alignment. The default SAM is chosen against inverted and
       shifted copies, and ``SRV_SAM`` refuses a length, window and
       tolerance outside ``srv_sam_len`` >= 2 K + 2 ``srv_sam_tol`` + 1
       (servo chapter, section SAM search).
     - ``srv_top_sam`` and ``srv_top_sam_small`` (an inverted SAM ends with
       ``SRV_SAM_MISSED`` and no field but the amplitude); ``regs`` and
       ``regs_small`` (each refused combination); ``make servo-wedges``
       (no wedge with an OK status and a wrong track or wedge number, with
       inverted and damaged SAMs among the wedges); ``make servo-defaults``
       (the probability per wedge of a wrong place taken with an OK status)
   * - 33
     - Window 16 or more. The candidate 16 servo bits early lies wholly in
       the preamble, whose symbols at the searched alignment are decided by
       noise, and hits in about 14 % of wedges whatever the SAM.
     - serious
     - The weak-symbol rule of row 32, and the refusal rule of ``SRV_SAM``,
       which bounds the window by the SAM's length and tolerance.
     - ``srv_top_sam`` and ``srv_top_sam_small`` (a wedge at the widest
       window that ``SRV_SAM`` takes, SAM found at its place)
   * - 34
     - Window 3 and the gate 2.5 servo bits late. The phase snaps positions
       to the tone, so the SAM appears one tone period (4 servo bits) from
       its expected place, outside a window of 3, and the wedge reports a
       missed SAM although the gate was placed within the window.
     - moderate
     - The search looks at every place a whole number of tone periods from
       the expected one that a gate error of up to ``srv_sam_window`` can
       give, up to ``srv_sam_window`` + 2 servo bits either side, and the
       shortest servo preamble accounts for the earliest of them.
     - ``srv_top_sam`` and ``srv_top_sam_small`` (the gate at each end of the
       window and 2.5 servo bits late with window 3, SAM found);
       ``srv_top_rates`` and ``srv_top_rates_small`` (the shortest preamble
       of the rule at 4 samples per servo bit)
   * - 35
     - ``srv_phase_ofs`` off by two servo bits (half a tone period). Symbols
       stay on the searched alignment but every candidate is one symbol off,
       and a SAM with only two transitions matches its own one-symbol shift
       within tolerance 2, so half or more of the wedges report OK with
       fields one symbol off.
     - moderate
     - The default SAM is chosen against shifts by whole symbols, not only
       whole tone periods, and against ``srv_phase_ofs`` off by one and by
       two servo bits.
     - ``srv_top_sam`` and ``srv_top_sam_small`` (``srv_phase_ofs`` wrong by
       one and by two servo bits, each wedge ``SRV_SAM_MISSED``);
       ``make servo-defaults``
   * - 36
     - Synchronizer and gate register both reset to 0 and the servo gate high
       through a channel reset. The second stage rises two clocks after the
       release while the gate register is 0, so a rise is taken in the middle
       of a wedge. A host reset does not reset the channel-side synchronizer
       at all.
     - moderate
     - The servo stages of the synchronizer and the servo unit's gate
       registers leave a channel reset at 1, and the gate registers are held
       at 1 while the host reset state is seen, so a servo gate rising within
       two clocks of a reset's end is ignored until it falls and rises
       again. No logic reads a synchronizer's first stage, and each unit
       takes its gate one register after the synchronizer.
     - ``srv`` and ``srv_small`` (the gate held high through each reset and
       rising in each of the first three clocks after it, with the zone set
       held valid); ``srv_top_reset_gates`` and ``srv_top_reset_gates_small``
       (the same through ``dsg_top``, no result until the gate falls and
       rises again); ``srv_top_commit_gates`` and
       ``srv_top_commit_gates_small`` (read and servo gates rising in every
       clock from three before to three after a zone commit lands);
       ``top_commit_write`` and ``top_commit_write_small`` (the same for a
       write gate, each sector written wholly on the old or the new set)
   * - 37
     - Large build. The lock check's first samples reach the port 12 clocks
       after the gate, so below about 104 bits no read locks, a certain
       bound. A figure measured over many reads marks where lock becomes
       reliable, and some reads below it still lock, so a model that times
       out every read below the measured figure disagrees with the RTL. With
       preamble 64, gap 1,024 and a lock timeout under about 1,120 bits, the
       lock timeout ends the read before SM2's window closes.
     - moderate
     - The acquisition chapter gives the timing bound per build and, apart
       from it, the lock rate against ``preamble_len`` at 21 dB from
       ``make lock-rate``. The bit-exact model decides the reads between
       them, and the chapter says which timeout ends a read that never
       locks.
     - ``make lock-rate``; ``top_sync_window_short`` and
       ``top_sync_window_short_small`` (``preamble_len`` 64);
       ``top_sync_preamble_lock`` and ``top_sync_preamble_lock_small`` (a
       read at the shortest preamble at which every read of the lock-rate
       run locked, SM1 damaged, framed by SM2 and decoded)
   * - 38
     - Two-reader read with ``rd_delay`` 15 at eight lanes. Both ADCs take the
       phase and gain steps in one clock, but the secondary's samples reach
       the sum 15 bits later, so for two clocks the lock check and the timing
       and gain loops see corrected primary samples summed with uncorrected
       secondary ones and steer away. With one more adder stage for the 20
       products of a lane, lock and SM1 come after 208 bits, past the
       200-bit target.
     - missed target
     - The 2 x T products of a lane are summed in a carry-save tree that keeps
       the FIR's two summing stages. In a two-reader zone the timing, gain
       and offset updates and the lock check wait ceil(``rd_delay`` / L)
       clocks more after the step (two-reader chapter, section Start, wait
       and lock).
     - ``make acquisition-two-reader`` (``rd_delay`` 0, 8 and 15, 32 phases,
       each reader's gain error up to 6 dB, every point locked and framed by
       SM1 within 200 bits); ``top_two_reader_delays`` (``rd_delay`` 0, 7 and
       15, each with a fraction of a bit, equal to the model in every clock);
       ``tim_agc`` and ``dfe`` (the wait in the loops)
   * - 39
     - Two-reader zone, the secondary dead (noise only, railing, or clipping
       with a tone). Forcing its input to zero leaves the primary with its
       half of the joint taps, so the preamble reaches the slicer at half the
       target levels, lock fails and every sector of the zone times out. A
       railing secondary erases the whole stream and holds every loop.
     - serious
     - Each zone entry holds one-reader taps besides the combination's. A
       sector falls back when, at the step, the secondary shows no tone or
       its asperity detector (with its clip count) has fired: the primary
       loads the one-reader taps, the secondary's input is zeroed and its
       marks and holds masked, the combination's taps are kept for the next
       sector, the detector's sums are not applied, and the status says so.
     - ``top_two_reader_fallbacks`` (the secondary silent, railing and
       clipping with a tone, each falling back and decoded, and the next
       two-reader sector starting from the kept taps); ``eq_two_reader``
       (fallback starts and the restore at the gate fall against the
       model); ``sbuf`` and ``det`` (``no_sums`` to the detector)
   * - 40
     - Zone 7 two-reader with reader 0 primary. Reader 0 dies and firmware
       rewrites entry 7 to one-reader mode with reader 1 primary. If only a
       change of zone number reloaded the front end, reader 1 would be
       filtered with reader 0's half of the joint taps and every retry would
       fail lock.
     - serious
     - Every commit, of another zone or of the selected entry rewritten,
       reloads the front end of both readers and marks the next sector for
       the detector's reload.
     - ``top_two_reader_rewrites`` (a two-reader entry rewritten in place to
       one-reader mode on the other reader, and back, each first sector after
       the commit starting from the rewritten entry's taps and decoded)
   * - 41
     - Roles swapped at the port register. Reader A's DFE offset is +4 LSB and
       reader B's -3 LSB, both converged. After a commit that swaps the
       primary, each DFE applies the other reader's offset, leaving 7 LSB of
       error at acquisition, and the servo demodulator moves to the other
       reader with nothing in the result to say so.
     - moderate
     - Everything of a physical reader (port register, DFE state, pole code,
       correlator, gain code) stays with it, and the roles are chosen after
       the DFEs with each loop handed the error of its reader's role. The
       servo result names the reader it was read from.
     - ``top_two_reader_primary_swaps`` (commits that swap the primary with
       the readers four and a quarter bits apart, a two-reader read on each
       side, acquired and decoded); ``regs`` (the reader bit of
       ``SRV_STATUS``)
