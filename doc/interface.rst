Dashoguz-PRML interface
=======================

Dashoguz-PRML is the digital half of a read/write channel for perpendicular
recording. Samples from your analog front end enter eight (large build) or
four (small build) per channel clock. The block equalizes them, frames each
sector and buffers it, and then a soft-output detector and an LDPC decoder
iterate over the buffered sector. Decoded user data leaves in order on an
AXI4-Stream. A second stream takes user data for the write path, which
encodes and frames it for your write driver. You control the block through
APB4 registers and a 32-entry zone table. A servo demodulator reads the
servo wedges between sectors and presents each wedge's result in registers
and on a result port.

This document gives what is seen at the ports and in the registers. The
arithmetic of each unit is in its own chapter, and every chapter is part of
the specification:

.. toctree::
   :maxdepth: 1

   equalizer
   acquisition
   two_reader
   buffer
   detector
   decoder
   write_path
   servo
   verification
   verification_backend
   formal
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
   * - Readers (``readers``)
     - 2
     - 1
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
asynchronous, and each is released synchronously in its own domain.
``host_rst_n`` clears flops in both domains at once, because the channel core
is reset with the host. ``rst_n`` clears the channel domain at once, but the
host logic sees it only on a rising edge of ``host_clk``: a catcher flop holds
the event and two host stages pass it on (see `Reset bridge`_). A reset pulse
of any length, even one far shorter than a host clock, is therefore seen in
both domains. The two ends of every crossing (stream FIFOs, the zone-set
bundle, the status and credit paths) are held in reset until both domains are
out of reset and each end has been reset for the same event.

Channel reset alone
   Every sector in flight is aborted and every slot and result entry is
   freed. A sector that is being captured gives no record. Records that have
   not started on the read stream are lost, and sequence numbers restart from
   0. If a record is part-way out on the read stream, the host side completes
   that packet with filler words and a status word marked aborted (see
   below). ``s_axis_tready`` falls just after the second rising edge of
   ``host_clk`` after ``rst_n`` falls and stays low until the crossings are
   released, so beats can still be accepted at the first two edges. Those
   beats enter the crossing and are lost with it. If the last of them carried
   ``TLAST``, the next sector is received whole. Otherwise the rest of the
   sector being received is discarded up to its ``TLAST`` once the stream
   opens again. A sector on the write port stops at once. Registers and the
   zone table keep their contents. The active zone set becomes invalid, and
   the host side sends the selected entry again when the channel leaves reset
   (if a zone was ever committed since the last host reset). A read gate
   before the set is valid again produces a record with no data whose reason
   is ``END_NO_ZONE``, and a write gate writes nothing and sets ``refused``.
   A servo wedge in progress is dropped without a result, a servo result
   still in the crossing is lost, and the servo gate is ignored until it
   has fallen.

Host reset alone
   The registers return to their reset values and the host side of both
   streams is reset. A packet part-way out on the read stream is cut without
   filler, and a write sector part-way in is lost. The channel domain sees
   the host reset through the reset bridge and is reset with it, so every
   sector in flight is aborted and sequence numbers restart from 0. Until
   software commits a zone, the channel refuses both gates as it does with no
   valid set: a read gate gives a record with no data and reason
   ``END_NO_ZONE``, and a write gate writes nothing and sets ``refused``.
   A servo wedge in progress is dropped without a result, and the servo
   gate is ignored, with no result, until the host reset has ended and a
   zone set is loaded. A servo result that the host side has not yet
   presented is discarded, and ``srv_result`` reads 0.

No port accepts a transfer while the logic behind it is in reset:
``s_axis_tready`` is low while the host end of the crossings is in reset,
``m_axis_tvalid`` is low, ``wd_valid`` is low, and the APB slave answers only
after ``host_rst_n`` has been released. The write stream and the write-status
crossing open one clock after their crossing reset is released, from
registers that the crossing reset clears.

A gate that is still high when the channel leaves reset counts as a gate that
rises just after the release. It is refused, because the zone set is not
valid yet.

The filled packet
~~~~~~~~~~~~~~~~~

The host side completes a packet cut by a channel reset on its own, at the
pace of ``m_axis_tready``, whether or not the channel is still in reset. The
words that reached the output register by the second rising edge of
``host_clk`` after ``rst_n`` falls leave as they are, and the rest of the
1,023 data words are 0. The status word carries the sequence number of the
cut record, reason ``END_ABORTED``, ``aborted`` and ``error``, and 0 in every
other field (``has_data`` included). The packet counts in ``RECORD_COUNT``,
``ERROR_COUNT`` and ``LAST_STATUS`` as any other record.

The first clock after a reset
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The crossings are released only after both domains are out of reset and have
seen each other (see `Reset bridge`_). In the first host clock after either
reset ends, ``s_axis_tready`` is therefore low, and a word offered then waits
until the write stream opens. The exception is a channel reset that ends
before the second rising edge of ``host_clk`` after ``rst_n`` fell. The host
end of the crossings still runs up to that edge, as described for a channel
reset alone above, so a beat offered in the first host clock after such a
reset is accepted and lost. The outcome of an access in the first clock after
a reset is:

