LDPC decoder
============

The decoder (``dsg_ldpc``) is a layered offset min-sum decoder for the
block's own quasi-cyclic LDPC code. It takes one sector at a time from a
buffer slot, loads the detector's channel LLRs, runs up to the zone's limit
of local iterations, and writes the extrinsic LLRs back into the slot and the
32,768 information decisions into a result entry. It processes one circulant
per clock through 256 check-node units. This page gives the algorithm exactly,
so that you can write a bit-exact model from it, and then the hardware that
runs it.

The code
--------

The parity-check matrix H is a 16 by 144 array of 256 by 256 blocks. Each
block is either zero or a cyclically shifted identity. A block at block row
r and block column c with shift s means that check i of block row r (check
256 r + i) includes bit (i + s) mod 256 of block column c (codeword bit
256 c + (i + s) mod 256). The shifts are ``CODE_SHIFT`` in
``rtl/dsg_code_pkg.sv``, with -1 for a zero block. That package is generated
by ``rtl/dsg_code_gen.py`` and is committed with it. In Python,
``base_matrix()`` of the generator returns the same 16 by 144 list.

Block columns 0 to 127 carry the information bits and have weight 4.
Block columns 128 to 143 carry the parity and take the dual-diagonal form of
IEEE 802.11n. Column 128 has shift 1 in rows 0 and 15 and shift 0 in row 7.
Column 128 + j, for j = 1 to 15, has shift 0 in rows j - 1 and j. Every row
therefore holds 34 circulants, except row 7, which holds 35, and H holds 545
circulants in all.

The four rows of each information column are never adjacent (no two differ
by one). Because the decoder processes the rows in order, a layer then shares
no information column with the layer just before it, and the pipeline rarely
has to wait for a write-back. The generator picks the rows with a seeded
random search that balances 32 information columns on every row, then picks
the shifts so that H has no cycle of length four.

You regenerate the package with ``python3 rtl/dsg_code_gen.py``. With
``--check`` the script confirms the column weights, the girth of at least
six, the equal outer shifts of column 128, the non-adjacent rows and the
iteration length of the schedule, and that the committed package matches.
Any failure makes it exit non-zero.

Encoding is linear in time. With lambda_r the sum over the information columns
of the rotated blocks of row r, the first parity column is p0 = the sum of
all lambda_r, then p1 = lambda_0 + P^1 p0, and p_(j+1) = lambda_j + p_j for
j = 1 to 14, with p0 added as well when j = 7.

Number formats
--------------

Signed quantities are two's complement integers. The only saturation, that
of the extrinsic LLR, is symmetric.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Bits
     - Range
   * - Channel LLR (input), extrinsic LLR (output)
     - 6
     - channel -32 to 31, extrinsic -31 to 31
   * - APP value
     - 8
     - -92 to 92
   * - Q value (APP minus old check message)
     - 8
     - -77 to 77
   * - Check message R
     - 5
     - -15 to 15
   * - Minimum magnitude
     - 4
     - 0 to 15
   * - Index of the first minimum
     - 6
     - 0 to 34, position of the circulant in its layer

A positive LLR favours bit 0. The hard decision of a value x is 1 when
x < 0 and 0 otherwise, so zero decides 0. ``sat(x, n)`` below clamps x to
the range -(2^(n-1) - 1) to 2^(n-1) - 1.

Algorithm
---------

One run is described below for channel LLRs ``chn[c][i]`` (block column c,
bit i), an iteration limit ``desc.iter_local`` and an offset
``desc.ldpc_offset`` (0 to 7). The rotation of a column by s is written
``rot(x, s)[i] = x[(i + s) mod 256]``.

Load
~~~~

The decoder sets ``app[c][i] = chn[c][i]`` for every column. No saturation is
applied, so an APP value can start at -32. Check messages start from zero in
every run, whatever the sector's global iteration.

Layers
~~~~~~

A local iteration processes the 16 block rows in order, row 0 first. Each
block row is a layer. For layer r, with circulants (c_k, s_k) at positions
k = 0 to n_r - 1 in the layer's column schedule, and for every check i of the
row:

1. Form the old message of each circulant. In the first iteration
   ``r_old[k][i] = 0``. Later, with the minima ``min1``, ``min2``, the index
   ``idx``, the sign product ``tsign`` and the edge sign ``esign[k]`` stored
   for this check by the same layer in the previous iteration,
   ``mag = (k == idx) ? min2 : min1``,
   ``m = max(mag - offset, 0)``, and ``r_old[k][i]`` is -m when
   ``tsign xor esign[k]`` is 1 and m otherwise.
