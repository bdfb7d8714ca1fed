Runner-BDM interface specification
==================================

Runner-BDM receives BPSK bursts on 64 channels, decodes their K=7 convolutional code, checks the
parity of every message and writes one 64-byte record per message into a descriptor ring in
station memory. This document specifies what you see at the ports and in the registers. It is
complete enough to build a reference model and a testbench from, and where two requests can meet
on one resource it states the outcome or says that the order is free.

Clock and reset
---------------

The block has one clock, ``clk``, at 360 MHz, and one asynchronous active-low reset, ``rst_n``.
Every port is synchronous to ``clk``. The reset is asserted asynchronously and is released
synchronously inside the block two clocks after ``rst_n`` rises.

While the internal reset is asserted, no port accepts a transfer. ``s0_axis_tready``,
``s1_axis_tready`` and ``pready`` are low, ``m_axi_awvalid`` and ``m_axi_wvalid`` are low,
``m_axi_bready`` is low and ``irq`` is low. After the reset is released, the statistics RAM is
cleared by a sweep of 640 clocks. During the sweep the lanes accept samples and the registers hold
their reset values, but ``pready`` stays low, so the first APB transfer completes after the sweep.

A reset abandons any AXI4 write in progress. The AXI4 subordinate must be reset together with the
block. If you need to reset the block in traffic without resetting the memory system, first clear
``RING_CTRL.ENABLE`` and wait for ``STATUS.RING_IDLE``.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - width
     - function
   * - ``clk``
     - in
     - 1
     - clock, 360 MHz
   * - ``rst_n``
     - in
     - 1
     - asynchronous reset, active low
   * - ``s0_axis_tvalid``, ``s1_axis_tvalid``
     - in
     - 1
     - lane sample valid
   * - ``s0_axis_tready``, ``s1_axis_tready``
     - out
     - 1
     - lane ready
   * - ``s0_axis_tdata``, ``s1_axis_tdata``
     - in
     - 32
     - I in bits 11:0, Q in bits 27:16, two's complement; bits 15:12 and 31:28 are ignored
   * - ``s0_axis_tuser``, ``s1_axis_tuser``
     - in
     - 8
     - channel number in bits 5:0; bits 7:6 are ignored
   * - ``paddr``
     - in
     - 16
     - APB byte address; bits 1:0 are ignored
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1
     - APB control
   * - ``pwdata``
     - in
     - 32
     - APB write data
   * - ``prdata``
     - out
     - 32
     - APB read data
   * - ``pready``
     - out
     - 1
     - APB ready
   * - ``pslverr``
     - out
     - 1
     - APB error, for an address outside the map
   * - ``m_axi_awid``
     - out
     - 4
     - always 0
   * - ``m_axi_awaddr``
     - out
     - 40
     - record address, 64-byte aligned
   * - ``m_axi_awlen``, ``m_axi_awsize``, ``m_axi_awburst``
     - out
     - 8, 3, 2
     - always 3, 4 and INCR: one record is four 16-byte beats
   * - ``m_axi_awcache``, ``m_axi_awprot``
     - out
     - 4, 3
     - always 0011 and 000
   * - ``m_axi_awvalid``, ``m_axi_awready``
     - out, in
     - 1
     - write address handshake
   * - ``m_axi_wdata``
     - out
     - 128
     - write data, little-endian: byte *k* of a beat is bits 8k+7:8k
   * - ``m_axi_wstrb``
     - out
     - 16
     - always all ones
   * - ``m_axi_wlast``
     - out
     - 1
     - last beat of a record
   * - ``m_axi_wvalid``, ``m_axi_wready``
     - out, in
     - 1
     - write data handshake
   * - ``m_axi_bid``
     - in
     - 4
     - ignored
   * - ``m_axi_bresp``
     - in
     - 2
     - OKAY (00) and EXOKAY (01) succeed, SLVERR and DECERR fail
   * - ``m_axi_bvalid``, ``m_axi_bready``
     - in, out
     - 1
     - write response handshake
   * - ``station_time``
     - in
     - 64
     - station time, sampled every clock
   * - ``irq``
     - out
     - 1
     - interrupt, active high, level

The manager uses the write channels only and one ID, so responses return in order. It can have up
to four writes outstanding. It may present a write address before, with or after the first beat of
its data, and it keeps ``m_axi_bready`` high outside reset.

Sample lanes
------------

Lane 0 carries channels 0 to 31 and lane 1 carries channels 32 to 63. Each channel delivers 11.25
MS/s of complex baseband. The channelizer normally sends the channels of a lane in round-robin
order, one sample per clock, so one channel's samples are 32 clocks apart.

Every channel's samples pass through a pipeline whose feedback loops close within 32 clocks. The
ingest unit therefore requires two samples of the same channel to enter at least 32 clocks apart.
A sample that arrives sooner is held by deasserting ``tready`` until the spacing is met. The lane
never stalls in round-robin order, and any other order gives the same records, only more slowly.

A sample whose channel number belongs to the other lane is accepted and dropped. It is counted in
``LANE_ERR`` and sets the ``LANE`` interrupt cause. Samples of a disabled channel are accepted and
dropped without a count.

Waveform
--------