.. list-table::
   :header-rows: 1

   * - Access
     - After a channel reset
     - After a host reset
   * - APB transfer
     - completes with no wait state. A transfer that starts at E3 (the
       third rising edge of ``host_clk`` after ``rst_n`` fell, see
       `Reset bridge`_) or later reads ``ZONE_STATUS`` with the set not
       valid, and ``busy`` if a zone was committed since the last host reset.
       One that starts earlier reads it as it was before the reset
     - waits with ``PREADY`` low until the slave is released, then completes
       with the reset values
   * - Write-stream beat
     - not accepted yet, unless the clock ends at one of the first two
       rising edges of ``host_clk`` after ``rst_n`` fell, where it is
       accepted and lost
     - not accepted yet
   * - Read stream
     - a filled packet still open continues, otherwise ``m_axis_tvalid`` is
       low
     - ``m_axis_tvalid`` is low
   * - Read gate
     - a record with no data, ``END_NO_ZONE``, sequence number 0
     - a record with no data, ``END_NO_ZONE``, sequence number 0
   * - Write gate
     - nothing written, ``refused``
     - nothing written, ``refused``
   * - Servo gate
     - ignored, no result
     - ignored, no result

Ports
-----

``LANES`` is the configuration's lane count and ``READERS`` its reader count
(2 in the large build, 1 in the small build). Lane 0 carries the earliest bit
of each clock. With one reader, the reader-indexed ports have exactly the
bits of the unindexed ports of a one-reader channel.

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
     - samples valid; high every clock while a read gate or the servo gate
       is up
   * - ``adc_sample``
     - in
     - READERS x LANES x 6
     - signed ADC samples of each reader, ``adc_sample[r][l]``, lane 0 the
       earliest; both readers are sampled on one clock and one phase
   * - ``fe_phase``
     - out
     - 7
     - sampling phase code in 1/128 of a bit, common to both readers
   * - ``fe_gain``
     - out
     - READERS x 8
     - front-end gain code of each reader, ``fe_gain[r]``
   * - ``fe_pole``
     - out
     - READERS x 4
     - highpass-pole code of each reader, ``fe_pole[r]``
   * - ``read_gate``
     - in
     - 1
     - read gate, asynchronous to ``clk`` (two-flop synchronizer)
   * - ``write_gate``
     - in
     - 1
     - write gate, asynchronous to ``clk`` (two-flop synchronizer)
   * - ``servo_gate``
     - in
     - 1
     - servo gate, asynchronous to ``clk`` (two-flop synchronizer that
       leaves reset high)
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
   * - ``srv_valid``
     - out
     - 1
     - a servo result is presented, high for one host clock per result,
       host domain
   * - ``srv_result``
     - out
     - ``dsg_srv_result_t``
     - the servo result, stable from ``srv_valid`` until the next result,
       0 after a host reset, host domain (see :doc:`servo`)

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
   * - ``fe_gain[r]``
     - Amplitude factor 2^((code - 128) / 32), so code 128 is 0 dB and one
       code is about 0.19 dB.
   * - ``fe_pole[r]``
     - Highpass corner, 0 the lowest. The zone's ``pole_code`` normally and
       its ``pole_ta`` during a thermal asperity, stepping back one code at
       a time after a re-trip and after the read gate falls.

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
     - ``SM_LEN``, 16, 24 or 32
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

The medium before the preamble can hold written data or an erased gap.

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

The status word below is the one of the servo integration: the reason
widened to 4 bits for ``END_SERVO``, and ``seq``, ``zone_id`` and the
iteration counts moved down to make room. The record path changes with it.

.. list-table:: Status word
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 6:0
     - ``seq``
     - the low 7 bits of the read gate's sequence number, which counts from
       0 after a channel reset
   * - 11:7
     - ``zone_id``
     - zone of the active set when the gate was taken
   * - 15:12
     - ``global_iters``
     - global iterations completed
   * - 19:16
     - ``local_iters``
     - local iterations of the last decoder run
   * - 23:20
     - ``reason``
     - how the sector ended (table below)
   * - 24
     - ``has_data``
     - the record carries 1,023 data words
   * - 25
     - ``crc_ok``
     - the CRC of the data words matched, 0 in a record with no data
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
     - neither sync mark found in its window, or no lock within the zone's
       ``lock_timeout``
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
   * - 8
     - ``END_SERVO``
     - the read gate rose during a servo wedge; the record has no data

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

The registers sit in the host domain behind an APB4 slave with a 12-bit byte
address and 32-bit data. ``PPROT`` is ignored. A register access completes
with no wait state, except a ``ZONE_SEL`` write (see below). A zone table
access takes one wait state because the table is a RAM with a read latency of
one clock. A write with some strobes
low changes only the bytes whose ``PSTRB`` bit is set, in registers and in
the zone table alike. An address that is not listed below, including any
address that is not a multiple of 4, answers ``PSLVERR``. Such a read
returns 0 and such a write has no effect. Writes to read-only registers are
ignored without an error. Bits that are not listed read as 0.