2. Read and rotate: ``a[k][i] = rot(app[c_k], s_k)[i]``.
3. ``q[k][i] = a[k][i] - r_old[k][i]``.
4. With ``mq[k] = min(abs(q[k][i]), 15)`` and ``sq[k]`` the hard decision of
   ``q[k][i]``: ``min1`` is the smallest ``mq`` over the layer, ``idx`` the
   lowest position k that holds it, ``min2`` the smallest ``mq`` over the
   other positions, and ``tsign`` the xor of all ``sq[k]``. These, with
   ``esign[k] = sq[k]``, are stored for the next iteration.
5. Form the new message ``r_new[k][i]`` from the values just stored, exactly
   as in step 1.
6. ``a_new[k][i] = q[k][i] + r_new[k][i]``, and the column is
   written back unrotated, ``app[c_k][(i + s_k) mod 256] = a_new[k][i]``.

APP and Q values need no saturation. An APP value is always its channel LLR
plus the current messages of its column's circulants, of which there are at
most four, so it stays within 32 + 4 x 15 = 92, and a Q value, which lacks
one of the messages, within 77. A model that clamps them to 8 bits gives the
same results, and the hardware asserts that the bound holds.

Every column that a layer reads holds the value written by the most recent
earlier layer that touched it, as in a sequential layered decoder. The result
does not depend on the order of the circulants within a layer. When two
positions share the smallest magnitude, ``min2`` equals ``min1``, so the
choice of ``idx`` changes no message.

Early termination
~~~~~~~~~~~~~~~~~

Two flags are gathered over an iteration:

* Layer r is satisfied when, for every check i, the xor over k of the hard
  decisions of ``a[k][i]`` (the rotated values as read in step 2) is 0.
* A decision changed when, for any k and i, the hard decision of
  ``a_new[k][i]`` differs from that of ``a[k][i]``.

After iteration n (counting from 1), the run stops if every layer was
satisfied and no decision changed, or if n equals the limit. A limit of zero
is taken as one, so every run makes at least one iteration. The
``local_iters`` result is the number of iterations made.

Write-back
~~~~~~~~~~

The write-back streams block columns 0 to 143 in order. For each column it
writes ``ext[c][i] = sat(app[c][i] - chn[c][i], 6)`` into the slot's
extrinsic memory, and for c below 128 it writes result word c, whose bit i is
the hard decision of ``app[c][i]``.

At the same time it adds each column's rotated hard decisions into 16 row
accumulators of 256 bits. For every circulant (r, c, s), accumulator r is
xored with ``rot(hd(app[c]), s)``. After the last column the sector has
converged when every accumulator is zero, that is when the decisions form a
codeword. This flag is computed from the final decisions alone, so a run
whose last allowed iteration corrected its last wrong bit reports converged
even though a decision changed in that iteration.

Interface behaviour
-------------------

``dsg_ldpc`` is a slave of the buffer (``dsg_sbuf``). Its ports are listed in
:doc:`interface`. The buffer starts a run with a one-clock pulse on
``req.start``, carrying the slot, the result entry and the descriptor, which
the decoder registers. The run starts from that register in the next clock,
so that no logic of the run hangs on the port. The buffer must not pulse
``req.start`` while ``rsp.busy`` is high. An assertion checks this, and the decoder ignores such a
pulse.

.. list-table::
   :header-rows: 1

   * - Signal
     - Behaviour
   * - ``rsp.busy``
     - High from the clock after ``req.start`` up to and including the clock
       of ``rsp.done``.
   * - ``chn_rd``
     - One read per clock, columns 0 to 143, during the load and again
       during the write-back. The word of a read arrives in the second
       clock after the read.
   * - ``ext_wr``, ``res_wr``
     - Column c of both is written in the same clock, columns 0 to 143 in
       order, one per clock. ``res_wr`` is written for columns 0 to 127
       only.
   * - ``rsp.writeback``
     - High from the clock of the first write-back write up to and
       including the clock of ``rsp.done``.
   * - ``rsp.done``
     - One-clock pulse at the end of the run, with ``converged``,
       ``aborted`` and ``local_iters`` valid in that clock.

A one-clock pulse on ``req.cancel`` before the write-back has started ends
the run at once, also in the clock after ``req.start``, before the load has
begun. From the next clock the decoder makes no memory request,
and in that clock ``rsp.done`` pulses with ``rsp.aborted`` set. A cancel in
or after the clock in which ``rsp.writeback`` is high is ignored, so a
started write-back always finishes and the result entry always holds one
complete iteration's decisions. Counted back from the clock in which
``rsp.done`` would pulse without the cancel, a cancel therefore ends the run
only when it comes earlier than the write-back interval given under
`Run time`_.

