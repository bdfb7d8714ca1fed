rb_ldpc interface specification
==============================

rb_ldpc is a soft-input decoder pool for quasi-cyclic LDPC codes. Packets of 8-bit LLRs arrive on
one AXI4-Stream input, are decoded by one of the pool's cores with a layered offset min-sum
algorithm, and leave on one AXI4-Stream output in the order in which they entered, each with a
status beat and the decoded information bits. Software loads up to eight codes (profiles) and
their block lists into a code table over APB. The block is used alone: it has its own top level
(``rb_ldpc``), file list (``rtl/rb_ldpc.f``) and register header (``sw/rb_ldpc_regs.h``).

This document specifies what is seen at the ports and registers. The decoding arithmetic that
fixes every output bit is given in the LDPC design guide, section Decoding arithmetic.

Ports
-----

The block has one clock and one asynchronous active-low reset. Every input is sampled and every
output changes on the rising edge of ``clk``.

.. list-table::
   :header-rows: 1

   * - port
     - width
     - direction
     - use
   * - ``clk``
     - 1
     - in
     - clock, 360 MHz
   * - ``rst_n``
     - 1
     - in
     - asynchronous reset, active low, released through the reset synchronizer
   * - ``s_axis_tvalid``, ``s_axis_tready``, ``s_axis_tlast``
     - 1 each
     - in, out, in
     - input packet stream
   * - ``s_axis_tdata``
     - 128
     - in
     - header beat, then LLR beats
   * - ``m_axis_tvalid``, ``m_axis_tready``, ``m_axis_tlast``
     - 1 each
     - out, in, out
     - output packet stream
   * - ``m_axis_tdata``
     - 128
     - out
     - status beat, then information beats
   * - ``paddr``
     - 14
     - in
     - APB byte address
   * - ``psel``, ``penable``, ``pwrite``
     - 1 each
     - in
     - APB control
   * - ``pwdata``, ``prdata``
     - 32 each
     - in, out
     - APB data
   * - ``pready``, ``pslverr``
     - 1 each
     - out
     - APB completion and error
   * - ``irq``
     - 1
     - out
     - interrupt, level, high while ``IRQ_STATUS & IRQ_ENABLE`` is nonzero

Both streams follow the AXI4-Stream rules: a beat is transferred in a clock where ``tvalid`` and
``tready`` are both high, and ``rb_ldpc`` never withdraws ``m_axis_tvalid`` or changes
``m_axis_tdata`` or ``m_axis_tlast`` before the beat is taken. The source may drop
``s_axis_tvalid`` between beats. APB is APB3 with wait states: an access completes in the first
access-phase clock in which ``pready`` is high, at most four clocks after its setup phase.

Codes
-----

A profile describes one QC-LDPC code by its lifting size Z, its number of block columns nb and of
block rows mb, and its list of nonzero blocks in the code table. The codeword has n = nb·Z bits,
and the information bits are the first k = (nb − mb)·Z bits of the codeword. Each nonzero block
of block row (layer) l and block column c with shift s connects check r of the layer
(0 ≤ r < Z) with coded bit c·Z + ((r + s) mod Z).

.. list-table::
   :header-rows: 1

   * - limit
     - value
   * - profiles
     - 8
   * - Z
     - 8 to 64
   * - nb
     - 3 to 32, so n is at most 2,048
   * - mb
     - 2 to 16, and less than nb, so k is at most 1,920
   * - table entries per profile
     - 256
   * - iteration limit
     - 1 to 32
   * - offset
     - 0 to 3
   * - cores
     - 1 to 4 (parameter ``CORES``, default 2)
   * - order queue
     - 8 packets (parameter ``QUEUE_DEPTH``)

The table of a profile lists its nonzero blocks layer by layer, in the order in which a core
processes them. An entry holds the block column, the shift and a last-of-layer flag. A profile's
layers are its entries from entry 0 up to and including the one that carries the mb-th
last-of-layer flag. Entries after that are never read. The block order within a layer and the
order of the layers are free. Every legal table, in any order, decodes to the result of strictly
sequential layers in table order.

A table is legal when, within the entries that form its layers:

- every column is less than nb and every shift is less than Z;
- no column appears twice in one layer;
- the first 256 entries hold at least mb last-of-layer flags.

A packet whose profile has an illegal table ends with the table error status (see Errors).

Input packets
-------------

An input packet is one header beat followed by ⌈n/16⌉ LLR beats, the last one with ``tlast``.

.. list-table:: Header beat
   :header-rows: 1

   * - bits
     - field
   * - 31:0
     - ``TAG``, returned in the status beat
   * - 34:32
     - ``PROFILE``
   * - 127:35
     - reserved, ignored

LLR beat b carries coded bits 16b to 16b + 15, bit 16b + i in byte i (``tdata[8i+7:8i]``), as
8-bit two's complement. A positive LLR favours bit 0. The bytes after coded bit n − 1 in the last
beat are ignored. Punctured bits are sent as 0 and shortened bits as +127.