A burst consists of the unique word (UW), the header and the coded payload, all BPSK at the
channel's symbol rate with root-raised-cosine shaping (roll-off 0.35). A bit 0 is sent as +1 and a
bit 1 as −1. Bursts on one channel are separated by at least 16 symbols.

Unique word
   64 symbols. Symbol *k* is bit *k* of the 64-bit value ``UW_HI:UW_LO``.

Header
   32 symbols carrying six bits *h0* to *h5* in the first-order Reed-Muller code RM(1,5). Header
   symbol *j* (0 to 31, with bits *j0* to *j4*) carries the bit
   *h0* ⊕ *h1·j0* ⊕ *h2·j1* ⊕ *h3·j2* ⊕ *h4·j3* ⊕ *h5·j4*.
   *h0* is the spare bit, sent as 0 and reported in the record. *h2:h1* is the rate code:
   0 for rate 1/2, 1 for 2/3, 2 for 3/4, and 3 is reserved. *h5:h3* is the message count minus
   one.

Payload
   N messages of 256 bits (N = 1 to 8), followed by six zero tail bits, encoded by the K=7
   rate-1/2 code with generators 171 and 133 (octal) from the all-zero state. Each trellis step
   gives two coded bits, first the one of generator 171 (c0), then the one of 133 (c1). The encoder
   shift register holds the newest bit in its most significant position, so c0 is the parity of
   the input bit and the six previous bits under the mask 1111001 (newest first).
   The payload therefore has 256·N + 6 trellis steps.

Puncturing
   At rate 1/2 every coded bit is sent. At rates 2/3 and 3/4 the pattern register of that rate
   (``PUNCT23`` or ``PUNCT34``) gives a period of P steps and a keep mask: bit 2s keeps c0 and bit
   2s+1 keeps c1 of the s-th step of the period. The pattern starts at the first payload step and
   repeats. It is cut after the last tail step, so the last period may be partial. Kept bits are
   sent in step order, c0 before c1.

Message
   A message is 256 bits in the order they enter the encoder. With a CRC of degree d, its last d
   bits are the CRC of its first 256 − d bits (the covered bits). The default CRC-24 gives an 8-bit
   type, 224 data bits and 24 CRC bits.

CRC
---

The CRC is programmable. ``CRC_CFG.DEGREE`` gives the degree d (8 to 32), ``CRC_POLY`` the
generator's coefficients below x^d (bit i is the coefficient of x^i), ``CRC_INIT`` the initial
register value, ``CRC_XOROUT`` the final XOR and ``CRC_CFG.REFLECT`` one reflection flag that acts
on both input and output. Only the low d bits of ``CRC_POLY``, ``CRC_INIT`` and ``CRC_XOROUT``
are used.

The covered bits are taken in groups of eight from the start of the message. The last group has
(256 − d) mod 8 bits if that is not zero. Without reflection the bits enter the CRC register in
message order. With reflection the bits of each group enter in reverse order (the group's last bit
first), and the final register is bit-reversed over d bits before the final XOR. The register is
the usual MSB-first linear-feedback form: for each input bit b, the register is shifted left by one
and, if b XOR its old bit d−1 is 1, XORed with ``CRC_POLY``.

The check value V is the final register XOR ``CRC_XOROUT``. A message passes when its last d bits,
read as a number with the first of them as the most significant bit, equal V. At the CRC-32
settings (d = 32, generator 0x04C11DB7, initial value and final XOR 0xFFFFFFFF, reflection on) V
is the value of zlib's ``crc32`` over the covered bits packed into 28 bytes, each byte holding
eight bits with the first bit as its most significant bit.

The settings are read when a message's parity check starts. Change them only while no burst is in
flight on any channel, or messages in flight may be checked with either setting. A burst is in
flight from its detection until its last record is written or the burst is dropped or aborted.

``PUNCT23`` and ``PUNCT34`` are read at a burst's header, for its payload length, and at every
payload symbol. ``UW_LO`` and ``UW_HI`` are read at every detector output. Change them, like the
CRC settings, only while no burst is in flight on any channel.

Records
-------

Every message of an admitted burst gives one 64-byte record, written as one AXI4 burst of four
beats at ``RING_BASE + 64 · slot``. Multi-byte fields are little-endian.

.. list-table::
   :header-rows: 1

   * - bytes
     - field
   * - 0 to 31
     - the 256 message bits; byte k holds bits 8k to 8k+7, the first of them in bit 7
   * - 32 to 39
     - station time latched when the burst was detected
   * - 40 to 43
     - record sequence number: the number of records this block has written to any ring since
       reset, before this one. Every write that was issued counts, including one whose response
       was an error and one that was never published
   * - 44 to 47
     - information word (below)
   * - 48 to 49
     - burst sequence number of the channel
   * - 50 to 51
     - channel bit errors of the message
   * - 52 to 53
     - SNR estimate of the burst, Es/N0 in dB as a signed number with 8 fraction bits
   * - 54 to 55
     - coarse frequency of the burst in cycles per symbol, signed with 16 fraction bits
   * - 56 to 59
     - check value V computed by the block, in bits d−1:0, upper bits zero
   * - 60 to 63
     - zero

.. list-table:: Information word
   :header-rows: 1

   * - bits
     - field
   * - 5:0
     - channel
   * - 7:6
     - rate code from the header
   * - 10:8
     - message index within the burst, from 0
   * - 13:11
     - message count of the burst minus one
   * - 14
     - header spare bit
   * - 15
     - CRC pass
   * - 16
     - carrier lock at the first payload symbol
   * - 17
     - channel alarm bit after this message's CRC result was counted
   * - 31:18
     - zero

