Sector buffer and read stream
=============================

``dsg_sbuf`` holds every captured sector while the detector and the decoder
iterate over it, and ``dsg_fmt`` sends the decoded sectors to your host on the
read stream, in the order their read gates came. This chapter gives the rules
both units follow, which are the rules that the buffer testbench's reference
model and the proofs check.

Slots, entries and owners
-------------------------

The buffer has ``CFG.slots`` slots and ``CFG.results`` result entries (4 and 12
in the large build, 3 and 6 in the small build). A slot has two parts with
owners of their own. The sample part holds the 36,928 captured samples of the
data field and postamble, and the LLR part holds the channel LLRs that the
detector writes and the extrinsic LLRs that the decoder writes. A result entry
holds the 32,768 decided information bits of one sector and a valid bit.

.. list-table:: Owners
   :header-rows: 1

   * - Part
     - Owner
     - From
     - Until
   * - Sample part
     - writer
     - the first beat of a capture that was given the slot
     - one clock after the last beat (the last word is written then)
   * - Sample part
     - detector
     - the end of the capture
     - the sector leaves the slot
   * - LLR part
     - detector
     - the slot is given to a capture
     - the detector pass ends
   * - LLR part
     - decoder
     - the detector pass ends
     - the decoder run ends, or the sector is done
   * - Result entry
     - decoder
     - the capture is given the entry
     - the sector is done
   * - Result entry
     - output
     - the sector is done with data
     - the host side has sent the record's status word

A part with no owner is free. Ownership means that the unit may touch the part.
The detector touches its slot only during a pass that was granted to it, and
the decoder only during a run. Every memory port in the buffer is given to the
owner of the part behind it and to nobody else, so a request from a unit that
does not own the part never reaches a memory. A request that does arrive from
a non-owner is an error that the buffer's assertions report. The one exception
is the clock of a detector cancel, in which the detector may still issue a
request that is dropped.

Each memory is a separate macro per slot or entry: the samples (256-bit words,
32 samples a word), the channel LLRs and the extrinsic LLRs (1,536-bit words,
one block column a word), and the results (128 words of 256 bits). A write
takes effect at the end of the clock it is presented in. A read presented in
clock n returns its word in clock n+2 at every read port (``det_smp_data``,
``det_ext_data``, ``dec_chn_data`` and ``res_data``). The memory gives the word
in clock n+1, and the buffer registers it once more after the read
multiplexer, so that every read data port leaves from a register.

Capture
-------

The read sequencer (``dsg_acq``) opens a sector with a one-clock ``open``. The
buffer answers exactly one clock later with ``accept``, or with ``refuse`` when
16 records are outstanding. A refused gate produces no record and pulses
``overrun_pulse`` in the same clock as ``refuse``, which the registers count.
An accepted gate takes the next sequence number (0 after reset, modulo 256),
and the buffer samples the descriptor from the active zone set in the clock of
``open``: the zone id, the target, the detector levels, the local and global
iteration limits, the decoder offset and the last four bits of SM2. The
descriptor also carries the reload mark (see `Reload mark`_).

After ``accept`` the sector ends in one of two ways:

* ``close`` with a reason and no beats. The record has no data and carries the
  reason.
* ``first`` with the first beat, then one beat each clock, the last marked
  ``last``. The buffer answers ``alloc_ok`` or ``alloc_fail`` one clock after
  ``first``. After ``alloc_fail`` the beats are dropped and the record has no
  data, with reason ``END_NO_SLOT``. A ``close`` during the beats frees the
  slot and the entry at once and gives a record with no data and the close's
  reason (``END_GATE_DROP``).

The allocation needs a free result entry. It takes the lowest-numbered free
slot, or, when every slot is busy, ends the oldest sector that is still
iterating (reclaim, below). Without a free entry the capture fails, even when a
slot is free. The writer packs LANES samples a beat into a 256-bit word and
writes one word every 32 / LANES clocks, one clock after the word's last beat.

Scheduling
----------

A sector is ready for the detector from the second clock after its last beat,
and from the clock after a decoder run that returns it ends. It is ready for
the decoder from the clock after its detector pass ends. In every clock in
which a unit is idle, the buffer grants it one ready sector, chosen in this
order:

1. A sector in its first global iteration (``desc.global_iter`` = 0) goes
   ahead of every sector in a later one.
2. Among sectors of the same kind, the oldest goes first (the lowest sequence
   number, taken modulo 256 over the 16 outstanding records).

In the small build, and in any build with fewer than four slots, the detector
also holds back later passes. While a first pass is pending, a sector in a
later global iteration is granted the detector only in the clock after a
detector pass has ended with ``done``. A first pass is pending from the clock
after the first beat of a capture that was given a slot until that sector's
first pass is granted. The decoder has no such hold. The large build has none
either, so there a later pass takes the detector whenever no first pass is
ready.

