rb_ldpc design guide
====================

The pool has four kinds of unit around two decoder cores. The input unit (``rb_ldpc_in``)
parses each packet, latches its profile and writes its LLRs, repacked into block columns, into a
free loading buffer of a core. The code table unit (``rb_ldpc_table``) holds the profiles, one
copy of the block lists per core and the busy counts. Each core (``rb_ldpc_core``) decodes one
codeword while the next one loads. The output unit (``rb_ldpc_out``) sends the results in input
order, as the order queue between the input and the output gives it. The register unit
(``rb_ldpc_reg``) decodes APB, keeps the control, statistics and interrupt registers and passes
profile and table accesses to the table unit.

::

               +--> core 0 --+
   s_axis --> input ---------+-----------------> output --> m_axis
               +--> core 1 --+         ^
               |   ^ table copies      |
               +-> order queue --------+
   APB --> registers --> code table and profiles

Decoding arithmetic
-------------------

This section fixes every bit of the decoder's result. The bit-true model follows it, and every
stall, bypass or reordering inside a core leaves the result unchanged.

Notation. A packet's profile gives Z, nb, mb, the iteration limit I, the early termination flag
and the offset β (0 to 3). Its layers are the table's first layers as the interface
specification defines them, layer l with blocks j = 0 to w_l − 1 in table order, block j with
column c_j and shift s_j. Check row r of layer l (0 ≤ r < Z) reads coded bit
v(l, r, j) = c_j·Z + ((r + s_j) mod Z) for each of its blocks. sat(x, m) clamps x to [−m, m].

Quantities and widths:

.. list-table::
   :header-rows: 1

   * - quantity
     - width
     - range
   * - input LLR L_v
     - 8 bits, two's complement
     - −128 to 127
   * - posterior P_v
     - 8 bits, two's complement
     - −127 to 127
   * - check message R
     - sign and 5-bit magnitude
     - −31 to 31
   * - difference Q = P − R
     - 9 bits, two's complement
     - −158 to 158

Start. P_v = sat(L_v, 127), so −128 becomes −127. Every stored check message is 0.

Layer update. Layers run in table order, iteration after iteration. For layer l, and each row r
and block j:

1. Q_j = P_v − R_old_j, where v = v(l, r, j) and R_old_j is the message this row gave block j the
   last time the layer ran (0 in the first iteration). No saturation is needed.
2. a_j = min(|Q_j|, 31), and σ_j = 1 when Q_j < 0, else 0.
3. m1 = the least a_j. The index i1 is the lowest j with a_j = m1. m2 = the least a_j over
   j ≠ i1, and 31 when the layer has one block. S = XOR of every σ_j.
4. The new message to block j has magnitude max(m − β, 0), with m = m2 for j = i1 and m = m1
   otherwise, and sign S XOR σ_j (negative when 1). A message of magnitude 0 is 0 whatever its
   sign.
5. P_v = sat(Q_j + R_new_j, 127).

All blocks of a layer read their posteriors before any of the layer's posteriors is written, and
layer l + 1 reads what layer l wrote. Within a layer every column is distinct.

Hard decision. d_v = 1 when P_v < 0, else 0. The sign of an input is h_v = 1 when L_v < 0.

Early termination. With the profile's ``ET`` bit set, a core stops after iteration t when, during
that iteration:

- every row of every layer had an even number of blocks with d of the posterior it wrote
  (step 5) equal to 1, and
- no write of step 5 changed d_v from its value before that write.

When both hold, the hard decisions at the end of the iteration are those that each layer checked,
so the codeword satisfies every check. Without ``ET``, or when the condition fails, decoding ends
after iteration I. ``ITERATIONS`` is the number of the last iteration run.

Result. After the last iteration:

- ``PARITY`` is 1 when, for every layer l and row r, the XOR of d_v(l, r, j) over the layer's
  blocks is 0. The core evaluates it in a syndrome pass over the final decisions, because a check
  passed during the iterations can be broken by a later layer.
- ``FLIPS`` is the count of v < n with d_v ≠ h_v.
- The information bits are d_0 to d_(k−1).

