Runner-BDM design guide
=======================

Runner-BDM is built as two identical front ends, one per sample lane, that feed one shared
decoder, the parity unit, the record unit and the register block. This guide describes how the
units are split and what passes between them, so that you can find your way in the RTL. What is
visible at the ports is specified in the interface specification.

.. code-block:: text

   lane 0 -> rb_ing -> rb_tim -> rb_det -> rb_car -> rb_hdr -> rb_sbuf --+
              (rtl/lane, one rb_lane per lane, 32 channels each)         |
   lane 1 -> rb_lane (same units, channels 32 to 63) --------------------+
                                                                          |
                 rb_dec (decoder pool) <- tickets, descriptors, reads ----+
                    |
                    v
                 rb_par (CRC, re-encoding, alarms, burst information)
                    |
                    v
                 rb_rec (records, ring admission, AXI4 writes)  -> AXI4
                 rb_reg (APB registers, statistics, interrupts) <-> APB, irq

Source layout
-------------

.. list-table::
   :header-rows: 1

   * - folder
     - contents
   * - ``rtl/include``
     - shared localparams (``rb_defs.vh``), the register map (``rb_regs.vh``) and generated
       constant tables, each naming its generator in ``scripts/``
   * - ``rtl/common``
     - RAM wrappers, the reset synchronizer and the FIFO
   * - ``rtl/macros``
     - behavioural models of the ASAP7 RAM macros, for simulation only
   * - ``rtl/lane``
     - the per-lane front end and the soft buffers
   * - ``rtl/dec``, ``rtl/par``, ``rtl/rec``, ``rtl/reg``
     - decoder, parity, records and registers
   * - ``rtl/rb_top.f``
     - the file list of the synthesizable design; ``rtl/rb_macros_sim.f`` adds the macro models

Signals carry the prefix of the unit that drives them (``ig`` ingest, ``tm`` timing, ``dt``
detector, ``cr`` carrier, ``sp`` header and soft path, ``sb`` soft buffer, ``dc`` decoder, ``pa``
parity, ``rc`` records, ``rg`` registers) and a stage suffix inside a unit.

Clock, reset and RAMs
---------------------

Everything runs on ``clk``. ``rb_rst_sync`` releases the asynchronous reset two clocks after
``rst_n`` rises, and every control flop is reset by it. Arrays go through ``rb_ram_1p`` (one
port) or ``rb_ram_1r1w`` (one read, one write). An array of 4,096 bits or less stays in flops
inside the wrapper unless the instance sets ``MACRO``, and a larger one is tiled onto the
platform's ``fakeram7`` and ``fakeregfile`` macros. The per-channel contexts of the timing,
detector, carrier and header units and the decoder's hard-decision store set ``MACRO``, because
their flops and read multiplexers cost several times the area of a register-file macro. No unit uses a RAM's read-during-write result.

Front end
---------

Every front-end unit is a fixed-latency pipeline that advances every clock and carries at most
one item a clock, with no backpressure. An item names its lane-local channel (5 bits) and the
channel's epoch. The per-channel state of a unit sits in a context RAM, read at one stage and
written back at a later one, less than 32 clocks apart. The ingest unit admits two samples of one
channel at least 32 clocks apart by holding ``tready`` low, so every channel's feedback loops
close before its next sample. Round-robin order never stalls.

Disabling a channel increments its epoch, and every unit drops an item of the old epoch at fixed
stages. Enabling the channel sets a per-channel flag in every unit, and the unit's next live item
of the channel then reads initial values instead of the RAM contents. Events between units (the
timing seed, the carrier seed and the detector re-arm) wait in per-channel mailboxes in flops
until a live item of the channel takes them. A post in the same clock as a take is kept for the
next visit, so each event is applied exactly once. Disable and enable below gives the stages and
their clocks.

.. list-table::
   :header-rows: 1

   * - unit
     - what it does
   * - ``rb_ing``
     - lane check, channel spacing with a holding register and a 32-slot timer ring, per-channel
       AGC in the log domain
   * - ``rb_tim``
     - 15-tap anti-alias filter chosen by rate band, NCO, cubic Farrow interpolator, 33-tap
       matched filter on 17 shared multipliers a rail, Gardner detector and clamped second-order
       loop; seed moves at a pair boundary, corrected by the loop's drift since the detector's
       window centre
   * - ``rb_det``
     - 63-sample history of each phase at five bits a rail, four 16-symbol segment sums,
       differential sum, window and segment powers, peak pick, one CORDIC slot per output so
       that seeds leave 24 clocks after the pick window closes
   * - ``rb_car``
     - 12-pair delay line, seed mailbox, sample choice around the timing move, Costas loop with a
       1,024-point sine table, lock detector, SNR moments at the seeded timing phase
   * - ``rb_hdr``
     - header buffer, 32-point Hadamard transform with the quality check, SNR and soft scale in
       the log domain, 4-bit quantizer, depuncturer, soft-buffer words, tickets, descriptors and
       overflow
   * - ``rb_sbuf``
     - 8,192 words of 32 bits on four one-port macros, writes first through a queue, reads
       answered two clocks after their grant, tickets released after their writes

The matched filter gives a noiseless symbol at the AGC target a magnitude of 1,024. The
detector's carrier seed arrives about four symbols after the UW's last symbol at 4 Msym/s, well
inside the carrier's delay line.

The carrier and header units are each split into modules along their datapath. In ``rb_car``,
the delay line with its sequence state, the seed start and the sample choice are in
``rb_car_line``, and the seed mailbox with the initial-values flags is in ``rb_car_mbox``. The
rotator (``rb_car_rot``), the lock decision (``rb_car_lock``) and the loop update stay in
``rb_car``. In ``rb_hdr``, the soft-buffer pointers, burst tags and busy flags are in
``rb_hdr_ptr``. ``rb_hdr_post`` contains the shared header decoder (``rb_hdr_res``), the header
result and SNR stores, and the re-arm, descriptor and statistics events. ``rb_hdr_out`` registers
the soft-buffer words, tickets, aborts and burst information at the unit's ports. The burst
state, header buffer, quantizer and depuncturer stay in ``rb_hdr``.

Disable and enable
~~~~~~~~~~~~~~~~~~

A ``CH_CTRL`` write whose APB access phase completes in clock A changes the channel's enable from
clock A + 1 on, which is the first clock in which the lanes see it. Clearing ``ENABLE`` also
increments the channel's two-bit epoch in that clock, and setting it raises the channel's start
flag for that one clock. Below, D is the first clock of a disable and S the first clock of the
enable that follows it. Through APB, S is at least D + 2. At the lane's ports S = D + 1 is also
allowed, and the lane testbench uses it.

An item is live in a clock when its channel is enabled in that clock and the item's epoch equals
the channel's epoch in that clock. Every test in the table below uses the enable and epoch of its
own clock, never a registered copy, so a test in clock D already drops the item. An item that
fails a test is dropped there and changes nothing more. An item that passes a test does the work
listed for it, including work in later clocks, even when its channel is disabled meanwhile. A
disable always changes the epoch and only a start enables the channel again, so an item that fails
one test fails every later one, unless four disables bring the epoch back to its old value between
two tests. Through APB, four disables and enables take at least 16 clocks, so this could happen
only between tests 15 or more clocks apart. ``rb_det`` and ``rb_hdr`` have such gaps, and they
also drop an item or result whose channel is disabled in any clock between those two tests
(marked "held" below). The other gaps are at most 12 clocks. Note that at the lane's ports, where
a write can take one clock, four disables and enables fit into 8 clocks, and an old item could
then pass the gaps of 8 to 12 clocks in ``rb_tim`` and between ``rb_car`` and ``rb_hdr``. The
register block never drives the lane that fast.

In the table, t is the clock in which the item is on the unit's input: the sample's transfer for
``rb_ing``, ``ig_valid_o`` for ``rb_tim``, ``tm_valid_o`` for ``rb_det`` and ``rb_car``, and
``cr_valid_o`` for ``rb_hdr``.