.. list-table:: Register map
   :header-rows: 1
   :widths: 10 18 10 62

   * - Address
     - Name
     - Access
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - ``0x44534701``
   * - 0x004
     - ``BUILD``
     - RO
     - [3:0] lanes, [7:4] taps, [8] sign-sign LMS, [13:9] detector engines,
       [16:14] buffer slots, [21:17] result entries, all from the
       configuration
   * - 0x008
     - ``CTRL``
     - RW, reset 0
     - [0] ``eq_freeze``, [1] ``loop_freeze``, [2] ``ta_enable``
   * - 0x00C
     - ``ZONE_SEL``
     - RW, reset 0
     - [4:0] zone. Every write commits (see below)
   * - 0x010
     - ``ZONE_STATUS``
     - RO
     - [4:0] active zone, [8] active set valid, [9] busy, [15:12] active
       epoch
   * - 0x014
     - ``SM1``
     - RW, reset 0
     - sync mark 1 pattern, bit ``SM_LEN`` - 1 sent first
   * - 0x018
     - ``SM2``
     - RW, reset 0
     - sync mark 2 pattern
   * - 0x01C
     - ``SM_LEN``
     - RW, reset 16
     - [5:0] mark length, 16, 24 or 32. A write with ``PSTRB[0]`` set and any
       other value in [5:0] answers ``PSLVERR`` and leaves the register
       unchanged. Bits [31:6] are ignored
   * - 0x020
     - ``INT_STATUS``
     - W1C, reset 0
     - interrupt events (table below). Writing 1 to a bit clears it
   * - 0x024
     - ``INT_ENABLE``
     - RW, reset 0
     - one enable per ``INT_STATUS`` bit
   * - 0x028
     - ``LAST_STATUS``
     - RO, reset 0
     - the last status word sent on the read stream
   * - 0x02C
     - ``RECORD_COUNT``
     - RO, reset 0
     - [31:0] records sent on the read stream, wraps
   * - 0x030
     - ``ERROR_COUNT``
     - RO, reset 0
     - [31:0] records whose status word has bit 31 (``error``) set, wraps
   * - 0x034
     - ``OVERRUN_COUNT``
     - RW, reset 0
     - [31:0] read gates ignored because 16 records were outstanding. Saturates at
       all ones. Any write clears it, whatever its data and strobes
   * - 0x038
     - ``WR_STATUS``
     - RO, reset 0
     - status of the last write sector: [0] ``refused``, [1] ``bad_last``,
       [2] ``gate_drop``, [3] ``underrun``, [4] ``done``
   * - 0x03C
     - ``WR_COUNT``
     - RO, reset 0
     - [31:0] write sectors ended, wraps
   * - 0x040 to 0x058
     - ``SRV_PRE`` to ``SRV_WEAK``
     - RW
     - servo format (see `Servo registers`_)
   * - 0x05C
     - ``READERS``
     - RO
     - [1:0] reader count of the configuration (2 large, 1 small)
   * - 0x060
     - ``LAST_READERS``
     - RO, reset 0
     - reader status of the sector of ``LAST_STATUS``: [7:0] tone amplitude
       of reader 0, [15:8] tone amplitude of reader 1, [16] ``primary``,
       [17] ``two_reader``, [18] ``fallback`` (see :doc:`two_reader`,
       section Reader status). Bits [18:8] read 0 in a one-reader build
   * - 0x080 to 0x0A4
     - ``SRV_STATUS`` to ``SRV_COUNT``
     - RO, reset 0
     - servo result (see `Servo registers`_)
   * - 0x100 + 4 i
     - ``SRV_TEMPLATE[i]``
     - RW
     - [7:0] template entry i (0 to 31), signed
   * - 0x180 + 4 z
     - ``SRV_STEP[z]``
     - RW, reset 0x1000
     - [15:0] ``srv_step`` of zone z (0 to 31)
   * - 0x400 + 32 z + 4 (w - 16)
     - ``ZONE[z].W[w]``
     - RW, not reset
     - two-reader word w (16 to 23) of zone entry z (0 to 31); reads 0 and
       ignores writes in a one-reader build
   * - 0x800 + 64 z + 4 w
     - ``ZONE[z].W[w]``
     - RW, not reset
     - word w (0 to 15) of zone entry z (0 to 31)

``BUILD`` reads ``0x001920A8`` in the large build and ``0x000CD184`` in the
small build.

Zone entry
~~~~~~~~~~

Each of the 32 entries holds 24 words, 16 at 0x800 and the eight two-reader
words at 0x400. Every field maps to the field of the
same name in ``dsg_zone_t``. Signed fields are two's complement. The table
is a RAM that is not reset, so you must write an entry before you commit it.
Bits outside the fields read as 0 once the word has been written.