A table error (interface specification, Codes) gives the table error status. The core's result
then has the table error bit set and its flips, iterations and parity fields 0, and the output
unit reads no information beat of it. The model checks the table before it decodes, and the core finds every illegal entry during the first iteration,
because that iteration reads every entry of the profile's layers.

Reference packets. The test generators scale LLRs to 2·y/σ² × 4, rounded to the nearest integer
and clamped to −127 to 127, for BPSK symbols y = ±1 (bit 0 sent as +1) with noise variance
σ² = 1/(2·R·Eb/N0).

Unit interfaces
---------------

The units meet at the ports below. Widths and field positions are localparams of
``rb_ldpc_defs.vh``.

Input to core c (one set per core):

.. list-table::
   :header-rows: 1

   * - signal
     - width
     - meaning
   * - ``ld_free``
     - 1
     - core to input: the core's loading buffer can take a whole codeword now
   * - ``ld_we``
     - 1
     - write block column ``ld_col`` of the loading buffer
   * - ``ld_col``
     - 5
     - block column
   * - ``ld_data``
     - 512
     - Z LLRs, LLR r of the column in bits 8r + 7 to 8r, bytes at Z and above 0
   * - ``ld_start``
     - 1
     - one clock: the loaded codeword is complete and may decode with ``ld_params``
   * - ``ld_params``
     - 30
     - Z, nb, mb, iteration limit, ET, offset and profile, as ``LDPC_PAR_*``

The input writes columns 0 to nb − 1 in order, at most one a clock, and raises ``ld_start`` after
the last one, only for a packet of the right length. A packet that is abandoned leaves the
loading buffer free. ``ld_free`` may fall only in the clock after ``ld_start``.

Core c to the output:

.. list-table::
   :header-rows: 1

   * - signal
     - width
     - meaning
   * - ``res_valid``
     - 1
     - the core's oldest finished codeword is ready
   * - ``res_status``
     - 20
     - its flips, iterations, parity and table error, as ``LDPC_RES_*``
   * - ``res_rd`` and ``res_beat``
     - 1 and 4
     - read information beat ``res_beat`` of that codeword
   * - ``res_data``
     - 128
     - the beat, in the clock after ``res_rd``
   * - ``res_done``
     - 1
     - one clock: the codeword has left, free its output buffer

A core finishes codewords in the order they started. It holds two finished codewords and waits
before a third. ``res_done`` may come in the clock of the codeword's last ``res_rd``, and the
core still delivers that beat in the next clock. ``res_valid`` and ``res_status`` show the next
finished codeword in the clock after ``res_done``.

Core c to its table copy: ``tbl_req`` and ``tbl_addr`` (11 bits: profile and entry) ask for an
entry, ``tbl_gnt`` grants the request in the same clock, and ``tbl_data`` (12 bits, as
``LDPC_TE_*``) carries the entry in the clock after the grant. A register access to the table
takes the copy's port for a clock, so that clock's request is not granted.

The order queue (``rb_fifo``, ``LDPC_OQ_W`` bits, ``QUEUE_DEPTH`` deep) is pushed by the input at
a packet's end and popped by the output after the packet's last beat. Its entry holds the tag,
profile, core, error code and k.

The table unit takes ``hdr_accept`` and ``hdr_prof`` from the input and ``st_depart`` and
``st_prof`` from the output to keep a busy count per profile, and gives the input the enables and
parameters of the eight profiles. The register unit passes profile and table accesses to it as a
request with address, write flag and data, and it answers with a done pulse, read data and an
error flag.

Decoder core
------------

A core (``rb_ldpc_core``) decodes one codeword at a time, Z rows of a layer in parallel, one
block a clock. It is built from the table fetch (``rb_ldpc_core_fetch``), the rotators
(``rb_ldpc_shift``), the Z check-node units (``rb_ldpc_cnu``), the write-back
(``rb_ldpc_core_wb``) with its posterior update (``rb_ldpc_core_update``), and the final pass
(``rb_ldpc_core_final``).

Memories
~~~~~~~~

Every memory is a one-read one-write array behind the RAM wrapper (``rb_ram_1r1w``), which places
arrays over 4,096 bits in the register-file macros.

