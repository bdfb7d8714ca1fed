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
inside the wrapper, and a larger one is tiled onto the platform's ``fakeram7`` and
``fakeregfile`` macros. No unit uses a RAM's read-during-write result.

Front end
---------

Every front-end unit is a fixed-latency pipeline that advances every clock and carries at most
one item a clock, with no backpressure. An item names its lane-local channel (5 bits) and the
channel's epoch. The per-channel state of a unit sits in a context RAM, read at one stage and
written back at a later one, less than 32 clocks apart. The ingest unit admits two samples of one
channel at least 32 clocks apart by holding ``tready`` low, so every channel's feedback loops
close before its next sample. Round-robin order never stalls.

Each unit keeps a per-channel flag that is set when the channel is enabled. At the channel's next
context read the unit then uses initial values instead of the RAM contents. Disabling a channel
increments its epoch, and items of the old epoch are dropped at the next context read. Events
between units (the timing seed, the carrier seed and the detector re-arm) wait in per-channel
mailboxes in flops and are taken at the channel's next context read. A post in the same clock as
a take is kept for the next visit, so each event is applied exactly once.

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
       loop; seed moves at a pair boundary
   * - ``rb_det``
     - 63-sample history of each phase at five bits a rail, four 16-symbol segment sums,
       differential sum, window and segment powers, peak pick, one CORDIC slot per output so
       that seeds leave 24 clocks after the pick window closes
   * - ``rb_car``
     - 12-pair delay line, seed mailbox, sample choice around the timing move, Costas loop with a
       1,024-point sine table, lock detector, moments of the header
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

Timing
~~~~~~

Detector
~~~~~~~~

The detector takes one matched-filter output a clock from the timing unit, each labelled with its
lane-local channel, epoch, phase (0 on-time, 1 mid), 16-bit symbol index and seed parity
``tseq``, with I and Q as s12.0. An output whose channel is disabled or whose epoch is not the
channel's current one is dropped on entry, and again at the peak pick's context read and its
decision, so a disable never lets an old item change the channel's state.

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
   symbols) into a per-channel mailbox, taken at the channel's next context read in any state.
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

Header and soft path
~~~~~~~~~~~~~~~~~~~~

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
     - time, frequency, SNR, lock, header fields and burst sequence, at the first payload symbol
   * - message beats
     - ``rb_dec`` to ``rb_par``
     - 32 beats a message of eight decoded bits, their hard decisions and received flags, with
       valid and ready; a one-beat abort marker when a burst ends early
   * - message item
     - ``rb_par`` to ``rb_rec``
     - one wide item a message with every record field, with valid and ready

Each soft-buffer step is eight bits: the soft value of c0 in bits 3:0 and of c1 in bits 7:4, each
from −7 to +7, positive for a 0 bit, with 0 as an erasure. Four steps make a buffer word.

Decoder
-------

``rb_dec`` takes tickets into a burst-end queue (128 entries) and a fill queue (256 entries),
burst-end first, and issues the oldest undecoded chunk of the ticket's channel. A ticket only
credits its burst with a ready chunk when it arrives. A ticket at the head of its queue is
discarded when its channel has no ready chunk left, which happens when the channel's chunks were
already issued by its other tickets or its burst was aborted. Descriptors are held two deep per
channel, so a lane must never post a third while two are held. The 64-state ACS array takes one step a clock with modulo path metrics,
writes its decisions into even and odd survivor banks, and the traceback reads the other bank at
two steps a clock. Path metrics are 10 bits wide, saved per channel after step 256 of a non-final chunk in a 64 × 640
RAM and restored for the next one. A non-final chunk takes 321 clocks in steady state (the budget
is 328). The issue decision reads the channel enables one clock late, so a chunk issued in the
clock of a disable runs, and its message is discarded. The scheduler is written for any channel count and proved at four
channels (``formal/``).

Parity, records and registers
-----------------------------

``rb_par`` checks each message with the programmable CRC engine, which folds the eight bits that
overflow its left-justified 32-bit register back with carry-less products of the generator, one
byte a clock for any degree from 8 to 32. It re-encodes the decoded bits to count channel bit
errors, keeps two bursts of burst information per channel, and runs the alarm windows.

``rb_rec`` decides admission at the first record of a burst and keeps the reservations, builds
each 64-byte record and writes it as one four-beat burst with up to four writes outstanding. The
producer index moves in slot order over records whose response was OKAY. A stop or an error
response marks every admitted burst dropped, so a burst that spans a ring restart never writes
outside a reservation.

``rb_reg`` holds the registers, increments the statistics counters through per-port queues and a
read-modify-write pipeline with forwarding into one 640-entry RAM, sweeps that RAM after reset,
and drives ``irq``.