The burst sequence number starts at 0 when the channel is enabled and increments by one for every
burst the detector declares on it, including bursts that are later aborted or dropped. All records
of one burst carry the same value. The channel bit errors count the coded bits of the message's 256 trellis
steps that were received (kept by the puncturing pattern and not quantized to the soft value 0)
and whose hard decision differs from the re-encoded decoded bits. The
message's re-encoding starts from the last six decoded bits of the previous message of the burst,
or from the zero state for the first message.

The station time is the value of ``station_time`` that the detector latched when it declared the
burst. In round-robin lane order it is latched at least 8 symbols and at most 12 symbols plus
320 clocks after the clock in which the UW's last symbol enters the block, a symbol being
360 MHz / Rs clocks. Every clock in which the channel's lane holds a sample of the channel with
``tready`` low can add one clock. The delay is made of the matched filter's 8 symbols, 1 to 3
symbols from the chosen output to the end of the peak pick, up to half a symbol either way from
the sampling phase, about 9 input samples of the anti-alias filter and the interpolator, and 51
clocks of pipeline.

The coarse frequency is the angle of D at the chosen output (see Detection) divided by 16
symbols, in cycles per symbol with 16 fraction bits, from −2048 to 2047 (±1/32 cycle per
symbol). For a true carrier offset within ±1% of the symbol rate, it is within ±197 of that
offset in cycles per symbol times 65536 (0.3% of the symbol rate) for a noiseless burst and
within ±262 (0.4%) at Es/N0 10 dB. The five-bit samples limit a noiseless burst: their rounding
can turn each segment sum by at most about 0.1 rad, which moves the estimate by at most about
0.21% of the symbol rate. At 10 dB, noise adds a standard deviation of about 0.026%. The bounds
assume that the AGC gain at the UW is at most 1.15 times its settled value, so that the
matched-filter output stays below the quantizer's limit. Input within the AGC hold level leaves
the gain unchanged, so a silent stretch before the burst does not raise it. At Es/N0 2 dB the
error has no useful bound per burst. Its standard deviation was 0.0805% of the symbol rate
(``perf-freq``).

Descriptor ring
---------------

The ring is ``RING_SIZE`` slots of 64 bytes from ``RING_BASE``. The block owns the producer index
``RING_PROD`` and software owns the consumer index ``RING_CONS``. Both run from 0 to
``RING_SIZE`` − 1 and wrap. Slots from ``RING_CONS`` up to but not including ``RING_PROD`` hold
records that software has not read. The ring holds at most ``RING_SIZE`` − 1 records.

The producer index advances by one for each record whose write response is OKAY, in slot order.
When several writes are outstanding, ``RING_PROD`` advances only over a record whose own write and
every earlier write have completed.

Admission
   A burst is admitted when its first record reaches the ring stage, if the ring is enabled and the
   free slots, counted as ``RING_SIZE`` − 1 minus the unread records minus the slots reserved by
   other admitted bursts, are at least the burst's message count. The admitted burst reserves that
   many slots and keeps them until its records are written. A burst that is not admitted is dropped
   whole: none of its records is written, the ``DROPPED`` counter of its channel increments once,
   and the ``DROP`` interrupt cause is set. A burst whose first message is not received (it was
   aborted earlier) is never admitted and not counted as dropped. Without an abort, a burst counts
   once in ``DROPPED`` exactly when at least one of its records is not published, whether it was
   refused at admission or cut short by a stop or an error response.

Abort after admission
   A burst aborted after admission, by a soft-buffer overflow or by disabling its channel, writes
   no more records and returns its unused reservation.

Consumer write during admission
   A write of ``RING_CONS`` takes effect in the clock after its APB access completes. An admission
   in that clock or earlier uses the old value, so it may drop a burst that the new value would
   admit. It never admits one that the old value would drop.

Stop
   Clearing ``RING_CTRL.ENABLE`` stops the ring. No new burst is admitted and no record is sent to
   a slot that was not reserved before the stop. Every admitted burst is marked dropped: its
   records not yet written are discarded, even if the ring is enabled again before they arrive, and
   its channel's ``DROPPED`` counter increments once. Writes already issued complete, then
   ``STATUS.RING_IDLE`` is set. A burst whose channel was disabled shortly before the stop may be
   counted either way: once in ``ABORTED`` alone, or in ``ABORTED`` and once in ``DROPPED``. It
   depends on whether the disable's abort reached the ring stage before the stop, which the ports
   do not show, so either count is correct.

Error response
   A write response of SLVERR or DECERR stops the ring. No new write is issued, the writes already
   issued complete, and ``RING_PROD`` stays at the failed slot. ``RING_FAIL.SLOT`` gives the failed
   slot and ``RING_FAIL.LATER`` the number of writes issued after it that completed with OKAY. All
   reservations are cleared and every admitted burst is marked dropped as for a stop.
   ``STATUS.RING_STOPPED`` is set, ``AXI_ERR`` increments and the ``AXI`` interrupt cause is set.
   Records that reach the ring stage while the ring is stopped or disabled are discarded, and their
   bursts are counted as dropped once each. A burst whose channel was disabled shortly before the
   error response may be counted either way, as for a stop.