.. list-table:: Liveness tests
   :header-rows: 1

   * - unit
     - test
     - what a live item does there
   * - ``rb_ing``
     - t, enable only
     - is issued with the epoch of clock t and starts the channel's 32-clock spacing, which
       neither a disable nor a start clears (a sample of a disabled channel is accepted and
       dropped)
   * -
     - t + 2, gain read
     - reads the gain, leaves on ``ig_valid_o`` in t + 6, writes the gain in t + 8
   * - ``rb_tim``
     - t + 1, anti-alias filter
     - writes the filter history
   * -
     - t + 6, NCO
     - writes the NCO context and takes the seed mailbox in t + 7, and passes an interpolant it
       emits to the interpolator
   * -
     - t + 16, matched filter
     - writes the interpolant history, leaves on ``tm_valid_o`` in t + 21
   * -
     - t + 22, loop
     - writes the loop's output history
   * -
     - t + 30, loop
     - writes the integrator and the NCO's step
   * - ``rb_det``
     - t + 1, history
     - writes its history row in t + 3
   * -
     - t + 22, context read (held from t + 1)
     - takes the re-arm mailbox, reads the context
   * -
     - t + 24, decision
     - writes the context in t + 25 and, for a new best, the derotation row, posts the seeds and
       ``DETECTED`` in t + 25, writes the fraction in t + 33
   * - ``rb_car``
     - t + 1, the only test
     - takes the seed mailbox, writes the sequence state and the delay line in t + 2 and the phase
       and tracking state in t + 9, leaves on ``cr_valid_o`` in t + 12
   * - ``rb_hdr``
     - t + 1, context read
     - clears the channel's initial-values flag
   * -
     - t + 2, commit
     - moves the word pointer and the burst flag, stores a header value, launches the header
       result (p = 31) or the record's SNR (p = 127)
   * -
     - t + 3, write-back
     - writes the context, gives the soft-buffer word, an abort and the burst information in
       t + 4, starts an ``OVERFLOW`` or ``LOCK_LOSS`` event
   * -
     - t + 4, ticket
     - gives the ticket in t + 5
   * -
     - t + 21, result (held from t + 2 for a result, t + 3 for an event)
     - writes the header result or the record's SNR, moves the tag, gives the re-arm, the
       descriptor and the statistics increment in t + 22

An item therefore leaves a unit's port only if it is live at the last test before that port in
the table, for example at t + 16 for ``tm_valid_o`` and at t + 24 for the seeds. A model can drop
an item at its unit's input when it is not live at that test and ignore the channel's state until
the next start, because the start sets every piece of state that a live item of the new enable
reads.

.. list-table:: Mailboxes
   :header-rows: 1

   * - mailbox
     - post in clock P
     - take
     - start in clock S
   * - timing seed (``rb_tim``)
     - kept
     - at t + 7 by a mid interpolant of an item live at t + 6, so by an item with t ≥ P − 6
     - clears it, and a post in S is lost
   * - carrier seed (``rb_car``)
     - kept if the channel is live in P with the seed's epoch
     - at t + 1 by a live mid item, so by an item with t ≥ P
     - clears it, and a post in S is lost
   * - detector re-arm (``rb_det``)
     - kept
     - at t + 22 by a live output, so by an output with t ≥ P − 21
     - clears it, and a post in S is lost

A disabled channel takes nothing, so an event waits in its mailbox until the next start clears it.
No event of an old epoch is taken after an enable. The detector posts seeds only for an output
live at t + 24, and the header posts a re-arm only for a result live at t + 21, so both are posted
in clock D at the latest and are cleared by the start. A carrier seed posted in D is not kept.

The start sets every initial-values flag of the channel from clock S + 1 on. Each flag is cleared
by the first item of the new enable that is live at the test where the flag's state is read, and
that item reads initial values. An item of the old epoch fails that test, so it never clears a
flag. Some write-backs of an item that passed its last test
before D land at or after S: the AGC gain (t + 8), the detector's history row (t + 3) and fraction
(t + 33), and the carrier's phase and tracking state (t + 9). The flag hides the first two, the
fraction is written in each burst before it is read, and the carrier loads its phase and tracking
state at a burst start before it uses them. The start itself resets the loop step of ``rb_tim``,
the detector's derotation flag, and the pointers, tags and burst flags of ``rb_hdr``. A new enable
therefore starts every unit from the initial values given in Lane arithmetic, whatever the old
epoch still has in flight.

Lane arithmetic
---------------

This section fixes the arithmetic of every lane stage as built, so that a bit-true model of a
lane can be written from it without the RTL. Where the RTL and this section disagree, this
section decides which one is fixed.