The profile is sampled once, when the header beat is accepted. The pool latches the profile's
parameters and its enable in that clock, and the packet is decoded with them whatever software
writes later. Because a profile that a packet names is busy until the packet's status beat has
left (see Profiles), its table cannot change under it either.

``s_axis_tready`` is low while ``rst_n`` is low or the reset synchronizer holds the block in
reset. It is also low at a header beat while ``CTRL.ENABLE`` is 0, while no core has a free
loading buffer or while the order queue has no free entry, and it may be low for a clock between
beats while a beat fills more than one block column (Z below 16). It is never low for any other
reason. Once a header beat has been accepted, the packet's remaining beats are taken without a
stall longer than one clock per beat.

Output packets
--------------

Every accepted input packet yields exactly one output packet, in the order in which the input
packets' header beats were accepted. An output packet is one status beat followed by ⌈k/128⌉
information beats, the last beat with ``tlast``. A packet with a nonzero error code has the status
beat only, with ``tlast``.

.. list-table:: Status beat
   :header-rows: 1

   * - bits
     - field
     - value
   * - 31:0
     - ``TAG``
     - the header's tag
   * - 34:32
     - ``PROFILE``
     - the header's profile
   * - 37:36
     - ``CORE``
     - the core that decoded the packet, 0 for an error code other than 4. Informative: the pool
       chooses the core.
   * - 42:40
     - ``ERROR``
     - 0 decoded, 1 short packet, 2 long packet, 3 profile disabled, 4 table error
   * - 44
     - ``PARITY``
     - 1 when the output hard decisions satisfy every check of the code, 0 for an error code
   * - 53:48
     - ``ITERATIONS``
     - iterations run, 1 to the limit, 0 for an error code
   * - 75:64
     - ``FLIPS``
     - count of the n coded bits whose decision differs from the sign of its input LLR, 0 for an
       error code
   * - 90:80
     - ``INFO_BITS``
     - k, 0 for an error code
   * - all others
     - reserved
     - 0

Information beat b carries decoded bits 128b to 128b + 127, bit 128b + i in ``tdata[i]``. Bits at
k and above are 0. A decoded bit is 1 when the final posterior of its coded bit is negative.

Errors
------

An error packet is consumed up to and including its ``tlast`` beat and yields a status beat with
its error code. The next packet starts with the beat after ``tlast`` and decodes normally.

.. list-table::
   :header-rows: 1

   * - case
     - code
     - outcome
   * - the header's profile is disabled when the header is accepted
     - 3
     - status beat only, whatever the packet's length
   * - ``tlast`` on the header beat, or on LLR beat b < ⌈n/16⌉ − 1
     - 1
     - status beat only
   * - no ``tlast`` on LLR beat ⌈n/16⌉ − 1
     - 2
     - the beats up to ``tlast`` are discarded, status beat only
   * - the profile's table is illegal (see Codes)
     - 4
     - status beat only, the core is freed

Code 3 is given before a length check. Every error is counted in its statistic and raises its
interrupt cause when its status beat leaves (see Statistics and interrupts).

Registers
---------

Registers are 32 bits wide at byte addresses. Reserved bits read 0 and are ignored on write. An
access to an address that no register or table entry occupies completes with ``pslverr`` high,
reads 0 and changes nothing. A write to a read-only register completes with ``pslverr`` high and
changes nothing.

A write to ``CTRL``, ``IRQ_STATUS`` or ``IRQ_ENABLE`` takes effect at the end of its setup phase,
and any other write at the end of the first clock of its access phase.

