Dashoguz-PRML interface
=======================

Dashoguz-PRML is the digital half of a read/write channel for perpendicular
recording. Samples from your analog front end enter eight (large build) or
four (small build) per channel clock. The block equalizes them, frames each
sector and buffers it, and then a soft-output detector and an LDPC decoder
iterate over the buffered sector. Decoded user data leaves in order on an
AXI4-Stream. A second stream takes user data for the write path, which
encodes and frames it for your write driver. You control the block through
APB4 registers and a 32-entry zone table.

This document gives what is seen at the ports and in the registers. The
arithmetic of each unit is in its own chapter, and every chapter is part of
the specification:

.. toctree::
   :maxdepth: 1

   equalizer
   acquisition
   buffer
   detector
   decoder
   write_path
   verification
   design_review

Builds
------

One configuration struct (``dsg_cfg_t`` in ``dsg_pkg``) sets every size. Two
values of it are shipped, and the file lists ``rtl/dsg_large.f`` and
``rtl/dsg_small.f`` select them (the small list defines
``DSG_SMALL_BUILD``).

.. list-table::
   :header-rows: 1

   * - Parameter
     - Large
     - Small
   * - Lanes (bits per channel clock)
     - 8
     - 4
   * - Equalizer taps
     - 10
     - 8
   * - LMS update
     - full product
     - sign-sign
   * - Detector engines
     - 16
     - 8
   * - Buffer slots
     - 4
     - 3
   * - Result entries
     - 12
     - 6
   * - Top-zone rate at 450 MHz
     - 3.6 Gb/s
     - 1.8 Gb/s

The channel clock always carries one bit per lane, so inner zones run it
slower (down to 112.5 MHz for 0.9 Gb/s in the large build). A codeword takes
T = 36,864 / lanes channel clocks: 4,608 in the large build and 9,216 in the
small build. Every budget in clocks below holds in every zone.

Clocks and resets
-----------------

.. list-table::
   :header-rows: 1

   * - Domain
     - Clock
     - Reset
     - Contents
   * - Channel
     - ``clk``, 112.5 to 450 MHz
     - ``rst_n``
     - read and write datapaths, sector buffer, detector, decoder, the active
       zone set
   * - Host
     - ``host_clk``, up to 450 MHz
     - ``host_rst_n``
     - APB4 slave, registers, zone table, host side of both streams

The two clocks are asynchronous. The streams sustain the top zone's rate
while ``host_clk`` runs at 125 MHz or more. Both resets are active low and
asynchronous, and each is released synchronously in its own domain. A reset
pulse of any length is seen by the other domain, because each domain latches
its own reset event until the other domain acknowledges it. The two ends of
every crossing (stream FIFOs, the zone-set bundle, the status and credit
paths) are held in reset until both domains are out of reset and the
handshake has completed.

Channel reset alone
   Every sector in flight is aborted and every slot and result entry is
   freed. Records that have not started on the read stream are lost, and
   sequence numbers restart from 0. If a record is part-way out on the read
   stream, the host side completes that packet with filler words and a status
   word marked aborted. The write stream holds ``s_axis_tready`` low while the
   channel is in reset, and the sector it was receiving is discarded up to its
   ``TLAST``. Registers and the zone table keep their contents. The active
   zone set becomes invalid, and the host side sends the selected entry again
   when the channel leaves reset (if a zone was ever committed since the last
   host reset). A read gate before the set is valid again produces a record
   with no data whose reason is ``END_NO_ZONE``.

Host reset alone
   The registers return to their reset values and the host side of both
   streams is reset. The channel domain sees the host reset through the reset
   bridge and is reset with it, so every sector in flight is aborted. The
   channel then ignores both gates until software commits a zone.

No port accepts a transfer while the logic behind it is in reset:
``s_axis_tready`` is low, ``m_axis_tvalid`` is low, and the APB slave answers
only after ``host_rst_n`` has been released.

Ports
-----

``LANES`` is the configuration's lane count. Lane 0 carries the earliest bit
of each clock.