.. list-table:: Zone entry words
   :header-rows: 1
   :widths: 8 92

   * - Word
     - Fields
   * - 0
     - [5:0] ``target_g0``, [7:6] ``ta_retrip``, [13:8] ``target_g1``,
       [15:14] ``ta_gap_step``, [21:16] ``target_g2`` (signed), [31:24]
       ``ta_release``
   * - 1
     - [9:0] ``preamble_len``, [15:10] ``ta_hold``, [26:16] ``gap_len``,
       [31:27] ``tone_hyst``
   * - 2
     - [3:0] ``sync_tol``, [7:4] ``det_mu_coef``, [11:8] ``det_mu_level``,
       [15:12] ``det_mu_var``, [25:16] ``lock_timeout``, [31:26]
       ``sync_window``
   * - 3
     - [3:0] ``iter_local``, [7:4] ``det_llr_scale``, [11:8]
       ``iter_global``, [12] ``det_np_enable``, [13] ``det_level_adapt``,
       [18:16] ``ldpc_offset``, [31:20] ``det_var_init``
   * - 4
     - [9:0] ``tap_init[0]``, [19:10] ``tap_init[1]``, [29:20]
       ``tap_init[2]``
   * - 5
     - ``tap_init[3]`` to ``tap_init[5]``, placed as in word 4
   * - 6
     - ``tap_init[6]`` to ``tap_init[8]``, placed as in word 4
   * - 7
     - [9:0] ``tap_init[9]``, [15:10] ``tone_miss``, [19:16] ``eq_mu_acq``,
       [23:20] ``eq_mu_trk``, [27:24] ``eq_leak``, [31:28] ``sync_margin``
   * - 8
     - [15:0] ``eq_gear``, [23:16] ``eq_err_thresh``, [31:24]
       ``eq_err_limit``
   * - 9
     - [7:0] ``gain_init``, [11:8] ``agc_acq``, [15:12] ``agc_trk``,
       [31:16] ``agc_gear``
   * - 10
     - [3:0] ``tim_kp_acq``, [7:4] ``tim_kp_trk``, [11:8] ``tim_ki_acq``,
       [15:12] ``tim_ki_trk``, [31:16] ``tim_gear``
   * - 11
     - [15:0] ``tim_freq`` (signed), [19:16] ``dfe_acq``, [23:20]
       ``dfe_trk``, [31:24] ``asym_a`` (signed)
   * - 12
     - [7:0] ``ta_level``, [15:8] ``ta_clip_count``, [19:16]
       ``pole_code``, [23:20] ``pole_ta``, [31:24] ``tone_window``
   * - 13
     - [6:0] ``det_level[0]``, [14:8] ``det_level[1]``, [22:16]
       ``det_level[2]``, [30:24] ``det_level[3]``
   * - 14
     - ``det_level[4]`` to ``det_level[7]``, placed as in word 13
   * - 15
     - ``precomp[k]`` at [4k+3:4k] for k = 0 to 7
   * - 16
     - ``comb_tap_pri[0]`` to ``comb_tap_pri[2]``, placed as in word 4,
       [30] ``two_reader``, [31] ``primary``
   * - 17
     - ``comb_tap_pri[3]`` to ``comb_tap_pri[5]``, placed as in word 4
   * - 18
     - ``comb_tap_pri[6]`` to ``comb_tap_pri[8]``, placed as in word 4
   * - 19
     - [9:0] ``comb_tap_pri[9]``, [13:10] ``rd_delay``, [19:16]
       ``sec_agc_shift``, [23:20] ``sec_ofs_shift``, [31:24]
       ``sec_amp_target``
   * - 20
     - ``comb_tap_sec[0]`` to ``comb_tap_sec[2]``, placed as in word 4
   * - 21
     - ``comb_tap_sec[3]`` to ``comb_tap_sec[5]``, placed as in word 4
   * - 22
     - ``comb_tap_sec[6]`` to ``comb_tap_sec[8]``, placed as in word 4
   * - 23
     - [9:0] ``comb_tap_sec[9]``, [23:16] ``sec_gain_init``, [31:24]
       ``sec_asym_a`` (signed)

The two-reader fields (words 16 to 23) are described in the :doc:`two_reader`
chapter. In the small build they read as 0 and the block reads every zone as
a one-reader zone of reader 0. An access to them still takes the table's wait
state there, so the access timing of the map is the same in both builds. A
zone whose words 16 to 23 are all 0 is a one-reader zone of reader 0, as every
zone was before two-reader combining.

The asperity fields (``ta_level``, ``ta_clip_count``, ``ta_release``,
``ta_hold``, ``pole_code``, ``pole_ta``, ``ta_retrip`` and ``ta_gap_step``)
are described in the Equalizer chapter, section Thermal asperities.
``ta_retrip`` (0 to 3) sets the re-trip window after a release to
``ta_retrip`` hold times, and a detection inside it makes every later release
of the gate step the pole one code per hold time; 0 never steps in the gate.
``ta_gap_step`` (0 to 3) sets the pole's step interval after the read gate
falls to 2^(2 + ``ta_gap_step``) clocks. ``tone_window``, ``tone_miss`` and
``tone_hyst`` set the tone guard, which the same chapter describes in section
Freezes together with what a value of 0 does in each.

The sync search takes ``sync_margin`` and ``sync_tol``, which the
Acquisition chapter describes in section Sync search. ``sync_margin`` is
unsigned, in sample steps, 0 to 15. A mark position whose equalized sample
lies farther than ``sync_margin`` from its expected value
(``|eq_sample - expected| > sync_margin``) is an error, and a window with
at most ``sync_tol`` errors is a hit.

``sync_window`` is unsigned, in bits, 0 to 63. Each mark is searched at end
positions within ``sync_window`` bits either side of its expected end,
counted from the clock in which the read sequencer takes the read gate, as
the Acquisition chapter describes in section Sync windows. A value of 0
searches each mark at its expected end alone. The window must cover the
gate synchronizer's one-clock spread (L bits) and the error with which the
drive places the read gate, and values below L/2 leave no gate placement
that both outcomes of the synchronizer accept. The recommended value is 12,
the default of the Acquisition chapter's section Sync marks, which takes a
gate placed up to 4 bits either side of the preamble's first bit in the large
build.

``lock_timeout`` is unsigned, in clocks, 0 to 1,023. It ends a sector whose
preamble never locks with ``END_SYNC_TIMEOUT``, counted from the start of the
loops (the first clock of SETTLE in the Acquisition chapter, section
Sequencer). A value of 0 ends every read in the first clock of SETTLE,
because lock cannot come that early. Lock can come only while the preamble
passes the slicer, so the recommended value of (``preamble_len`` >> log2(L))
clocks never ends a read that could still lock. It need not reach the sync
windows, because the search ends by itself when SM2's window closes.

The detector fields are described in the Detector chapter, section Zone
fields. ``det_np_enable`` turns on the detector's noise predictor and its
adaptive variances. ``det_level_adapt`` seeds the reference levels from
``det_level`` and lets them adapt. ``det_level[j]`` is the signed initial
reference level ``j`` in sample steps, used only when ``det_level_adapt`` is
set. ``det_var_init`` is the initial noise variance of every pattern in units
of 1/16 square sample step. ``det_mu_coef`` is the right shift applied to the
predictor-coefficient and bias sums. ``det_mu_level`` is the right shift
applied to the level sums. ``det_mu_var`` is the right shift applied to the
variance sums. ``det_llr_scale`` sets the LLR step of the predictor's metrics
in units of 1/8, with 8 giving one LLR step per half natural-log unit. A
zone whose detector fields other than ``det_level`` are all zero gets the
fixed detector with the target's levels.