Restart
   Setting ``RING_CTRL.ENABLE`` while ``STATUS.RING_IDLE`` is set clears ``RING_PROD``,
   ``RING_CONS``, ``RING_FAIL`` and ``STATUS.RING_STOPPED``. Program ``RING_BASE`` and
   ``RING_SIZE`` while the ring is disabled. Setting the enable bit while the ring is not yet idle
   is ignored. The restart takes effect in the clock after the enable write's APB access
   completes. A read whose setup phase is in that clock or later returns the cleared values, and
   a first record that reaches the ring stage in that clock or later is tested against the
   restarted ring. One that reaches it earlier finds the ring disabled and its burst is dropped.

Registers
---------

The registers are 32 bits wide on APB. Reserved bits read as zero and ignore writes. An access
outside the listed addresses completes with ``pslverr`` high, reads zero and changes nothing.
Access types: RW read and write, RO read only (writes ignored), W1C write one to clear, RC write
any value to clear.

.. list-table:: Global registers
   :header-rows: 1

   * - address
     - name
     - access
     - reset
     - fields
   * - 0x000
     - ``ID``
     - RO
     - 0x52420101
     - block identifier and version
   * - 0x004
     - ``STATUS``
     - RO
     - 0x00000002
     - 0 ``READY`` statistics sweep done, 1 ``RING_IDLE``, 2 ``RING_STOPPED``
   * - 0x010
     - ``UW_LO``
     - RW
     - 0x5BB357E0
     - UW symbols 0 to 31
   * - 0x014
     - ``UW_HI``
     - RW
     - 0x4314F472
     - UW symbols 32 to 63
   * - 0x018
     - ``DET_THR``
     - RW
     - see receiver parameters
     - 15:0 detection threshold
   * - 0x01C
     - ``HDR_THR``
     - RW
     - see receiver parameters
     - 7:0 header quality threshold
   * - 0x020
     - ``TIM_LOOP``
     - RW
     - see receiver parameters
     - timing loop gains and clamp
   * - 0x024
     - ``CAR_LOOP``
     - RW
     - see receiver parameters
     - carrier loop gains and clamp
   * - 0x028
     - ``AGC``
     - RW
     - see receiver parameters
     - AGC target and speed
   * - 0x02C
     - ``LOCK_THR``
     - RW
     - see receiver parameters
     - lock detector threshold
   * - 0x030
     - ``PUNCT23``
     - RW
     - 0x00020007
     - 15:0 keep mask, 19:16 period P (1 to 8) of rate 2/3
   * - 0x034
     - ``PUNCT34``
     - RW
     - 0x0003001B
     - the same for rate 3/4
   * - 0x038
     - ``DET_FLOOR``
     - RW
     - see receiver parameters
     - 15:0 detection power floor
   * - 0x040
     - ``CRC_POLY``
     - RW
     - 0x00864CFB
     - generator below x^d
   * - 0x044
     - ``CRC_CFG``
     - RW
     - 0x00000018
     - 5:0 ``DEGREE`` (a write outside 8 to 32 leaves the field unchanged), 8 ``REFLECT``
   * - 0x048
     - ``CRC_INIT``
     - RW
     - 0
     - initial value
   * - 0x04C
     - ``CRC_XOROUT``
     - RW
     - 0
     - final XOR
   * - 0x060
     - ``RING_BASE_LO``
     - RW
     - 0
     - 31:6 ring base address bits 31:6
   * - 0x064
     - ``RING_BASE_HI``
     - RW
     - 0
     - 7:0 ring base address bits 39:32
   * - 0x068
     - ``RING_SIZE``
     - RW
     - 0
     - 15:0 slots; the ring admits nothing while it is below 2
   * - 0x06C
     - ``RING_CTRL``
     - RW
     - 0
     - 0 ``ENABLE``
   * - 0x070
     - ``RING_PROD``
     - RO
     - 0
     - 15:0 producer index
   * - 0x074
     - ``RING_CONS``
     - RW
     - 0
     - 15:0 consumer index
   * - 0x078
     - ``RING_FAIL``
     - RO
     - 0
     - 15:0 ``SLOT``, 31:16 ``LATER``
   * - 0x07C
     - ``RING_RSVD``
     - RO
     - 0
     - 15:0 slots reserved by admitted bursts and not yet published
   * - 0x080
     - ``IRQ_STATUS``
     - W1C
     - 0
     - interrupt causes (below)
   * - 0x084
     - ``IRQ_ENABLE``
     - RW
     - 0
     - one enable per cause
   * - 0x088
     - ``IRQ_COAL``
     - RW
     - 0x00100001
     - 7:0 record count (0 acts as 1), 31:8 timer in clocks (0 disables the timer)
   * - 0x090
     - ``LANE_ERR``
     - RC
     - 0
     - 15:0 lane 0 count, 31:16 lane 1 count, each saturating
   * - 0x094
     - ``AXI_ERR``
     - RC
     - 0
     - error responses, saturating
   * - 0x0A0
     - ``DRAINED_LO``
     - RO
     - 0xFFFFFFFF
     - bit c: channel c is disabled and holds nothing in flight
   * - 0x0A4
     - ``DRAINED_HI``
     - RO
     - 0xFFFFFFFF
     - the same for channels 32 to 63
   * - 0x0A8
     - ``ALARM_LO``
     - W1C
     - 0
     - bit c: alarm of channel c
   * - 0x0AC
     - ``ALARM_HI``
     - W1C
     - 0
     - the same for channels 32 to 63