Numbers are written as sN.F (signed two's complement, N bits, F of them fraction) or uN.F
(unsigned). A right shift of a signed value is arithmetic, so it rounds toward minus infinity.
"Round" means adding half an LSB of the result and then shifting, and "saturate to sN" means
clamping to the range −2^(N−1) to 2^(N−1) − 1. A product or sum is exact unless a width is
given. Each unit's part ends with the items that cross its output boundary, as its ports carry
them.

Ingest
~~~~~~

Each lane input sample carries I in ``tdata`` bits 11:0 and Q in bits 27:16, both s12.0. The
ingest unit accepts two samples of one channel at least 32 clocks apart. A sample of a disabled
channel is accepted and dropped, and a sample of the other lane's channel is accepted, dropped
and reported on ``ig_lane_err_o``. Every other accepted sample becomes one item, unless its
channel is disabled or its epoch has changed two clocks after the transfer.

The AGC holds one gain G per channel, a base-2 logarithm in s24.20. The first sample of a
channel after ``CH_CTRL.ENABLE`` is set reads G = 0, and every later sample reads the value that
the channel's previous sample wrote. A sample is scaled with the G it reads, and G is then
updated from that sample's own output, so the next sample of the channel sees the new value.

The scale splits G into an exponent e (bits 23:20, signed) and a mantissa index (bits 19:13).
The mantissa m is ``rb_agc_mant`` of the index, a u11.10 value equal to
round(1024·2^((index + 0.5)/128)) from the generated ``rb_ing_coef.vh``. With n = 10 − e, which
lies from 5 to 14 over the clamped range of G, each rail becomes

   I' = round(I·m / 2^n), clamped to −2047 to +2047

and Q' likewise.

The update uses the target T (``AGC`` bits 15:0) and the update shift s (``AGC`` bits 20:16):

   P = I'^2 + Q'^2

   G = clamp(G + ((2·T^2 − P) >>> s), −4·2^20, 6·2^20 − 1)

The difference and the sum are exact before the clamp. A sample with abs(I) ≤ H and abs(Q) ≤ H,
where H is the hold level (``AGC`` bits 31:24, unsigned) and I and Q are the input before the
gain, writes back the G it read unchanged. T passes through two registers before it reaches the
update, H is taken in the clock of the sample's transfer, and s is taken at the update, which
matters only when ``AGC`` is written while channels run.

.. list-table:: Items leaving ``rb_ing``
   :header-rows: 1

   * - port
     - meaning
   * - ``ig_valid_o``
     - one item per kept sample, six clocks after the sample's transfer, at most one a clock
   * - ``ig_ch_o``
     - lane-local channel (``tuser`` bits 4:0)
   * - ``ig_epoch_o``
     - the channel's epoch at the transfer
   * - ``ig_i_o``, ``ig_q_o``
     - I' and Q' as s12.0, from −2047 to +2047
   * - ``ig_lane_err_o``
     - a one-clock pulse, one clock after each transfer of a sample for the other lane

Timing
~~~~~~

The timing unit passes every item through the anti-alias filter and the NCO, and each crossing
of the NCO through the interpolator, the matched filter and the loop. Each stage keeps its own
per-channel state. The loop writes its new step 30 clocks after the item left ``rb_ing``, before
the channel's next sample reaches the NCO, so you can model a channel one sample at a time,
through every stage in that order.

.. list-table:: Per-channel state of ``rb_tim``
   :header-rows: 1

   * - state
     - stage
     - format
     - value at the first item after enable
   * - last 14 filter inputs, per rail
     - anti-alias filter
     - s12.0
     - 0
   * - phase φ
     - NCO
     - s35.32, in interpolant periods
     - 0
   * - next interpolant is mid
     - NCO
     - flag
     - 0 (on-time)
   * - symbol counter
     - NCO
     - u16.0
     - 8
   * - seed toggle
     - NCO
     - flag
     - 0
   * - last 3 filter outputs, per rail
     - NCO
     - s12.0
     - 0
   * - step σ
     - NCO
     - u32.32, in interpolant periods per sample
     - ``CH_STEP`` until the loop's first write
   * - seed mailbox (pending, half, frac)
     - NCO
     - flag, flag, s8
     - not pending
   * - drift D
     - NCO
     - u19.16, in interpolant periods modulo 8
     - 0
   * - drift snapshots, 8 slots
     - NCO
     - u10.7 each, in interpolant periods modulo 8
     - 0
   * - last 32 interpolants and the seed toggles of the last 16
     - matched filter
     - s12.0, flags
     - 0
   * - last on-time and mid outputs, each with a valid flag and a seed toggle
     - loop
     - s12.0, flags
     - 0, not valid
   * - integrator v
     - loop
     - s34.32
     - 0

**Anti-alias filter.** The band b is taken from ``CH_STEP`` bits 31:24 at each item: 0 below
0x40, 1 below 0x5B, 2 below 0x80 and 3 from 0x80. The taps are symmetric, h_k = h_(14−k), and
h_0 to h_7 of band b are ``rb_aaf_coef({b, k})`` in s12.11 from the generated
``rb_tim_coef.vh``. The 15 taps of a band sum to exactly 2048. With x[n] the current item and
x[n−j] the channel's item j samples back, each rail is

   a[n] = round((Σ_{k=0..6} h_k·(x[n−k] + x[n−14+k]) + h_7·x[n−7]) / 2^11), clamped to
   −2047 to +2047

**NCO.** The step σ is the loop's last written step, or ``CH_STEP`` before the loop has written
one since the enable. For every filtered sample the NCO forms t = φ + σ. When t ≥ 1 it emits an
interpolant and sets r = t − 1, otherwise r = t and it emits nothing. φ then becomes r, unless a
seed is taken (below). The emitted interpolant is on-time or mid as the flag says, and the flag
then toggles. It carries the symbol counter, which is incremented after every mid interpolant,
and the seed toggle. Every filtered sample, whether it emits or not, enters the NCO's
three-sample history.

**Drift.** The drift D sums how far the loop has moved the sampling instants. For every filtered
sample, with the same σ as in t,

   D = (D + floor((σ − ``CH_STEP``) / 2^16)) mod 2^19

where σ − ``CH_STEP`` is exact (s33.0) before the division. When a mid interpolant increments the
symbol counter to a multiple of 8, slot (counter / 8) mod 8 takes floor(D / 2^9), the top ten
bits of the D that includes this sample.

The crossing lies δ = r/σ samples before the current sample. The NCO computes δ from a table
seed and one Newton step:

.. list-table::
   :header-rows: 1

   * - quantity
     - definition
     - format
   * - λ
     - leading zeros of ``CH_STEP``, limited to 3
     - 0 to 3
   * - r0
     - ``rb_recip_seed`` of bits 30:25 of ``CH_STEP`` << λ
     - u12.11
   * - w
     - bits 32:15 of σ << λ
     - u18.17
   * - c
     - bits 28:11 of 2 − w·r0, or 0 when w·r0 > 2 (w·r0 is u30.28)
     - u18.17
   * - ρ
     - bits 29:12 of r0·c (u30.28)
     - u18.16
   * - ν
     - bits 32:15 of r << λ
     - u18.17
   * - δ
     - (ν·ρ) >> 18, from the exact product
     - u18.15
   * - μ
     - 2^15 − δ, or 0 when δ > 2^15
     - u16.15

**Interpolator.** The window is the four filter outputs x_(−1) = a[n−3], x_0 = a[n−2],
x_1 = a[n−1] and x_2 = a[n], where a[n] caused the crossing, with 0 for samples before the
enable. The cubic Lagrange polynomial through them is evaluated at x_0 + μ, so every
interpolant is taken exactly one sample period before its crossing. Each rail is computed in
quarter samples:

   d3 = x_2 − x_(−1) + 3·(x_0 − x_1), d1 = 6·x_1 − 2·x_(−1) − 3·x_0 − x_2

   c3 = (2731·d3) >>> 12, c2 = 2·(x_(−1) + x_1) − 4·x_0, c1 = (2731·d1) >>> 12, c0 = 4·x_0

   h1 = (c3·μ) >>> 15, h2 = ((h1 + c2)·μ) >>> 15, h3 = ((h2 + c1)·μ) >>> 15

   y = round((h3 + c0) / 4), clamped to −2047 to +2047

Here μ is taken as the integer 0 to 32768, so each product is exact before its shift. The
constant 2731/4096 stands for 2/3.

**Matched filter.** With z[0] the current interpolant and z[j] the channel's interpolant j back,
both phases in one sequence, and m_k = ``rb_mf_coef(k)`` in s12.11 for k = 0 to 16 (m_16 is the
centre tap), each rail is

   y = round((Σ_{k=0..15} m_k·(z[k] + z[32−k]) + m_16·z[16]) / 2^11), clamped to
   −2047 to +2047

The output is named after its centre z[16]. It carries the current interpolant's phase (the same
as the centre's), the symbol counter minus 8 modulo 2^16 and the centre's seed toggle. The first
output after an enable is therefore the on-time output of symbol 0, and its window is mostly
zeros.

**Gardner error and loop.** The loop keeps the channel's last on-time and last mid output. A mid
output only replaces the stored mid output. An on-time output y_(k+1) is compared with the stored
on-time y_k and mid y_m, and the update is enabled when both are valid and all three carry the
same seed toggle. So the one update whose outputs straddle a seed's move is skipped. An
on-time output whose toggle differs from that of a valid stored on-time output also takes v as 0
before the update below, because before the move v holds the pull-in from the old phase, and a
long run of equal symbols gives no error that would work it off. With
N = ``CH_STEP``, kp, ki and the clamp shift from ``TIM_LOOP``:

   e = I_m·(I_(k+1) − I_k) + Q_m·(Q_(k+1) − Q_k)

   u = (e·N[31:16]) >>> 4, with N[31:16] unsigned

   p = u >>> kp and q = u >>> ki when the update is enabled, otherwise both are 0

   v = clamp(v + q, −(N >> clamp), +(N >> clamp))

   σ = clamp(N + p + v, max(N − (N >> 2), 1), min(N + (N >> 2), 2^32 − 1))

Every sum is exact before its clamp, and the new v is the one added into σ. Every on-time output
writes v and σ, also when the update is disabled. The y_(k+1) output then becomes the stored
on-time output.

**Seed move.** A seed (``dt_tseed_valid_i`` with ``dt_tseed_ch_i``, ``dt_tseed_half_i`` and
``dt_tseed_frac_i``) overwrites the channel's half and frac and marks the mailbox pending. frac is
s8.8 in symbols, so one LSB is 2^−7 interpolant periods. A seed posted at clock t is taken by the
channel's first mid interpolant whose sample entered ``rb_tim`` at clock t − 6 or later. A post in
the same clock as a take stays pending for a later mid interpolant, and an enable clears the
mailbox. The interpolant that takes the seed gets its μ from r as above. With S its symbol
counter before the increment, the slip s is

   s = (floor(D / 2^9) − slot(floor((S − 39) / 8) mod 8)) mod 2^10, taken as s10.0 and clamped to
   −64 to +64

with the D that includes this sample, and then

   φ = r − ((frac + s)·2^−7 + half)

which delays every later sampling instant by half a symbol when half is set and by
(frac + s)/256 symbols, so a negative sum brings them earlier. The slip is how far the loop moved
the sampling instants earlier over the last 39 to 46 symbols, which reach back to the centre of
the detector's window. The detector's fraction is measured over that window while the loop still
pulls in, so without the slip the move would land off the symbol centre by the pull-in. When this
φ is 1 or more, which only a negative sum can cause, φ is set to 1 − 2^−32 and the rest of the
move is lost. The seed toggle flips, so the on-time interpolant after the take is the first to
carry the new value.

.. list-table:: Items leaving ``rb_tim``
   :header-rows: 1

   * - port
     - meaning
   * - ``tm_valid_o``
     - one item per interpolant, 21 clocks after the ``rb_ing`` item that caused the crossing.
       A channel's items alternate on-time and mid, starting on-time.
   * - ``tm_ch_o``, ``tm_epoch_o``
     - lane-local channel and epoch of the item
   * - ``tm_phase_o``
     - 0 for on-time, 1 for mid
   * - ``tm_sym_o``
     - symbol index of the centre interpolant, from 0 after the enable, modulo 2^16. The
       on-time and mid outputs of one symbol carry the same index.
   * - ``tm_tseq_o``
     - the centre interpolant's seed toggle
   * - ``tm_i_o``, ``tm_q_o``
     - matched-filter output y as s12.0, from −2047 to +2047

An item that is not live is dropped at the first of the stages that Disable and enable lists
(1, 6, 16, 22 and 30 clocks after it leaves ``rb_ing``) where it fails, and a later enable starts
every stage from the values in the state table.

Detector
~~~~~~~~

The detector takes one matched-filter output a clock from the timing unit, each labelled with its
lane-local channel, epoch, phase (0 on-time, 1 mid), 16-bit symbol index and seed parity
``tseq``, with I and Q as s12.0. An output that is not live is dropped on entry (one clock after
it arrives), at the peak pick's context read (22 clocks after) and at its decision (24 clocks
after). An output whose channel is disabled in any clock between entry and context read is also
dropped there, so a disable never lets an old item change the channel's state.