First passes start in gate order, which the reload mark relies on (see
`Reload mark`_). A sector captured into a slot whose LLR part still drains a
cancelled decoder run is not ready until that run ends (see `Reclaim`_), and a
younger sector could be ready first. While the oldest sector that waits for
its first pass is held back in this way, the detector is granted no sector.

The grant is visible one clock after it is decided, as ``start`` with the slot
and the descriptor (and the entry, for the decoder). No grant is made in the
clock of a ``first``, so that a slot that is reclaimed in that clock is never
granted.

A pass or run that has started is not interrupted, except by reclaim. The
detector is idle when the buffer has no pass outstanding and ``busy`` is low.
The decoder is idle when the buffer has no run outstanding and the decoder's
``busy`` was low in the clock before, or that clock had a ``done``. The buffer
reads the decoder's ``busy`` through a register, so the decoder must lower
``busy`` in the clock after its ``done``. A pass or run is outstanding up to
and including the clock of its
``done``, so neither unit is granted a sector in that clock. A cancelled
decoder run stays outstanding until its ``done`` with ``aborted`` set.
After a detector cancel the buffer waits three clocks and for ``busy`` to fall
before the next grant. A ``done`` that the detector raises in the clock of its
cancel is ignored.

Global iteration
----------------

``desc.global_iter`` counts the decoder runs that a sector has completed. In
the first detector pass it is 0, and the detector uses no priors. When a
decoder run ends, the entry's valid bit is set and the count goes up by one.
The sector is then done when the run converged or the count has reached the
zone's ``iter_global`` (a limit of 0 counts as 1). A done sector frees its slot
and passes its entry to the output. Otherwise it is ready for the detector
again, and its next pass reads the extrinsic LLRs of the run that just ended.
A sector therefore leaves after at most ``iter_global`` global iterations.

Reclaim
-------

When a capture needs a slot and none is free, the oldest sector that is still
iterating (waiting for or on the detector, waiting for or on the decoder) is
ended in the clock of ``first``:

* Its sample part goes to the writer at once.
* A detector pass on it is cancelled (``det_req.cancel`` in the next clock).
* A decoder run on it is cancelled (``dec_req.cancel`` in the next clock). If
  the decoder's write-back has started by the clock of the cancel, the
  decoder finishes the run. With the write-back interval of :doc:`decoder`
  this is the case when the reclaim comes 149 clocks or fewer before the
  clock of the run's ``done``. Otherwise the run ends with ``done`` and
  ``aborted`` two clocks after the reclaim. Until the run ends, the slot's
  LLR part stays with the decoder and the new sector is not ready for the
  detector.
* Its record carries the decisions of its last complete global iteration, with
  ``partial`` set and reason ``END_OK``, when its entry is valid. When the
  entry never became valid, the record has no data and reason
  ``END_RECLAIMED``, and the entry is freed.

A reclaimed sector that was on the decoder finishes its record when the run
ends. If that run ended normally, it counts as a complete iteration. If the
oldest iterating sector finishes on its own in the same clock, it leaves as a
normal sector and the capture takes its slot. Captures are taken one at a time,
so a sector that is being captured is never reclaimed.

Reload mark
-----------

The detector keeps one running set across sectors and reloads it from the
descriptor of a first pass that carries the reload mark (``desc.reload``).
The mark therefore decides which sector first uses a committed zone set. The
buffer keeps a pending flag, which reset and every ``set_load`` set. The next
``open`` takes the flag into the sector's descriptor and clears it, and a
``set_load`` in the clock of that ``open`` counts for it, as the descriptor is
sampled from the new set in that clock. A later pass leaves the mark unused.

A marked sector that never starts its first pass hands its mark on, so that
the mark of a commit is never lost:

* When the gate is refused, closed before its first beat, or answered with
  ``alloc_fail``, or when a ``close`` during the beats frees its slot, the
  pending flag is set again and the next sector opened takes the mark.
* When the sector is reclaimed while it waits for its first pass, the buffer
  holds the mark and sets it in the descriptor of the next first pass that it
  grants. Every sector still waiting then is younger, so that is the next
  sector in gate order that reaches the detector.
* A first pass that has started has reloaded the set, because the detector
  reloads in the clock after the start. When a reclaim cancels that pass, the
  mark is spent, and the next first pass continues from the reloaded set.

The first sector to use a committed set is then as follows.