.. list-table:: Interrupt causes
   :header-rows: 1

   * - bit
     - cause
     - set when
   * - 0
     - ``RECORDS``
     - records were published, by the coalescing rule below
   * - 1
     - ``LANE``
     - a sample for the other lane's channel was dropped
   * - 2
     - ``HEADER``
     - a burst was aborted for no header or for the reserved rate
   * - 3
     - ``OVERFLOW``
     - a soft buffer overflowed
   * - 4
     - ``DROP``
     - a burst was dropped at the ring
   * - 5
     - ``AXI``
     - a write response was an error
   * - 6
     - ``ALARM``
     - a channel alarm bit was set

``irq`` is high while any bit of ``IRQ_STATUS AND IRQ_ENABLE`` is set. It is the OR of
registers, so it follows a write of ``IRQ_STATUS`` or ``IRQ_ENABLE`` in the first clock after the
write's APB access completes. A cause that is set in the same clock as a W1C write clears it stays
set. The ``RECORDS`` cause is set when the records published since it was last cleared reach
``IRQ_COAL`` count, or when the timer has run for its programmed number of clocks since the first
record published after the last clear. A record published in the clock in which a write of 1 to
``RECORDS`` completes counts after the clear. A record is published in the first clock in which
``RING_PROD`` counts it, the clock after the handshake of its OKAY write response, and ``RECORDS``
reads set from the clock after that.

.. list-table:: Per-channel registers, channel c at 0x1000 + 16·c
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x0
     - ``CH_CTRL``
     - RW
     - 0
     - 0 ``ENABLE``
   * - 0x4
     - ``CH_STEP``
     - RW
     - 0xB60B60B6
     - timing NCO nominal step, 2·Rs / 11.25 MHz as an unsigned fraction of 2^32
   * - 0x8
     - ``CH_ALARM``
     - RW
     - 0x00100004
     - 7:0 threshold T, 23:16 window W in messages (0 acts as 1)
   * - 0xC
     - ``CH_STATUS``
     - RO
     - 0x00000001
     - 0 ``DRAINED``, 1 ``ALARM``

.. list-table:: Statistics counters, channel c counter k at 0x2000 + 64·c + 4·k
   :header-rows: 1

   * - k
     - counter
   * - 0
     - ``DETECTED`` bursts declared by the detector
   * - 1
     - ``NO_HEADER`` bursts aborted because the header failed the quality check
   * - 2
     - ``RESERVED`` bursts aborted because the header gave the reserved rate
   * - 3
     - ``MESSAGES`` messages decoded
   * - 4
     - ``CRC_FAIL`` messages that failed the CRC
   * - 5
     - ``BIT_ERRORS`` channel bit errors, summed over messages
   * - 6
     - ``DROPPED`` bursts dropped at the ring
   * - 7
     - ``ABORTED`` bursts aborted after the header by overflow or disable
   * - 8
     - ``OVERFLOW`` soft-buffer overflows
   * - 9
     - ``LOCK_LOSS`` bursts whose carrier lock was lost before the last payload symbol

Counters are 32 bits and wrap. They are read with RO semantics and cleared by a write of any value
(RC). Addresses for k from 10 to 15 read zero. A read in the same clock as an increment returns
the value before or after the increment, and the increment is never lost. A clear in the same
clock as an increment leaves the counter at 0 or at the increment; the order is free. The sweep
after reset clears every counter.

CRC alarm
   The parity unit counts each channel's checked messages in consecutive windows of W messages
   (``CH_ALARM``). The first window starts with the first message checked after
   ``CH_CTRL.ENABLE`` is set. A message counts when its CRC check completes while its channel is
   enabled, whether or not its record is later admitted to the ring. The failure that takes a
   window's failure count past T sets the channel's alarm bit (``ALARM_LO`` or ``ALARM_HI`` and
   ``CH_STATUS.ALARM``) and the ``ALARM`` cause, once per window. The bit stays set until software
   clears it, and the record of that message already carries it.

Channel configuration
---------------------

Write ``CH_STEP`` and ``CH_ALARM`` only while the channel is disabled. Setting ``CH_CTRL.ENABLE``
starts the channel with fresh state in every unit: the timing loop at its nominal step, the
detector armed, an empty soft buffer and a burst sequence number of 0.

Clearing ``CH_CTRL.ENABLE`` aborts the channel's burst in any unit, including a chunk in the
decoder. A record of the channel whose write address is first presented in the clock after the
disable write completes, or earlier, is written. Every later record of the old enable is
discarded, even if the channel is enabled again before it would be sent, and the burst's unused
reservation is returned. A burst counts once in ``ABORTED`` when its channel is disabled after a
valid header and before its last record is written or discarded, whichever unit holds the burst
then. A burst whose last record is written by the rule above does not count. A burst that was
refused at admission and whose last message had not passed the ring stage then counts in both
``DROPPED`` and ``ABORTED``. A first record that reaches the ring stage after its channel's
disable is discarded without the admission test, whatever the state of the ring, so its burst
counts in ``ABORTED`` only. ``CH_STATUS.DRAINED`` is set once nothing of the channel is left in flight: every record of
the channel that will be written has its write response, and no later record of the old enable
is written.
Other channels are never disturbed. Enabling the channel again before it has drained is allowed.
Items of the old enable are still dropped, and no record of the old enable has its write address
first presented later than the clock after the disable write completes. Writes already presented
may complete after the enable.