.. list-table::
   :header-rows: 1

   * - memory
     - words × bits
     - contents
   * - posteriors, two
     - 32 × 512
     - Z posteriors of a block column, LLR r in bits 8r + 7 to 8r. One loads while the other
       decodes, and the two swap when a codeword starts.
   * - input signs
     - 64 × 64
     - h of each column of both posterior memories, written with the load
   * - row minima
     - 32 × 960
     - m1, m2 and the index of m1 for each row of a layer (16 words used)
   * - message signs
     - 512 × 64
     - the sign of the message of every row, per layer and block
   * - differences
     - 64 × 651
     - Q of a block's rows, the signs of the posteriors read, and the block's column and shift
   * - output
     - 32 × 128
     - two slots of 15 information beats

The stored minima are those before the offset. The offset is applied when a message is formed,
both when the old message is regenerated and when the new one is written.

Layer pipeline
~~~~~~~~~~~~~~

The table fetch reads the profile's entries in order, ahead of use, into a queue of four. It
starts again at entry 0 after the entry that carries the mb-th last flag, once per iteration.
Each entry is one block. A block is issued when its column is not pending, there is room in the
difference buffer and, for a layer's last block, room in the queue of layer results. Its stages
are listed below, clock 0 being the issue.

.. list-table::
   :header-rows: 1

   * - clock
     - read pass
   * - 0
     - read the posterior column, the layer's minima word and the block's message signs. Set
       the column's pending bit.
   * - 1 and 2
     - rotate the column by the shift. Regenerate the old message (0 in the first iteration).
   * - 3
     - Q = P − R_old, its clamped magnitude and its sign
   * - 4
     - fold into the row minima, write Q to the difference buffer. At the layer's last block the
       folded minima enter the layer result queue.
   * - 5
     - write the layer's minima word

.. list-table::
   :header-rows: 1

   * - clock
     - write-back
   * - 5
     - read the first difference of the layer
   * - 6
     - form the new message and the new posterior, saturated to ±127
   * - 7
     - write the message signs, check the layer's rows and the sign changes
   * - 7 and 8
     - rotate back by Z − s
   * - 9
     - write the posterior column, clear its pending bit

The latency P from a layer's last read to its first write-back is 9 clocks. A read of a pending
column waits and is issued in the clock after the write-back that clears it. A column that one
layer writes first and the next layer reads is therefore read at the earliest P + 1 clocks after
the writing layer's last read. There is no bypass.

The read pass of the next layers runs while earlier layers are written back. Write-backs leave
one block a clock, layer after layer in table order, so a short layer waits for the write-back of
the layer before it. The difference buffer holds 64 blocks, two layers of the largest weight,
and the result queue holds four layers. Both are reserved when a block is issued, so the
read pass waits when either is full.

Each rotator takes a column of up to 64 lanes and gives lane r the input lane (r + s) mod Z. It
is the sum of a shift down by s and a shift up by Z − s, so Z need not be a power of two, and it
has two register stages. The write-back rotates by Z − s, the inverse.

Table errors
~~~~~~~~~~~~

The fetch marks an entry whose column is not less than nb or whose shift is not less than Z, and
entry 255 when it does not complete the mb-th layer. A mask of the columns already read in the
current layer catches a duplicate column before the pending check, because that read would
otherwise wait for itself. The first marked entry or duplicate stops decoding. The core drops the
blocks in flight and the result is the table error status. A request to the table that is not
granted is held, also when the core no longer needs it, and its entry is dropped on arrival.

Early termination and iteration count
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

During the write-back each layer's rows are checked on the signs of the posteriors written, and
each written sign is compared with the sign read. The result of an iteration travels with its
last block, because the next iteration may already be reading. When the last block of an
iteration is written and early termination holds, or the iteration limit is reached, the core
drops the next iteration's blocks in flight. At that point the posterior memory holds exactly the
result of the last iteration, because no block of the next iteration has been written back.

Final pass and results
~~~~~~~~~~~~~~~~~~~~~~