History and window power
   Each rail is quantized to s5.0 as q = (y + 64) >> 7, and a rail whose y + 64 exceeds 2047 is
   set to 15. The detector keeps one history row per channel and phase. A row holds the last 63
   quantized outputs of that phase, the sums over them of p = qI² + qQ² (15 bits) and of p²
   (24 bits), and a fill count that saturates at 63. The window of an output is the row's 63
   outputs, oldest first, followed by the new one, so window position k (0 to 63) is the output
   63 − k places back. The window power E is the stored sum plus p of the new output (u16.0),
   and M4, the sum of p² over the window, is formed the same way (u25.0). The row is then
   written back without its oldest output. Both sums add and drop the same integers, so they
   equal a sum over the window exactly. The window is full when the fill count read with it is
   63, and only full windows are compared.

Segment and differential sums
   Window position k meets UW symbol k (bit k of ``UW_HI:UW_LO``). Segment j (0 to 3) sums each
   rail over positions 16j to 16j + 15, adding q where the UW bit is 0 and subtracting it where
   the bit is 1, which gives Pj as s10.0 a rail. The differential sum is
   D = P1·conj(P0) + P2·conj(P1) + P3·conj(P2), formed exactly as s21.0 a rail. In the same stage
   the power of each segment, the sum of p over its 16 positions (u14.0), is formed, and the
   smallest of the four goes on as the window's least segment power L.

CORDIC
   One vectoring CORDIC serves the lane, one input a clock. The input x + jy (s21.0 a rail) is
   shifted left by two guard bits and sign-extended to s25.0. If x is negative, both rails are
   negated and the angle z starts at half a turn (2^19), otherwise at 0. Each of the 16 steps
   i = 0 to 15 then takes x' = x + (y >> i), y' = y − (x >> i), z' = z + a_i where y ≥ 0, and
   x' = x − (y >> i), y' = y + (x >> i), z' = z − a_i where y < 0, with a_i = round(2^20·atan(2^−i)
   / 2π) from ``rb_det_atan``. The magnitude is bits 23:2 of the final x (u22.0, about 1.6468
   times abs of the input) and the angle is the final z, a turn being 2^20, modulo 2^20. Every
   output's slot carries its own D, except the derotation output described below.

Threshold, floor and peak pick
   The threshold is kept as T = (``DET_THR``·26981) >> 10, 21 bits, where 26981 is the CORDIC gain
   with 14 fraction bits. An output is eligible when its window is full, it is not a derotation
   output and L > ``DET_FLOOR``. With the magnitude m of its D, an eligible output crosses when
   m·2^16 > T·E. Every channel runs the states below in a context RAM, stepped once per output
   of either phase.

   .. list-table::
      :header-rows: 1

      * - state
        - output in that state
      * - armed
        - a crossing makes this output the best and moves to pick with a count of 0
      * - pick
        - an eligible output with m greater than the best's m becomes the best. The count steps
          by one, and the fourth output in pick moves to next
      * - next
        - records the fractional timing inputs and moves to final
      * - final
        - the channel's derotation output posts the seeds, adds one to the burst count, sets the
          gate to its own symbol index + 256 and moves to wait. Any other output returns to armed
      * - wait
        - an arm event with abort returns to armed. Other arm events set the gate to the best's
          symbol index + 32 + the payload length and move to gated. An output whose symbol index
          reaches the gate without an arm event returns to armed
      * - gated
        - an arm event with abort returns to armed. An output whose symbol index passes the gate
          (symbol index − gate, as s16.0, above 0) returns to armed

   The candidates are therefore the crossing output and the four after it, and the earliest of
   equal magnitudes is kept. When an output becomes the best, the channel keeps its m, the m of
   the channel's output before it (before), its symbol index, phase, frequency, E and M4, and
   marks that the next output supplies the m after it (after). Every output stores its m as the
   channel's previous m, a derotation output stores 0. The pick only ever starts from armed, so
   the channel is blind from the crossing to its re-arm.

Fractional timing
   At next, with b, m and a the before, best and after magnitudes, the detector forms
   n = a − b and d = 2m − b − a. If d ≤ 0 or abs(n) ≥ d, the index is 64, otherwise it is
   (128·abs(n) + d) div (2d), that is 64·abs(n)/d rounded half up, from a restoring division of
   seven quotient bits. ``rb_det_tcorr`` maps the index (0 to 64) to an offset in 1/256 symbol
   (0 to 64), and the fraction is the offset with the sign of n (s8.0, 1/256 symbol, positive
   when the peak lies after the best output). The table entry for index q is round(256·x) for the
   x on a grid of 25,001 points over 0 to 0.25 symbol whose value
   64·(r(0.5 − x)² − r(0.5 + x)²) / (2·r(x)² − r(0.5 + x)² − r(0.5 − x)²) is nearest to q, the
   smallest such x on a tie, with r the raised-cosine pulse of roll-off 0.35. The fraction is
   kept per channel until the seeds leave.

Frequency
   The frequency of the best output is its angle rounded from 20 to 12 bits: f = (z + 128) >> 8
   taken modulo 2^12 as s12.0 and sign-extended to s16.16 cycles per symbol, because the angle
   spans 16 symbols. The frequency range is therefore ±1/32 cycle per symbol.

Derotation and carrier phase
   Whenever an output becomes the best, its four segment sums and its angle z are written to
   the channel's derotation row. The output that follows next is the channel's derotation
   output. It reads that row on entry and sends C, not its own D, to the CORDIC. Segment j is
   turned by the angle times (56.5 − 16j)/16, which moves its centre to the first header
   symbol. The turn is taken as z, sign-extended to 25 bits, times 113 − 32j (113, 81, 49 and 17),
   modulo 2^25, and its top nine bits index a turn in 512 steps. Within a quarter turn
   (index bits 6:0 as s), ``rb_det_sine`` gives near = round(2047·sin(π/2·(s + 0.5)/128)) and
   far = its entry at 127 − s. Quarters 0 to 3 (index bits 8:7) give (cos, sin) as (far, near),
   (−near, far), (−far, −near) and (near, −far), s12.0. The detector forms
   C = Σj Pj·(cos_j + j·sin_j) exactly (s23.0 a rail) and passes C >> 2 (s21.0) to the CORDIC.
   The carrier phase is that CORDIC angle rounded to 16 bits, (z + 8) >> 4 modulo 2^16, in
   u16.16 turns. It is the carrier phase of a 0 bit at the first header symbol, because the UW
   sums remove the modulation.

Seeds and burst information
   The derotation output in state final posts the seeds in one clock, the 25th after the timing
   unit presented that output. The burst count posted is the count before the increment. The
   station time is the value of ``station_time`` in the clock before the seeds leave. M2 is E of
   the best shifted left by 14 and M4 is the best's M4 shifted left by 12, which scales the
   five-bit samples back to matched-filter units at their bin centres.

Arm events and channel start
   The header unit posts one arm event per burst (channel, abort flag and payload length in
   symbols) into a per-channel mailbox, taken at the context read of the channel's next live
   output in any state.
   Outside wait and gated a taken event has no effect. A post in the clock of a take is kept for
   the next visit. When a channel is enabled, its
   mailbox and derotation flag are cleared and its next visit to each history row and to the
   context starts from zero: armed, burst count 0, all magnitudes, sums, fill counts and stored
   outputs 0. The derotation and fraction rows are written before they are read, so they need no
   start values.