Errors
------

.. list-table::
   :header-rows: 1

   * - condition
     - action
   * - lane sample for a channel of the other lane
     - sample dropped, ``LANE_ERR`` counted, ``LANE`` cause
   * - sample breaks the channel spacing
     - held with ``tready`` low until it can go
   * - header below the quality threshold
     - burst aborted before the payload, ``NO_HEADER`` counted, ``HEADER`` cause, detector re-armed
   * - reserved rate in a header
     - burst aborted before the payload, ``RESERVED`` counted, ``HEADER`` cause, detector re-armed
   * - soft buffer full
     - burst aborted, ``OVERFLOW`` and ``ABORTED`` counted, ``OVERFLOW`` cause
   * - ring lacks space for a new burst
     - burst dropped whole, ``DROPPED`` counted, ``DROP`` cause
   * - AXI4 error response
     - ring stopped after outstanding writes, failed slot reported, reservations cleared,
       ``AXI`` cause
   * - CRC failure
     - record written with ``CRC pass`` clear, ``CRC_FAIL`` counted, alarm window updated
   * - channel disabled mid-burst
     - burst aborted, ``ABORTED`` counted if its header was valid, channel drains

Requests that meet
------------------

Detection and abort of one channel in one clock
   An abort applies to the burst that was live before the clock. A detection in the same clock
   starts the next burst and is not affected.

Disable while the channel's chunk is in the decoder
   The chunk finishes in the decoder and its message is discarded before the ring. No record of it
   is written.

Counter read or clear with an increment
   See the statistics counters.

Consumer index write during an admission
   See the descriptor ring.

Receiver parameters
-------------------

The receiver's algorithms and their defaults were chosen with the floating-point receiver of the
reference model. The registers below tune them for all channels.

.. list-table::
   :header-rows: 1

   * - register
     - fields
     - reset
   * - ``DET_THR``
     - 15:0 threshold on abs(D) / E, unsigned with 12 fraction bits (below)
     - 0x3800
   * - ``DET_FLOOR``
     - 15:0 floor on the power of every segment, in the units of E (below)
     - 0x0020
   * - ``HDR_THR``
     - 7:0 header quality q (below)
     - 0x60
   * - ``TIM_LOOP``
     - 4:0 proportional shift, 12:8 integral shift, 20:16 clamp shift
     - 0x000D1007
   * - ``CAR_LOOP``
     - 4:0 proportional shift, 12:8 integral shift, 31:16 frequency clamp in cycles per symbol
       with 16 fraction bits
     - 0x08000801
   * - ``AGC``
     - 15:0 target RMS of each rail at the AGC output, 20:16 update shift, 31:24 hold level
     - 0x000C0200
   * - ``LOCK_THR``
     - 15:0 lock threshold on the lock detector ratio, unsigned with 16 fraction bits
     - 0x2000

Scales
   The loop gains below are defined on the matched-filter output y, in the units of its 12-bit
   rails. A noiseless symbol at the AGC target gives an on-time output of magnitude 2·target
   (1024 at the reset target). With noise, the AGC holds signal and noise together at the target,
   and the symbol amplitude is smaller.

AGC
   The AGC of each channel works on the input samples, ahead of the timing unit's anti-alias
   filter. It keeps its gain as a base-2 logarithm G with 20 fraction bits, from 0 when the channel
   is enabled and clamped to −4 up to but not including 6. For every sample of power
   P = I² + Q² (after the gain) it adds (2·target² − P) shifted right by the update shift to G.
   At the reset values the time constant is about 5,900 samples.

   A sample whose input rails (before the gain) both lie within ± the hold level leaves G
   unchanged. A silent channel therefore keeps the gain it had, and the next burst starts near
   its settled level. At the reset hold level of 0 only samples of exactly zero hold the gain.
   If your channelizer outputs a few LSBs of idle noise on a silent channel, set the hold level
   just above it. Keep it well below the RMS of each rail on a busy channel, because the held
   samples there are the quiet ones, so the output settles below the target. The level is
   compared when the sample is accepted.

Anti-alias filter
   Ahead of the interpolator every channel passes a 15-tap symmetric low-pass filter at the input
   rate, with a DC gain of 1, so that no noise folds onto the signal at two samples per symbol.
   The filter set is chosen by ``CH_STEP`` bits 31:24: below 0x40 (1 to 1.41 Msym/s), 0x40 to
   0x5A (up to 2 Msym/s), 0x5B to 0x7F (up to 2.81 Msym/s) and 0x80 and above (up to 4 Msym/s),
   with −3 dB points of 1.12, 1.54, 2.00 and 2.76 MHz.