Hardware
--------

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``dsg_ldpc``
     - run control, load, read-side and write-side sequencing, memories
   * - ``dsg_ldpc_issue``
     - issue in schedule order, column scoreboard and stall
   * - ``dsg_ldpc_pkg``
     - widths, run states, control words and the schedule lookup shared by
       the two above
   * - ``dsg_ldpc_qcalc``
     - read side: rotation, old message, Q value, magnitude clip
   * - ``dsg_ldpc_cnu``
     - 256 check-node units tracking the two minima
   * - ``dsg_ldpc_update``
     - write side: new message, APP sum, decision compare, rotation back
   * - ``dsg_ldpc_msg``
     - check message from the compressed form
   * - ``dsg_ldpc_rotate``
     - registered circulant rotator
   * - ``dsg_ldpc_bank_ram``
     - banked single-port memory with one read and one write per clock
   * - ``dsg_ldpc_wb``
     - write-back: extrinsic values, decisions, row accumulators

Pipeline
~~~~~~~~

The decoder walks the 545 circulants of an iteration in a generated order
(``SCHED_*`` in ``dsg_code_pkg``): layer by layer, and within a layer in the
generated column order. One circulant is issued per clock. The read side
reads the APP column and the edge signs, rotates the column in a stage of its
own, forms the old message, subtracts it and feeds the 256 check-node units,
which track the two minima. When a layer's last circulant leaves the
check-node units, the write side replays the layer's Q values in the same
order, adds the new messages, rotates each column back in a stage of its own
and writes it into the APP memory. The read side meanwhile goes on with the
next layer.

.. list-table:: Stages of one circulant
   :header-rows: 1

   * - Stage
     - Read side
     - Write side
   * - 0
     - issue, APP and edge-sign reads
     - Q read
   * - 1
     - rotate
     - new message
   * - 2
     - old message
     - APP sum, decision compare, edge-sign write
   * - 3
     - Q value and hard decision as read
     - rotate back
   * - 4
     - Q write, magnitude clip, layer parity
     - APP write
   * - 5
     - minimum update
     -

The load writes each column into the APP memory three clocks after its
channel read. The write-back reads each APP column one clock after the
channel column, so that both words reach ``dsg_ldpc_wb`` in the same clock
and neither has to be held in a register.

The compressed messages of a layer are read with its first circulant and
written one clock after its last circulant leaves stage 5. The offset is
taken off both minima before they are stored, so that forming a message only
selects a minimum and applies its sign. The write side of
a layer starts 7 clocks after the layer's last issue, or in the clock after
the previous layer's last Q read if that is later.

Stall rule
~~~~~~~~~~

An issued column is pending up to and including the clock of its APP write.
The next circulant in the schedule is issued only when its column is not
pending and its APP bank is not being written in that clock. Otherwise the
issue waits, and the clock is counted as a stall. The write side never waits
for the read side. At the end of an iteration the pipeline drains, and the
clock of the last APP write decides whether the run goes on, so the next
iteration issues its first circulant in the following clock.

Memories
~~~~~~~~

Every memory is a single-port RAM (``dsg_ram_1rw``), so every memory that
sees a read and a write in one clock is split into banks.

.. list-table::
   :header-rows: 1

   * - Memory
     - Banks
     - Words per bank
     - Width
     - Bank of an access
   * - APP
     - 4
     - 36
     - 2,048
     - generated per block column (``APP_BANK``)
   * - Q values and old decisions
     - 3
     - 35
     - 2,304
     - layers taken in turn, modulo 3 over the whole run
   * - Edge signs
     - 4
     - up to 137
     - 256
     - layer modulo 4
   * - Compressed messages
     - 2
     - 8
     - 3,840
     - layer modulo 2

The Q memory of a layer is read while the next layer writes its own, and the
write-back of a layer can overlap the first clocks of the layer after next.
Three Q banks and four sign banks keep those accesses apart. The APP banks
are chosen by the generator together with the column order. It tries seeded
random assignments of 36 columns to each bank, orders the columns of each
layer around each assignment so that a column is issued only when it is
neither pending nor in the bank being written, and keeps the assignment whose
replayed iteration is shortest. With the committed schedule the read and the
write of one clock meet in a bank once per iteration.

