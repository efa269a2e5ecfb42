Write path
==========

The write path takes sectors from the write stream, appends the CRC,
scrambles, encodes and frames each sector, and drives it to your write driver
as ``LANES`` NRZ bits per clock, each with a write-precompensation code.

Normal operation
----------------

You send a sector as 1,023 words on the write stream, the last with
``TLAST``. The words cross into the channel domain through a 32-word FIFO.
The write stream sustains one word per host clock, and at 125 MHz or more the
host side keeps ahead of the write port at the top zone's rate.

A sector is written when the write gate rises while the write path is
idle, the active zone set is valid, no commit is pending and the read gate
is low. The write path registers the synchronized write and read gates once
more and applies these rules to its gate registers, so it sees both gates
in the same clock as the read sequencer does. The write path then drives the sector from its first preamble bit
with ``wd_valid`` high in every clock, and ``wd_valid`` falls after the last
postamble bit. One sector is written per rising write gate, and you must lower
the gate before the next sector. Data words that are already in the FIFO when
the gate rises are used for the sector, and you should have at least the
first 16 words there before you raise the gate.

The fields follow the sector format in :doc:`interface`, using the active
zone's ``preamble_len`` and ``gap_len`` and the ``SM1``, ``SM2`` and
``SM_LEN`` of the active set. The write path needs every field to be a whole
number of clocks, which is why ``SM_LEN`` accepts only 16, 24 and 32 and
refuses any other value (see :doc:`interface`).

A commit that arrives while a sector is being written stays pending until the
write path is idle, so every sector is written wholly with one set, and the
first sector after the load uses every value of the new set. The write path
uses no zone field other than ``preamble_len``, ``gap_len`` and ``precomp``.

Encoding
--------

The information words are scrambled as they arrive and collected into block
columns of 256 bits (eight words). Word ``8 c + k`` of the sector fills bits
``32 k`` to ``32 k + 31`` of block column ``c``. Each finished column ``u`` is
rotated by the shift ``s`` of each of its four nonzero circulants and added
into the accumulator of that block row, so that accumulator ``r`` ends as

.. math::

   \lambda_r = \sum_c P^{s_{rc}} u_c, \qquad (P^s u)_i = u_{(i + s) \bmod 256}.

After the last information column the parity columns follow by forward
substitution, one per clock:

.. math::

   p_0 = \sum_r \lambda_r, \quad
   p_1 = \lambda_0 + P^{1} p_0, \quad
   p_{j+1} = \lambda_j + p_j + [j = 7]\, p_0 \quad (j = 1 \ldots 14).

Parity column ``p_j`` is block column ``128 + j``. The accumulators take one
clock per column, and the substitution takes 17 clocks, so the parity is
ready long before the write port reaches it, provided the stream keeps at
least one block column ahead of the port.

Write-precompensation
---------------------

Each written bit ``b_k`` gets the code ``precomp[i]`` of the active zone,
where ``i = 4 t_{k+1} + 2 t_k + t_{k-1}`` and ``t_k = b_k xor b_{k-1}`` is the
transition into bit ``k``. Bits outside the sector are taken as 0 for this
purpose. Because the code of a bit depends on the next bit, the write port
runs one clock behind the bit generator.

Errors
------

Every sector the write path takes or refuses ends with one status, which
crosses to the ``WR_STATUS`` register and the interrupt.

.. list-table::
   :header-rows: 1

   * - Case
     - Behaviour
     - Status
   * - The FIFO runs dry when the port needs a data word
     - Zeros are written from there to the end of the sector, and the rest of
       the sector's words are discarded up to its ``TLAST``.
     - ``underrun``, ``done``
   * - ``TLAST`` comes before word 1,023
     - The sector ends there on the stream. Zeros are written from the first
       missing word to the end of the sector.
     - ``bad_last``, ``done``
   * - Word 1,023 comes without ``TLAST``
     - The sector is written normally, and the words that follow are
       discarded up to and including the next ``TLAST``.
     - ``bad_last``, ``done``
   * - The write gate falls before the sector ends
     - ``wd_valid`` falls and the rest of the sector's words are discarded up
       to its ``TLAST``.
     - ``gate_drop``, ``done``
   * - The write gate rises while the read gate is high, no zone set is
       valid, or a commit is pending
     - Nothing is written and no word is taken from the FIFO, so the sector
       waits for the next accepted gate.
     - ``refused``
   * - Channel reset alone while a sector is being received
     - ``s_axis_tready`` falls just after the second rising edge of
       ``host_clk`` after ``rst_n`` falls and stays low until the crossings
       are released. The FIFO is emptied, words taken at the first two edges
       are lost with it, and the host side discards the words that follow
       up to the sector's ``TLAST``. A sector on the write port stops at
       once. If the last word taken before ``s_axis_tready`` fell carried
       ``TLAST``, nothing is discarded and the next sector is taken whole.
     - none, ``WR_COUNT`` is unchanged
   * - Host reset while a sector is being received or written
     - The host side of the stream, the FIFO and the write path are reset,
       and a sector on the write port stops at once. The words you send after
       the reset start a new sector.
     - none, ``WR_STATUS`` and ``WR_COUNT`` are reset

A refused gate takes no words, and its sector waits for the next accepted
gate. You must therefore repeat a refused write gate for the same sector
before you move on to the next location. Otherwise the next gate writes the
refused sector at the next location, and every later sector lands one place
late.

Zeros are written from the first bit of the missing word, which is bit
``preamble_len + gap_len + 2 m + 32 w`` of the sector for host word w and the
written mark length m, through the parity and the postamble, and each of these bits gets its
precompensation code as any other bit. A discard runs up to its ``TLAST``
even if the next write gate rises first. The next sector therefore begins
with the word after that ``TLAST``, and it runs dry in turn if the port needs
its first data word before that word arrives. If the gate rises before any
word of its sector has arrived, the sector runs dry at word 0, and the words
that arrive later are discarded up to their ``TLAST``. The write path counts
up to 15 sectors that are still to be discarded, so no more than 15 sectors
may end before the rest of their words has arrived.

Timing
------

The first preamble bits appear on ``wd_nrz`` with ``wd_valid`` in the third
clock after the clock in which the write gate register is first high. After
the write gate falls mid-sector, ``wd_valid`` is low from the second clock
after the clock in which the gate register is first low. From the pin, the gate passes a two-flop
synchronizer and the gate register:

.. list-table:: Write gate at the pin in clock 0
   :header-rows: 1

   * - Event
     - Early first stage
     - Late first stage
   * - Gate register high, sector started
     - 3
     - 4
   * - First preamble bits with ``wd_valid``
     - 6
     - 7
   * - ``wd_valid`` low after a fall at the pin in clock 0
     - 5
     - 6

``idle`` is high in a clock in which the framer is idle and the write gate
register is low. After a sector's postamble the framer waits for its gate
register to be low, and after a fall mid-sector it ends the sector there, so
in both cases it is idle from the clock after the first clock in which its
gate register is low. A write gate that is low at the pin for a single clock
between two sectors therefore leaves no clock in which ``idle`` is high, and a
commit that waits for the first sector still waits when the second gate
rises. It is a register, written from the framer's next state and
from the synchronized write gate, which the gate register shows one clock
later, so it is already low in the clock in which the framer takes a rising
gate. It is low in the first clock after reset. The gate registers and the
register that forms the rise leave reset high, so a gate that is high at the
port of ``dsg_wr`` when the channel reset ends is taken only after it falls
and rises again.