.. list-table:: First sector on a committed set
   :header-rows: 1

   * - Case
     - Sector that reloads the detector
   * - A commit of a new zone
     - the first sector opened after the commit, which also samples the new
       set
   * - A commit of the same zone, with or without new values
     - the same sector. Every commit is marked, whatever its zone id
   * - Two or more commits between two opens
     - the next sector opened, with the set of the last commit. The earlier
       sets are never used
   * - A commit whose first sector never reaches the detector (refused gate,
       sync timeout or other close before the beats, no slot, gate drop,
       reclaim before its first pass)
     - the next sector opened that reaches a first pass, with its own
       sampled set
   * - A commit whose first sector's first pass is cancelled by a reclaim
     - the cancelled sector. Its statistics are dropped, and the next first
       pass runs on the reloaded set
   * - Reset
     - the first sector that reaches a first pass after reset. The detector
       also loads on its first first pass after reset without the mark

First passes are granted oldest first (see `Scheduling`_), so every first
pass after the marked one runs on the new set until the next mark.

Records
-------

Every accepted gate produces exactly one record, and records leave in sequence
order. The record queue holds 16 records, from acceptance until the host side
has sent the status word. A record is finished in the clock after the event
that ends its sector (the ``done`` of its last decoder run, a ``close``, a
failed allocation or a reclaim), because the buffer registers the finished
record before it enters the queue. ``rec_valid`` is high while the oldest
record not yet taken is finished, so it can rise two clocks after that event.
``dsg_fmt`` raises ``rec_ready`` from its own registers while it is between
records and the stream crossing is out of reset, and the record is taken in
every clock in which both are high (``rec_take`` at the buffer).
``rec_ready`` never depends on ``rec_valid`` in the same clock, so neither
unit has a path from an input to an output. ``rec_release`` is one pulse per
status word sent, in order, and frees the oldest taken record and, if it has
data, its entry.

.. list-table:: Record and status fields
   :header-rows: 1

   * - Field
     - Normal end
     - Reclaimed
     - No data
   * - ``seq``
     - gate's sequence number
     - same
     - same
   * - ``zone_id``
     - zone of the set at ``open``
     - same
     - same
   * - ``has_data``
     - 1
     - entry valid
     - 0
   * - ``crc_ok``
     - the CRC comparison in ``dsg_fmt``
     - same with data, else 0
     - 0
   * - ``reason``
     - ``END_OK``
     - ``END_OK`` with data, else ``END_RECLAIMED``
     - close reason or ``END_NO_SLOT``
   * - ``partial``
     - 0
     - ``has_data``
     - 0
   * - ``converged``
     - last run's result
     - last complete run's result
     - 0
   * - ``global_iters``
     - completed global iterations
     - same
     - 0
   * - ``local_iters``
     - last run's local iterations
     - last complete run's
     - 0
   * - ``sums_applied``
     - from the first detector pass
     - same, 0 if that pass was cancelled
     - 0
   * - ``sm2_framed``
     - from ``first``
     - same
     - from ``first`` when there was one, else 0

Read stream
-----------

``dsg_fmt`` takes the oldest finished record once the stream crossing is out of
reset. For a record with data it reads the 128 entry words in order and splits
each into eight 32-bit words, word w being bits 32w+31 to 32w of the sector's
information bits. The entry words wait in a buffer of two. A read is issued
only while the full buffer words and the reads in flight number fewer than two,
and each word is written into the buffer when it arrives, two clocks after its
read. The first data word is ready in the fourth clock after the record is
taken. Because an entry word lasts eight clocks and the next one arrives within
three, the reads never hold back the words. The channel side descrambles every
word with the sector LFSR (32 steps a clock), runs the CRC-32 over words 0 to
1,022 (32 bits a clock), pushes those 1,023 words into the stream FIFO, and
compares word 1,023 with the inverted CRC. The status word follows with
``TLAST``: ``crc_ok`` is the comparison, ``aborted`` is 0, and ``error`` is set
unless ``has_data``, ``crc_ok`` and ``converged`` are all set. A record with no
data is the status word alone. The channel side pushes one word a clock while
the FIFO has room.

The FIFO (33 bits, 16 words) carries each word with its ``TLAST`` into the host
domain. The host side drives ``m_axis_*`` from its own output register, so
``TVALID``, ``TDATA`` and ``TLAST`` stay stable until ``TREADY``, and it
sustains one word per host clock. When a status word leaves on the stream, the
host side copies it to the registers (``stat_valid`` one clock later) and
returns one credit. Credits cross as a 5-bit gray count, and the channel side
turns each new credit into one ``rec_release``.

Resets
------

A channel reset alone clears the buffer and ``dsg_fmt``'s channel side. Every
slot, entry and record is dropped, sequence numbers restart from 0, and the
pending reload flag is set, so the first sector after the reset is marked. The
FIFO and both ends of the credit path are held in reset by the crossing resets,
so no word or credit of the old records survives. The host side is not reset,
and it behaves as follows while ``host_chan_reset`` is high:

* It stops reading the FIFO at once.
* A word already in its output register is still sent, but a status word sent
  from there returns no credit.
* If a packet is part-way out (at least one data word loaded and no status word
  yet), the host side completes it with data words of 0 up to 1,023 data words,
  then a status word with ``aborted`` = 1, ``error`` = 1, reason
  ``END_ABORTED`` and every other field 0 except ``seq``.
* The ``seq`` of that status word is one more than the ``seq`` of the last
  status word the host side took from the FIFO, or 0 if it has taken none
  since its own reset or the channel reset before. This is the sequence number
  of the record that was cut, because records leave in order.

The completion runs to its end even when the channel leaves reset first, and
the FIFO is read again only after it. A record that had not started on the
stream when the channel reset came is lost without a trace on the stream.

A host reset resets the host side, which drops ``TVALID`` at once, so a packet
in progress ends without its status word. The channel domain is reset with it
(see the interface chapter), so the buffer and the channel side start again
from sequence number 0. No record is taken from the buffer while the crossing
is in reset.

Lending iteration time
----------------------

A sector that converges early leaves the detector and the decoder to the
others, so a hard sector takes its later iterations in the time that its
neighbours do not use. The grant order decides who waits. First passes and
first runs go ahead, so that a neighbour waits at most for one later pass or
run that has already started, and frees its slot in time for the capture that
needs it. With three slots that is not enough, because a neighbour must free
its slot within one sector time of becoming ready (7,664 clocks of work in
9,216). A later pass that starts just before a first pass becomes ready would
delay it by up to a whole pass. The hold of the small build lets a later pass
start only right after another pass. Each such pass then delays the next first
pass by about 336 clocks more, against a slack of 1,552 clocks.