.. list-table::
   :header-rows: 1
   :widths: 22 8 18 52

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - channel clock
   * - ``rst_n``
     - in
     - 1
     - channel reset, active low, asynchronous
   * - ``adc_valid``
     - in
     - 1
     - samples valid; high every clock while a read gate is up
   * - ``adc_sample``
     - in
     - LANES x 6
     - signed ADC samples, lane 0 the earliest
   * - ``fe_phase``
     - out
     - 7
     - sampling phase code in 1/128 of a bit
   * - ``fe_gain``
     - out
     - 8
     - front-end gain code
   * - ``fe_pole``
     - out
     - 4
     - highpass-pole code
   * - ``read_gate``
     - in
     - 1
     - read gate, asynchronous to ``clk`` (two-flop synchronizer)
   * - ``write_gate``
     - in
     - 1
     - write gate, asynchronous to ``clk`` (two-flop synchronizer)
   * - ``wd_valid``
     - out
     - 1
     - write-driver bits valid
   * - ``wd_nrz``
     - out
     - LANES
     - NRZ bits to the write driver, lane 0 the earliest
   * - ``wd_precomp``
     - out
     - LANES x 4
     - write-precompensation code per bit
   * - ``host_clk``
     - in
     - 1
     - host clock
   * - ``host_rst_n``
     - in
     - 1
     - host reset, active low, asynchronous; ARESETn of both streams
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1 each
     - APB4 control
   * - ``paddr``
     - in
     - 12
     - APB4 byte address
   * - ``pwdata``
     - in
     - 32
     - APB4 write data
   * - ``pstrb``
     - in
     - 4
     - APB4 byte strobes
   * - ``pprot``
     - in
     - 3
     - APB4 protection, ignored
   * - ``pready``
     - out
     - 1
     - APB4 ready
   * - ``prdata``
     - out
     - 32
     - APB4 read data
   * - ``pslverr``
     - out
     - 1
     - APB4 error, for an unmapped address
   * - ``m_axis_tvalid``, ``m_axis_tready``, ``m_axis_tdata``, ``m_axis_tlast``
     - out, in, out, out
     - 1, 1, 32, 1
     - read stream (records), host domain
   * - ``s_axis_tvalid``, ``s_axis_tready``, ``s_axis_tdata``, ``s_axis_tlast``
     - in, out, in, in
     - 1, 1, 32, 1
     - write stream (sectors), host domain
   * - ``irq``
     - out
     - 1
     - interrupt, level, host domain

Front-end codes
~~~~~~~~~~~~~~~

The codes that the block drives in clock n apply to the samples that the front
end delivers in clock n+1. The reference model and the testbench's front end
use exactly this one-clock delay.

.. list-table::
   :header-rows: 1

   * - Code
     - Meaning
   * - ``fe_phase``
     - Sampling instant in 1/128 of a bit, a larger code samples later. The
       code is modulo one bit. The front end follows the short way round: each
       clock it takes the change from the previous code in -64 to +63 and
       accumulates it. The block never changes the code by 64 or more in one
       clock.
   * - ``fe_gain``
     - Amplitude factor 2^((code - 128) / 32), so code 128 is 0 dB and one
       code is about 0.19 dB.
   * - ``fe_pole``
     - Highpass corner, 0 the lowest. The zone's ``pole_code`` normally and
       its ``pole_ta`` during a thermal asperity.

Sector format
-------------

A sector on the medium contains these fields, in this order. Bits are NRZ, bit
1 written as +1 and bit 0 as -1.

.. list-table::
   :header-rows: 1

   * - Field
     - Length in bits
     - Content
   * - Preamble
     - zone ``preamble_len``, 64 to 512, a multiple of 8
     - 1, 1, 0, 0 repeated from its first bit
   * - SM1
     - ``SM_LEN``, 16 to 32
     - ``SM1`` register, bit ``SM_LEN`` - 1 first
   * - Gap
     - zone ``gap_len``, 32 to 1,024, a multiple of 8
     - PRBS-7 training sequence
   * - SM2
     - ``SM_LEN``
     - ``SM2`` register, bit ``SM_LEN`` - 1 first
   * - Data
     - 36,864
     - LDPC codeword, bit 0 first
   * - Postamble
     - 64
     - 1, 1, 0, 0 repeated

The gap's training sequence comes from a 7-bit state s that starts at all
ones. For each bit, o = s[6] xor s[5], s becomes {s[5:0], o}, and the bit is
o.

The codeword holds 32,768 information bits and 4,096 parity bits. The
information bits are 1,024 words of 32 bits, and bit b of word w is codeword
bit 32 w + b. Words 0 to 1,022 are your 1,023 host words. Word 1,023 is the
CRC-32 of the 4,092 bytes of the host words, taken little-endian (byte 0 is
bits 7:0 of word 0), with the IEEE 802.3 polynomial, reflected, an initial
value of all ones and a final inversion. All 32,768 bits are then scrambled
with a 16-bit LFSR that starts at ``16'hACE1`` in every sector. For
information bit j = 0, 1, 2 and so on the key bit is s[0], and then
f = s[0] xor s[2] xor s[3] xor s[5] and s becomes {f, s[15:1]}. The written
bit is the information bit xor the key bit. The parity bits are codeword bits
32,768 to 36,863. The code is given in :doc:`decoder`.

Read stream
-----------

Every read gate that the block takes produces exactly one record, and records
leave in sequence order. A record is 1,023 descrambled data words followed by
the status word, which carries ``TLAST``. A record with no data is the status
word alone, with ``TLAST``. ``TDATA`` and ``TLAST`` are held stable while
``TVALID`` is high and ``TREADY`` is low.