.. list-table:: Detector outputs
   :header-rows: 1

   * - port
     - width
     - meaning, valid with its valid signal
   * - ``dt_tseed_valid_o``
     - 1
     - timing seed, one clock per declared burst
   * - ``dt_tseed_ch_o``
     - 5
     - lane-local channel
   * - ``dt_tseed_half_o``
     - 1
     - the best output was a mid output
   * - ``dt_tseed_frac_o``
     - 8
     - fraction, s8.0 in 1/256 symbol
   * - ``dt_cs_valid_o``
     - 1
     - carrier seed, in the same clock as the timing seed
   * - ``dt_cs_ch_o``, ``dt_cs_epoch_o``
     - 5, 2
     - channel and the derotation output's epoch
   * - ``dt_cs_hdr_sym_o``
     - 16
     - symbol index of the first header symbol, the best's index + 1
   * - ``dt_cs_half_o``
     - 1
     - as ``dt_tseed_half_o``
   * - ``dt_cs_tseq_o``
     - 1
     - the inverse of the derotation output's ``tseq``, the value outputs carry once the timing
       seed has taken effect
   * - ``dt_cs_freq_o``
     - 16
     - coarse frequency, s16.16 cycles per symbol
   * - ``dt_cs_phase_o``
     - 16
     - carrier phase, u16.16 turns
   * - ``dt_cs_m2_o``, ``dt_cs_m4_o``
     - 32, 48
     - M2 and M4 of the best window
   * - ``dt_cs_time_o``
     - 64
     - station time latched at the declaration
   * - ``dt_cs_bseq_o``
     - 16
     - burst sequence number of the channel
   * - ``dt_st_valid_o``, ``dt_st_ch_o``, ``dt_st_id_o``, ``dt_st_inc_o``
     - 1, 6, 4, 16
     - ``DETECTED`` increment of 1 for the global channel, in the same clock as the seeds

Carrier
~~~~~~~

The carrier unit receives the timing unit's matched-filter items one at a time: the channel, its
epoch, the phase (0 for the on-time output, 1 for the mid output that follows it), the 16-bit
symbol index, the timing sequence bit tseq and the two s12.0 rails. An item that is not live in
the clock after it arrives is dropped. The on-time item is held in the channel's state, and the mid item
completes a pair {tseq of the mid item, on-time I and Q, mid I and Q}, which is written into the
delay line at entry (symbol index mod 16) of the channel. The line holds 16 pairs per channel,
and the carrier works on the pair of symbol index n − 12 when the pair of n arrives (Ds = 12). A
fill count, from 0 when the channel is enabled and saturating at 15, counts the pairs written, so
no pair is taken from the line before 12 were written.

**Seed.** A carrier seed from the detector (first header symbol index h, half flag, tseq after the
timing move, coarse frequency, carrier phase, station time and burst sequence) is kept in the
channel's mailbox if, in the clock of the post, the channel is enabled and the epoch matches. The time, frequency and burst
sequence go into a per-channel burst store. At every mid item of the channel with a seed pending,
g = (n − 12 − h) mod 2^16 is formed. The seed is consumed when it is stale (its epoch differs from
the item's) or when g < 2^15. It starts a burst only if it is not stale, g = 0 and the fill count is
at least 12. A seed that arrives after its header's first symbol has left the line is consumed
without a burst (an assertion in the checker shows this never happens). A new start replaces the
channel's burst, and the position counter p (u13.0) is 0 at the first header symbol and increments
on every later pair, saturating at 8,191. All pairs after the start are processed, including
those past the end of the burst, until the next start.

**Sample choice.** A pair whose tseq equals the burst's tseq was sent after the timing move and is
seeded. The carrier uses the on-time sample of a seeded pair. For an unseeded pair it uses the mid
sample if the seed's half flag is set, and the on-time sample otherwise. This sample y (s12.0 I and
Q) feeds both the rotator and the SNR moments.

**Phase and frequency.** The phase θ is u32 in cycles (32 fraction bits), and the frequency f is
s32 in cycles per symbol (32 fraction bits). With the clamp F = ``CAR_LOOP[31:16]`` taken as
0x7FFF when bit 31 is set, the start sets θ = phase·2^16 and f = clamp(freq, −F, F)·2^16 from the
seed's s16 values. Otherwise θ and f come from the channel's state.

**Rotation.** The table index is r = (θ[31:22] + θ[21]) mod 1024. Its quadrant r[9:8] and its
entry r[7:0] give c = round(2047·cos(2π·r[7:0]/1024)) and s = round(2047·sin(2π·r[7:0]/1024)), both
s12.0, and the quadrant maps (c, s) to (c, s), (−s, c), (−c, −s) or (s, −c) for 0 to 3. Then
I' = (I·c + Q·s + 1024) >> 11 and Q' = (Q·c − I·s + 1024) >> 11, both s13.0, which never overflow.

**Loop.** The error is e = Q' if I' ≥ 0 and −Q' otherwise (s13.0). With kp = ``CAR_LOOP[4:0]`` and
ki = ``CAR_LOOP[12:8]``, the products P = (e·2^16) >>> kp and J = (e·2^16) >>> ki are s32. The
next phase is θ + f + P mod 2^32, with f from before this symbol, and the next frequency is
f + J clamped to ±F·2^16.

**Lock.** The averages a (s34.0) and b (u33.0) are 0 at the start and are updated for every pair by
a = a − (a >>> 6) + I'^2 − Q'^2 and b = b − (b >> 6) + I'^2 + Q'^2, exact. The pair is in lock when
a ≥ 0 and a·2^16 ≥ ``LOCK_THR``·b.

**Soft value.** I' is saturated to s12.0 (−2,048 to 2,047) and passed on as the soft value.

**Streak.** The unit counts the pairs of one tseq that leave the line in a row, in the streak
r (u4.0) with the tseq t of the last such pair. At every mid item of the channel, r becomes 0
when the fill count is below 12. Otherwise r becomes r + 1 (saturating at 9) when r ≠ 0 and the
pair read from the line carries tseq t, and 1 when not, and t takes the pair's tseq. A pair is
clean when it is seeded and r = 9 after it. The pair and the eight before it then carry the
burst's tseq, so the 33-tap window of its matched-filter output holds no interpolant from before
the timing move.

**Moments.** The power is w = I^2 + Q^2 of the raw sample y, at most 2^23, and its fourth-power
term is v = (w >> 4)^2. Two sets are kept, each of a power sum M2 (u32), a fourth-power sum M4
(u48) and a count K (u8), all 0 at the start. From the start, a seeded pair at p ≤ 31 adds w, v
and 1 to the header set, and a clean pair at p ≤ 127 adds them to the record's set. Other pairs
and later positions leave the sets unchanged. The timing move takes effect early enough in the
header that every payload pair up to p = 127 is clean. K of the record's set at p = 127 is
therefore at least 96, at most 96 more than K of the header set and at most 8 below that (an
assertion covers this).

**Per-channel state.** The unit keeps, per channel, the held on-time sample, the fill count, the
burst flag, p, the burst's tseq and half flag, r and t (all 0 when the channel is enabled), θ,
and f, a, b and the two moment sets (set at the start, so not used before one), the mailbox
(cleared when the channel is enabled) and the burst store. Every per-channel value is read and written back within one item,
so nothing is forwarded between items.

**Outputs.** One item leaves per processed pair, a fixed number of clocks after its mid item, in
the order the pairs arrived.

.. list-table::
   :header-rows: 1

   * - port
     - contents
   * - ``cr_valid_o``, ``cr_ch_o``, ``cr_epoch_o``
     - a processed pair, with its channel and epoch
   * - ``cr_pos_o``
     - p
   * - ``cr_soft_o``
     - the soft value, s12.0
   * - ``cr_lock_o``
     - the lock state after this pair's update
   * - ``cr_m2_o``, ``cr_m4_o``, ``cr_count_o``
     - M2, M4 and K of the header set after this pair at p = 31, of the record's set at
       p = 127, and 0 at every other position
   * - ``cr_time_o``, ``cr_freq_o``, ``cr_bseq_o``
     - the seed's station time, coarse frequency (the value before the clamp) and burst sequence at
       p = 31, and 0 at every other position

Header and soft path
~~~~~~~~~~~~~~~~~~~~

The unit takes the carrier's items and keeps a burst state per channel: idle, header, wait (for
the header result) or payload. An item that is not live is dropped at the stages that Disable and
enable lists. The
first row of the table below that matches an item applies, so every item at p = 0 starts a header.