Committing a zone
~~~~~~~~~~~~~~~~~

A write to ``ZONE_SEL`` commits, whatever its value and even if the zone is
unchanged. Writes to the table never commit by themselves, so you update an
entry first and then write ``ZONE_SEL``. A commit runs these steps:

#. The host side takes the global settings (``CTRL``, ``SM1``, ``SM2``,
   ``SM_LEN``, the servo format registers and the template), the selected
   zone's ``SRV_STEP`` and the next epoch, and reads the 16 words of the
   selected entry from the table.
#. The whole set crosses to the channel domain in one handshaked bundle and
   becomes the pending set there. ``zone_busy`` rises in the channel domain
   in the clock in which the bundle is taken.
#. The ``ZONE_SEL`` write completes (``PREADY`` high) only after the channel
   domain has acknowledged the bundle. A gate that rises after the APB write
   has completed therefore always finds ``zone_busy`` high or the new set
   already active.
#. The pending set becomes active in a clock that follows a clock in which
   ``chan_idle`` was high. In that clock ``set`` holds the new set and
   ``set_load`` is high for one clock, also when the same zone was
   committed again. ``zone_busy`` falls with the load.

Outside reset, ``set`` never changes except in a clock with ``set_load`` high, and
``set_load`` is never high unless ``chan_idle`` was high in the clock before.
These two properties are asserted in the RTL. While ``zone_busy`` is high the
read sequencer and the write path refuse any gate with an error status and
capture or write nothing.

The first read gate after a load may reach the read sequencer in the clock of
``set_load`` or any later clock. The timing loop takes the phase reference of
the new set four clocks after ``set_load``, and a start follows the gate by at
least four clocks, so a start never sees the old reference (see
:doc:`acquisition`, section Timing of both steps).

A ``ZONE_SEL`` write takes about 20 host clocks for the copy plus a round
trip through the crossing. If a commit is already pending and the channel is
still busy, a second commit replaces the pending set, so only the newer set
becomes active.

The epoch is a 4-bit count of commits, kept on the host side and carried
with each set, so ``set.epoch`` and ``ZONE_STATUS.epoch`` show the epoch of
the commit that is active. The first commit after a host reset has epoch 1.
A commit that is replaced while pending never becomes active, so the active
epoch can then step by two or more. The epoch wraps after 16 commits. The
registers use it only to match the channel's report to the commit, and the
detector does not use it, because its reload follows ``set_load`` (see
`Zone sets`_).

``ZONE_STATUS.busy`` is set from the start of a commit until the channel
reports that set as active. It is also set while a resend after a channel
reset is due. ``ZONE_STATUS`` bits [4:0], [8] and [15:12] follow the channel's
active set a few clocks after each load.

An APB write to the entry being copied waits with ``PREADY`` low until the
copy has read the whole entry, and then lands. The set that crosses is
therefore wholly old. Reads of that entry, and accesses to any other entry,
proceed during the copy.

Interrupts and counters
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table:: Interrupt bits
   :header-rows: 1
   :widths: 8 92

   * - Bit
     - Event
   * - 0
     - a record was sent on the read stream
   * - 1
     - a record with ``error`` (status bit 31) was sent
   * - 2
     - a read gate was ignored because the record queue was full (overrun)
   * - 3
     - a write sector ended, whatever its status
   * - 4
     - a write sector ended with ``refused``, ``bad_last``, ``gate_drop`` or
       ``underrun`` set
   * - 5
     - a commit became active (the set that the last commit sent is loaded)
   * - 6
     - the host side, out of reset, saw the channel in reset (a host reset
       that releases both domains together sets no bit)
   * - 7
     - a servo result was presented
   * - 8
     - a servo result was presented with a status other than ``SRV_OK``
       (refused, SAM missed or gate drop)

An event sets its bit, and the bit stays set until you write 1 to it. An
event in the same clock as a clear of its bit wins, so the bit stays set.
``irq`` is the OR of ``INT_STATUS`` and ``INT_ENABLE``, registered, so it
follows a change of either register by one host clock.

``LAST_STATUS``, ``RECORD_COUNT`` and ``ERROR_COUNT`` are updated in the host
clock in which the status word is sent. Bits 0 and 1 are set in the host clock
after the status word is sent, and a read returns a register as it stood in
the first clock of the transfer. Overrun events and write-sector
status come from the channel domain and reach the registers a few host clocks
after the event. An overrun that arrives in the same clock as a write to
``OVERRUN_COUNT`` leaves the count at 1.

Servo registers
~~~~~~~~~~~~~~~

The servo format registers, the template and ``SRV_STEP`` are taken with the
global settings at every commit and travel with the active set, so a change
takes effect at the next ``ZONE_SEL`` write. A write whose resulting value
puts any field of a format register or of ``SRV_STEP`` outside its range
answers ``PSLVERR`` and leaves the whole register unchanged. A write to
``SRV_SAM`` is refused in the same way unless its resulting fields keep

::

   srv_sam_len >= 2 K + 2 srv_sam_tol + 1,   K = floor((srv_sam_window + 2) / 4)

with K from the written ``srv_sam_window``. Every reset value keeps this
rule. The rules that tie fields of different registers together are not
checked, and :doc:`servo` gives what breaking each of them does. Every
length is in servo bits unless it counts symbols.