.. list-table:: Status word
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 7:0
     - ``seq``
     - sequence number of the read gate, from 0 after a channel reset
   * - 12:8
     - ``zone_id``
     - zone of the active set when the gate was taken
   * - 16:13
     - ``global_iters``
     - global iterations completed
   * - 20:17
     - ``local_iters``
     - local iterations of the last decoder run
   * - 23:21
     - ``reason``
     - how the sector ended (table below)
   * - 24
     - ``has_data``
     - the record carries 1,023 data words
   * - 25
     - ``crc_ok``
     - the CRC of the data words matched
   * - 26
     - ``converged``
     - every parity check was satisfied by the decisions sent
   * - 27
     - ``partial``
     - the sector was ended by reclaim and the data are those of its last
       complete global iteration
   * - 28
     - ``sm2_framed``
     - the data field was placed from SM2 because SM1 was not found
   * - 29
     - ``sums_applied``
     - the detector applied this sector's adaptation sums
   * - 30
     - ``aborted``
     - the packet was completed with filler after a channel reset
   * - 31
     - ``error``
     - not (``has_data`` and ``crc_ok`` and ``converged``)

.. list-table:: End reasons
   :header-rows: 1

   * - Code
     - Name
     - Meaning
   * - 0
     - ``END_OK``
     - captured and decoded
   * - 1
     - ``END_NO_TONE``
     - no preamble tone before the gate fell or the timeout
   * - 2
     - ``END_SYNC_TIMEOUT``
     - neither sync mark found before the zone's ``sync_timeout``
   * - 3
     - ``END_GATE_DROP``
     - the read gate fell before the end of the data field
   * - 4
     - ``END_NO_ZONE``
     - no valid zone set, or a commit was pending when the gate rose
   * - 5
     - ``END_NO_SLOT``
     - neither a slot nor a result entry could be freed for the capture
   * - 6
     - ``END_RECLAIMED``
     - ended by reclaim before any global iteration completed
   * - 7
     - ``END_ABORTED``
     - both gates high together, or the packet was completed after a channel
       reset

Write stream
------------

A write sector is 1,023 host words, the last with ``TLAST``. The block
appends the CRC, scrambles, encodes, frames the sector with the active zone's
preamble and gap lengths and the sync marks, and drives it on ``wd_nrz`` and
``wd_precomp`` while the write gate is high. The rules for a stream that runs
dry, a misplaced ``TLAST`` and a write gate that falls mid-sector are in
:doc:`write_path`.

Registers
---------

The register map is written here.

Zone sets
---------

A zone set becomes active in the channel domain only while the channel is
between sectors, which means both gates low, the read sequencer idle and the
write path idle. Back-end parameters travel with each sector in its
descriptor, so sectors of two zones can be in the back end at once. A commit
reloads the equalizer taps, the gain and the timing frequency from the zone's
initial values, and the detector reloads its adaptive set when the first pass
of a sector with a new epoch starts. Within one epoch the loop states carry
over from sector to sector. Committing the same zone again is how you ask for
a reload.

When requests meet
------------------

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - APB write to the zone entry being copied
     - ``PREADY`` stays low until the copy has read the entry, so the set
       that crosses is wholly old and the write lands afterwards.
   * - ``ZONE_SEL`` write while a gate is up
     - The set stays pending until the channel is between sectors.
       ``ZONE_STATUS.busy`` is set from the write's completion until the set
       is active.
   * - A gate that rises while a commit is pending
     - The gate is refused. A read gate gives a record with no data and
       reason ``END_NO_ZONE``. A write gate writes nothing and sets the
       ``refused`` flag of the write status.
   * - Read gate and write gate high together
     - The gate that rose second is refused. A read gate so refused gives a
       record with no data and reason ``END_ABORTED``, and a write gate so
       refused writes nothing and sets ``refused``.
   * - Capture needs a slot while every slot is busy
     - The oldest sector still iterating is ended (reclaim). A decoder
       write-back that has started finishes first. The sector leaves with
       its last complete iteration's data and ``partial`` set, or with no
       data and ``END_RECLAIMED``.
   * - Capture finds no slot and no entry that can be freed
     - The sector is not captured and its record has reason
       ``END_NO_SLOT``.
   * - Read gate while 16 records are outstanding
     - The gate is ignored and produces no record. ``OVERRUN_COUNT``
       counts it.
   * - Detector and decoder both ready for work
     - Each takes the oldest ready slot. The order between them is free,
       because the results do not depend on it.

Budgets and schedule
--------------------

At the top zone a detector pass takes at most 2,470 clocks and a decoder run
of L local iterations at most 290 + 650 L clocks. One pass and four local
iterations therefore fit in T = 4,608 clocks, and back-to-back sectors never
stall. A sector that takes six global iterations among neighbours that
converge in one pass with four local iterations finishes about 10 T after its
capture, and its result entry frees only after its record has streamed. Twelve
result entries and four slots (six and three in the small build) cover that
case. The measured figures and the replayed schedule are in :doc:`buffer`,
:doc:`detector` and :doc:`decoder`.