.. list-table::
   :header-rows: 1

   * - state and item
     - action
     - next state
   * - any, p = 0
     - store s_0 = x, E = x^2
     - header
   * - header, 1 ≤ p ≤ 31
     - store s_p = x, E = E + x^2, and at p = 31 launch the header result
     - header, or wait after p = 31
   * - wait, p = 32, result valid
     - first payload symbol
     - payload
   * - wait, any other item
     - burst closed
     - idle
   * - payload, p ≠ 0
     - payload symbol
     - payload, or idle after the last symbol or an overflow
   * - idle, p ≠ 0
     - none
     - idle

Here x is the item's soft value (s12.0) and E (u28.0) the header energy. A header result is valid
when it passed the quality check and its rate is not the reserved one. When the item at p = 0
finds the channel in the payload state, or an item finds it in the wait state with a valid result
and is not the first payload symbol, the burst that was open is aborted towards the decoder (see
below).

**Hadamard transform.** The 32 values s_0 to s_31 are transformed to
W_v = Σ_j s_j·(−1)^popcount(v AND j) for v = 0 to 31, exact in s17.0, by five butterfly stages. The
largest C = abs(W_v) is searched, and on a tie the lowest v wins. The header passes when E ≠ 0 and
8·C^2 ≥ q·E with q = ``HDR_THR[7:0]``. The header fields are the spare bit (1 when W_v < 0), the
rate code v[1:0] and the message count minus one v[4:2].

**Payload length.** The burst has T = 256·N + 6 trellis steps. At rate 1/2 the payload has 2·T
symbols. At rates 2/3 and 3/4 the pattern register of the rate gives the period P (0 is taken as
1, and more than 8 as 8) and the keep mask, and the payload has
floor(T/P)·k(P) + k(T mod P) symbols, where k(n) counts the set mask bits below bit 2n.

**Logarithm and exponential.** Both use tables of 257 points with 16 fraction bits,
B_i = round(2^16·log2(1 + i/256)) and X_i = round(2^16·2^(i/256)), and interpolate linearly. For an
unsigned x, log2 finds the position e of the leading one, forms t = floor(x·2^(16−e)) − 2^16
(u16), splits it into i = t[15:8] and j = t[7:0], and returns
e·2^16 + B_i + floor((B_(i+1) − B_i)·j / 256) (u.16). For x = 0 it returns 0, as for x = 1. For
a fraction u (u0.16), exp2 returns X_i + floor((X_(i+1) − X_i)·j / 256) (u1.16) with i = u[15:8]
and j = u[7:0].

**SNR estimate and soft scale.** One shared pipeline evaluates the estimate, once for the header
set (launched at p = 31, for the soft scale) and once for the record's set (launched at p = 127 of
a burst in the payload state, for the record's field). With M2, M4 and K of the launching item:

#. Form X = 2·M2^2 − 256·K·M4, and 0 if that is negative (exact, u65).
#. Take L = log2(X) (u7.16), r = L[22:17] and u = {L[16], L[15:1]}, and
   S0 = floor(exp2(u)·2^(r−16)).
#. Raise the signal to S = max(S0, M2 >> 4) for the record's set and S = max(S0, M2 >> 2) for the
   header set.
#. Form N = max(M2 − S, n) with n = M2 >> 10, or n = 1 when M2 < 1024 (u32).
#. With LS = log2(S), LN = log2(N) and LK = log2(K), the SNR is
   G = floor((LS − LN)·12330 / 2^20), limited to −2,560 and 5,120 (s16.8 dB, −10 dB to +20 dB).
#. The scale's logarithm is A = 2^17 + floor((LS + LK) / 2) − LN (s24.16). With a = floor(A / 2^16)
   and m = exp2(A mod 2^16), the scale is c = mant·2^−shift. When 7 − a < 0, mant = 255 and
   shift = 0. Otherwise mant = floor((m + 256) / 512), or 255 if that is 256, and
   shift = min(7 − a, 38).

The field of the header set is not used, and the scale of the record's set is not used.

**Quantizer.** A payload value x becomes v = min(7, floor((abs(x)·mant + h) / 2^shift)) with
h = 2^(shift−1), or 0 when shift = 0, and the sign of x (−v for negative x). The levels are −7 to
+7, positive for a 0 bit, and 0 where the value is too small. abs(−2,048) is 2,048.

**Depuncturing.** The channel's payload position is the step s (u12), the half b (0 for c0, 1 for
c1) and the period phase φ (u3). The first payload symbol starts at s = 0, φ = 0 and b = 0, or
b = 1 when bit 0 of the mask is clear. A symbol fills half b of step s. The step is complete after
the symbol when b = 1 or mask bit 2φ + 1 is clear. Then s = s + 1, φ = φ + 1 (0 after P − 1) and
b = 1 if mask bit 2φ of the new phase is clear, 0 otherwise. Otherwise b = 1 and s stays. At rate
1/2 the mask is all ones and P = 1. A pattern that keeps neither half of a step is not supported
(an assertion checks this).

**Soft-buffer words.** Four steps make a 32-bit word, step s mod 4 in bits 8·(s mod 4) + 7 to
8·(s mod 4), c0 in the lower nibble and c1 in the upper one, as 4-bit two's complement values.
Halves that were punctured stay 0. A word is complete after the symbol that completes step
4k + 3, or after the burst's last symbol. Before it is written, the fill is
F = (4·w + 4 − f) mod 2,048, where w (u8) is the channel's word pointer and f (u11) the last free
pointer that the decoder reported. A free pointer is taken only when (4·w − f) mod 2,048 ≤ 1,024,
because a larger gap is left from the channel's previous enable. When F ≤ 1,024 the word is written
at address w of the channel's buffer and w is incremented. Otherwise the burst overflows: it is
aborted, ``OVERFLOW`` is counted and the detector is re-armed.

**Tickets and descriptors.** A valid header result gives the decoder a descriptor with the
channel, the burst's tag (u4, from 0 when the channel is enabled and incremented after each valid
header), the first step 4·w and the count minus one, and gives the detector the payload length.
After the word of a completed step 256k + 319 is written, a ticket (channel, tag, not final) is
posted when 256k + 319 + 193 ≤ 256·N. After the word of the burst's last symbol, a final ticket is
posted. An abort gives the decoder the channel, the tag and the resume step 4·w.

**Lock and burst information.** The record's lock bit is the carrier's lock after the first
payload symbol, kept in the channel's state. At payload symbol 96 (p = 128) the burst information
(station time, coarse frequency and burst sequence from the item at p = 31, the record's SNR
field, lock, spare bit, rate, count and tag) goes to the parity unit, so a burst aborted earlier
posts none. After the last payload symbol, a burst that was out of lock after any of its payload
symbols counts in ``LOCK_LOSS``.

**Per-channel state.** When the channel is enabled the state is idle, the word pointer, free
pointer and tag are 0, and the context (E, s, b, φ, the partial word, the symbols left and the
lock flags) reads as 0 at the channel's next item. The header values, the header result and the
record's SNR are written before they are read in a burst, so they have no initial value. Every
per-channel value is read and written back within one item. The header result is written about 20
clocks after the item at p = 31, before the first payload symbol can arrive 64 clocks later, and
the record's SNR about 20 clocks after the item at p = 127, before the channel's next item can
arrive 32 clocks later. Assertions in the checker cover both bounds.

**Outputs.**

.. list-table::
   :header-rows: 1

   * - ports
     - contents and timing
   * - ``sp_wr_valid_o``, ``sp_wr_ch_o``, ``sp_wr_addr_o``, ``sp_wr_data_o``
     - a soft-buffer word of the channel at word address w
   * - ``sp_tk_valid_o``, ``sp_tk_ch_o``, ``sp_tk_tag_o``, ``sp_tk_final_o``
     - a ticket, one clock after the write of its word
   * - ``sp_bd_valid_o``, ``sp_bd_ch_o``, ``sp_bd_tag_o``, ``sp_bd_start_o``, ``sp_bd_count_o``
     - a descriptor, one clock after a valid header result
   * - ``sp_ab_valid_o``, ``sp_ab_ch_o``, ``sp_ab_tag_o``, ``sp_ab_resume_o``
     - an abort with the resume step, at an overflow or when a new burst replaces one with a valid
       header
   * - ``sp_arm_valid_o``, ``sp_arm_ch_o``, ``sp_arm_abort_o``, ``sp_arm_len_o``
     - detector re-arm: the payload length after a valid header, or an abort after an invalid
       header or an overflow
   * - ``sp_bi_valid_o`` and the ``sp_bi_*`` fields
     - the burst information at payload symbol 96
   * - ``sp_st_valid_o``, ``sp_st_ch_o``, ``sp_st_id_o``, ``sp_st_inc_o``
     - a statistics increment of 1: ``NO_HEADER``, ``RESERVED``, ``OVERFLOW`` or ``LOCK_LOSS``
   * - ``sp_hdr_err_o``, ``sp_overflow_o``
     - interrupt causes, with the statistics increment
   * - ``sp_busy_o``
     - per channel, a burst open in the unit or at least four unfreed steps in its buffer