.. list-table:: Servo format
   :header-rows: 1
   :widths: 10 12 20 10 14 34

   * - Address
     - Register
     - Field
     - Reset
     - Range
     - Meaning
   * - 0x040
     - ``SRV_PRE``
     - [8:0] ``srv_pre_len``
     - 64
     - 32 to 256
     - servo preamble length (see :doc:`servo`, section The shortest
       preamble)
   * -
     -
     - [21:16] ``srv_settle``
     - 12
     - 12 to 63
     - servo bits from the gate to the DFT window
   * -
     -
     - [30:24] ``srv_dft_len``
     - 16
     - 8 to 64, a multiple of 4
     - DFT window on the preamble
   * - 0x044
     - ``SRV_SAM``
     - [15:0] ``srv_sam``
     - 0x0F31
     - any
     - SAM pattern, symbol ``srv_sam_len`` - 1 first; bits above it unused
   * -
     -
     - [20:16] ``srv_sam_len``
     - 16
     - 8 to 16
     - SAM length in symbols
   * -
     -
     - [27:24] ``srv_sam_window``
     - 8
     - 0 to 15
     - gate placement error that the SAM search covers
   * -
     -
     - [29:28] ``srv_sam_tol``
     - 1
     - 0 to 3
     - symbol errors allowed in a SAM hit
   * - 0x048
     - ``SRV_FIELDS``
     - [4:0] ``srv_track_bits``
     - 16
     - 1 to 24
     - track number length in symbols
   * -
     -
     - [11:8] ``srv_wedge_bits``
     - 8
     - 0 to 12
     - wedge number length in symbols
   * - 0x04C
     - ``SRV_BURST``
     - [6:0] ``srv_burst_len``
     - 32
     - 16 to 64
     - length of each burst
   * -
     -
     - [12:8] ``srv_burst_gap``
     - 4
     - 0 to 31
     - gap before each burst
   * -
     -
     - [18:16] ``srv_burst_edge``
     - 2
     - 1 to 7
     - servo bits left out of the DFT at each end of a burst
   * - 0x050
     - ``SRV_PHASE``
     - [15:0] ``srv_phase_ofs``
     - 0
     - any
     - preamble angle of a 1, 1, 0, 0 group's start, in 2^-16 of a turn
   * - 0x054
     - ``SRV_GAIN``
     - [7:0] ``srv_gain``
     - 128
     - any
     - ``fe_gain`` during a wedge
   * - 0x058
     - ``SRV_WEAK``
     - [11:0] ``srv_weak``
     - 1024
     - any
     - weak-symbol threshold in 2^-16 of the preamble magnitude

``SRV_TEMPLATE[i]`` holds any signed 8-bit value and resets to the default
template of :doc:`servo`, section Default template. ``SRV_STEP[z]`` is in
servo bits per sample, unsigned with 16 fraction bits, 0x1000 to 0x4000 (16
to 4 samples per servo bit). Its reset value 0x1000 suits the top zone of
the large build.

.. list-table:: Servo result
   :header-rows: 1
   :widths: 10 16 74

   * - Address
     - Register
     - Fields
   * - 0x080
     - ``SRV_STATUS``
     - [2:0] status, [8] amplitude valid, [9] SAM valid, [10] track valid,
       [11] wedge valid, [15:12] bursts A to D valid (A in bit 12), [16]
       the reader the wedge was read from (the primary of the active set)
   * - 0x084
     - ``SRV_SAM_POS``
     - [11:0] SAM position in servo bits from the gate
   * - 0x088
     - ``SRV_TRACK``
     - [23:0] track number
   * - 0x08C
     - ``SRV_WEDGE``
     - [11:0] wedge number
   * - 0x090 + 4 k
     - ``SRV_BURST[k]``
     - [26:0] magnitude of burst k, A to D for k = 0 to 3
   * - 0x0A0
     - ``SRV_AMP``
     - [26:0] preamble magnitude
   * - 0x0A4
     - ``SRV_COUNT``
     - [31:0] servo results presented, wraps

The result registers, ``SRV_COUNT`` and ``INT_STATUS`` bits 7 and 8 change
in the host clock in which ``srv_valid`` is high. Read them after the
interrupt and before the next wedge ends, because a new result replaces
every field at once. A channel reset alone leaves the result registers,
``SRV_COUNT`` and ``srv_result`` as they were, and a host reset clears them.

Resets and the registers
~~~~~~~~~~~~~~~~~~~~~~~~

The APB slave is reset by the host reset, released two host clocks after
``host_rst_n`` rises. While the host side is in reset ``PREADY`` is low and no
transfer completes, and a transfer may start in the first host clock after
the release. A transfer that starts earlier, or that is in its access phase
when the host reset arrives, is answered after the release as if it had just
started. A ``ZONE_SEL`` write answered in this way commits the zone it
carries, with the reset values of ``CTRL``, ``SM1``, ``SM2`` and ``SM_LEN``
and with epoch 1.

After a channel reset alone, the registers and the zone table keep their
contents and ``set.valid`` is cleared in the channel domain. At E3, one host
clock after ``host_chan_reset`` rises (see `Reset bridge`_), ``INT_STATUS``
bit 6 is set and ``ZONE_STATUS`` shows the set as not valid (and ``busy`` if
a resend is due), and once the
crossings are released the host side commits the selected entry again, with
the table contents and global settings of that moment and a new epoch. This
happens only if a zone was committed since the last host reset. A
``ZONE_SEL`` write that starts while ``host_chan_reset`` is high (see
`Reset bridge`_) completes at once and its commit is delivered when the
crossings are released. A ``ZONE_SEL`` write whose copy is already running
when ``host_chan_reset`` rises completes when its copy ends. Its commit and
the resend each take an epoch, so the active epoch then steps by two.