The schedules below are replayed clock by clock by the schedule model
``dv/model/schedule.py`` at the top zone. It takes T = 4,608 clocks per
sector in the large build and 9,216 in the small, with back-to-back sectors
whose first beats come every T and whose captures last T clocks. A detector
pass takes 2,470 clocks in the large build and 4,774 in the small (the large
build's budget with the segment doubled, above the 4,738 clocks measured), and a
decoder run of four local iterations takes 290 + 4 x 650 = 2,890 clocks. A
record is taken for the stream once it is finished and the one before it has
streamed, at 1,024 clocks a record (a 450 MHz host clock). A pass or run is
given by the clock of its ``start`` and the clock of its ``done``, counted
from the first beat of sector 0. You can replay each case with
``python3 dv/model/schedule.py --verbose``, and the test ``schedule_model``
runs it in the suite. Its exit code is 1 if
back-to-back sectors wait in either build, if the large build's hard sector
takes fewer than six global iterations or any neighbour is ended early, or if
a sector leaves without data when every sector exhausts its iterations.

Back-to-back sectors that converge in one iteration never wait for a unit in
either build. Every sector n runs as follows:

.. list-table:: Back-to-back sectors
   :header-rows: 1

   * - Build
     - First beat
     - Detector pass
     - Decoder run
     - Record taken
     - Latency
   * - Large
     - 4,608 n
     - 4,608 n + 4,610 to + 7,080
     - + 7,082 to + 9,972
     - + 9,974
     - 9,974 clocks (2.16 T)
   * - Small
     - 9,216 n
     - 9,216 n + 9,218 to + 13,992
     - + 13,994 to + 16,884
     - + 16,886
     - 16,886 clocks (1.83 T)

In the large build, sector 2 below takes six global iterations of four local
iterations each, and every neighbour converges in its first. No neighbour is
reclaimed or refused a slot, and at most 11 of the 12 entries are in use
(also with a 125 MHz host clock). Each neighbour frees its slot before the
sector three behind it arrives. The schedule is the same under oldest-first
grants.

.. list-table:: One hard sector among neighbours, large build
   :header-rows: 1

   * - Sector
     - First beat
     - Detector passes
     - Decoder runs
     - Record taken
     - Latency
   * - 0
     - 0
     - 4,610-7,080
     - 7,082-9,972
     - 9,974
     - 9,974
   * - 1
     - 4,608
     - 9,218-11,688
     - 11,690-14,580
     - 14,582
     - 9,974
   * - 2
     - 9,216
     - 13,826-16,296, 20,906-23,376, 26,690-29,160, 34,730-37,200,
       41,150-43,620, 48,566-51,036
     - 16,298-19,188, 23,798-26,688, 29,582-32,472, 38,258-41,148,
       44,042-46,932, 52,718-55,608
     - 55,610
     - 46,394 (10.07 T)
   * - 3
     - 13,824
     - 18,434-20,904
     - 20,906-23,796
     - 56,634
     - 42,810
   * - 4
     - 18,432
     - 23,378-25,848
     - 26,690-29,580
     - 57,658
     - 39,226
   * - 5
     - 23,040
     - 29,162-31,632
     - 32,474-35,364
     - 58,682
     - 35,642
   * - 6
     - 27,648
     - 32,258-34,728
     - 35,366-38,256
     - 59,706
     - 32,058
   * - 7
     - 32,256
     - 37,202-39,672
     - 41,150-44,040
     - 60,730
     - 28,474
   * - 8
     - 36,864
     - 43,622-46,092
     - 46,934-49,824
     - 61,754
     - 24,890
   * - 9
     - 41,472
     - 46,094-48,564
     - 49,826-52,716
     - 62,778
     - 21,306
   * - 10
     - 46,080
     - 51,038-53,508
     - 55,610-58,500
     - 63,802
     - 17,722
   * - 11
     - 50,688
     - 55,298-57,768
     - 58,502-61,392
     - 64,826
     - 14,138
   * - 12
     - 55,296
     - 59,906-62,376
     - 62,378-65,268
     - 65,850
     - 10,554

With its three slots and six entries, the small build lets the hard sector take
four global iterations without a neighbour being reclaimed or refused. A fifth
iteration keeps six records outstanding behind the hard sector, so the capture
that follows finds no free entry and fails with ``END_NO_SLOT``. Under
oldest-first grants the small build allows only two. There the hard sector's
third pass starts at clock 35,318, before sector 3 is ready at 36,866, sector 3
holds its slot until 47,760, and the capture of sector 5 at 46,080 reclaims the
hard sector. A sixth iteration holds the entries for one more sector time, so
two neighbours end with ``END_NO_SLOT``.

The top-level throughput tests show the same outcome. Their scenario writer
replays each case in this model with the first beats of the captured sectors,
the pass budget, and a run budget of 290 + 650 L clocks for the L local
iterations that the back-end model gives each run. A neighbour that converges
in one local iteration then takes a run of 940 clocks, not the 2,890 of the
tables above. The test expects the model's outcome for every sector. With ten
sectors and a 180 MHz host clock in the small build, a hard sector of four
global iterations keeps every neighbour, five loses sector 8, and six loses
sectors 8 and 9, in the model and in the RTL (``make test``, tests
``throughput_iter_small`` and ``throughput_small``). Given the RTL's own pass
and run lengths, the model starts every pass and run of these three cases in
the same clock as the RTL.

The model follows the rules of the Scheduling section. An earlier version
gave every run the four-iteration budget, granted the decoder in the clock of
a ``done``, and released the hold of later passes after a detector cancel. It
predicted a worse end at five iterations under oldest-first grants than the
RTL showed, which kept every neighbour. With each run as long as its local
iterations, the model under oldest-first grants also keeps every neighbour at
five iterations and loses one at six, so the run lengths explain that
difference. The RTL follows the rules where the model departed from them, and
correcting the model moved the large-build figures of this section by up to
17 clocks.

.. list-table:: One hard sector with four global iterations, small build
   :header-rows: 1

   * - Sector
     - First beat
     - Detector passes
     - Decoder runs
     - Record taken
     - Latency
   * - 0
     - 0
     - 9,218-13,992
     - 13,994-16,884
     - 16,886
     - 16,886
   * - 1
     - 9,216
     - 18,434-23,208
     - 23,210-26,100
     - 26,102
     - 16,886
   * - 2
     - 18,432
     - 27,650-32,424, 41,642-46,416, 51,194-55,968, 60,746-65,520
     - 32,426-35,316, 46,418-49,308, 55,970-58,860, 65,522-68,412
     - 68,414
     - 49,982 (5.42 T)
   * - 3
     - 27,648
     - 36,866-41,640
     - 41,642-44,532
     - 69,438
     - 41,790
   * - 4
     - 36,864
     - 46,418-51,192
     - 51,194-54,084
     - 70,462
     - 33,598
   * - 5
     - 46,080
     - 55,970-60,744
     - 60,746-63,636
     - 71,486
     - 25,406
   * - 6
     - 55,296
     - 65,522-70,296
     - 70,298-73,188
     - 73,190
     - 17,894
   * - 7
     - 64,512
     - 73,730-78,504
     - 78,506-81,396
     - 81,398
     - 16,886

When every sector exhausts its six iterations, the buffer stays full and each
capture reclaims the oldest sector. In the large build, each sector is
reclaimed at the first beat of the sector four behind it, 4 T after its own,
and leaves with one complete iteration (two for the first sector of the
burst), because its second run or pass is cancelled. In the small
build each sector is reclaimed 3 T after its first beat with one complete
iteration, during its second pass. Because first passes and first runs go
ahead, no sector leaves without data. Once the captures stop, the last sectors
of the burst take all six iterations, and they set the worst latency.

In these two tables, 12 sectors come back to back (``python3
dv/model/schedule.py --case exhaust --sectors 12 --policy lend --verbose``).
In the large build every decoder run that a reclaim cancels still had 216
clocks or more to go before its ``done``, so none was in its write-back and
each ends two clocks after the reclaim. In the small build every reclaim
falls in a detector pass.

.. list-table:: Every sector exhausts its iterations, large build
   :header-rows: 1

   * - Sector
     - First beat
     - Detector passes
     - Decoder runs
     - End
     - Record taken
     - Latency
   * - 0
     - 0
     - 4,610-7,080, 11,690-14,160
     - 7,082-9,972, 14,582-17,472
     - reclaimed at 18,432, 2 global
     - 18,434
     - 18,434
   * - 1
     - 4,608
     - 9,218-11,688, 16,634-19,104
     - 11,690-14,580, 20,366-23,042
     - reclaimed at 23,042, 1 global
     - 23,044
     - 18,436
   * - 2
     - 9,216
     - 14,162-16,632, 21,578-24,048
     - 17,474-20,364, 25,936-27,650
     - reclaimed at 27,650, 1 global
     - 27,652
     - 18,436
   * - 3
     - 13,824
     - 19,106-21,576, 26,522-28,992
     - 23,044-25,934, 30,544-32,258
     - reclaimed at 32,258, 1 global
     - 32,260
     - 18,436
   * - 4
     - 18,432
     - 24,050-26,520, 31,466-33,936
     - 27,652-30,542, 35,152-36,866
     - reclaimed at 36,866, 1 global
     - 36,868
     - 18,436
   * - 5
     - 23,040
     - 28,994-31,464, 36,410-38,880
     - 32,260-35,150, 39,760-41,474
     - reclaimed at 41,474, 1 global
     - 41,476
     - 18,436
   * - 6
     - 27,648
     - 33,938-36,408, 41,354-43,824
     - 36,868-39,758, 44,368-46,082
     - reclaimed at 46,082, 1 global
     - 46,084
     - 18,436
   * - 7
     - 32,256
     - 38,882-41,352, 48,770-50,689
     - 41,476-44,366
     - reclaimed at 50,688, 1 global
     - 50,690
     - 18,434
   * - 8
     - 36,864
     - 43,826-46,296, 53,165-55,635, 60,581-63,051, 67,997-70,467, 75,413-77,883, 82,829-85,299
     - 46,298-49,188, 56,057-58,947, 64,733-67,623, 70,517-73,407, 79,193-82,083, 87,869-90,759
     - done at 90,759, 6 global
     - 90,761
     - 53,897
   * - 9
     - 41,472
     - 46,298-48,768, 58,109-60,579, 65,525-67,995, 77,885-80,355, 85,301-87,771, 93,653-96,123
     - 49,190-52,080, 61,841-64,731, 73,409-76,299, 82,085-84,975, 90,761-93,651, 96,545-99,435
     - done at 99,435, 6 global
     - 99,437
     - 57,965
   * - 10
     - 46,080
     - 50,693-53,163, 63,053-65,523, 72,941-75,411, 80,357-82,827, 87,869-90,339, 96,545-99,015
     - 53,165-56,055, 67,625-70,515, 76,301-79,191, 84,977-87,867, 93,653-96,543, 99,437-102,327
     - done at 102,327, 6 global
     - 102,329
     - 56,249
   * - 11
     - 50,688
     - 55,637-58,107, 70,469-72,939, 105,221-107,691, 110,585-113,055, 115,949-118,419, 121,313-123,783
     - 58,949-61,839, 102,329-105,219, 107,693-110,583, 113,057-115,947, 118,421-121,311, 123,785-126,675
     - done at 126,675, 6 global
     - 126,677
     - 75,989

.. list-table:: Every sector exhausts its iterations, small build
   :header-rows: 1

   * - Sector
     - First beat
     - Detector passes
     - Decoder runs
     - End
     - Record taken
     - Latency
   * - 0
     - 0
     - 9,218-13,992, 23,210-27,649
     - 13,994-16,884
     - reclaimed at 27,648, 1 global
     - 27,650
     - 27,650
   * - 1
     - 9,216
     - 18,434-23,208, 32,429-36,865
     - 23,210-26,100
     - reclaimed at 36,864, 1 global
     - 36,866
     - 27,650
   * - 2
     - 18,432
     - 27,653-32,427, 41,645-46,081
     - 32,429-35,319
     - reclaimed at 46,080, 1 global
     - 46,082
     - 27,650
   * - 3
     - 27,648
     - 36,869-41,643, 50,861-55,297
     - 41,645-44,535
     - reclaimed at 55,296, 1 global
     - 55,298
     - 27,650
   * - 4
     - 36,864
     - 46,085-50,859, 60,077-64,513
     - 50,861-53,751
     - reclaimed at 64,512, 1 global
     - 64,514
     - 27,650
   * - 5
     - 46,080
     - 55,301-60,075, 69,293-73,729
     - 60,077-62,967
     - reclaimed at 73,728, 1 global
     - 73,730
     - 27,650
   * - 6
     - 55,296
     - 64,517-69,291, 78,509-82,945
     - 69,293-72,183
     - reclaimed at 82,944, 1 global
     - 82,946
     - 27,650
   * - 7
     - 64,512
     - 73,733-78,507, 87,725-92,161
     - 78,509-81,399
     - reclaimed at 92,160, 1 global
     - 92,162
     - 27,650
   * - 8
     - 73,728
     - 82,949-87,723, 96,941-101,377
     - 87,725-90,615
     - reclaimed at 101,376, 1 global
     - 101,378
     - 27,650
   * - 9
     - 82,944
     - 92,165-96,939, 106,157-110,931, 115,709-120,483, 125,261-130,035, 134,813-139,587, 144,365-149,139
     - 96,941-99,831, 110,933-113,823, 120,485-123,375, 130,037-132,927, 139,589-142,479, 149,141-152,031
     - done at 152,031, 6 global
     - 152,033
     - 69,089
   * - 10
     - 92,160
     - 101,381-106,155, 120,485-125,259, 130,037-134,811, 139,589-144,363, 149,141-153,915, 158,693-163,467
     - 106,157-109,047, 125,261-128,151, 134,813-137,703, 144,365-147,255, 153,917-156,807, 163,469-166,359
     - done at 166,359, 6 global
     - 166,361
     - 74,201
   * - 11
     - 101,376
     - 110,933-115,707, 153,917-158,691, 163,469-168,243, 171,137-175,911, 178,805-183,579, 186,473-191,247
     - 115,709-118,599, 158,693-161,583, 168,245-171,135, 175,913-178,803, 183,581-186,471, 191,249-194,139
     - done at 194,139, 6 global
     - 194,141
     - 92,765

.. list-table:: Replayed cases, 16 sectors, hard sector at sector 2
   :header-rows: 1

   * - Build
     - Case
     - Oldest-first
     - This order
   * - Large
     - Back-to-back
     - 9,974 clocks, no reclaim
     - 9,974 clocks, no reclaim
   * - Large
     - Hard sector, six iterations
     - 46,394 clocks (10.07 T), no reclaim
     - 46,394 clocks (10.07 T), no reclaim
   * - Large
     - Every sector exhausts
     - 80,774 clocks (17.53 T), 12 reclaims, none without data
     - 75,989 clocks (16.49 T), 12 reclaims, none without data
   * - Small
     - Back-to-back
     - 16,886 clocks, no reclaim
     - 16,886 clocks, no reclaim
   * - Small
     - Hard sector, most iterations with every neighbour kept
     - 2
     - 4
   * - Small
     - Every sector exhausts
     - 98,885 clocks (10.73 T), 13 reclaims, none without data
     - 92,765 clocks (10.07 T), 13 reclaims, none without data

The figures are the worst latency from first beat to record taken. Passes and
runs shorter than the budgets can change the schedule, so
``python3 dv/model/schedule.py --sweep --build large`` replays the hard sector
with passes of 1,870 to 2,470 clocks in steps of 150, runs of one to four local
iterations and the hard sector at sectors 0 to 3. In all 80 replays of each
order the hard sector takes six global iterations with every neighbour kept.

The records of the neighbours wait behind the hard sector and then drain at
the host rate. A record is 1,024 stream words, and the backlog drains at the
host rate less one sector a T:

.. list-table:: Drain of a 10-record backlog
   :header-rows: 1

   * - Host clock
     - Records a T
     - Drain time
   * - 125 MHz
     - 1.25
     - about 40 T
   * - 250 MHz
     - 2.5
     - about 7 T
   * - 450 MHz
     - 4.5
     - about 3 T

These figures are computed from the budgets. The schedule is replayed at the
top level by the throughput test, which is where it is measured.

Hardware
--------

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``dsg_sbuf``
     - the buffer's ports, memory requests checked against their owners,
       and the ownership and order invariants
   * - ``dsg_sbuf_sched``
     - capture control, slot and entry owners, descriptors, global
       iteration, reclaim and the records finished in each clock
   * - ``dsg_sbuf_order``
     - grant order and hold of later passes, lowest free slot and the
       reclaim victim chosen a clock ahead
   * - ``dsg_sbuf_recq``
     - record queue: sequence numbers, finished records, take and release
   * - ``dsg_sbuf_mem``
     - sample, LLR and result memories, one macro per slot or entry, and the
       sample writer

Verification
------------

The buffer testbench (``tb_sbuf``, in the large build and in the small build as
``sbuf_small``) drives the buffer with a capture source, a detector and a
decoder that finish after random numbers of clocks, and an output side with
random take and release delays. Sector contents are tagged with their sequence
number and iteration, so the detector, the decoder and the output side each
check every word they read. A reference model of the rules above predicts every
``accept``, ``refuse``, ``alloc_ok``, ``alloc_fail`` and cancel, checks every
grant against the grant order and the hold of later passes, and predicts every
record field. It also works out, in every clock, whether the rules call for a
grant to the detector or the decoder (the unit idle, a sector ready, no first
beat, no hold and no older first pass held back by a draining run), and fails
when that grant does not follow. The model also counts every ``set_load``, which the testbench
drives at random clocks and sometimes in the clock of an ``open``, and checks
the mark of every first pass: it must be set exactly when the sector's count
differs from the count of the last set that the detector loaded. The test runs
random traffic, one hard sector among 13
back-to-back neighbours, a buffer full of sectors that all exhaust six
global iterations with captures placed in the decoder's write-back, before the
first decoder run ends and during detector passes, a full record queue, and a
reset in mid-traffic followed by a gate in the first clock after it.

The hard-sector phase scales the top-zone budgets to the testbench's gate
period of BEATS + 3 clocks (a pass of 37 clocks and a run of 43 in the large
build, 69 and 42 in the small), so that the grants meet the same choices as at
the top zone. Its expected outcome is the schedule model's replay of the same
timing (``python3 dv/model/schedule.py --testbench``). In the large build the
hard sector takes six global iterations with no reclaim and no failed
allocation. In the small build it takes three, the most at that timing, and
with a bound of four it is reclaimed with the decisions of three. The fixed
overheads of the short testbench sectors leave a neighbour less slack than at
the top zone, which is why the small build's figure there is three, not four.

The formatter testbench (``tb_fmt``) feeds records whose entries hold scrambled
words with a correct CRC, and one with a corrupted bit, computed by the Python
model from the sector rules. It uses random ``TREADY``, a record with no data,
a channel reset alone and a host reset alone in mid-packet, and records offered
from the first clock after each reset, at four clock ratios.

The proofs (tasks ``sbuf_bmc`` and ``sbuf_cover`` of ``dv/formal/sbuf.sby``,
run by ``python3 dv/formal/run_formal.py --only sbuf_bmc sbuf_cover``) use two
slots, three entries, a record queue of four and sectors of two beats. The harness gives the buffer a detector and a
decoder that finish after any number of clocks, a capture source that may
open, close or send beats in any clock the handshake allows, and an output
side that takes, reads, sends and releases at any time. The buffer's own
``FORMAL`` checks state that every slot part and entry has exactly one owner or
none, that every memory request comes from the owner of its part, that every
outstanding unfinished record has exactly one holder (the capture, one slot,
a draining decoder run or the register of finished records), that the oldest record is offered first, that a
reclaim takes the oldest iterating sector of its own clock (the victim is
chosen a clock ahead), and that no sector exceeds its global iteration bound. The harness checks that records are
taken in sequence order, once each, and never more than four ahead of the
accepted gates, and that a mark held from a sector reclaimed before its first
pass goes out with the next first pass. It also checks every grant at the ``start`` ports: no later
pass or run starts when a first one was ready in the clock of the decision,
and, with the harness's two slots, no later pass starts when a first pass was
pending and no pass had ended in the clock before. First passes must start in
gate order, which the buffer also asserts at every grant (no slot holds an
older sector that is still captured or waits for its first pass). The same
properties run as concurrent assertions in both simulators.

The ``bmc`` task is bounded at depth 20 from reset with smtbmc and bitwuzla,
which covers three captures, a reclaim of a sector on the decoder and the
record that follows. The ``cover`` task shows, within the same depth, a
detector cancel, a decoder cancel, a partial record, a record with reason
``END_RECLAIMED``, a record with full data, an ``alloc_fail``, a refused gate,
a release, a later pass, a later pass held back from an idle detector, a
marked sector reclaimed before its first pass, the first pass that then
carries its mark, and an idle detector held back while the oldest sector that
waits for its first pass is in a draining slot. Reset is applied only in the
first clock of the proof, and a reset in mid-traffic is covered by the buffer
testbench alone. A run of the same task at depth 24 also passed, but it takes
about 11 minutes on a loaded machine, which is past the runner's limit. An unbounded proof with abc pdr
found no answer in 16 minutes and is not part of the task file.