Run time
~~~~~~~~

A run takes the load, the iterations and the write-back. The budget at the
top zone is 290 + 650 L clocks for L local iterations, with every stall
counted. The generator replays the pipeline of one iteration clock by clock
with the stall rule above and reports its length. ``--check`` fails if it
exceeds 650 clocks. The figures below were measured by ``tb_ldpc`` (``make
test``, tests ``ldpc`` and ``ldpc_cancel``) and agree with the replay.

.. list-table::
   :header-rows: 1

   * - Interval
     - Clocks
   * - Load, from the clock of ``req.start`` to the first issue
     - 148
   * - One iteration, from its first issue to the first issue of the next
     - 590, of which 1 is a bank stall
   * - Write-back, from the last APP write to ``rsp.done``
     - 152
   * - Write-back interval, from the first write-back write (``rsp.writeback``
       rising) to ``rsp.done``
     - 148
   * - Whole run of L iterations
     - 299 + 590 L

The iteration is 546 issue clocks, the 545 circulants and the one stall,
followed by 44 clocks in which the last layer's write-back drains. A run of
four iterations therefore takes 2,659 clocks against a budget of 2,890.

Unit test vectors
-----------------

The unit testbench ``tb_ldpc`` compares the decoder with a NumPy model of
this page, ``dv/model/ldpc_model.py``. The model provides
``decode(chn, iter_local, offset)``, where ``chn`` is an integer array of
shape (144, 256). It returns a dictionary with ``ext`` (integer array of
shape (144, 256)), ``decisions`` (0 or 1, shape (128, 256)),
``local_iters`` and ``converged``. The prep script
``dv/model/ldpc_vectors.py`` takes the build folder as its argument and
writes the vectors into it.

The folder holds ``cases.txt`` with one line per case:

.. code-block:: text

   NAME ITER_LOCAL OFFSET CANCEL_MODE CANCEL_AT LOCAL_ITERS CONVERGED

All fields are decimal. ``CANCEL_MODE`` 0 runs the case normally. Mode 1
pulses ``req.cancel`` ``CANCEL_AT`` clocks after the ``req.start`` pulse,
which must fall before the write-back, and the testbench then expects
``rsp.done`` with ``rsp.aborted`` and no write. Mode 2 pulses ``req.cancel``
in the clock of write-back write number ``CANCEL_AT`` (0 is the first), and
the run must finish normally. Modes 4 and 5 pulse ``req.cancel`` ``CANCEL_AT``
clocks before the clock in which ``rsp.done`` pulsed when the testbench ran
the same case without a cancel, which it does first. In mode 4 the run must
finish in that clock with the case's results. In mode 5 ``rsp.done`` must
pulse with ``rsp.aborted`` in the clock after the cancel, and no write may
occur.

For each case the folder also holds three files of hexadecimal lines, most
significant digit first, readable by ``$readmemh``:

.. list-table::
   :header-rows: 1

   * - File
     - Lines
     - Line content
   * - ``NAME.chn``
     - 144
     - channel LLR word of column c, 384 digits, LLR of bit i in bits
       6 i + 5 to 6 i
   * - ``NAME.ext``
     - 144
     - expected extrinsic word of column c, same layout
   * - ``NAME.res``
     - 128
     - expected result word c, 64 digits, decision of bit i in bit i

The cases cover a clean codeword, a noisy codeword that needs several
iterations, a codeword whose last wrong bit flips in the last allowed
iteration (converged, with ``LOCAL_ITERS`` equal to the limit), a word that
does not converge, the two kinds of cancel, and two codewords that stop
early after exactly two and three iterations under a limit of eight.
The cases of modes 4 and 5 are written by
``dv/model/ldpc_cancel_vectors.py`` for the test ``ldpc_cancel``, which places
a cancel 152 to 146 clocks before the end of a run and takes the expected
outcome from the schedule model of :doc:`buffer`.

You run the test with ``python3 dv/run_tests.py --only ldpc``, which writes
the vectors and runs the testbench in the simulator and in Verilator. Besides
the cases in ``cases.txt``, the testbench runs every case of mode 1 again
without a cancel, to show that the cancelled run left nothing behind, and it
runs the first case twice more: once
cancelled in the clock of its first write-back read, where the run must end
without a write, and once with a reset 400 clocks after the start and a new
start in the first clock after the reset. It prints the length of every
iteration and of the whole run and fails if either exceeds its budget. For
every run that ends normally it also prints the clocks from the rise of
``rsp.writeback`` to ``rsp.done``.