After a host reset alone, every register returns to its reset value and the
epoch count restarts. The zone table keeps its contents, because it is not
reset. The channel core is reset with the host reset, so ``set.valid`` is
cleared, and nothing is sent until software writes ``ZONE_SEL``.

Reset bridge
~~~~~~~~~~~~

``host_rst_n`` clears, asynchronously, flops in both clock domains, so the
channel core and both ends of every crossing enter reset with it. ``rst_n``
clears the channel domain asynchronously but reaches the host logic only on a
rising edge of ``host_clk``. It clears only two host flops, the catcher and
``host_ack``. The catcher feeds only the second stage and ``host_ack``, and
``host_ack`` feeds only its synchronizer to the channel clock. The catcher
holds a pulse of any length, even one far shorter than a host clock, until two
host stages have passed it on. Every release is synchronous to the clock of the
domain it releases.

.. list-table:: Reset bridge flops
   :header-rows: 1
   :widths: 24 12 22 42

   * - Flop
     - Clock
     - Cleared by
     - Next value
   * - catcher
     - ``host_clk``
     - ``rst_n`` or ``host_rst_n``
     - 1
   * - second stage
     - ``host_clk``
     - ``host_rst_n``
     - the catcher
   * - ``chan_rst_n`` seen in the host domain, two flops
     - ``host_clk``
     - ``host_rst_n``
     - ``chan_rst_n``
   * - ``host_xing_rst_n``
     - ``host_clk``
     - ``host_rst_n``
     - second stage AND synchronized ``chan_rst_n``
   * - ``host_ack``
     - ``host_clk``
     - ``rst_n`` or ``host_rst_n``
     - ``host_ack`` OR (catcher AND NOT ``host_xing_rst_n``)
   * - ``host_ack`` synchronizer, two flops
     - ``clk``
     - ``rst_n`` or ``host_rst_n``
     - ``host_ack``
   * - ``chan_xing_rst_n``
     - ``clk``
     - ``rst_n`` or ``host_rst_n``
     - ``chan_rst_n`` AND synchronized ``host_ack``
   * - ``host_chan_reset``
     - ``host_clk``
     - ``host_core_rst_n``
     - set while the second stage is low, cleared once ``host_xing_rst_n``
       is high
   * - channel core reset synchronizer (``chan_rst_n``), two flops
     - ``clk``
     - ``rst_n`` or ``host_rst_n``
     - 1, shifted through
   * - host core reset synchronizer (``host_core_rst_n``), two flops
     - ``host_clk``
     - ``host_rst_n``
     - 1, shifted through

In the next table, E1 to E3 are the first to third rising edges of
``host_clk`` after ``rst_n`` falls, and H1 to H3 the first to third after it
rises, for a channel reset alone.

.. list-table:: Reset bridge outputs
   :header-rows: 1
   :widths: 22 12 30 36

   * - Output
     - Domain
     - Asserted
     - Released
   * - ``chan_rst_n``
     - channel
     - at once when ``rst_n`` or ``host_rst_n`` falls
     - two channel clocks after both are high
   * - ``host_core_rst_n``
     - host
     - at once when ``host_rst_n`` falls, never by ``rst_n``
     - two host clocks after ``host_rst_n`` rises
   * - ``chan_xing_rst_n``
     - channel
     - at once when ``rst_n`` or ``host_rst_n`` falls
     - at the channel clock after ``chan_rst_n`` is high and ``host_ack``
       has passed its synchronizer
   * - ``host_xing_rst_n``
     - host
     - at once when ``host_rst_n`` falls, at E2 for a channel reset alone
     - at the host clock after the second stage and the synchronized
       ``chan_rst_n`` are both high, H3 at the earliest
   * - ``s_axis_tready`` held low
     - host
     - with ``host_xing_rst_n``, at E2 for a channel reset alone
     - one host clock after ``host_xing_rst_n``
   * - ``host_chan_reset``
     - host
     - at E2
     - one host clock after ``host_xing_rst_n``

``host_ack`` rises at the first rising edge of ``host_clk`` at which the
catcher is high and ``host_xing_rst_n`` is low, which is H2 or, after a pulse
that ends before E1, E3. It waits for the catcher because in the clock in
which the catcher rises a low ``host_xing_rst_n`` can be left over from an
earlier reset and be released at that edge, and the host end would then still
have this reset ahead of it. The channel end is therefore released only after
the host end has been reset for this event and will not be reset again by it,
for any clock ratio and any pulse length. When ``rst_n`` falls close to a host
edge, the second stage can resolve late, and every host event above then
moves one host clock later.

Both ends of every crossing (stream FIFOs, bundles and toggle synchronizers)
are in reset together for every event. After a channel reset alone the
channel end is in reset from the fall of ``rst_n`` until after ``host_ack``,
and the host end from E2 until its own release, so a FIFO always starts with
both pointers at zero. The two ends are released a few clocks apart, and the
end released first sees an empty FIFO or a peer that does not yet answer,
and keeps what it passes until the other end is released.

Up to E2 the host end runs while the channel end is in reset. The channel
end's flops are cleared through the ``chan_xing_rst_n`` register, one
register behind the catcher, and reach the host logic through two-flop
synchronizers, so no value that the reset tore reaches the host logic before
E3, when its end is already in reset. The channel side must offer no word or
bundle to a crossing while ``chan_xing_rst_n`` is low, because the host end
can still read the FIFO storage and a bundle's data up to E2.

Gates after a reset
~~~~~~~~~~~~~~~~~~~