When a slot of the output is free, the core reads the posterior columns 0 to nb − 1, one a clock.
It counts the flips against the input signs, keeps the hard decisions in flops and packs the
first kb columns into 128-bit beats of the output slot. A syndrome pass then reads the table
once more and checks every row of every layer on the kept decisions, one block a clock through a
one-bit rotator. The result, with the parity of that pass, enters the slot, and the posterior
memory is free for the next load.

The two slots are read in the order the codewords finished. With both slots full the core waits
before its final pass, so a codeword can decode while the output holds two. ``busy_o`` is high
while a codeword is loaded, decoding or held in a slot.

The core's own checker (``rb_ldpc_core_chk``) asserts that no pending column is read, that
write-backs leave in layer order, that a slot is not written before it is popped, the table port
handshake, the loading handshake and the pointer invariants of the difference buffer, the result
queue and the slots.

Units
-----

Reset and top level
~~~~~~~~~~~~~~~~~~~

``rb_ldpc`` releases ``rst_n`` through ``rb_rst_sync``, and the synchronized reset clears every
control register of the pool units, the order queue and the cores. The order queue is an
``rb_fifo`` of ``QUEUE_DEPTH`` entries. The cores are ``CORES`` instances of ``rb_ldpc_core`` in a
generate loop, and their loading, result and table buses are flat vectors with one slice per core.
``ld_col``, ``ld_data``, ``ld_params`` and ``res_beat`` are shared by all cores, because only the
core selected by its own ``ld_we``, ``ld_start`` or ``res_rd`` samples them. In reset
``s_axis_tready`` is low because ``CTRL.ENABLE`` is 0, ``m_axis_tvalid`` is low because the output
buffer is empty, and ``pready`` and ``irq`` come from cleared registers.

``CORES`` can be 1 to 4, because the core number has two bits in the order queue and the status
beat. ``STATUS.CORE_BUSY`` then has one bit per core from bit 4.

Input and dispatch
~~~~~~~~~~~~~~~~~~

The input unit has a packet state machine with three states. In the header state it accepts a
header beat when ``CTRL.ENABLE`` is set, the order queue is not full and some core has
``ld_free`` high and is not held. A core is held from the first LLR beat of the packet loading
into it until the clock of its ``ld_start``, because its ``ld_free`` is still high until the clock
after ``ld_start``. The header picks the lowest-numbered free core. In the same clock the unit
latches the tag, the profile number and the profile's parameters (``LDPC_PAR_*``), and signals
``hdr_accept`` to the table unit and to the ``STAT_PKT_IN`` counter. A header for a disabled
profile goes to the drain state, and a header for an enabled one goes to the load state.

In the load state the unit counts LLR beats against ⌈nb·Z/16⌉ and checks ``tlast``:

.. list-table::
   :header-rows: 1

   * - beat
     - outcome
   * - ``tlast`` before the last beat
     - order queue entry with code 1, filling abandoned, back to the header state
   * - the last beat, with ``tlast``
     - order queue entry with code 0, the core and k, back to the header state
   * - the last beat, without ``tlast``
     - filling abandoned, drain state with code 2
   * - any beat in the drain state with ``tlast``
     - order queue entry with the drain code (2, or 3 for a disabled profile)

A header beat with ``tlast`` pushes its entry at once, with code 3 for a disabled profile and
code 1 otherwise. Every order queue push is therefore the clock of a ``tlast`` beat. Entries with
a nonzero code carry core 0 and k = 0.

Repacking uses an accumulator of 80 bytes (Z_max plus one beat) and a fill count. Each LLR beat
is placed behind the bytes already held. When the fill count reaches Z, the first Z bytes are
written as the next column in the following clock (``ld_we``, ``ld_col``, with the bytes at Z and
above cleared), and the rest of the accumulator moves down by Z bytes. After a column is written
fewer than 16 bytes remain, so a beat never waits for Z of 16 and above. For Z below 16 a beat can
complete a second column. The unit then holds ``s_axis_tready`` low for one clock, writes the
second column, and takes the next beat. The bytes that follow the last column (padding of the last
beat) are dropped when column nb − 1 is written. The filling state (core, column count and
parameters) is separate from the packet state, so the last one or two columns of a packet are
written while the next header is accepted. ``ld_start`` follows in the clock after column nb − 1
when the packet ended with the right length, with ``ld_params`` held in a register of its own.