.. list-table::
   :header-rows: 1

   * - address
     - name
     - access
     - reset
     - fields
   * - 0x0000
     - ``ID``
     - RO
     - 0x4C440001
     - block code 0x4C44, version 0.1
   * - 0x0004
     - ``CTRL``
     - RW
     - 0
     - [0] ``ENABLE``: accept new packets
   * - 0x0008
     - ``STATUS``
     - RO
     - 0x1
     - [0] ``IDLE``: no packet in the pool; [CORES+3:4] ``CORE_BUSY``: one bit per core, set
       while the core holds a codeword; [11:8] ``QUEUE``: order queue entries
   * - 0x000C
     - ``PROF_BUSY``
     - RO
     - 0
     - [7:0] one busy bit per profile
   * - 0x0010
     - ``IRQ_STATUS``
     - W1C
     - 0
     - [0] ``PARITY_FAIL``, [1] ``FORMAT_ERR``, [2] ``TABLE_ERR``
   * - 0x0014
     - ``IRQ_ENABLE``
     - RW
     - 0
     - [2:0], as ``IRQ_STATUS``
   * - 0x0020
     - ``STAT_PKT_IN``
     - RO
     - 0
     - header beats accepted
   * - 0x0024
     - ``STAT_PARITY_OK``
     - RO
     - 0
     - packets with error code 0 and ``PARITY`` 1
   * - 0x0028
     - ``STAT_PARITY_FAIL``
     - RO
     - 0
     - packets with error code 0 and ``PARITY`` 0
   * - 0x002C
     - ``STAT_FORMAT_ERR``
     - RO
     - 0
     - packets with error code 1, 2 or 3
   * - 0x0030
     - ``STAT_TABLE_ERR``
     - RO
     - 0
     - packets with error code 4
   * - 0x0034
     - ``STAT_ITER_SUM``
     - RO
     - 0
     - sum of ``ITERATIONS`` over packets with error code 0
   * - 0x0038
     - ``STAT_CLEAR``
     - WO
     - 
     - [0] write 1 to clear every statistic; reads 0
   * - 0x0100 + 0x10·p
     - ``PROF_CFG[p]``
     - RW
     - 0x00102040
     - [6:0] ``Z``, [13:8] ``NB``, [20:16] ``MB``
   * - 0x0104 + 0x10·p
     - ``PROF_DEC[p]``
     - RW
     - 0x0000100A
     - [5:0] ``ITER``: iteration limit, [8] ``ET``: early termination, [13:12] ``OFFSET``
   * - 0x0108 + 0x10·p
     - ``PROF_CTRL[p]``
     - RW
     - 0
     - [0] ``ENABLE``, [1] ``BUSY`` (read-only, as ``PROF_BUSY``)
   * - 0x2000 + 0x400·p + 4·e
     - ``TABLE[p][e]``
     - RW
     - undefined
     - [4:0] ``COL``, [13:8] ``SHIFT``, [16] ``LAST``: entry e of profile p

Statistics are 32-bit counters that wrap. The counters other than ``STAT_PKT_IN`` count when a
status beat leaves ``m_axis``.

Profiles
--------

A profile is busy from the clock in which a header beat naming it is accepted until the clock in
which that packet's status beat leaves ``m_axis``, counting every such packet, error packets
included. Software changes a profile only while it is disabled and idle:

- A write to ``PROF_CFG[p]``, ``PROF_DEC[p]`` or ``TABLE[p][e]`` while profile p is enabled or
  busy completes with ``pslverr`` high and changes nothing.
- A write to ``PROF_CFG[p]`` with ``Z`` outside 8 to 64, ``NB`` above 32, ``MB`` outside 2 to
  16, or ``MB`` not less than ``NB``, or to ``PROF_DEC[p]`` with ``ITER`` outside 1 to 32,
  completes with ``pslverr`` high and changes nothing. A profile's parameters are therefore legal
  at all times.
- A write to ``PROF_CTRL[p]`` is always accepted. Disabling a profile stops new packets of it (they
  end with code 3). Packets of it that are already accepted finish with the parameters and table
  they started with.

The table is not checked when written. A core checks it while it decodes (see Codes and Errors).
Reads of the table are always allowed.

Statistics and interrupts
-------------------------

Each output packet raises at most one interrupt cause when its status beat leaves:
``PARITY_FAIL`` for error code 0 with ``PARITY`` 0, ``FORMAT_ERR`` for codes 1 to 3 and
``TABLE_ERR`` for code 4. A cause stays set until software writes 1 to its bit. ``irq`` is high
while any cause that is set is also enabled.

Requests that meet
------------------

In this table a write is in the clock in which it takes effect (see Registers).

.. list-table::
   :header-rows: 1

   * - requests in one clock
     - outcome
   * - a write of 1 to an ``IRQ_STATUS`` bit and a new event of that cause
     - the bit stays set
   * - ``STAT_CLEAR`` and an event that counts
     - the counter holds the event's amount (the clear goes first)
   * - a write to ``CTRL`` or ``PROF_CTRL[p]`` and the acceptance of a header beat
     - the header sees the value from before the write
   * - a write to ``PROF_CFG``, ``PROF_DEC`` or ``TABLE`` and the acceptance of a header beat
       naming that profile
     - the write is checked against the busy bit from before the header, and the header sees
       the profile as it was
   * - a table write or read and a core's read of its table copy
     - the core waits one clock, and no output bit changes
   * - output backpressure and a core finishing a codeword
     - the core keeps up to two finished codewords, then waits. Nothing is lost, and the order of
       the output is kept
   * - output and every core held with the order queue full
     - ``s_axis_tready`` stays low at the next header beat until an entry is free

Reset
-----

While ``rst_n`` is low, and until the reset synchronizer releases the block, ``s_axis_tready``,
``m_axis_tvalid``, ``pready`` and ``irq`` are low. Every packet in the pool is discarded. After
reset every register has its reset value, every profile is disabled and idle, and the order queue
and cores are empty. The code table is a RAM that is not cleared: its contents after reset are
undefined until written. A beat offered and an APB access started in the first clock after the
release are taken normally.