Detection
   The detector works on each phase of the matched-filter output (on-time and mid) separately.
   Every output y is first quantized to five bits a rail, q = floor((y + 64) / 128), limited to
   15 above, so a rail of q runs from −16 to 15. Over the last 64 outputs q of the phase, oldest
   first, the detector forms four coherent segment sums P0 to P3 of 16 outputs each against the
   UW (output k of the window meets UW symbol k, and a UW bit 1 negates it), the differential sum
   D = P1·conj(P0) + P2·conj(P1) + P3·conj(P2), the window power E, which is the sum of abs(q)^2
   over the 64 outputs, and the power of each segment, the same sum over its 16 outputs. A phase
   takes part once it holds 64 outputs since the channel was enabled.

   A window crosses when each of its four segment powers is above ``DET_FLOOR`` and
   abs(D) > (``DET_THR`` / 4096)·E. The first crossing opens a pick over that output and the
   channel's next four outputs (two symbols, both phases). The UW's last symbol and the stronger
   phase are taken at the output of the largest abs(D) among those five whose segment powers
   are all above the floor, the earliest one if two are equal.

   The floor stops declarations on windows with a silent segment. Where a payload is followed
   by input samples of exactly zero, a window can hold the payload's last symbols in its older
   segments and zeros in the newer ones. Its ratio does not fall with the number of empty
   segments, and random data clears the threshold now and then. At the AGC target a noiseless
   symbol quantizes to a magnitude of 8, so a full window of a noiseless burst has E near 4,096
   and a window that ends 31 symbols after the payload still has E near 2,100 (the extra
   declaration in ``latency_1msym`` was made on such a window). White noise alone leaves a
   complex variance of 1024²/S at the matched-filter output, with S = 11.25 MHz / Rs samples a
   symbol, so E of noise alone is about 64·(64/S + 1/6): 375 at 1 Msym/s and 1,470 at
   4 Msym/s. A burst at Es/N0 2 dB at 1 Msym/s, with the AGC settled on noise alone, gives E of
   about 950 on the on-time phase. A floor on E would therefore have to sit above the noise and
   the weakest bursts to stop the tail window, so the floor applies to every segment instead,
   where the empty segment shows. A segment of a noiseless burst holds a power near 1,024, noise
   alone about 16·(64/S + 1/6), which is 94 at 1 Msym/s and 367 at 4 Msym/s, and the burst at
   2 dB and 1 Msym/s about 238 on the on-time phase and 213 on the mid phase, with a standard
   deviation near 50. The reset floor of 32 lies more than three standard deviations below
   every segment of such a burst, so the detection figure below does not change, and a floor
   can only remove crossings, so it adds no false burst. A segment whose outputs are all zero
   has a power of 0, so with any floor value a window with an empty segment never crosses, and a
   channel that receives only zeros never declares a burst.

   A window whose newest segment holds a payload's last symbols can still cross, so a
   declaration can follow a burst. Its header then usually fails and counts in ``NO_HEADER`` or
   ``RESERVED``, and it takes a burst sequence number.

Header quality
   With the 32 header soft values s_j and the largest Hadamard coefficient magnitude C, the header
   is accepted when Σ s_j^2 is not zero and C^2 ≥ (q / 256)·32·Σ s_j^2. On a tie the coefficient
   with the lowest value of *h5:h1* is taken.

Timing loop
   Once per symbol the loop forms the Gardner error e = I_m·(I_k+1 − I_k) + Q_m·(Q_k+1 − Q_k) from
   two on-time outputs and the mid output m between them. With kp, ki and clamp the shifts of
   ``TIM_LOOP``, it forms u = e·``CH_STEP``[31:16]·2^−4, adds u shifted right by ki to the
   integrator v, clamps v to ± (``CH_STEP`` shifted right by clamp), and sets the NCO step to
   ``CH_STEP`` + v + u shifted right by kp, kept within ±1/4 of ``CH_STEP``. A larger step brings
   the interpolants earlier. The clamp shift of 13 gives 122 ppm. The loop skips the one update
   whose outputs straddle a timing seed's move, and at the first on-time output after the move it
   restarts v from 0, because the pull-in on the unique word can leave v near its clamp and a
   long run of equal symbols gives the loop no error to remove it. At the reset values the loop has a noise
   bandwidth B_L·T of about 0.0025 and a damping of about 1.

Timing seed
   At a declaration the detector estimates the UW's timing from abs(D) at the chosen output and
   at the outputs on either side of it. This is the timing averaged over the 64-symbol window,
   while the timing loop keeps pulling in over the UW. The timing unit therefore moves its
   sampling instants once by the sum of three terms: half a symbol when the mid phase was chosen,
   the detector's fraction, and the distance by which its own loop moved the sampling instants
   over the 39 to 46 symbols before the move, which reach back to the window's centre. The last
   term is limited to ±1/4 symbol. Without it the move would land off the symbol centre by the
   pull-in over the second half of the window, and the loop would work that off only over the
   following hundreds of symbols. A move that would
   place the next sampling instant before the input sample that the timing unit holds is cut
   there.

Carrier loop
   The phase θ and the frequency f are in cycles with 16 fraction bits. They start at the first
   header symbol from the detector's carrier phase and coarse frequency. With kp and ki the
   shifts of ``CAR_LOOP``, the loop derotates each symbol y to z = y·exp(−j2πθ), forms the
   decision-directed error e = sign(Re z)·Im z, sets θ to θ + f + e·2^−kp with the frequency
   from before this symbol, and then f to f + e·2^−ki clamped to ± the frequency clamp. At the
   reset values and a noiseless burst at the AGC target the loop has a noise bandwidth B_L·T of
   about 0.015.