Code table and profiles
~~~~~~~~~~~~~~~~~~~~~~~

Each profile has its ``PROF_CFG``, ``PROF_DEC`` and ``PROF_CTRL`` fields in registers and a busy
count, which rises with ``hdr_accept`` and falls with ``st_depart`` for its profile and holds when
both come in one clock. The count is at most ``QUEUE_DEPTH`` + 5 (every order queue entry, the
packet that is loading and up to four status beats in the output unit's buffer, whose entries
have left the queue). ``PROF_BUSY`` shows the counts that are not zero.

A write to ``PROF_CFG`` also stores the profile's packet length in LLR beats, ⌈nb·Z/16⌉, and
its k, so that the input unit only selects them at a header and no multiplier sits behind the
header's profile number.

Each core has its own copy of the block lists, a one-port RAM of 2,048 entries of 12 bits
(``rb_ram_1p``, on the 2048x39 macro), addressed by {profile, entry}. The core's request is
granted in every clock in which the register port does not take the copy. A table write that is
accepted takes every copy for one clock, and a table read takes copy 0 for one clock.

The register unit sends a profile or table access as a one-clock request. The table unit decides
it in that clock and answers in the next one:

.. list-table::
   :header-rows: 1

   * - access
     - refused with ``pslverr`` when
   * - write ``PROF_CFG[p]``
     - profile p is enabled or busy, or a field is outside the specification's limits
   * - write ``PROF_DEC[p]``
     - profile p is enabled or busy, or ``ITER`` is outside 1 to 32
   * - write ``TABLE[p][e]``
     - profile p is enabled or busy
   * - write ``PROF_CTRL[p]``, any read
     - never

The busy counts and enables that a write is checked against are those from before the clock of
the request, so a header accepted in that clock sees the profile as it was.

Output
~~~~~~

The output unit issues at most one beat a clock into a registered stage and from there into a
four-beat buffer (``rb_fifo``) that drives ``m_axis``. It issues only while the buffer and the
stage together hold fewer than four beats, so it never looks at ``m_axis_tready`` and still sends
one beat a clock while ``m_axis_tready`` stays high.

For the order queue head the unit issues the status beat when the entry has a nonzero code, or
when the entry's core has ``res_valid`` high. The status beat is formed from the entry and, for a
core entry, from that core's ``res_status``. A core entry with the table error bit gives a status
beat with code 4 and its core, and the core is released with ``res_done`` in the same clock. Any
other core entry is followed by its information reads, one a clock with ``res_rd`` and
``res_beat``, and the core's ``res_data`` enters the buffer in the clock after the read. The bits
at k and above of the last beat are cleared here. ``res_done`` comes with the last read, and the
order queue is popped in that clock. The core shows its next finished codeword in the following
clock, so packets of one core leave back to back.

When a status beat leaves ``m_axis``, the unit signals ``st_depart`` with its profile, error code,
parity and iterations. The table unit lowers the busy count, and the register unit counts the
statistic and sets the interrupt cause.

Registers
~~~~~~~~~

The register unit starts an access in the first clock in which ``psel`` is high and no answer is
pending. That clock is normally the setup phase. A pool register is decided at once, a write takes
effect at the end of that clock (``STAT_CLEAR`` one clock later, in the access phase), and
``pready`` rises in the access phase, with no wait state.
A profile or table access goes to the table unit and completes two clocks later, with two wait
states. A setup phase lost to the reset release is started in the access phase and costs one more
clock. Unmapped and unaligned addresses and writes to read-only registers answer ``pslverr`` and
read 0.

``STATUS.IDLE`` is set when the input unit is in its header state with no column or start pending,
the order queue and the output unit are empty, and no core has ``busy_o`` high.
``STATUS.CORE_BUSY`` shows ``busy_o`` of each core and ``STATUS.QUEUE`` the order queue count.
Interrupt events set ``IRQ_STATUS`` after the W1C clear of the same clock, and the statistics are
cleared by ``STAT_CLEAR`` before the event of the same clock is added.