Each gate passes through a two-flop synchronizer and then through a gate
register in every unit that acts on it, so a unit acts on a gate edge three
channel clocks after the pin (four when the synchronizer's first stage
resolves late). The read and write synchronizer stages leave a reset low.
A read or write gate that is high through a channel reset therefore shows
as a rise three clocks after the release. The channel's zone set is not
valid then, so the read gate gives a record with no data and reason
``END_NO_ZONE``, and the write gate is refused.

The servo synchronizer stages leave a reset high, and so do the servo
unit's gate register and the register after it that forms the rise. The
unit also holds both of these at 1 while the channel end of the crossings is
in reset (``chan_xing_rst_n`` low), which is how the channel domain sees the
host reset state. After either reset that hold lasts a few clocks past the
release of the channel core. The unit therefore takes a servo gate only
after the gate has been low at the pin in some clock from two clocks before
the crossings' release on. In particular, a servo gate that is high when
``rst_n`` or ``host_rst_n`` rises, or that rises in either of the two
channel clocks after it, is taken only after it has fallen and risen again,
whatever the zone set.

Crossings
~~~~~~~~~

Three primitives carry every signal between the domains. Each is reset by
the crossing resets at both ends.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Module
     - Behaviour
   * - ``dsg_sync``
     - two-flop synchronizer for levels and toggles
   * - ``dsg_cdc_fifo``
     - asynchronous FIFO with gray-coded pointers, parameters ``WIDTH`` and
       ``DEPTH`` (a power of two, 4 or more). Valid/ready on both sides. It
       holds ``DEPTH`` words plus one in its registered output, and the
       write side sees space freed by a read a few write clocks later
   * - ``dsg_cdc_bundle``
     - a ``WIDTH``-bit bundle sent with a one-clock ``send`` while ``busy``
       is low. The bundle is held in the source domain until the destination
       acknowledges it, and the destination raises ``valid`` for one clock
       with ``data`` stable from that clock until the next bundle. ``busy``
       stays high until the acknowledgement returns

The zone set crosses host to channel in a bundle, and the active-set report,
the write-sector status and each servo result cross channel to host in
bundles. Overrun pulses
cross as a toggle. Write-sector status and overrun pulses must be at least
64 channel clocks apart, which covers a round trip at any clock ratio from
112.5 to 450 MHz.

Zone sets
---------

A zone set becomes active in the channel domain only while the channel is
between sectors, which means both gates low, the read sequencer idle and the
write path idle. ``chan_idle`` is the AND of three registers, the idle outputs
of ``dsg_acq``, ``dsg_wr`` and ``dsg_srv``, so a commit also waits for the
end of a servo wedge. Each unit acts on its gate register, which holds the
synchronized gate of the clock before, and writes its idle register from its
sequencer's next state and the synchronized gate. ``chan_idle`` is therefore
high in exactly the clocks in which the three units are idle and their three
gate registers are low. The gate registers leave a reset high, so this holds
in the first clock after a reset too. A gate that a unit takes in clock t
therefore always finds ``chan_idle`` low in clock t, and no ``set_load``
follows in clock t+1. Back-end parameters travel with each sector in its
descriptor, so sectors of two zones can be in the back end at once. A commit
reloads the equalizer taps, the gain and the timing frequency from the zone's
initial values. The detector reloads its adaptive set when the first pass of
the first sector opened after the ``set_load`` starts. The buffer marks that
sector, and a marked sector that never reaches its first pass (a sync
timeout, no slot, a gate drop or a reclaim before the pass) hands the mark to
the next sector that does, so no commit is missed however many come between
two first passes. A first pass cancelled by a reclaim after its start has
already reloaded the set. The buffer chapter, section Reload mark, lists
every case. Between two commits the loop states carry over from sector to
sector. Committing the same zone again is how you ask for a reload.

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
   * - Servo gate while the read or write gate is high, or while a read or
       write sector is in progress
     - The servo gate is refused with a result of status ``SRV_REFUSED``,
       and the data sector goes on. A servo gate that rises in the same
       clock as a data gate is refused the same way.
   * - Read gate during a servo wedge
     - A record with no data and reason ``END_SERVO``, unless the write gate
       is also high (``END_ABORTED``) or a commit is pending
       (``END_NO_ZONE``).
   * - Write gate during a servo wedge
     - The write path refuses it: ``refused`` status and interrupt, and no
       word is taken. You must repeat the refused gate for the same sector
       before you move on, or every later sector lands one place late.
   * - Servo gate falls before the last burst
     - The wedge ends with status ``SRV_GATE_DROP`` and the fields decoded
       so far, each with its valid bit.
   * - ``ZONE_SEL`` write during a servo wedge
     - The set stays pending until the wedge has ended.
   * - Read gate while 16 records are outstanding
     - The gate is ignored and produces no record. ``OVERRUN_COUNT``
       counts it.
   * - Detector and decoder both ready for work
     - Each takes one ready sector, a sector in its first global iteration
       ahead of one in a later iteration and the oldest within each kind, as
       the buffer chapter gives. The order between the two units is free,
       because the results do not depend on it.

Budgets and schedule
--------------------

At the top zone a detector pass takes at most 2,470 clocks and a decoder run
of L local iterations at most 290 + 650 L clocks. One pass and four local
iterations therefore fit in T = 4,608 clocks, and back-to-back sectors never
stall. A sector that takes six global iterations among neighbours that
converge in one pass with four local iterations finishes about 10 T after its
capture, and its result entry frees only after its record has streamed. Twelve
result entries and four slots cover that case in the large build. The small
build's six entries and three slots cover a sector of four global iterations
among such neighbours; with five or six, one or two neighbours find no entry
and end with ``END_NO_SLOT``. The measured figures and the replayed schedule are in :doc:`buffer`,
:doc:`detector` and :doc:`decoder`.