Streams between the front end and the back end
----------------------------------------------

.. list-table::
   :header-rows: 1

   * - stream
     - from, to
     - contents
   * - burst descriptor
     - ``rb_hdr`` to ``rb_dec``
     - channel, burst tag, first payload step (a multiple of 4) and message count, once per valid
       header
   * - ticket
     - ``rb_sbuf`` to ``rb_dec``
     - channel, tag and a final flag, once per chunk whose steps are all in the buffer
   * - abort
     - ``rb_hdr`` to ``rb_dec``
     - channel, tag and the step where the next burst starts, on a soft-buffer overflow
   * - free pointer
     - ``rb_dec`` to ``rb_hdr``
     - the first step of a channel that the decoder still needs
   * - burst information
     - ``rb_hdr`` to ``rb_par``
     - time, frequency, SNR, lock, header fields and burst sequence, at payload symbol 96
   * - message beats
     - ``rb_dec`` to ``rb_par``
     - 32 beats a message of eight decoded bits, their hard decisions and received flags, the
       killed mark and the last-message flag, with valid and ready; a one-beat abort marker when
       a burst ends early
   * - message item
     - ``rb_par`` to ``rb_rec``
     - one wide item a message with every record field, the killed mark and the last-message
       flag, with valid and ready

Each soft-buffer step is eight bits: the soft value of c0 in bits 3:0 and of c1 in bits 7:4, each
from −7 to +7, positive for a 0 bit, with 0 as an erasure. Four steps make a buffer word.

Decoder
-------

``rb_dec`` takes tickets into a burst-end queue (128 entries) and a fill queue (256 entries) and
issues the oldest undecoded chunk of the ticket's channel. A ticket only credits its burst with a
ready chunk when it arrives. A ticket at the head of its queue is discarded when its channel has
no ready chunk left, which happens when the channel's chunks were already issued by its other
tickets or its burst was aborted. Descriptors are held two deep per channel, so a lane must never
post a third while two are held. The 64-state ACS array takes one step a clock with modulo path
metrics, writes its decisions into even and odd survivor banks, and the traceback reads the other
bank at two steps a clock. Path metrics are 10 bits wide, saved per channel after step 256 of a
non-final chunk in a 64 × 640 RAM and restored for the next one. A non-final chunk takes 321
clocks in steady state (the budget is 328). The issue decision reads the channel enables one clock
late, so a chunk issued in the clock of a disable runs, and its message is discarded. The
scheduler is written for any channel count and proved at four channels (``formal/``).

**Order of service.** The scheduler issues at most one chunk or marker a clock. An accepted clock
is one in which the datapath takes both a chunk and a marker (``sc_chunk_ready_i`` and
``sc_marker_ready_i`` high). In normal traffic a due marker goes first, then the head of the
burst-end queue, and the fill queue only while the burst-end queue is empty. Markers are taken
round robin, starting after the channel of the last marker so taken.

Each queue counts the accepted clocks that its head has waited, from the clock in which the ticket
before it left. A head that has waited AGE = NCH + 5 accepted clocks (69 at 64 channels) goes
before every marker and before the other queue, and when both heads have waited that long the fill
head goes first. Without this rule, other channels that keep starting and ending or aborting bursts
could hold a fill ticket or a marker off for as long as they do, which can happen while the ring is
held full and the datapath accepts rarely.

A head ticket waits behind its channel's aborted oldest burst only while the channel's younger,
live burst may need it, which is while the channel has no more tickets waiting than that burst
has received. Such a head is held. A held head that has waited AGE makes its own channel's marker
go next, ahead of the round robin, whose pointer stays where it was. Any other head behind an
aborted burst is spare and is discarded at once.

