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
     - RAM wrappers and the reset synchronizer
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
       differential sum and window power, peak pick, one CORDIC slot per output so that seeds
       leave 24 clocks after the pick window closes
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