Loop jitter
   In linear theory a loop's detector gives e = K·x + n for an estimate error x, where K is the
   detector's slope and n a noise whose spectrum at zero frequency (its autocorrelation summed
   over all lags) is S. The estimate then varies with σ_x² = S·Σh_k² = 2·B_L·T·S/K², where h is
   the closed loop's response from n to the estimate, once per symbol. In cycles the carrier loop
   adds e·2^(−ki−16) to f and f + e·2^(−kp−16) to θ, and its error has K = 2π·A per cycle and
   S = σ², for a matched-filter peak A and a noise variance σ² on each rail. In symbols the timing
   loop moves the interpolants by (v + u shifted right by kp) / ``CH_STEP`` a symbol, so its
   gains on e are 2^(−20−kp) and 2^(−20−ki). For the Gardner error with ideal root-raised-cosine
   filters at Es/N0 10 dB and a unit peak, K is 0.97 per symbol and S about 0.037, and they scale
   with A² and A⁴. At the reset values, A = 1024 and Es/N0 10 dB, the timing loop has
   B_L·T = 0.0024 and 0.0137 symbol rms, and the carrier loop B_L·T = 0.0146 and 0.038 rad rms.
   Because the AGC holds signal and noise together at the target, A is smaller in noise (about
   900 at 10 dB and 4 Msym/s) and both loops are narrower. The jitter run takes A and σ from the
   derotated symbols and compares with the theory at that point.

Lock
   From the first header symbol, the lock detector updates a = a + 2^−6·(I^2 − Q^2 − a) and
   b = b + 2^−6·(I^2 + Q^2 − b) for every derotated symbol I + jQ, both starting from zero. The
   channel is in lock while a ≥ (``LOCK_THR`` / 65536)·b. The record's lock bit is the state after
   the first payload symbol, and a burst counts in ``LOCK_LOSS`` if the channel is out of lock
   after any of its payload symbols.

SNR estimate
   The estimate uses only symbols taken after the timing seed has moved the sampling phase. For
   the record's field a symbol also needs a matched-filter window that lies wholly after the
   move, so the symbol and the eight symbols before it must have been sent after the move, and
   the first eight symbols after the move are left out. For each burst the carrier unit sums
   abs(y)^2 and abs(y)^4 of the matched-filter outputs y that it derotates, over the K symbols
   of a set, giving M2 and M4. From them S = sqrt(max(2·M2^2 − K·M4,
   0)), N = M2 − S and E = 10·log10(S/N), with E = −10 dB where S is 0 and E = +20 dB where N is 0
   or less. Two sets are used:

   - The record's SNR field (bytes 52 to 53, Es/N0 in dB with 8 fraction bits) takes the header
     symbols whose window lies after the move and the first 96 payload symbols, so K is between
     96 and 128. The field is E limited to −10.00 dB (0xF600) and +20.00 dB (0x1400). A
     noiseless burst whose symbols are sampled at their centres reads 0x1400. One sampled off
     centre, after a cut timing seed or on the first burst after an enable far from the AGC
     target, reads less.
   - The soft scale takes the header symbols sent after the timing seed took effect (K at most
     32), because it must be ready before the first payload symbol. S is first raised to at least
     M2/4, N = M2 − S is raised to at least M2/1024, and the payload's soft values are the
     derotated real parts multiplied by c = 4·sqrt(K·S)/N (4·sqrt(S)/N per symbol, kept to eight
     significant bits), rounded and limited to ±7.

   The field never differs by more than 0.125 dB from E limited to the same range and computed in
   floating point from the same K values of y. The fixed-point errors (abs(y)^2 loses its four
   lowest bits before it is squared for M4, and the logarithm, square root and final scaling use
   tables of 256 segments) add up to less than 0.05 dB below 20 dB.

Baselines
   The reference receiver low-pass filters each channel's samples ahead of the AGC, passing
   0.675·Rs and stopping from 1.325·Rs, so that no noise folds onto the signal at two samples per
   symbol. Without that filter a 1 Msym/s channel loses several dB. Es/N0 is the ratio of signal
   power to noise power at the ideal matched filter, once per symbol, and Eb/N0 is Es/N0 divided
   by the code rate. The baselines below were measured with the reset values.

   .. list-table::
      :header-rows: 1

      * - figure
        - result
        - target
        - make target
      * - Eb/N0 at 1% message error rate, rate 1/2, 4 Msym/s, ±1% carrier offset, random timing,
          2,000 messages a point, every message sent counted
        - 3.50 dB (3.34 dB counting only bursts whose header was accepted)
        - RTL within 0.7 dB
        - ``model-mer``
      * - bursts found at Es/N0 2 dB, 1, 2.5 and 4 Msym/s, carrier offset uniform over ±1%
        - 100% (1,500 of 1,500)
        - at least 99%
        - ``model-detect``
      * - false bursts declared in 64 channel-ms of noise at 4 Msym/s
        - 0 (largest abs(D)/E on noise 2.76)
        - at most 2
        - ``model-false``

Timing bounds
-------------

Every record is written within 100 µs of its burst's last symbol entering the block, at full load.
The last symbol enters with the first input sample after that symbol's centre.