**Wait bound.** In every accepted clock with work waiting, a ticket or a marker leaves. A fill
head leaves within AGE + 2 accepted clocks: AGE to age, at most one for its channel's marker and
one to leave. After its channel's marker the head cannot be held again. To hold it, the channel
must first abort its oldest burst while it has no younger one, and in that clock the head is spare
and leaves, because it goes first. A burst-end head leaves within AGE + 5: once aged, it can wait
for the fill head twice (its channel's marker, then the fill ticket) and for its own channel's
marker twice. The second time needs a spare ticket of its channel to leave the fill queue ahead of
it, which the fill queue does at most once before the burst-end head leaves.

A channel has at most Q = 4 tickets waiting (one per 256 steps of its soft buffer), so at most
(NCH − 1)·Q tickets are ahead of a ready chunk's first ticket in either queue, and the chunk waits
at most ((NCH − 1)·Q + 1)·(AGE + 5) − 1 accepted clocks without being issued.

A due marker waits for at most one pass of the round robin (NCH − 1 markers of other channels),
two accepted clocks of the fill head and three of the burst-end head, so at most NCH + 4 accepted
clocks. AGE is longer than that, so neither queue ages twice during a marker's wait. The bounds do
not depend on how often other channels post descriptors or tickets, nor on how often they abort.

.. list-table::
   :header-rows: 1

   * - accepted clocks without issue, at most
     - 4 channels
     - 64 channels
   * - ready chunk
     - 181
     - 18,721
   * - due marker
     - 8
     - 68

The chunk bound lets every ticket ahead age in turn, which needs the other channels to keep the
markers or the burst-end queue busy for the whole wait. In normal traffic a ready chunk waits for
the tickets ahead of it and for the markers and burst-end tickets that arrive meanwhile. The bound
in clocks depends on how often the datapath accepts, at least once every 328 clocks while it
decodes and its output is not held.

Parity, records and registers
-----------------------------

``rb_par`` checks each message with the programmable CRC engine, which folds the eight bits that
overflow its left-justified 32-bit register back with carry-less products of the generator, one
byte a clock for any degree from 8 to 32. It re-encodes the decoded bits to count channel bit
errors, keeps two bursts of burst information per channel, and runs the alarm windows.

The parity unit passes every message on, killed or not, and counts it in ``MESSAGES`` and its
alarm window by the channel's enable in the clock its CRC check completes. A killed message can
find no burst information, because the start of the new enable empties the channel's two slots,
and its information fields then read 0. A live message always finds its information.

**Liveness past the decoder.** ``rb_dec_out`` tests a message once, when it takes the chunk from
the head of the items in flight (``killed_now``, the item's killed flag or the channel's enable in
that clock). From the next clock on, the message carries a killed mark, which every clock with the
channel's enable low sets, until the records unit takes the item. An epoch is not enough here,
because a disable and an enable can complete within three clocks of each other while the message
sits in one stage, and the enable is then high again at every later test. A burst's final message
counts as emitted from the clock in which it passes the test. From then on the decoder sends no
abort marker for the burst, and a later disable is left to the records unit, which discards the
marked message and counts ``ABORTED``.

Each flop in the table below holds the disabled clocks up to the one before the present clock, and
the present clock is added as the message moves to the next flop. The mark of a message under
emission starts clear in the take clock, because the test saw the channel enabled then.

.. list-table::
   :header-rows: 1

   * - where the message is
     - mark
   * - ``rb_dec_out``, beats not yet issued
     - ``msg_killed_q``
   * - ``rb_dec_out``, hard-decision read
     - ``rd_killed_q``
   * - ``rb_dec_out``, two-beat output queue, also while ``dc_ready_i`` is low
     - ``oq_killed_q``, presented on ``dc_killed_o``
   * - ``rb_par``, input stage
     - ``in_killed_q``
   * - ``rb_par``, four item stages (CRC, re-encoding, information lookup)
     - ``stage_killed_q``
   * - ``rb_par``, two-item output queue
     - ``slot_killed_q``, in slots kept beside ``rb_fifo`` with the same pointer rules
   * - ``rb_par`` output
     - ``pa_killed_o``, with the present clock, 0 on an abort item

Only the last beat's mark reaches the item, but every beat carries the mark of its message.
``pa_killed_o`` adds the present clock through the enable of ``pa_ch_o``, so it can rise while the
item waits and never falls.

The last-message flag takes the path of the message index. ``rb_dec_out`` stores the final flag of
the chunk whose message it emits and sets ``dc_final_o`` on every beat of that message, and the
parity unit carries it to ``pa_final_o``. It is 0 on a marker beat and on an abort item.

``rb_rec`` decides admission at the first record of a burst and keeps the reservations, builds
each 64-byte record and writes it as one four-beat burst with up to four writes outstanding. The
producer index moves in slot order over records whose response was OKAY. A stop or an error
response marks every admitted burst dropped, so a burst that spans a ring restart never writes
outside a reservation. The channel count and the tag, message index and ring index widths are
parameters whose defaults are the block's values. The records proof instantiates ``rb_rec`` at two
channels and 4-bit ring indices, and the test plan's section on formal proofs lists what it
assumes of the parity unit and of the AXI4 subordinate.

``rb_reg`` holds the registers, increments the statistics counters through nine event ports and a
read-modify-write pipeline with forwarding into one 640-entry RAM, sweeps that RAM after reset,
and drives ``irq``.

A ring restart leaves ``rb_reg`` on ``rg_ring_start_o`` in the clock in which the enable write
completes, while ``RING_CTRL.ENABLE`` still reads 0. The edge that ends that clock sets the enable
and clears ``RING_CONS`` in ``rb_reg``, and in ``rb_rec`` it clears the producer index, the write
slot, the failure report, the stopped flag and the admission stage's own copy of ``RING_CONS``.
From the next clock every reader sees the restarted ring: the APB read path, which takes its data
in the setup clock of the next access, the free-space test of a first record, the address of the
first write and ``STATUS``. The address of the write is decoded in its setup clock, and the
start in the access phase leaves out the counter handshake, because no register outside the
counters waits once the sweep is over. This keeps the path from the APB inputs to
``rg_ring_start_o`` short in a block laid out alone.

Statistics events
~~~~~~~~~~~~~~~~~

Each port posts at most one event a clock and has no ready signal, so the register block must
take every event that the units can produce. A port keeps its events either in a 4-entry FIFO or
in one sum per channel and counter. A round-robin arbiter moves up to two events a clock from
the ports into a 32-entry increment queue, and the queue gives one increment a clock to the
counter RAM (one read and one write a clock). A counter read or clear waits until no event
waits, or for 63 clocks, and then takes the RAM for one clock in place of an increment, so the
RAM takes at least 63 increments in 64 clocks while events wait.

.. list-table:: Statistics ports
   :header-rows: 1

   * - port
     - counters
     - peak and spacing
     - storage
   * - 0, 2: detector of lane 0, 1
     - ``DETECTED``
     - one a clock, each channel at most once in 32 symbols
     - 1-bit sum per channel
   * - 1, 3: header of lane 0, 1
     - ``NO_HEADER``, ``RESERVED``, ``OVERFLOW``, ``LOCK_LOSS``
     - one a clock, each counter of a channel at most once a burst
     - 1-bit sum per channel and counter
   * - 4: decoder
     - ``ABORTED``
     - one a clock, each channel at most once a burst, after a varying wait in the decoder
     - 4-bit sum per channel, which also takes the records port's ``ABORTED``
   * - 5, 6, 7: parity
     - ``MESSAGES``, ``CRC_FAIL``, ``BIT_ERRORS``
     - one a message, at least 32 clocks apart
     - FIFO
   * - 8: records
     - ``DROPPED`` and ``ABORTED`` (up to 7 an event)
     - one a clock, up to 128 in a row at a ring stop
     - 8-bit sum per channel for ``DROPPED``, the decoder port's sums for ``ABORTED``

A channel's symbols are at least 64 clocks apart, and its detector stays gated from a detection
until the header's result 32 symbols later, so a lane port posts one counter of one channel at
most once in 2,048 clocks. A 1-bit sum therefore never overflows if every waiting event is
counted within 2,048 clocks. The decoder's abort markers of one channel can leave close together
after a long wait, but the channel has at most two bursts in the decoder, so its 4-bit sum holds
them. The records port's ``ABORTED`` events are added into the same sums in the clock they arrive,
beside the decoder's, so that counter needs no second sum. The records unit keeps a channel's
``ABORTED`` in a 3-bit count until it posts it, and holds at most three last records of a channel
(the ring stage and two queue entries), so a sum takes at most 2 from the decoder and 7 from the
records port before it is picked. In any 2,048 clocks the lanes post at most 320 events (one for
each channel and counter), the decoder port 64, the parity ports 192 and the records port 192 (two
stops and one cut last record per channel), 768 in all. Because the RAM takes at least 63 of them
in 64 clocks, the ports and the queue are empty again within about 780 clocks of any event. The register checker asserts that they empty within 1,024 clocks
(``a_busy_bound``), and that no event meets a full FIFO or a sum that cannot take it
(``a_port_room``). A waiting parity port is granted within nine grants, about ten clocks, which
is shorter than the 32 clocks between its events, so its FIFO holds at most one.

A summing port picks the lowest channel with a nonzero sum and its lowest counter, pushes the sum
into a two-entry FIFO in front of the arbiter and clears it in the same clock. An event that
arrives in that clock starts a new sum. The port picks only while that FIFO is not full, so the
pick (a 64-way and a 16-way priority encoder) and the clear never wait for a grant, and the port
still delivers one event a clock.

Disable in the records path
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each message from the parity unit carries a killed mark (``pa_killed_i``), set when its channel's
enable was low in at least one clock since the decoder's liveness test of the message, the present
clock included. The ring stage discards a message that arrives marked or whose channel is disabled
in any clock while it waits there. The record queue discards an entry whose channel is disabled in
any clock while it waits, the clock of its launch included. A record lost for a disable is
therefore never written, even when the channel is enabled again before the record moves. A record
is launched in the clock before its write address is first presented. A ``CH_CTRL`` write that
completes in clock A lowers the enable from A + 1, so the last launch of the old enable is in A
and its write address is first presented in A + 1.

A record discarded for a disable at the ring stage returns all that its burst still holds of its
reservation, and the burst takes no further record. An entry discarded from the queue returns its
own slot. When the discarded record is its burst's last, the records unit counts ``ABORTED`` once
for the channel, because the decoder sends no abort marker once a burst's last message has left
it. The last-message flag (``pa_final_i``) is set by the decoder from the final flag of the
message's chunk (``dc_final_o``) and travels with the message, because the count field cannot be
trusted for a killed message. A start that empties the burst information of a message still in
the parity unit leaves its count at 0, and such a message settles its burst only if it is the
burst's last. A burst whose later messages are still in the decoder
gets the decoder's abort marker instead, which returns the rest of the reservation and is counted
by the decoder alone. The table gives the outcome for each case.

.. list-table:: Bursts cut by a disable in the records path
   :header-rows: 1

   * - case
     - records written
     - reservation
     - ``ABORTED`` from the records unit
     - ``DROPPED``
   * - one-message burst discarded at the ring stage
     - none
     - none taken
     - 1
     - 0
   * - first message discarded, the rest discarded behind it
     - none
     - none taken
     - 1, at the last message
     - 0
   * - first message discarded, the rest still in the decoder
     - none
     - none taken
     - 0, the decoder's marker counts it
     - 0
   * - admitted burst, a later message discarded at the ring stage
     - the records before it
     - the rest returned there
     - 1 if that message or a later one is the last
     - 0
   * - burst refused at admission, last message discarded
     - none
     - none taken
     - 1
     - 1, at the refusal
   * - queue entry discarded
     - the records before it
     - its slot returned
     - 1 if it is the last
     - 0
   * - stop or error response with a discarded last record in the queue
     - the writes already issued
     - cleared by the stop
     - 1
     - 0 or 1, as the stop finds the entry
   * - abort marker after a discarded message
     - the records before it
     - nothing left to return
     - 0
     - 0

A burst whose last record is discarded after a stop has counted it as dropped counts in both
counters, which the specification allows for a disable shortly before a stop.
