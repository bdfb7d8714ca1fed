Runner-BDM verification
=======================

The block is verified against its interface specification by a module-based SystemVerilog
testbench and a Python reference model. The model, written from the specification, generates each
top-level case: the register setup, the two lane streams and the list of expected records. The
testbench plays the case into the block, reads the descriptor ring as software would and checks
every record. The hardest units also have testbenches of their own.

Testbench
---------

The top module is ``rb_tb`` in ``dv/tb/rb_tb.sv``. It holds the block, one model for each port and
the record checker.

.. list-table::
   :header-rows: 1

   * - module
     - role
   * - ``rb_axis_src`` (one per lane)
     - plays ``lane0.txt`` or ``lane1.txt``: presents each line in turn, holds a sample until
       ``tready``, drives ``tvalid`` low for a ``-`` line, optionally inserts random idle clocks,
       and records the clock at which each line was accepted
   * - ``rb_apb_master``
     - write, read, poll and check tasks, a write followed by a read with no idle clock between
       them, and the interpreter for ``setup.txt`` and ``final.txt``
   * - ``rb_axi_mem``
     - AXI4 write subordinate with random ``awready`` and ``wready``, a settable write response
       latency, an error response on chosen writes, write responses held until the testbench
       releases each on a chosen clock, and reset with the block
   * - ``rb_ring_chk``
     - reads ``expected.txt`` and checks every record read from the ring
   * - ``rb_tb_pkg``
     - file parsing, the specification's CRC and the record layout

A run goes as follows. The testbench reads the case and stops with a failure if any file is
missing or holds a line it cannot parse. It holds ``rst_n`` low for 20 clocks, releases it between
clock edges and starts ``setup.txt`` in the first clock after the release. It then starts both
lanes in the same clock. While they play, a software loop reads ``RING_PROD`` every 200 clocks,
checks the records in the slots from its consumer index up to ``RING_PROD`` and writes
``RING_CONS``. After the lanes end it waits ``tail_clocks``, drains the ring once more, runs
``final.txt`` if the case has one, and reports. With ``actions.txt`` it also runs timed actions
while the lanes play (see below). The run passes only if no check failed, and prints
``PASS rb_tb <case>`` as its last line. A failed check does not stop the run: every one is
counted and printed with its channel, burst sequence number, message index, the field or check,
the expected value and the value seen. The run goes on to its normal end, prints the failed
checks by kind and the errors of each testbench part, and ends with ``$fatal`` and the error
count. Only the watchdog, a failed assertion of a bound checker (Verilator stops at the first),
a case that cannot be loaded and a failed ``setup.txt`` end the run early, so a hung block still
ends at the watchdog.

``station_time`` counts clocks from a start value taken from the seed, so every record's time can
be placed against the lane clocks.

Lane spacing
   Each lane model checks the spacing rule on every sample of its own lane's channels: a sample
   must not be accepted within 32 clocks of the previous sample of its channel, and ``tready``
   must not hold a sample whose spacing is already met when it is presented. In round-robin order
   the lanes are therefore never held. Samples tagged with the other lane's channels are left out.

Plusargs
   ``+case=<folder>`` (required) and ``+seed=N`` (default 1). ``+gaps``, ``+backpressure``,
   ``+b_latency``, ``+b_jitter``, ``+axi_error`` and ``+watchdog`` override the case parameters
   of the same names, and ``+max_errors=N`` stops the run after that many errors (by default
   there is no limit).

Random state
   Verilator builds with ``--x-assign unique --x-initial unique`` and runs with
   ``+verilator+rand+reset+2 +verilator+seed+N``, so every register that reset does not set starts
   at a random value. The simulator run starts every variable unknown. The lane gaps, the ready
   signals of the memory and the write response latency come from generators seeded by ``+seed``.

Watchdog
   A run that has not ended after the ``watchdog_clocks`` parameter (by default one million clocks
   plus 32 per lane line plus ``tail_clocks``, because the spacing rule can hold each line up to
   32 clocks in an order other than round-robin) fails. A lane sample that is not accepted within
   20,000 clocks, an APB transfer without ``pready`` within 5,000 clocks and a poll that does not
   match within 500,000 clocks are errors.

Checks on every record
----------------------

The record layout is the one of the interface specification (section Records). For every record
that software reads from the ring, the checker confirms that:

- a write to the slot completed with OKAY before ``RING_PROD`` covered it;
- the record sequence number is one more than that of the previous record, starting at 0 after
  reset;
- the check value V equals the CRC of the message computed with the settings that ``setup.txt``
  wrote (the register reset values where it wrote none), and its upper bits are zero;
- the CRC pass bit is set exactly when the message's CRC field equals V;
- bytes 60 to 63 and bits 31:18 of the information word are zero, and the rate is not reserved;
- the message index is below the count, the records of one burst carry indices 0 to N − 1 in
  order with the same count, rate, spare bit and station time, a channel's burst sequence numbers
  increase, and every burst has exactly N records;
- the station time lies between the start of the lanes and the write response.

Model fields
   The model also writes ``fields.txt`` beside ``expected.txt``, with the fields that the
   message bits do not give for each expected record. Every matched record is compared with them:

   .. list-table::
      :header-rows: 1

      * - field
        - expected value
        - allowed difference
      * - SNR
        - 0x1400 on a noiseless channel. In a case with ``snr_per_record``, the floating-point
          receiver's estimate on the same input samples, by the formula of the interface
          specification (section Receiver parameters, SNR estimate) over the first 96 payload
          symbols and the last n header symbols
        - none on a noiseless channel; otherwise from the lowest to the highest estimate for n
          from 0 to 32, widened by the tolerance of that section, because the specification
          leaves n to the block's own seed latency
      * - coarse frequency
        - the burst's true carrier offset in cycles per symbol of its own clock
        - the tolerance of the interface specification (section Records) for a noiseless
          channel, and its tolerance at Es/N0 10 dB for a channel at 10 dB or more
      * - lock
        - the lock rule applied by the floating-point receiver at the first payload symbol
        - none
      * - alarm
        - the alarm windows applied to the CRC results of the channel's expected messages,
          counted from its first message after the enable, with its ``CH_ALARM`` threshold and
          window
        - none
      * - channel bit errors
        - 0 on a noiseless channel
        - none
      * - station time
        - the clock at which the first sample after the centre of the UW's last symbol was
          accepted
        - the latch window of section Records at the burst's symbol rate; in an order other
          than round robin, one lane period more for each of the channel's samples in the
          window, because each can be held that long

   A field that the model cannot predict for a record is written as ``?reason``. The checker
   counts it, and the run prints for every field the records compared and, by reason, the
   records left out. It also prints one line per burst with the SNR, frequency and lock of its
   first record beside the model's values and the measured station time delay, which the
   ``perf-snr`` run reads.

   .. list-table::
      :header-rows: 1

      * - reason
        - fields
        - why the model has no value
      * - ``channel_reconfigured``
        - SNR, lock
        - one floating-point receiver cannot follow a channel whose symbol rate changes
      * - ``model_missed_burst``
        - SNR, lock
        - the floating-point receiver declared no burst with an accepted header within 3
          symbols of the sent UW
      * - ``near_lock_threshold``
        - lock
        - the receiver's ratio a/b at the first payload symbol lies within a factor of 2 of the
          threshold, where the block's fixed-point detector may decide either way
      * - ``noise_may_fail_crc``
        - alarm
        - in a case matched by message, noise can fail a CRC that the model does not know of;
          with a threshold of at least the window the alarm is predicted clear
      * - ``burst_may_be_cut``
        - alarm
        - after a burst that an overflow or a disable can cut, the messages checked are not
          known
      * - ``alarm_across_enables``, ``alarm_written_in_run``
        - alarm
        - the specification does not say whether an enable clears the alarm bit, and a timed
          register write changes the alarm settings or clears the bit
      * - ``noise``
        - channel bit errors
        - the count depends on the block's own soft values and erasures
      * - ``front_end_differs``
        - SNR
        - a noisy channel in a case without ``snr_per_record``. The stated tolerance holds
          against the block's own matched-filter outputs, which the ports do not show, and the
          floating-point receiver's outputs differ from them (AGC law, anti-alias filter, timing
          loop). At 10 dB their difference has a standard deviation of 0.27 dB, and 5 of 40
          bursts of ``perf-snr`` fall outside the per-record range, so ``perf-snr`` checks the
          mean instead
      * - ``agc_after_silence``
        - SNR
        - a noisy burst follows 256 or more input samples of exactly zero; the floating-point
          AGC settles about three times faster than the block's, so the two see a different
          amplitude drift over the estimate's symbols
      * - ``below_10db``
        - frequency
        - the specification bounds the frequency per burst only without noise and at Es/N0
          10 dB or more
      * - ``lane_gaps``
        - station time
        - random idle clocks on the lanes, which the latch window does not cover
      * - ``model_gave_no_estimate``, ``model_has_no_payload``, ``message_not_modelled``
        - SNR, lock, alarm
        - the receiver accepted the header but gave no SNR estimate or lock ratio, or the
          message has no place in the alarm count. A top-level case whose log counts any of
          them fails, in ``make test`` and ``make load`` (``TOP_NEVER_UNPREDICTED`` in the
          Makefile)

Lock at thresholds near 1
   A noiseless burst holds lock at ``LOCK_THR`` 0xFFFF only while its derotated Q' stays below
   about 2.8 LSBs rms at an I' of 1,023, because that threshold lets a/b fall no more than 2^−16
   below one. The derotation through the 1,024-point phase table leaves about 3 LSBs, so such a
   burst falls out of lock after nearly every payload symbol and counts in ``LOCK_LOSS``. The
   floating-point receiver does not follow this rounding, and its ratio lies about 10^−7 below 1.
   The top-level cases therefore check a lock bit or ``LOCK_LOSS`` only where the receiver's
   shortfall 1 − a/b, with a whole table step of phase error added, lies a factor of 4 away from
   1 − ``LOCK_THR``/65536. ``register_sweep`` runs its bursts at 0xF800 and writes 0xFFFF only as
   a register check. Thresholds closer to 1 are compared bit for bit only in the lane testbench
   (``lane_lock`` and ``lane_lock_edge``), on lane 0.

SNR of noisy bursts
   The specification bounds the SNR field only against the block's own derotated outputs and
   leaves K anywhere from 96 to 128. The ports show neither, and the specification fixes the front
   end ahead of them only in part (the anti-alias filter by its length and band edges, the
   interpolator and the matched filter's coefficients not at all). It states no bound of the field
   against the true Es/N0 or against an ideal receiver, so no per-record tolerance follows from
   it. Outside ``perf-snr`` the checker leaves out the SNR of every noisy burst, and ``perf-snr``
   checks the mean of each point. On noisy bursts the field is compared bit for bit only in the
   lane testbench (``lane_noise``), against the bit-true model of the design guide's lane
   arithmetic.

When ``exact`` is 1, each record must also equal the next expected record of its channel in every
field of ``expected.txt``: burst sequence number, index, count, rate, spare bit, all 256 message
bits and CRC pass. A record of a channel with no expected record left is an error, and every
expected record must have arrived by the end. When ``exact`` is 0, a record is matched to an
expected record of its channel by its message bits, and the run reports how many expected messages
were found.

Latency
   For every matched record the checker takes the clock at which its burst's ``last_line`` sample
   was accepted and the clock of the record's write response. A record written before that sample
   was accepted is an error, and so is a latency above ``latency_us`` (at 360 MHz). The run prints
   the worst latency with its channel and burst. The station time of a matched record must not be
   later than its ``last_line`` sample.

The memory model also checks each write as it arrives: the address is a slot of the programmed
ring and the next slot after the previous write, the slot does not hold a record that software has
not read, the write has four beats with all strobes set, and after an error response no new write
address is presented. The slot order starts again at reset and at a ring restart by software.

Bursts that may be missing
   An expected burst is required, all or none, or a prefix (column ``presence`` of
   ``expected.txt``). The model marks a burst all or none when its first record can meet a full
   ring, and a prefix when a disable, a stop, an error response or a soft-buffer overflow can cut
   it. In exact mode the checker passes over such a burst when the next record of its channel
   belongs to a later burst. A burst that is all or none must not end early, and the records of a
   prefix burst must be its first records in order, bit-exact. A burst that delivered fewer than
   all its records is called incomplete. With ``incomplete_counters`` the testbench reads the
   named statistics counters of every channel at the end and requires each to equal the number
   of the channel's incomplete bursts, and requires the matching interrupt cause (``DROP`` for
   ``DROPPED``, ``OVERFLOW`` for ``OVERFLOW``) to be set exactly when some burst is incomplete.
   ``min_incomplete`` makes sure that the event the case is about did take place.

Enables
   A channel's records of a later enable (column ``enable``) start again at burst sequence
   number 0. The action ``E`` ends the current enable of a channel in the checker: it drains the
   ring first, and every record of the old enable that is still expected must be optional. A
   record of the old enable that appears later does not match the new enable's records and is an
   error.

Cuts timed at the ports
   The action ``C`` disables a channel so that its ``CH_CTRL`` write completes a set number of
   clocks before the clock in which one of its records would be presented, and can enable the
   channel again by a second write. The model does not predict clocks, so a case with cuts runs
   twice with ``calibrate 1``. The first pass plays the case without its cuts and keeps, for
   every record, the clock in which its write address or its first data beat was first valid,
   counted from the start of the lanes. The block and the memory are then reset, and the second
   pass runs the case with the cuts. Each cut is timed from the latest record, of a channel
   without a cut, that the calibration pass presented at least 64 clocks before the planned
   write, by the spacing that pass measured between the two records. Where no record came that
   early, the cut is timed from the start of the lanes. The cut takes the APB port from the
   software loop 40 clocks ahead and starts its write two clocks before the planned completion.
   A write that completes in another clock is an error, and so is an enable write that completes
   at another distance from the disable. The second write follows the first without an idle
   clock when it must complete two clocks after it.

   The testbench prints, for every record of a cut channel, the clock in which it was presented
   and its distance from the disable. After the enable, a record that carries one of the old
   enable's expected messages and is presented after the clock in which the enable write
   completed is an error, whatever its other fields. A cut burst is a prefix burst, and the case
   names ``ABORTED`` in ``incomplete_counters``, so that the counter must be 1 exactly where the
   burst lost a record. A case with cuts requires that no write is pending at the memory when its
   final checks start. Its ``final.txt`` then disables every channel of the case, polls
   ``DRAINED_LO`` and ``DRAINED_HI`` until every bit is set, and reads the counters and
   ``RING_RSVD``, which must be 0.

Error response and reset in traffic
-----------------------------------

With ``axi_error N`` the write response of the N-th write after reset (from 0) is SLVERR. The
records before it are checked as usual, so each channel's records must be the first of its expected
list, in order. At the end the checker reads ``STATUS``, ``RING_PROD``, ``RING_FAIL`` and
``AXI_ERR`` and requires ``RING_STOPPED`` and ``RING_IDLE`` set, ``RING_PROD`` and
``RING_FAIL.SLOT`` at the failed slot, ``RING_FAIL.LATER`` equal to the number of later writes
that the memory answered with OKAY, and one error counted. A list of write numbers, separated by
commas, gives an error response in each of several rings. The restart after each one makes the
same checks once the ring has stopped, and ``AXI_ERR`` must count every error so far.

With ``axi_error N`` and a restart action ``S`` the checks above are made when the ring has
stopped, before the restart, and the checker is strict again afterwards: bursts cut by the stop
must be prefix bursts, and none of their records may appear after the restart. The record
sequence numbers go on from the number of writes issued, as the interface specification defines.

Restart
   The action ``S`` stops the software loop, waits for ``STATUS.RING_STOPPED`` if an error was
   injected, clears ``RING_CTRL.ENABLE``, polls ``STATUS.RING_IDLE``, reads the last published
   records, checks ``RING_RSVD`` is 0, reprograms ``RING_BASE`` and ``RING_SIZE``, enables the
   ring, and checks that ``RING_PROD``, ``RING_CONS`` and ``RING_FAIL`` read 0 and
   ``STATUS.RING_STOPPED`` is clear.

Restart read back at once
   ``S <register> <filler>`` first waits until a write of channel ``filler`` has completed in the
   ring, and checks the error stop if that ring had an error response. The register
   (``RING_PROD``, ``RING_CONS``, ``RING_FAIL`` or ``STATUS``, by address) must not read its
   cleared value before the restart (for ``STATUS``, ``RING_STOPPED`` must be set). Its read then
   has its setup phase in the clock right after the enable write completes and must return the
   cleared value. The checks of ``S`` follow.

   ``S <register> <filler> <probe> <offset>`` also places the enable write against the next
   record of channel ``probe``. That record is expected on AW at the clock in which its last lane
   line was accepted plus the latency, from last line to address handshake, of the last record
   matched. The enable write is timed by the write just before it and completes ``offset`` clocks
   before that clock. At the end the testbench prints for each probe the clocks from the enable
   write to its expected address and whether it was written. A written probe must have its
   address accepted at exactly the expected clock, or the placement is not known. The probes must
   then split at one number of clocks: a record due fewer clocks after the enable write is
   dropped, because it met the ring while it was still disabled, and every other record is
   written, in slot 0. Where a probe may be missing, one must be dropped and another, due one
   clock later, written, so that the placements reach the first clock in which the restarted
   ring admits a record.

With ``reset_line L`` the case runs twice. The first pass stops both lanes when lane 0 has passed
line L, lets the software loop finish its last access and asserts ``rst_n`` between clock edges,
so that writes in progress are abandoned and the memory model is reset with the block. The second
pass starts again from the register setup in the first clock after the release and must produce
every expected record, with record sequence numbers from 0. In the first pass records are checked
as they arrive, but bursts cut by the reset are allowed.

With ``early_samples N`` both lanes present N samples of their disabled channels from the first
clock after every release of ``rst_n``, while ``setup.txt`` makes its first APB access in the same
clock. The first sample must be accepted within the 640 clocks of the statistics sweep, and the
samples are dropped because their channels are disabled.

With ``reset_busy 1`` the first pass does not stop the lanes before the reset. From lane 0 line L
the testbench stops the software loop, starts back-to-back APB reads of ``ID`` and asserts
``rst_n`` at the first falling clock edge where both lanes present a sample, at least one write
has its address accepted and no response yet, and an APB read is in its access phase. The read
is abandoned without an error. After the release the memory holds ``awready`` and ``wready`` high
until the first write has passed its address and last beat, so the first write of the restarted
ring is accepted in the clock it is presented. The first early lane sample must be accepted
within three clocks of the release, because the internal reset ends two clocks after ``rst_n``
rises and the spacing rule does not hold a channel's first sample.

Interrupts
----------

The action ``I`` checks the ``RECORDS`` cause against the ``irq`` pin at every clock edge. It
takes the APB port from the software loop, enables ``RECORDS`` alone, and makes the memory hold
every write response until the check releases it on a chosen edge. Publication therefore falls
on a known clock, and nothing else changes ``irq``. A record is published in the clock after its
write response handshake and sets ``RECORDS`` in the clock after that, and ``irq`` is an OR of
registers, so ``irq`` must first be high at the second clock edge after the handshake. A W1C
takes effect in the first clock after its access, so ``irq`` must be low at the first edge after
the access completes. The check measures both delays on a lone record and compares them with
these figures, then requires the measured figures on every later record and clear. A step that
needs two records close together first waits until the memory holds two responses. The steps are
these:

- count 3 without timer: ``irq`` low through two records and high from the third, and a record
  published while the cause is set does not count after the clear;
- count 0, which acts as 1;
- timer 200 with count 255: the timer has run its 200 clocks in the 200th clock after the first
  record's publication and sets ``RECORDS`` in the clock after that, as the count does, so
  ``irq`` must first be high exactly 202 edges after that record's handshake. A second record
  during the timer does not restart it, and nothing rises without a record after the clear;
- count 2 with a timer of 600: the count comes first;
- five W1C writes of ``RECORDS`` whose clear falls from two clocks before to two clocks after the
  clock in which a new record sets the cause. ``irq`` must dip, stay high or fall exactly as the
  two measured delays predict, ``IRQ_STATUS`` must read set where the record came at or after
  the clear, and at least one write must meet its record in the same clock.

The action ``M <causes>`` runs after the case's last event. It clears ``RECORDS``, requires
``IRQ_STATUS`` to equal the causes that the model expects (``HEADER`` for a reserved or failed
header, ``LANE`` for a sample of the other lane, ``ALARM`` for a channel whose CRC failures
exceed its threshold within a window), and writes all 128 values of ``IRQ_ENABLE``, requiring
``irq`` to equal the OR of the enabled causes from four clocks after each write. Each set cause
is then cleared alone and must be the only bit that changes.

CRC settings
------------

The action ``K`` drains the ring with the CRC settings in force, then takes the CRC registers
written so far as the settings of later records. The model writes ``K``, the four CRC registers
and ``K`` again at each change, and refuses a case in which a burst of the old settings could
still be in flight (its last sample less than ``crc_quiet_us``, by default 20 µs, before the
change) or a burst of the new settings starts before it. With ``check_values`` the model also
writes ``check_values.txt``, one line per expected record (channel, enable, burst sequence
number, index and V in hex), with V from a division over GF(2) by galois and, at the CRC-32
settings, also from zlib's ``crc32``. Each record's V must equal it, its pass bit must equal the
comparison of its CRC field with it, and every listed record must be compared.

Port checkers
-------------

The checkers in ``dv/sva`` are bound to ``rb_top`` in ``dv/sva/rb_port_bind.sv`` and use only its
port names. They run in every top-level test, and the same file binds them to the synthesized
netlist in ``make gate-top``. Unit checkers are bound in ``dv/sva/rb_bind.sv`` and listed in
``dv/sva/rb_sva.f``.

.. list-table::
   :header-rows: 1

   * - checker
     - assertions
   * - ``rb_axis_chk`` (each lane)
     - ``tvalid`` held and ``tdata`` and ``tuser`` stable until ``tready``; ``tready`` low while
       ``rst_n`` is low and in the two clocks after it rises; ``tready`` known outside reset
   * - ``rb_apb_chk``
     - access phase follows the setup phase; request stable until ``pready``; ``pready``,
       ``pslverr`` and read data known at completion; ``pready`` low in reset and its two release
       clocks, and no completion in the 640 clocks of the statistics sweep; ``irq`` low in reset
       and known outside it
   * - ``rb_axi_wr_chk``
     - write address and data stable until accepted; ``awlen`` 3, ``awsize`` 4, INCR, 64-byte
       aligned, ``awid`` 0, ``awcache`` 0011, ``awprot`` 0; all strobes set and ``wlast`` exactly
       on the fourth beat; at most four writes outstanding (a write counts from its address or
       its first beat, whichever comes first, until its response); no response without a write;
       valid signals and ``bready`` low in reset and its two release clocks; ``bready`` high
       from the third clock after the release

Case files
----------

Each top-level case is a JSON description in ``dv/tests/cases/<case>.json``. The Makefile writes
it into ``build/cases/<case>`` with ``python3 dv/model/rbgen.py``. Lines starting with ``#`` are
comments in ``setup.txt``, ``final.txt``, ``expected.txt`` and ``params.txt``. Every other line
must parse, or the run fails.

``setup.txt`` and ``final.txt``
   APB operations in order, one per line, numbers in hex: ``W <addr> <data>`` writes, ``P <addr>
   <mask> <value>`` reads until the read data AND mask equals value, ``R <addr> <mask> <value>``
   reads once and checks, ``D <clocks>`` (decimal) waits. ``RX <addr>`` reads and ``WX <addr>
   <data>`` writes an address outside the register map: the transfer must end with ``pslverr``,
   and the read must return zero. Any other transfer that ends with ``pslverr`` is an error.
   ``final.txt`` is optional and runs after the last ring drain.

``lane0.txt`` and ``lane1.txt``
   One line per channelizer slot: ``<channel> <I> <Q>`` in decimal, I and Q from −2048 to 2047,
   or ``-`` for a slot without ``tvalid``. Lines are numbered from 0, and ``-`` lines count.

``expected.txt``
   One line per expected record: ``<channel> <burst_seq> <index> <count> <rate> <spare> <message>
   <crc_pass> <last_line>``, optionally followed by ``<presence> <enable>``: presence 0 for a
   required burst, 1 for all or none, 2 for a prefix, and the number of the channel's enable
   from 0. Both default to 0. ``count`` is the message count N (1 to 8), so the record holds N − 1.
   ``message`` is the 256 message bits as 64 hex digits with the first bit in the most significant
   position. ``last_line`` is the line number, in the lane file of the channel, of the first sample
   after the centre of the burst's last symbol, and must hold a sample of that channel. An empty
   list is an error.

``actions.txt``
   Optional. One action per line, ``<line> <operation>``, in order of line: the action runs when
   lane 0 has passed that line. Actions of one line run in order; groups of different lines run
   concurrently. The operations are those of ``setup.txt`` and:

   .. list-table::
      :header-rows: 1

      * - operation
        - action
      * - ``E <channel>``
        - wait 64 clocks, drain the ring and end the channel's current enable in the checker
      * - ``S``
        - restart the ring as software must (see Restart)
      * - ``S <register> <filler>``
        - restart after a write of the channel, with the register read right after the enable
          write (see Restart read back at once)
      * - ``S <register> <filler> <probe> <offset>``
        - the same, with the enable write placed ``offset`` clocks before the probe channel's
          next record is expected on AW
      * - ``H <clocks>``
        - software stops advancing ``RING_CONS`` for that many clocks; meanwhile it reads
          ``RING_PROD`` and ``RING_RSVD`` to measure how long the ring has no room for the
          case's largest burst
      * - ``A <clocks>``
        - the memory holds ``awready`` and ``wready`` low for that many clocks
      * - ``I``
        - check the ``RECORDS`` cause clock by clock (see Interrupts)
      * - ``M <causes>``
        - check ``IRQ_STATUS`` against the causes in hex and ``irq`` against every enable mask
      * - ``K``
        - drain the ring, then check later records with the CRC registers written so far
      * - ``C <channel> <burst> <index> <before> [<after>]``
        - clear the channel's ``CH_CTRL`` so that the write completes ``before`` clocks (decimal,
          negative for after) ahead of the clock in which the record of that burst sequence
          number and index would be presented, and with ``after`` (2 to 15) set it again by a
          write that completes that many clocks after the disable (see Cuts timed at the ports)

``check_values.txt``
   Optional. One line per expected record: ``<channel> <enable> <burst_seq> <index> <V>``, V in
   hex from the model's division over GF(2).

``fields.txt``
   One line per line of ``expected.txt``, in the same order: ``<channel> <enable> <burst_seq>
   <index> <snr> <snr_low> <snr_high> <frequency> <frequency_tolerance> <lock> <alarm>
   <bit_errors> <uw_line> <time_low> <time_high>``. The first four must repeat the expected
   record's. SNR and frequency are in record units, and the SNR field must lie from
   ``snr_low`` to ``snr_high``, where ``snr`` is the model's estimate over the header symbols
   after its own seed. ``uw_line`` is the lane line of the first sample after the centre of the
   burst's last UW symbol, and the station time, counted in clocks, must lie from ``time_low``
   to ``time_high`` clocks after that sample was accepted. A value may be
   ``?reason`` where the model has none (see Model fields). A missing file, a line that does not
   parse or a line that does not follow ``expected.txt`` fails the run.

``records_ch<c>.txt``
   Written by the testbench with ``dump_channel c``: every record of the channel read from the
   ring, with every field except the record sequence number, and the station time counted from
   the start of the lanes.

``params.txt``
   ``key value`` lines. A key that is not in this table, or given twice, is an error.

   .. list-table::
      :header-rows: 1

      * - key
        - value
        - required
      * - ``exact``
        - 1: exactly the expected records, bit-exact, in per-channel order; 0: records matched by
          message
        - yes
      * - ``backpressure``
        - percentage of clocks with ``awready`` low, and separately with ``wready`` low (0 to 99)
        - yes
      * - ``latency_us``
        - latency limit in microseconds, above 0
        - yes
      * - ``ring_base``
        - ring base address in hex, 64-byte aligned; ``setup.txt`` must program the same
        - yes
      * - ``ring_size``
        - ring size in slots; ``setup.txt`` must program the same
        - yes
      * - ``tail_clocks``
        - clocks to run after the lane files end
        - yes
      * - ``records``
        - number of lines in ``expected.txt``, checked when present
        - no
      * - ``seed``
        - the generator's seed, printed only
        - no
      * - ``gaps``
        - percentage of random idle clocks before each lane line (0 to 90), default 0
        - no
      * - ``b_latency``, ``b_jitter``
        - write response latency in clocks after the last beat, plus a random 0 to ``b_jitter``;
          defaults 2 and 6
        - no
      * - ``axi_error``
        - numbers of the writes, from 0 after reset and separated by commas, that get an SLVERR
          response
        - no
      * - ``reset_line``
        - lane 0 line at which the block is reset in traffic, then the case runs again
        - no
      * - ``min_found``
        - the lowest percentage of expected messages that must be found, above 0
        - with ``exact 0``
      * - ``poll_clocks``
        - clocks between two reads of ``RING_PROD``, default 200
        - no
      * - ``watchdog_clocks``
        - run limit in clocks
        - no
      * - ``incomplete_counters``
        - statistics counter numbers, separated by commas, that must equal each channel's number
          of incomplete bursts at the end
        - no
      * - ``min_incomplete``
        - the lowest number of incomplete bursts
        - no
      * - ``min_full_clocks``
        - the fewest clocks for which the ring must have had no room during an ``H`` action
        - no
      * - ``early_samples``
        - samples presented on each lane from the first clock after reset
        - no
      * - ``dump_channel``
        - channel whose records are written to ``records_ch<c>.txt``
        - no
      * - ``reset_busy``
        - 1: the reset of ``reset_line`` falls in a clock where every port is busy
        - no
      * - ``calibrate``
        - 1: run the case once without its ``C`` actions to time them, reset, and run it again
          with them; not with ``reset_line``
        - no

Lane testbench
--------------

The lane testbench checks the front end bit by bit. Its top module ``rb_lane_tb``
(``dv/tb/lane``) holds one ``rb_lane`` of lane 0 with its context RAMs and soft buffers, the
sample source ``rb_axis_src``, a model of the register block and ``rb_lane_dec``, a model of the
decoder's side of the lane. Monitors bound to each unit by module name write every item that
crosses a unit boundary to a text file, one item a line with its clock. After the run,
``dv/model/lanecmp.py`` feeds the bit-true model of the lane (``dv/model/bittrue.py``, written
from the section "Lane arithmetic" of the design guide and from the interface specification)
and compares, item by item and bit by bit, every boundary it models.

.. list-table::
   :header-rows: 1

   * - module
     - role
   * - ``rb_axis_src``
     - plays ``lane0.txt`` as in the top-level testbench, with the lane spacing checks
   * - register model
     - drives the configuration inputs from the register writes of ``setup.txt`` and
       ``actions.txt`` with the meanings and reset values of the interface specification: the
       enable, a start flag in the first clock of an enable, an epoch that steps when the enable
       falls, ``CH_STEP`` and the receiver registers. A poll of ``CH_STATUS`` waits 256 clocks
       and then until the lane's busy flag of the channel is low and the decoder model holds
       nothing of it.
   * - ``rb_lane_dec``
     - keeps each channel's burst descriptors, takes tickets in order, reads the chunk that a
       ticket names (320 steps, or the rest of the burst for the final chunk) one word at a time,
       and then returns the free pointer (the first step of the next chunk, or the burst's end
       rounded up to a word). An abort releases its burst at the resume step. A third
       descriptor of one channel and a final flag on the wrong chunk are errors.
   * - ``rb_lane_*_mon``
     - one monitor per unit, bound in ``dv/tb/lane/rb_lane_bind.sv`` with the unit's port names
       only

.. list-table:: Boundary files
   :header-rows: 1

   * - file
     - items
   * - ``port.txt``
     - samples accepted at the lane port, and lane error pulses
   * - ``ig.txt``
     - ingest to timing
   * - ``tm.txt``, ``tseed.txt``
     - timing to detector and carrier, and the timing seeds taken in
   * - ``cs.txt``, ``dst.txt``, ``arm.txt``
     - carrier seeds with the burst detection fields, detector statistics events, re-arms
       from the header unit
   * - ``cr.txt``
     - carrier symbols to the header unit
   * - ``wr.txt``, ``sp_buf.txt``, ``bi.txt``, ``sp_st.txt``
     - soft words written to the buffer, descriptors, tickets, aborts and free pointers,
       burst information, statistics events and interrupt causes
   * - ``sb.txt``
     - soft-buffer reads granted and answered, and tickets released to the decoder
   * - ``cfg.txt``
     - every change of the configuration and of the reset, in the clock in which the lane sees it

Each stage is checked in isolation: its model takes the RTL's own upstream items, so that a
mismatch in one stage does not hide the next.

.. list-table::
   :header-rows: 1

   * - stage
     - model input from the run
     - compared
   * - ingest
     - accepted samples
     - every item and lane error, with its clock (six clocks after the transfer)
   * - timing
     - ingest items, timing seeds
     - every item, with its clock (21 clocks after the ingest item)
   * - detector
     - timing items, re-arms
     - every field of the carrier seeds, timing seeds and ``DETECTED`` events, with their clock
       (25 clocks after the timing item)
   * - carrier
     - timing items, carrier seeds
     - every field of every item except ``cr_count_o``, without clocks
   * - header and soft path
     - carrier items, free pointers
     - soft words with their addresses, tickets, descriptors and aborts as one stream, re-arms
       and statistics events as one stream, and burst information, without clocks

Streams are compared in order within each channel. Items in flight at a reset are not expected.
The monitors write every valid item from the first clock of the run's first reset on, during a
reset too, and an unknown valid is written as an item. An item that the model does not predict,
at any boundary and at any time, is therefore a mismatch, including a stale item in the clocks
right after a reset and any item while the reset is asserted.
The section gives no latency for the carrier and header units, so their clocks are not compared,
and the outputs of an item presented within 64 clocks before a reset may be missing. The lane's
ports do not show the carrier's K, so the header model takes K from the carrier model at the same
item. The detector model uses the reset value of ``DET_FLOOR``. The section does not give the
clock at which the detector takes a re-arm, so the model takes a re-arm posted at clock t with the
channel's first output presented after clock t − 21, which gives the same output for any value
from 1 to 24. A timing seed posted before the channel's enable, or in its clock, is not
applied, because the enable clears the mailbox.

The model applies every field of ``AGC`` to a sample in the clock of its transfer. The design
guide takes the hold level then, the update shift at the gain update and the target two registers
before it, and gives no clock for that update, so the model cannot follow a write to ``AGC`` while
channels run, and no lane case makes one. The comparator takes a channel's enable and epoch in the
clock in which an item reaches a unit, not at the unit's liveness tests (design guide, Disable and
enable), so a lane case compares a disable bit for bit only where the two agree.

Some checks need no model and compare no clocks. The detector's carrier seeds must carry burst
sequence numbers from 0 in every enable, and each declaration must count once in ``DETECTED``.
The burst information must carry the rate, message count, spare bit and burst sequence number of
the case's bursts, in order within each enable. In a noiseless case every soft value written to
the buffer must have the sign of its coded bit, and exactly the punctured bits must be erasures,
at consecutive word addresses from the descriptor's start. Every word the decoder model reads
must be the last word written to its address.

For the first differing item of each boundary, the comparator prints the channel, the item's
index within the channel (sample, interpolant, declaration, pair or event), its clock where
compared and both values. The run passes only if every compared boundary matched and each
carried at least its minimum number of items (1,000 ingest items, 500 timing items, 100 carrier
items and 100 soft words by default, and at least one item on every other boundary, lane errors
included; a case can raise these with ``min_items``). A boundary without items therefore fails.
The soft-value signs are compared in noiseless cases only. The comparator then prints ``PASS
rb_lane_tb <case>`` as its last line.

Lane cases are JSON descriptions in the top-level format, named ``lane_*.json``, with a ``lane``
object: ``lines`` (lane lines played), ``reset_line`` (the lane is reset there and the case runs
again from the register setup), ``tail_clocks``, ``min_items``, ``drain`` (false leaves out the
wait for a disabled channel to drain) and ``foreign_lines`` (lines before which a sample for a
channel of the other lane is inserted, for orders without empty slots).
``dv/model/lanegen.py`` writes them into ``build/lane/<case>``. ``make <case>.lane-verilator``
and ``make <case>.lane-sim`` run one case and fail on a mismatch.

.. list-table::
   :header-rows: 1

   * - case
     - stimulus
   * - ``lane_rates``
     - noiseless bursts at 4, 3, 2 and 1 Msym/s on four channels with carrier offsets up to 0.9%
       of the symbol rate and clock offsets up to 100 ppm, round-robin order. This and every
       other case also carry two or three samples for a channel of the other lane
   * - ``lane_shuffled``
     - eight noiseless channels at 1.5 to 4 Msym/s in an order shuffled every period
   * - ``lane_noise``
     - four channels at Es/N0 6 dB with random carrier and clock offsets
   * - ``lane_back_to_back``
     - back-to-back rate-3/4 bursts with 16-symbol guards on two channels, and a burst without a
       valid header and one with the reserved rate, each followed by a valid burst
   * - ``lane_reconfig``
     - a channel disabled in its burst, given another symbol rate and enabled again, while two
       others run
   * - ``lane_reenable``
     - as ``lane_reconfig``, with the channel enabled again three clocks after its disable,
       before it has drained
   * - ``lane_reset``
     - the lane reset in mid-burst on three channels, then the whole case again
   * - ``lane_lock``
     - a noiseless burst with ``LOCK_THR`` at 0xFFFF, then 1,000 symbols of exact-zero input. The
       lock averages decay to a = b = 63, where a·2^16 exceeds ``LOCK_THR``·b by only 63, so a
       lock product that is off by less than 2^15 shows in the lock bit
   * - ``lane_lock_edge``
     - noiseless bursts on channels 2 and 8 with ``LOCK_THR`` at 0xFFFE, within the rounding of
       the derotation through the phase table. Channel 2 drops out of lock on a few header pairs
       and holds it through its payload, and channel 8 loses lock in its payload, so the lock bits
       and the ``LOCK_LOSS`` event follow from the fixed-point arithmetic alone
   * - ``lane_agc_hold``
     - three channels at Es/N0 10 dB with an AGC hold level of 200, where about one sample in
       nine holds the gain and a few lie exactly at the level
   * - ``lane_seed_disable``
     - two channels disabled at the detection of their first burst and enabled again two clocks
       later, one while its timing seed and its carrier seed both wait to be taken and one while
       only its carrier seed waits, then a second burst on each
   * - ``lane_last_ticket``
     - one noiseless one-message burst on channel 9 at 4 Msym/s with a 0.4% carrier offset and no
       traffic after it, so that the burst's final ticket is the last entry of the soft-buffer
       write queue. The case needs all 66 soft words of the chunk written and read, so it fails
       when the last entry of the write queue is held back

Unit testbenches
----------------

Only the decoder, the CRC engine, the record unit and the register block get a testbench of
their own. Each is
``dv/tb/unit/<name>_tb.sv`` with its file list ``dv/tb/unit/<name>_tb.f``, takes ``+seed=N``,
prints its progress and ends with ``PASS <name>``. ``make test`` builds and runs every file list it
finds there in Verilator and in the simulator. A run passes only with exit status 0 and its PASS
line.

Tests
-----

``make test`` runs the unit testbenches, the cases of ``TOP_CASES`` in Verilator and the cases of
``SIM_CASES`` in the simulator, and the lane cases of ``LANE_CASES`` in Verilator and of
``LANE_SIM_CASES`` in the simulator. A case in ``KNOWN_FAIL`` runs and reports, but does not fail the
target, and must be listed by name under Known issues below.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - what it checks beyond every record
   * - ``rb_par_crc`` (unit)
     - the CRC engine alone: the model's 264 vectors of degree 8 to 32 (each checked by division
       over GF(2) with galois and, at the CRC-32 settings, with zlib), then 400 random
       generators, initial values, final XOR values and reflection flags, half with a correct CRC
       field, back to back with idle clocks on some beats and the settings held only in a
       message's first clock
     - V and the pass bit of every message in order; a bit-serial CRC in the testbench must first
       agree with every model vector and then gives the random cases' values
   * - ``rb_dec`` (unit)
     - the decoder pool behind a model of both lanes' soft buffers with random read grants:
       back-to-back chunks on three channels, two channels' chunks alternating, a 2,054-step
       rate-1/2 burst, bursts on 12 channels at once, erasures and flipped signs, heavy noise,
       40% output ready, an overflow abort with tickets queued and one with a chunk in flight, a
       disable with a chunk in the ACS, and a reset in traffic followed by a descriptor in the
       first clock after it
     - every decoded byte against a chunked integer Viterbi decoder in the testbench (256 steps,
       64 of overlap), the hard decisions, erasure flags and previous six bits of every beat,
       message index, tag, first and last flags, one abort marker per aborted burst and one
       ``ABORTED`` event per marker, free pointers moving forward and never past the write
       pointer, no output in reset, no interlock wait without output backpressure, and at most
       328 clocks for a non-final chunk while work waits
   * - ``rb_rec`` (unit)
     - the records unit with a parity-side driver and an AXI4 memory with random backpressure and
       error responses: three bursts into a 16-slot ring, a 3-slot ring with whole-burst drops
       and a burst larger than the ring, the ring held full and drained, random interleaved
       traffic on rings of 8, 64 and 5 slots, channels disabled with records queued, a ring stop
       and restart with a burst across the restart, stops in mid-traffic, error responses with
       writes outstanding, a restart after a stop and after an error response with a seven-record
       burst whose first record reaches the ring stage in the clock of the start, and a reset in
       traffic with an item offered in the first clock after it
     - every written record byte for byte against a ring model written from the specification,
       ``RING_PROD``, ``RING_RSVD``, the published and error pulses and the ``DROPPED`` events at
       each quiet point, ``RING_PROD``, ``RING_FAIL`` and ``RING_STOPPED`` cleared in the clock
       after a start and the seven-record burst admitted to the new ring from slot 0, AXI4
       handshake rules and no valid signal in reset, each channel's busy flag while it has a
       record in the unit, and four writes outstanding at least once
   * - ``rb_reg`` (unit)
     - two ring restarts with ``RING_CONS`` moved first, then the register block with every
       statistics port at the design guide's peak rate, all
       starting in the same clock for eight periods of 2,048 clocks (704 events a period), the
       summing ports posting from the highest channel down, and counter reads in every gap so
       that the increments wait for the counter RAM
     - all 640 counters against the counts of the stimulus, and the register checker's held
       amounts, now counted from the ports, empty whenever the ports and queue are idle; the ring
       start only in the clock in which its ``RING_CTRL`` write completes, the enable and a cleared
       ``RING_CONS`` in the next clock, and ``RING_CONS`` read back as 0
   * - ``one_burst_r12``
     - one noiseless rate-1/2 message on channel 0 at 4 Msym/s
     - bit-exact record, latency; also run in the simulator
   * - ``eight_msg_r12``
     - noiseless eight-message rate-1/2 bursts at 1, 2.5 and 4 Msym/s on three channels of both
       lanes, one message with a corrupted CRC
     - bit-exact records, CRC fail reported with the right V
   * - ``offsets_10db``
     - rate-1/2 bursts at Es/N0 10 dB, carrier offsets up to ±1% of the symbol rate, ±100 ppm
       symbol-clock offsets, random phases, four channels at 1 to 4 Msym/s
     - bit-exact records
   * - ``phase_sweep``
     - noiseless bursts with the carrier phase swept over the full circle, densely near 90, 180
       and 270 degrees, two back-to-back bursts per channel on 24 channels
     - bit-exact records, back-to-back bursts
   * - ``punct_crc32``
     - noiseless bursts at rates 2/3, 3/4 and 1/2 with the CRC-32 settings, a spare bit and a
       corrupted CRC, three channels
     - bit-exact records with a programmed CRC
   * - ``reserved_rate``
     - a header with the reserved rate followed after the guard by a valid burst, two channels
     - no record of the reserved burst, burst sequence numbers count it
   * - ``shuffled_order``, ``hazard_round_robin``
     - the same eight noiseless channels in a random order every period (samples of one channel
       8 clocks apart) and in round-robin order
     - the same records from both orders; the lane spacing checks, so ``tready`` is low only
       where the spacing rule requires it and never in round-robin order
   * - ``back_to_back``
     - noiseless bursts separated by 16-symbol guards on one channel at each rate, and one channel
       that changes rate from burst to burst
     - bit-exact records, statistics counters
   * - ``punct_rates``
     - noiseless bursts at rates 2/3 and 3/4 with 1 to 8 messages on eight channels at 1 to 4
       Msym/s, a spare bit and a corrupted CRC
     - bit-exact records, statistics counters
   * - ``header_errors``
     - a reserved-rate header and a UW with a header far from every codeword, each followed after
       the guard by a valid burst, on three channels
     - the following bursts found, ``RESERVED`` and ``NO_HEADER`` counts, ``HEADER`` cause
   * - ``lane_error``
     - samples tagged with the other lane's channels in empty slots while the channels with the
       same low bits run bursts
     - ``LANE_ERR`` per lane, ``LANE`` cause, every record unaffected
   * - ``reconfig``
     - six channels disabled in a burst near the time their first chunk is ready (offsets 2
       symbols apart), drained, given another ``CH_STEP`` and enabled again, three channels
       undisturbed
     - old burst a prefix, nothing of it after the enable, new bursts decode from sequence number
       0, ``ABORTED`` once, the other channels exactly as without the reconfiguration
   * - ``disable_last_record``
     - a noiseless two-message rate-3/4 burst with a carrier offset of 0.002 cycles per symbol on
       all 64 channels at once, so that the last records are written about 263 clocks apart, with
       the memory always ready and answering in one clock. Each even channel is disabled so that
       the write completes from 5 to 125 clocks before its last record would be presented, one
       offset per channel about 4 clocks apart
     - each cut burst a prefix, ``ABORTED`` 1 exactly where the burst lost a record,
       ``DROPPED`` 0, ``RING_RSVD`` 0 once every channel has drained with no write pending, the
       odd channels whole
   * - ``reenable_first_record``
     - as ``disable_last_record``, with each even channel disabled from 15 clocks after to 105
       clocks before its first record would be presented and enabled again by a write that
       completes two or three clocks after the disable, the two in turn
     - as ``disable_last_record``, every cut burst incomplete, and no record that carries a
       message of the old burst presented after the enable write completed
   * - ``axi_error_restart``
     - SLVERR on the eleventh write with six channels writing four-message bursts, then a ring
       restart by software while bursts are half written
     - ``RING_FAIL``, ``RING_PROD``, ``STATUS`` and ``AXI_ERR`` at the stop, reservations
       cleared, no record of a cut burst after the restart, ``DROPPED`` per burst, later bursts
       decode
   * - ``axi_error_noisy``
     - ``axi_error_restart`` at Es/N0 13 dB, so that the record checker leaves out the SNR field
     - as ``axi_error_restart``
   * - ``ring_stop_restart``
     - ring stopped by its enable bit with six channels writing, idle, reprogrammed and enabled
     - as ``axi_error_restart`` without the error
   * - ``ring_restart_readback``
     - channel 7's one-message rate-3/4 burst published and read in an 8-slot ring at
       0x40000000, then eight more restarts, two after an SLVERR on a ring's second write, with
       one-message bursts on channels 8 to 24 filling the rings. Each enable write is followed in
       the next clock by a read of ``RING_PROD``, ``RING_CONS``, ``RING_FAIL`` or ``STATUS``. The
       last seven enable writes complete 0 to 8 clocks before the next record is expected on AW,
       the first of them after an error stop, at the offset from which records are written
     - the register read at once holds its cleared value, having held another before the
       restart; the first record after each restart in slot 0, and the probes dropped below one
       offset, written from it, and met on both sides of it; the error stops as in
       ``axi_error_restart``, ``DROPPED`` per burst
   * - ``ring_stop_noisy``, ``reconfig_noisy``, ``irq_coalesce_noisy``
     - ``ring_stop_restart``, ``reconfig`` and ``irq_coalesce`` at Es/N0 13 dB, so that the record
       checker leaves out the SNR field
     - as the noiseless case
   * - ``reset_traffic``
     - reset of the block and the memory while records are written, on ten channels with 25%
       write backpressure, early lane samples and APB access in the first clock after each
       release
     - every record of the second pass, sequence numbers from 0
   * - ``axi_stall_overflow``
     - write channels not ready for 1 ms while sixteen channels receive eight-message rate-1/2
       bursts, a one-message burst on another channel, and the next burst of each channel after
       the stall
     - each cut burst a prefix and counted in ``OVERFLOW`` and ``ABORTED``, ``OVERFLOW`` cause,
       the other records whole
   * - ``register_access``
     - register reads at 1 µs, while channel 2 waits for its one noiseless rate-1/2 burst at
       4 Msym/s: ``ID``, ``STATUS.READY``, ``IRQ_ENABLE`` as the setup wrote it and the reset value
       of every receiver, puncturing, CRC and ``IRQ_COAL`` register and of channel 9's
       ``CH_ALARM``, then 0xA5A5A5A5 and 0x5A5A5A5A written to each of these RW registers and the
       reset value written back, and a ``CRC_CFG`` write of degree 5 with ``REFLECT`` set
     - every read against the reset value, or against the written pattern through the register's
       fields, ``DEGREE`` left at 24 by the write outside 8 to 32 while ``REFLECT`` is taken, and
       the burst's record bit-exact with the restored settings
   * - ``pm_wrap_r12``
     - noiseless eight-message rate-1/2 bursts at full level with all-zero, all-one and random
       messages
     - bit-exact records over 2,054 steps
   * - ``back_to_back_busy``
     - three back-to-back bursts with 16-symbol guards on channels 5 and 44, while the other 62
       channels end a one-message burst about 8 symbols before each of the first two ends
     - bit-exact records and one station time per burst while a channel's next burst is detected
       before its previous burst's last message is checked, statistics counters
   * - ``back_to_back_stall``
     - four back-to-back bursts with 16-symbol guards on channels 5, 20, 44 and 59 at 4 Msym/s,
       the second one three rate-1/2 messages long, while the other 60 channels end a one-message
       burst 8 symbols before that second burst ends, and the write channels are held not ready
       for 100 µs from 8 µs before it ends
     - bit-exact records while a channel's third burst posts its burst information before the
       last message of its second burst reaches the parity unit, statistics counters, latency
       within 300 µs because the stall delays every record
   * - ``irq_coalesce``
     - four-message rate-3/4 bursts on eight channels, a reserved-rate header, samples of the
       other lane and a CRC failure on a channel with alarm threshold 0
     - ``RECORDS`` by count, timer and both, W1C against a new record in the same clock, every
       enable mask, each cause cleared alone (see Interrupts)
   * - ``crc_reprogram``
     - one-message bursts on three of four channels in each of eight CRC settings (degrees 8,
       16, 24 and 32, reflected and not, with initial values and final XOR, CRC-32 among them),
       reprogrammed where no burst is in flight, a CRC failure in each setting, and channel 20
       with alarm threshold 1 in windows of 6
     - V and pass bit of every record against galois and, at CRC-32, zlib, statistics counters,
       and the alarm bit of channel 20, whose two failures fall under different settings
   * - ``reset_busy_ports``
     - reset while both lanes present samples, writes are outstanding and an APB read is in its
       access phase, on twelve channels with 25% write backpressure, then an access on every
       port from the first clock after the release
     - first lane sample within three clocks, first write accepted at a ready memory, every
       record of the second pass, statistics counters
   * - ``crc_alarm``
     - two channels with their own alarm threshold and window, one with three CRC failures in
       its first window and one with a failure in each of two windows
     - alarm bit of every record, ``ALARM_LO``, ``CH_STATUS.ALARM`` and the ``ALARM`` cause,
       cleared by software
   * - ``noiseless_rates``
     - noiseless bursts on twelve channels at 1, 1.5, 2, 2.5, 3 and 4 Msym/s and at both edges
       of every anti-alias filter band (``CH_STEP`` bits 31:24 at 0x3F and 0x40, 0x5A and 0x5B,
       0x7F and 0x80), all-zero messages with one flipped bit after a run of up to 1,491 equal
       trellis steps, all-one messages with isolated flipped bits, random messages with a
       corrupted CRC, carrier offsets of ±1% and clock offsets of ±100 ppm of alternating sign
     - bit-exact records with every model field, ``BIT_ERRORS`` 0 and the other statistics
       counters of every channel
   * - ``message_counts``
     - bursts of five, six and seven messages at rates 1/2, 2/3 and 3/4 on six channels of both
       lanes at 4 Msym/s, Es/N0 13 dB
     - bit-exact records, statistics counters
   * - ``silence``
     - input samples of exactly zero before, between and after bursts, on noiseless channels at
       4 and 1 Msym/s and on channels at 2.5 and 1.40625 Msym/s with noise only over each burst,
       and two enabled channels whose samples stay zero throughout
     - ``DETECTED`` equal to the bursts sent on every channel, bit-exact records, statistics
       counters
   * - ``register_sweep``
     - bursts on channels 2, 20 and 40 at 4 and 2 Msym/s (2 and 40 noiseless) and samples of the
       other lane, with ``LOCK_THR`` at 0xF800 during traffic, and register accesses during
       traffic and after the final counter checks
     - ring, ``DRAINED``, ``ALARM_HI`` and channel registers read back, ``LOCK_THR`` written with
       0xFFFFFFFF and read back as 0x0000FFFF, writes to ``ID`` and ``DRAINED_HI`` ignored,
       ``CH_STEP`` of a disabled channel written, ``AXI_ERR`` and ``LANE_ERR`` cleared,
       ``LOCK_LOSS`` of the three channels against the model, every counter cleared to 0 and
       counters 10 to 15 reading 0
   * - ``register_unmapped``
     - reads and writes outside the register map during noiseless bursts on channels 2 and 34:
       holes among the global registers, addresses past the last channel register and the last
       counter, and addresses that differ from a register, a channel register or a counter only
       in an address bit above the map
     - ``pslverr`` on each of them and read data 0, the registers, channels and counters that
       such an address would alias unchanged, both bursts decoded, statistics counters
   * - ``stats_aligned``
     - channels 0 to 62 each receive a UW with a header far from every codeword and, after the
       guard, a reserved-rate header, at the same instants on every channel, while channel 63
       receives a one-message burst at Es/N0 4 dB with a corrupted CRC
     - ``DETECTED``, ``NO_HEADER``, ``RESERVED`` and the other counters of all 64 channels while
       both lanes post an increment in every clock of a round, so that the statistics queue holds
       more than half its depth, and a message that counts in three counters in one clock
   * - ``stats_overlap``
     - a UW with a header far from every codeword on channels 0 to 17 and 32 to 49, the bursts
       of channels 0 to 8 and 32 to 40 started 118 samples earlier, so that their header failures
       fall in the clocks of the other channels' detections
     - ``DETECTED`` and ``NO_HEADER`` of every channel while the detector and header ports of
       both lanes post an event in nine consecutive clocks

The long cases run with ``make load``, outside CI, and their results go to the same folder.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - what it checks beyond every record
   * - ``full_load``
     - 64 channels at 4 Msym/s, rate 3/4, three eight-message bursts per channel with 16-symbol
       guards and a random carrier offset, 25% write backpressure, about 2 ms
     - every burst whole, no drop or overflow counted, latency within 100 µs; prints the record
       throughput (the decoder occupancy and the soft-buffer fill are not visible at the ports)
   * - ``full_load_alone``, ``load_alone.compare``
     - channel 37 of ``full_load`` alone, with the same bursts at the same lane lines
     - the records of channel 37 in both runs are identical in every field except the record
       sequence number
   * - ``latency_1msym``
     - 64 channels at 1 Msym/s whose one-message bursts end together, 25% write backpressure
     - latency within 100 µs with every final chunk ready at once
   * - ``ring_hold``
     - full load while software stops advancing ``RING_CONS`` for 500 µs, with a 400-slot ring
     - the ring without room for an eight-message burst for at least 72,000 clocks, bursts
       dropped whole and counted once, ``DROP`` cause, ``RING_RSVD`` 0 at the end, later bursts
       decode

Cases with ``counters`` in their description also check at the end every statistics counter
that the model can predict, ``LANE_ERR``, ``RING_RSVD`` 0 and the interrupt causes other than
``RECORDS`` and ``ALARM``.

The receiver's figures are measured by the performance targets in the table below, which run
outside CI and print each figure beside its target. Each case is generated by the model and run
in a testbench built without coverage. A new testbench build, new case files or new final reads
run a case again. ``SEED=N`` sets the testbench seed and, from 2 on, a new draw of the case's
bursts and noise, and each seed keeps its cases and logs in ``build/perf/seed<N>``.

.. list-table::
   :header-rows: 1

   * - target
     - cases
     - stimulus
     - pass rule
   * - ``perf-mer``
     - ``perf_mer_4m_350``, ``_380``, ``_410``, ``_440``
     - 64 channels at 4 Msym/s, four eight-message rate-1/2 bursts each, carrier offsets of +1%
       and −1% in turn, random timing phase and clock offset, Eb/N0 3.50, 3.80, 4.10 and 4.40 dB
     - the Eb/N0 at 1% message error rate, interpolated in log MER between the two points that
       bracket it, at most 0.7 dB above the floating-point receiver's 3.50 dB
   * - ``perf-mer-1m``
     - ``perf_mer_1m_380``, ``_440``
     - as ``perf-mer`` at 1 Msym/s, Eb/N0 3.80 and 4.40 dB
     - as ``perf-mer``
   * - ``perf-detect``
     - ``perf_detect_4m``, ``perf_detect_mixed``
     - one-message rate-1/2 bursts at Es/N0 2 dB with random carrier offsets within ±1%, timing
       phase and clock offset: 16 a channel on 64 channels at 4 Msym/s, and 4 a channel on 32
       channels at 1 Msym/s with 10 a channel on 32 at 2.5 Msym/s
     - at least 99% of the bursts found with their record in each case on its own and in both
       together, and no testbench error but the ``DETECTED`` reads
   * - ``perf-false``
     - ``perf_false``
     - 64 channels at 4 Msym/s with 2.25 ms of noise at the AGC target level, then one burst
       40 dB below the noise and 400 symbols of noise, 160.3 channel-ms in all. The case is
       exact, and the weak burst may give its record or none, so any other record is an error
     - ``DETECTED`` summed over the channels, scaled to 64 channel-ms, at most 2, and no
       testbench error but the ``DETECTED`` reads. The one-sided 95% upper bound of the rate is
       printed beside it, and a run without a false burst shows the target at that confidence
       from 96 channel-ms on
   * - ``perf-freq``
     - ``perf_freq_a`` to ``_d``
     - channel 3, 22, 41 or 60 alone at 4 Msym/s, 50 one-message bursts at Es/N0 2 dB with random
       carrier offsets within ±1%, no clock offset, every record dumped
     - rms coarse frequency error at most 25% above the floating-point receiver's on the same
       samples, over at least 100 bursts found by both
   * - ``perf-snr``
     - ``perf_snr_04`` to ``_16``, ``perf_snr_clean``
     - eight channels at 4 Msym/s, five one-message bursts each at Es/N0 4, 7, 10, 13 and 16 dB
       and without noise
     - the mean SNR field within 0.5 dB of the floating-point estimate on the same samples at
       every point, and every noiseless burst at the saturation value
   * - ``perf-jitter``
     - ``perf_jitter``
     - 16 channels at 4 Msym/s, two eight-message bursts each at carrier offsets of +0.5% and
       −0.5%, Es/N0 10 dB, no clock offset, in a testbench built with the loop probe
     - rms timing and carrier loop jitter within 25% of linear theory at the measured Es/N0
   * - ``perf-idle``
     - ``perf_idle``
     - channels 5 and 40 at 1 Msym/s, 20 ms of noise, then four two-message bursts each at +100
       and −100 ppm clock offset in turn, Es/N0 10 dB
     - every message decoded

The detection and false-burst cases end with reads of ``DETECTED`` on every channel whose
expected value can never be read, so that the testbench prints each count as a failed read.
``perf-detect`` and ``perf-false`` fail on any other testbench error, and on an error summary that
does not show exactly those reads. The other targets print the testbench's errors by kind
without failing on them.

A check that a disable meets a chunk in the decoder is not written, because the ports do not show
it.

Coverage
--------

The Verilator builds of ``make test`` count the line and branch points of the design and every
cover point, so each testbench is built once and ``make coverage`` runs no simulation. Each
Verilator run of a unit testbench, a top-level case or a lane case writes its counts beside its
result (``build/test/<test>.dat``). ``make coverage`` requires the counts of every such test of
``make test``, merges them with ``verilator_coverage``, and prints a table of lines and branches
by unit. It then prints the cover points of the table under Cover points, read from this
document, and after them the other cover points of the checkers, each with its count summed over
instances and tests. It fails when the design's lines or its branches fall below 90%, when a
cover point outside ``COVER_KNOWN`` is missed, when a cover point of the table is not in the
counts, when a test left no counts, or when an exclusion matches nothing. Each entry of
``COVER_KNOWN`` must also be named under Known issues below. ``COVERAGE=0`` builds the tests
without counting.

A run that ends in ``$fatal`` writes no counts. The cases of ``KNOWN_FAIL`` are therefore left
out of the merge, and the target prints their names, so the figures come from passing runs alone.
Any other test without counts fails the target.

Only the files under ``rtl/`` are counted. The testbench and its checkers carry no line or branch
points (``dv/coverage/rb_cov.vlt``), but their cover points are kept. A line is covered when a
test executed any statement on it. A branch is one arm of an ``if`` or ``case`` statement,
including an ``if`` without ``else``, whose empty arm is a branch of its own. The units are
counted by file: ``rb_ing*``, ``rb_tim*``, ``rb_det*``, ``rb_car*``, ``rb_hdr*`` and ``rb_sbuf*``
in ``rtl/lane``, then ``rtl/dec``, ``rtl/par``, ``rtl/rec`` and ``rtl/reg``. The common unit is
``rb_top``, ``rb_lane`` and ``rtl/common``.

Every exclusion is a line of ``dv/coverage/exclusions.txt``: a file pattern, optionally with a
line or a range of lines, and its reason. An exclusion of whole files is also given to the
builds, so those files carry no points at all, and it must name at least one file. An exclusion
of lines must match a point. Uncovered lines and branches are listed in
``build/coverage/missed.txt``, and the annotated sources are written to
``build/coverage/annotated``.

Cover points that no case reaches
   Five cover points are missed by every case and listed in ``COVER_KNOWN``, each for the reason
   below.

   - ``rb_tim_chk.c_mb_meet``, ``rb_det_chk.c_mb_meet`` and ``rb_car_chk.c_mb_meet`` count a
     channel's mailbox post in the same clock as the take of its previous post. The lane's own
     spacing of events rules this out, so no stimulus at the ports reaches them. A timing seed is
     taken by the channel's next mid interpolant, an arm event at the detector's next output of
     the channel and a carrier seed when the header's first pair leaves the 12-pair delay line.
     The detector posts no other seed before it is re-armed, after the header's last symbol at the
     earliest, and two arm events of one channel lie at least four payload pairs apart (a valid
     header, then an overflow at its first soft-buffer word). Each event is therefore taken
     before the next one of its channel is posted.
   - ``rb_car_chk.c_header_all_seeded`` counts a header seeded whole, which cannot happen. The
     derotation output that posts the seeds comes 1 to 3 symbols after the best output, and the
     matched filter lags the interpolator by 8 symbols, so the first interpolant with the new
     seed toggle lies at least 9 symbols past the header's first symbol at any symbol rate. At
     most 23 header symbols are seeded.
   - ``rb_fifo_chk.c_full_push_pop`` counts a full FIFO pushed and popped in one clock. The
     checker is bound to the parity unit's output queue and to the three parity port queues of
     the statistics events. The parity unit takes a message only with a slot reserved in its
     queue (its checker's ``a_ready_room`` and ``a_no_overflow``), so that queue is not pushed
     while full. A parity port posts at most one event in 32 clocks and is granted within about
     ten (design guide, Statistics events), so its queue holds at most one event. This is an
     argument, not a run.

Formal proofs
-------------

``make formal`` runs the tasks of ``FORMAL_TASKS`` with SymbiYosys, ``FORMAL_JOBS`` (4) at a time,
prints each task's mode, its depth where it has one, its result and its run time as it ends, and
a summary of all tasks at the end. A task passes only when SymbiYosys reports PASS. A failed task,
an undecided proof, a crash or a task that runs past ``FORMAL_TIMEOUT`` (900 s) fails the target.
The proofs read the RTL of the scheduler and of the records unit unchanged. The harnesses state
each property as an immediate assertion, because the proof front end takes no temporal operators.
The checkers ``rb_dec_chk`` and ``rb_rec_chk`` carry the properties as concurrent assertions, so
every top-level test checks them at full size, with the exceptions given below.

.. list-table::
   :header-rows: 1

   * - task
     - size
     - method
     - properties
   * - ``rb_dec_sched`` ``prove``
     - 4 channels on 2 lanes, 16-deep ticket queues, at most 4 tickets waiting per channel,
       2-bit tags, bursts of 1 to 4 chunks, AGE = 9
     - k-induction, depth 3 (Bitwuzla)
     - every chunk is issued once, in order, with its burst's tag, index, final flag and start;
       one marker per aborted burst; a ticket leaves only from a channel that has one, from the
       queue that the order of service names; an aged head that is not held leaves before any
       marker; whenever work waits and the datapath takes both kinds of item, one ticket or
       marker leaves; the pending counts, busy flags, head ages and queue contents match the
       reference; no ticket or descriptor is lost
   * - ``rb_dec_sched`` ``bound``
     - as ``prove``, with the ``prove`` properties taken as assumptions, one watched channel
       chosen freely, and no limit on how often the lanes post
     - k-induction, depth 2 (Bitwuzla)
     - a ready chunk of the watched channel waits at most 181 accepted clocks and a due marker at
       most 8, with the head and ranking invariants that give these bounds
   * - ``rb_dec_sched`` ``reach``
     - as ``bound``
     - cover, depth 16
     - a chunk that has waited AGE accepted clocks, a marker that has waited two, an aged fill
       ticket that leaves ahead of burst-end tickets
   * - ``rb_dec_sched`` ``cover``
     - as ``prove``
     - cover, depth 16
     - final chunk after earlier ones, both kinds of marker, a discarded ticket, a chunk issued
       from the burst-end queue
   * - ``rb_rec`` ``prove``
     - ``rb_rec`` at 2 channels, ring of 4 to 8 slots, 2-bit tags, bursts of 1 to 4 records,
       at most 4 writes outstanding
     - k-induction, depth 3 (Bitwuzla)
     - all the records properties below, with the invariants that make them inductive
   * - ``rb_rec`` ``cover``
     - as ``prove``
     - cover, depth 14 (Yices)
     - a complete burst published, an error response with writes outstanding, a refused burst, a
       stop that cuts an admitted burst, a write launched while an earlier one is unanswered, an
       abort marker that returns a reservation, a cut last record that returns one, a cut last
       record that leaves the queue

The ``bound`` task reads the same harness and RTL with the assertions of the ``prove`` task
taken as assumptions, which is sound because ``prove`` shows them in every reachable state. It
follows the wait of one channel, which the solver picks and then holds. The lanes keep only the
rules of the ``prove`` harness, so other channels can post descriptors and tickets and abort
bursts in any clock. The wait counts accepted clocks (both ready inputs high) in which the
watched channel's ready chunk or due marker is not issued. A wait that an abort turns from a
chunk into a marker is counted afresh.

The task proves these invariants, from which the bounds of the design guide (Decoder, Wait
bound) follow at AGE = 9:

- A fill head has waited at most AGE + 1 accepted clocks, and after AGE + 1 its channel holds no
  aborted oldest burst behind which a live one waits.
- A burst-end head has waited at most AGE + 4. Each accepted clock after it has aged is a turn
  of the fill head or a marker call of its own, with at most one fill call, one fill ticket and
  two calls of its own, the second only after a fill ticket has left.
- While a chunk waits, its wait plus AGE + 2 for each ticket ahead of its channel's first fill
  ticket is at most 12·(AGE + 2) plus the fill head's wait, and the same holds with AGE + 5 for
  the burst-end queue. At most 12 tickets of other channels are ahead, so the chunk waits at most
  13·(AGE + 5) − 1 = 181 accepted clocks.
- While a marker waits, its wait plus the channels ahead of it in the round robin is at most
  NCH − 1 plus the turns of the aged heads so far, which are at most two of the fill queue and
  three of the burst-end queue, so the marker waits at most NCH + 4 = 8 accepted clocks.

The ``reach`` task shows that the rules of the harness, with the ``prove`` properties as
assumptions, still allow long waits and an aged fill ticket going ahead of burst-end tickets, so
the proof is not empty. It does not show a held aged head calling its marker, because that takes
a few more clocks of depth than the task's time allows.

The records harness instantiates ``rb_rec`` itself, with its channel count, tag, message index
and ring index widths set to the small values above, and drives it with a parity-side source and
an AXI4 subordinate. The proof rests on these assumptions about them and about software:

- The source sends, per channel, bursts of 1 to 4 records in index order with one tag and burst
  number, and may end a burst early with an abort marker after its first record. After a
  disable it sends the rest of an open burst only with the killed mark set, ends the burst with
  an abort marker, or gives the burst up and starts the next one once the channel is enabled
  again. It may also mark any message of a channel that was disabled since its last unmarked
  message, and it starts no burst while the channel is disabled.
- The source does not reuse a burst number that the ring stage, the queue, a write in flight,
  the burst table or the last launch of the channel still holds. The harness cuts the unit's
  16-bit burst number to 3 bits, and the full-width number cannot wrap while a burst is in the
  unit.
- The subordinate stalls the address and data channels at will and may return SLVERR or hold a
  response for any time, but answers only a write whose address and last beat have both arrived.
- Software moves ``RING_CONS`` forward over published records only, never changes ``RING_SIZE``
  or ``RING_BASE``, and restarts the ring only from idle. The start comes in the clock in which
  the enable write completes, and the enable and the cleared ``RING_CONS`` follow in the next
  clock, as the register block gives them.

The message bits are left free. The ``prove`` task shows in every reachable state that:

- every write goes to a slot from ``RING_PROD`` up to the slot before ``RING_CONS``, so it never
  touches a record that software has not read, and the ring never fills completely;
- in the clock after a restart, ``RING_PROD``, the write slot, the admission stage's copy of
  ``RING_CONS``, ``RING_FAIL`` and ``STATUS.RING_STOPPED`` are all 0;
- ``RING_RSVD`` plus the unread records never exceeds ``RING_SIZE`` − 1, and covers every
  outstanding write while the ring runs;
- the records of each burst are written in index order and each once, with the last-record flag
  on the last one only, no burst's first record is written twice and no record follows a burst's
  last one, and a channel's next burst starts only after the previous one was written in full or
  was cut by an abort, a disable, a stop or an error response;
- no record of a burst is written after a disable of its channel, even if the channel is enabled
  again before the record leaves, and none of a burst that had a message marked killed;
- each ``ABORTED`` count of the records unit belongs to one burst whose last record was discarded
  for a disable (at the ring stage, from the queue head or in a stop's flush), no burst is counted
  twice or after its last record was written, and a burst settled at the ring stage keeps no
  reservation;
- each dropped-burst count is attributed to one burst (refused at admission, cut by a stop, or
  ending in a write at or after a failed one), no burst is counted twice, no burst whose last
  record was published is counted, and the last record of a counted burst is never published.

The invariants that close the induction state that each channel's records form a chain from its
last launch through the queue to the ring stage, that the burst table's remaining count, tag and
burst agree with that chain and with the source, that the write slot is ``RING_PROD`` plus the
outstanding writes while the ring runs, and that ``RING_RSVD`` is the sum of the records still to
come for admitted bursts, the records waiting in the queue and the outstanding writes.

In simulation, ``rb_rec_chk`` checks these properties at full size as ``a_ring_slot``,
``a_reserved_free``, ``a_reserved_outstanding``, ``a_record_order``, ``a_record_complete``,
``a_last_flag``, ``a_first_once``, ``a_after_final``, ``a_after_disable``, ``a_drop_attributed``,
``a_drop_twice``, ``a_published_dropped``, ``a_abort_attributed`` and ``a_restart``, bounds the
drop count by the bursts that reached the ring stage (``a_drop_once``), and checks that
``RING_RSVD`` is zero when the unit holds nothing and no burst of any channel is still arriving
(``a_reserved_idle``). An abort marker carries no burst sequence number, so ``a_record_complete``
excuses every open burst of the channel after a marker, until one of them completes. The checker
keeps its burst flags by the low 8 bits of the burst sequence number, which is enough because
the unit holds at most seven records.

``rb_dec_chk`` holds its own reference of the scheduler with the ordering properties,
and ``a_bounded`` checks the wait bound of the design guide at 64 channels in accepted clocks,
at most 18,721 for a ready chunk and 68 for a due marker. ``a_ticket_order`` checks that
tickets leave their queues first in, first out, from the queue that the order of service names.
The checker ages the reference queue heads itself. At the end of a run it prints the longest
waits that it saw.

Limits of the proofs
   The scheduler's bound is counted in accepted clocks. The bound in clocks depends on how often
   the datapath accepts, which the proof leaves free. The limit of two descriptors posted by each
   other channel during one wait is needed, because burst-end tickets go ahead of fill tickets
   and markers ahead of both. Only a rule that lets a fill ticket that has waited go ahead of
   burst-end tickets, with markers that yield to it, would remove the limit. The design guide
   derives the limit from the spacing of a channel's descriptors (96 symbols) and the longest
   chunk (328 clocks), which holds only while the datapath's output is not held. At 64 channels a
   wait can last long enough for other channels to post more than two descriptors, and there the
   bound is checked in simulation only (``a_bounded``). The limit of 4 tickets per channel also
   counts the tickets of an aborted burst that still wait to be discarded, which the design
   bounds only through the time a new burst needs to fill its buffer.

   The records proof is not shown at more than two channels or at 16-bit ring indices, and
   progress is not proved: no record is skipped or repeated, but a waiting record is not shown to
   be written in the end. The properties of ``rb_rec_chk`` that came with this proof have run on
   the records unit testbench, on ``ring_stop_restart``, ``axi_error_restart``, ``one_burst_r12``,
   ``axi_stall_overflow`` and ``ring_hold`` in Verilator and on ``one_burst_r12``,
   ``ring_stop_restart`` and ``axi_error_restart`` in the simulator, not yet on the rest of the
   suite. Because burst sequence numbers start again at an enable,
   ``rb_rec_chk`` would report a false double count if a stop came while a re-enabled channel's
   first burst waits in the ring stage and the abort marker of its burst cut by the disable has
   not yet arrived. The dropped-burst counts are matched to bursts by the unit's own rule
   (refused at admission, still arriving or with its last record queued at a stop, or with its
   last record in flight at the first error response). The proof therefore shows that this rule
   counts no burst twice and no published one, not that the rule is the specification's. By that
   rule a burst cut by a disable whose abort marker has not reached the ring stage when a stop
   comes is counted in ``DROPPED`` as well as in ``ABORTED``, which the specification (Stop)
   allows, since the ports do not show which comes first.

Cover points
------------

.. list-table::
   :header-rows: 1

   * - cover point
     - where
   * - lane sample held by ``tready`` low
     - ``rb_axis_chk.c_stall``
   * - APB transfer with wait states
     - ``rb_apb_chk.c_wait``
   * - APB transfer ending with ``pslverr``
     - ``rb_apb_chk.c_error``
   * - write address held by ``awready`` low
     - ``rb_axi_wr_chk.c_aw_stall``
   * - first data beat before its write address
     - ``rb_axi_wr_chk.c_w_before_aw``
   * - four writes outstanding
     - ``rb_axi_wr_chk.c_full``
   * - error write response
     - ``rb_axi_wr_chk.c_error``
   * - a sample held by the spacing rule and issued after the hold, a sample issued exactly 32
       clocks after the previous one of its channel and one issued later, a lane error, a sample
       of a disabled channel, a gain write back of a sample within the AGC hold level
     - ``rb_ing_cover`` (each lane)
   * - each rate (1/2, 2/3, 3/4), each message count 1 to 8, a header error, a soft-buffer
       overflow
     - ``rb_hdr_cover`` (each lane)
   * - a burst descriptor for a channel whose previous burst is still in the decoder
       (back-to-back bursts), an abort marker, a chunk issued from each ticket queue
     - ``rb_sched_cover``
   * - a burst refused for lack of ring space, a burst admitted while the free space wraps, the
       producer index and the write slot wrapping to 0, an error response, the ring stopped by its
       enable bit while writes are in progress
     - ``rb_ring_cover``
   * - a read of every register and a write of every register that is not read-only, each kind of
       channel register, a read and a clear of each statistics counter, an access outside the
       map, an increment of each statistics counter (every error and abort path), each interrupt
       cause, ``RECORDS`` raised by the count and by the timer, a channel disabled while busy, a
       reset in traffic
     - ``rb_reg_cover``

The modules of the last five rows are ``dv/sva/rb_*_cover.sv``, bound to their units in
``dv/sva/rb_cover.sv``.

Mutants
-------

The mutant table ``dv/mutants/mutants.tsv`` holds 30 deliberate test bugs, one-line faults drawn
by ``scripts/mutants.py draw`` across the units. ``make mutants`` applies each to a copy of the
project in ``build/mutants/m<id>`` and runs the row's test in the copy, never in the product. The
test column names the check:

.. list-table::
   :header-rows: 1

   * - test
     - check
   * - ``unit:<name>``
     - the unit testbench ``<name>_tb`` in Verilator
   * - ``lane:<case>``
     - the lane testbench on the case, then the comparison of its boundary files with the
       bit-true model
   * - ``lane-sim:<case>``
     - the same in the simulator, which starts every register without reset from unknown values
   * - ``case:<case>``
     - the top-level testbench on the case
   * - ``proof:<name>``
     - the equivalence proof ``formal/<name>.sby`` of the design and the mutant

Each test first runs on the design, and a test that fails there kills nothing: its rows fail the
target. A mutant is killed when its test fails a check, including the testbench's cycle watchdog.
A build error, a crash of the simulator or a run past the time limit is no kill and fails the
target, and so does a survivor that is not in ``MUTANT_KNOWN``. The tests on the design run on the
Verilator builds of ``make test`` in the project's own ``build`` folder, which ``make mutants``
builds first where ``make test`` has not. A test that ``make test`` passed at seed 1 on the same
build and case files is taken as passed and not run again. The copies are built with the same options, through
one compiler cache with the project's builds when ``ccache`` is installed, so that a copy
compiles only the files that its fault changes. Verilator itself still reads each copy whole,
which takes most of a copy's build. A known survivor must be named under Known issues
below. At most two rows may be waived, each with its reason in the waiver column. The target
prints each mutant's result as it ends and a table of all of them at the end. ``make
mutant-proofs`` runs the proofs alone.

The front-end rows run against lane cases, the rows of the decoder, parity and records units
against their unit testbenches, the register rows other than 31 and mutants 22 and 23 against
top-level cases,
and mutants 1, 5, 8, 13, 19 and 21 as equivalence proofs. Each row names the shortest case that
was seen to kill it. Most lane rows run against ``lane_shuffled``, the shortest lane case, but
mutant 11 passes it and runs against ``lane_lock``. Mutants 4 and 15 fail ``lane_shuffled`` in the
simulator on the header checker's ``a_known``. Mutant 23 fails ``one_burst_r12`` on the parity
checker's ``a_held``, and 28 fails it with its one record missing. Mutant 30 fails
``irq_coalesce``, whose ``RECORDS`` timer check finds the cause one clock late. Mutant 31 leaves
reset with the counter access flag set, so a counter read as the first access after reset never
completes. Any other access completes and clears the flag, so the top-level cases, which begin
with a ``STATUS`` poll, pass it, and ``rb_reg_tb``, whose first access is a counter read, kills
it. Mutant 29 left the table when its line left the register block with the ring start that is
now decoded in the completing write, and mutant 31 was drawn in the register unit in its place
(``scripts/mutants.py draw --units reg --count 1``).

Mutant 16 starts the soft-buffer write queue's read pointer one entry ahead, so every entry
leaves one push late and the last entry of a run stays in the queue. ``lane_last_ticket`` ends on
a burst's final ticket and needs all 66 reads of its chunk, which the mutant never gives. The
lane comparison does not check the clock of a released ticket, so the other lane cases pass the
mutant. It has run against ``lane_last_ticket`` in the simulator only.

Mutant 22 writes a channel's second burst information slot on every clock while the channel's
next post would take that slot. It therefore needs a burst's information to arrive while the last
message of the channel's previous burst has not yet reached the parity unit. The next burst posts
its information 208 symbols (52 µs at 4 Msym/s) after the previous burst ends. In
``back_to_back_busy`` the 62 final chunks ahead of the watched channels are decoded within about
that time (the case's worst record latency is 51.6 µs), so ``back_to_back_stall`` also holds the
write channels not ready for 100 µs. The mutant fails it on the parity checker's
``a_info_found`` for channel 59. It passes ``back_to_back_busy`` and a copy of
``back_to_back_stall`` without the stall (seed 1), so the kill depends on the stall. No unit
testbench holds the parity unit's burst information, and the lane testbench ends before the
parity unit.

The proofs take the design and the mutant side by side in one miter with the same inputs, start
both in reset, and prove with k-induction that the outputs agree in every later clock. SymbiYosys
runs them rather than eqy: eqy passed mutant 19 at four channels, but it also passed a fault that
sets the valid bit of the first descriptor entry at reset, which shows a phantom burst at the
outputs, so its partition check does not see reset values. Registers
without reset and the RAM contents start equal in both copies. The miter also states that the
internal state of both copies agrees, which makes the proof inductive.

``rb_mut_sched_eq`` (mutant 19)
   The scheduler at four channels and queue depth 16. The abort flag of the first descriptor
   entry may differ only while that entry is empty, and every use of the flag is gated by the
   entry's valid bit. The output fields of an issue are compared while a chunk or marker issues.

``rb_mut_trace_eq`` (mutant 21)
   The traceback after one reset at power-up. The survivor memories are written only from the
   miter's inputs, so both copies read the same contents, and the proof replaces them by free read
   data that is equal in both copies. The mutant reports busy
   in reset and in the first clock after it and steps its unreset registers once. The decoder
   starts no traceback then, because its start needs a finished ACS chunk, so the miter assumes
   no start in those clocks. The design's unreset registers are taken equal to the mutant's after
   that step, which is one of their power-up values. The decoded bits are compared while the
   result is held.

``rb_mut_ing_eq`` (mutant 1)
   The ingest unit whole, with its context RAM. The fault changes one combinational compare, so
   this proof matches the two copies signal by signal instead of through a miter: Yosys pairs every
   signal of the design with the mutant's signal of the same name, proves each pair equal from its
   paired inputs, and closes the registers by induction, with the asynchronous resets turned into
   synchronous logic first so that reset values take part. The run fails if any pair stays
   unproven. The solver then gets the merged design, which has nothing left to prove, because its
   SMT back end does not read equivalence cells. A copy with mutant 2 applied instead leaves 32
   pairs unproven and fails.

``rb_mut_aaf_eq`` (mutant 5)
   The fault sets the read valid of the anti-alias filter at reset, which the design clears. The
   proof matches signal by signal as for mutant 1, in a small environment that puts the filter
   where the design puts it. The mutated flop is left unmatched, so the run must prove its reader
   instead. The valid is read only together with the channel's enable, which the environment
   takes from a flop that is cleared by the same reset, as in the register block. No channel is
   therefore enabled in the first clock after reset, when the mutant's valid is still set. The
   history macros are black boxes, and two of them are equal wherever all their inputs are proved
   equal. A copy of the proof in which the enables come straight from the inputs leaves the
   filter's read check unproven and fails.

``rb_mut_det_eq`` (mutant 8)
   The fault sets the detector's input valid at reset. The proof is that of mutant 5 with the
   whole detector in place of the filter: the valid is read only where it meets the channel's
   enable, which is clear in the first clock after reset. The detector's macros are black boxes.

``rb_mut_snr_eq`` (mutant 13)
   The SNR and soft-scale pipeline with the soft quantizer behind it, which is the only reader of
   the scale's mantissa and shift once the header unit has stored them with the header result.
   The fault changes the result only where the shift is exactly 0, and there it gives a mantissa
   of 255 instead of the rounded one. The proof leaves the mantissa, its exponential, the shift
   and the quantizer's registers unmatched and proves the soft value equal for every input, so
   the exponential's table is checked to give a mantissa of at least 128. The soft value is then
   7 for every nonzero input in both copies. A copy whose fault reaches shifts up to 5 leaves the
   soft value unproven and fails.

Results
-------

Each target below is a figure of the requirements or of the specification, and each result names
the make target that measured it. The README gives the same results in short.

.. list-table::
   :header-rows: 1

   * - quantity
     - target
     - result
     - measured by
   * - lost bursts and soft-buffer overflows at 64 channels, 4 Msym/s, rate 3/4, eight-message
       bursts with 16-symbol guards, 25% write backpressure, 2 ms of traffic
     - none
     - none: 1,536 of 1,536 records exact, ``DROPPED`` and ``OVERFLOW`` 0 on every channel,
       187 Mbit/s of messages
     - ``make load`` (``full_load``)
   * - peak soft-buffer fill at that load
     - reported
     - 364 of 1,024 steps
     - ``make load`` (``full_load``)
   * - decoder occupancy at that load
     - reported
     - ACS fed in 481,300 of the run's 854,512 clocks (56.3%), or 63.6% of the 756,264 clocks
       from the first record to the last
     - ``make load`` (``full_load``)
   * - worst latency from a burst's last symbol to its record
     - 100 µs at full load
     - 9.06 µs at full load; 68.7 µs with 64 channels at 1 Msym/s whose bursts end together
     - ``make load`` (``full_load``, ``latency_1msym``)
   * - a channel's records alone and at full load
     - identical
     - identical (channel 37)
     - ``make load`` (``load_alone``)
   * - full design at the slow corner, 2,780 ps clock
     - no negative slack
     - +227.6 ps buffered without wires, no negative slack; the layout estimate misses by 6 ps
       (see Known issues); 388,027 cells
     - ``make synth``
   * - layout of every block at both corners, 2,780 ps clock
     - every net routed, no router DRC violation, no negative setup, hold, recovery or removal
       slack
     - 15 of 15 blocks met, worst setup slack +80.2 ps (``rb_dec_sched``), worst hold slack
       +5.5 ps (``rb_hdr``), worst recovery slack +1,048.6 ps (``rb_reg``), worst removal slack
       +39.3 ps (``rb_dec_fetch``)
     - ``make pnr``
   * - routed netlist of every block against its RTL
     - equivalent
     - 15 of 15 equivalent
     - ``make eqcheck``
   * - synthesized netlist of the full design in the simulator, from unknown state
     - every control output known after reset, ``one_burst_r12`` passes
     - every control output known in the 3,000 clocks after reset; ``one_burst_r12`` passes
       (166 s), on the netlist of 388,027 cells
     - ``make gate-reset``, ``make gate-top``
   * - Eb/N0 at 1% message error rate, rate 1/2, 4 Msym/s, ±1% carrier offset, random timing
       phase, 2,048 messages a point at 3.50, 3.80, 4.10 and 4.40 dB (64 channels, four
       eight-message bursts each)
     - within 0.7 dB of the floating-point receiver's 3.50 dB
     - 3.69 dB, 0.19 dB above (MER 2.15%, 0.63%, 0.49% and 0.10%)
     - ``make perf-mer``
   * - Eb/N0 at 1% message error rate as above at 1 Msym/s, 2,048 messages a point at 3.80 and
       4.40 dB, against the 4 Msym/s floating-point point
     - within 0.7 dB of the floating-point receiver's 3.50 dB
     - 4.00 dB, 0.50 dB above (MER 1.71% and 0.34%)
     - ``make perf-mer-1m``
   * - timing loop jitter at Es/N0 10 dB, 4 Msym/s (16 channels, 32 eight-message bursts)
     - within 25% of linear theory
     - 0.0123 symbol rms against 0.0126 (ratio 0.98)
     - ``make perf-jitter``
   * - carrier loop jitter at Es/N0 10 dB, 4 Msym/s (the same run)
     - within 25% of linear theory
     - 0.0363 rad rms against 0.0366 (ratio 0.99)
     - ``make perf-jitter``
   * - bursts found at Es/N0 2 dB, ±1% random carrier offset, random timing phase and clock
       offset, one-message bursts: 1,024 at 4 Msym/s (``perf_detect_4m``), and 320 at 2.5 Msym/s
       with 128 at 1 Msym/s (``perf_detect_mixed``)
     - at least 99%
     - 100% in each case, with its record and in ``DETECTED``: 1,024 of 1,024 (95% lower bound
       99.71%) and 448 of 448 (99.33%), together 1,472 of 1,472 (99.80%), and no testbench error
       but the ``DETECTED`` reads (seed 1)
     - ``make perf-detect``
   * - coarse frequency error of the detector at Es/N0 2 dB, 4 Msym/s, ±1% random carrier
       offset, no clock offset, 200 one-message bursts (50 on each of channels 3, 22, 41 and 60)
     - rms at most 25% above the floating-point receiver's on the same samples
     - mean −0.0054%, rms 0.0778% of the symbol rate (worst 0.189%), floating-point rms
       0.0796% (ratio 0.98), 200 of 200 bursts compared
     - ``make perf-freq``
   * - SNR field against the floating-point estimate on the same input samples, 4 Msym/s,
       40 one-message bursts a point at Es/N0 4, 7, 10, 13 and 16 dB, and 40 noiseless bursts
     - mean difference within 0.5 dB at every point, every noiseless burst at 0x1400 (20 dB)
     - mean difference +0.04, −0.01, +0.01, +0.01 and −0.02 dB (standard deviation 0.10 to
       0.20 dB); field means 3.88, 7.13, 10.25, 13.08 and 15.96 dB, floating-point means 3.84,
       7.14, 10.24, 13.07 and 15.98 dB; 40 of 40 noiseless bursts at 0x1400
     - ``make perf-snr``
   * - false bursts in noise alone at the AGC target level, 64 channels at 4 Msym/s, 2.5 ms each
     - at most 2 in 64 channel-ms
     - 0 in 160.3 channel-ms (``DETECTED`` 0 on all 64 channels), so 0 in 64 channel-ms with a
       one-sided 95% upper bound of 1.20, and no testbench error but the ``DETECTED`` reads
       (seed 1); the same with ``SEED=2``, which draws other noise
     - ``make perf-false``
   * - bursts decoded after 20 ms of idle noise at 1 Msym/s (channels 5 and 40), four two-message
       bursts each at +100 and −100 ppm symbol-clock offset, Es/N0 10 dB
     - every message
     - 16 of 16 messages, ``DETECTED`` 4 of 4 on both channels
     - ``make perf-idle``

The performance targets ran on different states of the design. ``perf-false`` (seeds 1 and 2)
and ``perf-detect`` (seed 1) ran on the release 1.0 design. ``perf-mer``, ``perf-mer-1m``,
``perf-snr``, ``perf-jitter``, ``perf-freq`` and ``perf-idle`` ran on the release 1.0 design with
the banked RAM wrapper, before the scheduler's aging rule, the split of the carrier and header
units and the move of the register block's held amounts into its checker. The split and the
register change leave every unit boundary bit-exact (lane cases, ``make eqcheck``), and the
scheduler change moves only the order and the time at which chunks are decoded, not the decoded
bits, so the figures stand for release 1.1 too. The load figures (``make load``) ran on the current
RTL, with the disable marks of the records path and the restart timing, and gave the same
figures as before them.

Every performance target fails on a testbench error other than the ones its design expects. Two
kinds are allowed. The failed ``DETECTED`` reads of the case's final register reads, and the one
error that reports them, are written on purpose so that the testbench prints every count. In
``perf-snr`` the per-record SNR checks fail on noisy bursts, because the specification's
0.125 dB range holds against the block's own matched-filter outputs and not against the
floating-point receiver's, so the target uses the mean difference.

The floating-point receiver's timing seed once moved the sampling by the detector's fraction
alone and left the loop's pull-in in place, so it sampled off the symbol centre and its SNR
estimate fell below the true Es/N0 at 13 and 16 dB (15.48 dB at 16 dB). Its seed now adds the
pull-in since the window centre, limited to a quarter symbol, as the design guide's seed does,
and its loop restarts its integrator at the move. Its estimate at 16 dB is now 15.98 dB.

A full run of the suite with coverage (seed 1), made before ``register_sweep`` and
``back_to_back_stall`` joined it, measured 99.6% of the design's lines and 97.7% of its branches
(the registers lowest at 93.0% of branches). The coverage of the current suite is the one that
``make coverage`` prints in CI.

``make formal`` spends nearly all of its time in the scheduler's ``prove`` task. In its last run,
at a load average of about 3 to 5 on eight cores, every task passed in about 7.5 minutes:
``prove`` 424 s, ``link`` 7 s, ``bound`` 15 s, ``cover`` 22 s and ``reach`` 34 s for the
scheduler, and ``prove`` 27 s and ``cover`` 13 s for the records unit. The proofs of mutants 8
and 13 take about 5 and 2 minutes of processor time.

The last whole ``.ci/run`` on eight cores, with ``ring_restart_readback``,
``disable_last_record`` and ``reenable_first_record`` in it, ran in a clean clone with an empty
``HOME`` while a ``make load`` run shared the machine for its first ten minutes, and took
38 minutes: ``make lint test elab`` 1,260 s (130 passed, 0 failed), ``make coverage`` 3 s (99.8%
of lines, 98.9% of branches, 144 of 144 cover points), ``make formal`` 558 s (the scheduler's
``prove`` 492 s and ``bound`` 558 s side by side) and ``make mutants`` 268 s (24 killed, 6 proved
equal). The run before these three cases, on a quieter machine, took 22 minutes.

With the builds shared, ``.ci/run`` in a clean clone with an empty ``HOME``, held to two cores by
``taskset``, ran while other work kept the machine's load average between 5 and 31 on its eight
cores. ``make lint test elab`` took about 74 minutes (68 passed, 0 failed). The build of the
top-level testbench took 1,015 s of it, and each of the 37 top-level cases ran from 47 s to 587 s
(``eight_msg_r12``). The lane and unit cases in the simulator took 15 s or less each. ``make
coverage`` measured 99.7% of the design's lines and 98.5% of its branches, with 144 of the 144
cover points of the test plan hit, and ``make formal`` passed every task, the scheduler's
``prove`` in 313 s. ``make mutants`` took 691 s (24 killed, 6 proved equal), and the whole run
took 92 minutes: 4,472 s, 2 s, 313 s and 691 s for the four steps. That run had the mutant table's
earlier test column, and it ran every test of the mutants on the design again. ``make mutants``
with the table as it stands, run alone on two
cores at a load average of 6 to 17 on a tree whose top-level and lane testbenches were built, took
1,395 s (24 killed, 6 proved equal). A copy of the top-level testbench is compiled in about 100 s
through the shared cache, against about 460 s for a build without it, because only a few of its
files change.

Known issues
------------

Each entry names a failing case, a missed target, a part not built yet or a weakness of the
checks, with its reason. A case of ``KNOWN_FAIL`` stays in the suite and runs in CI without
failing it. Each entry of ``KNOWN_FAIL``, ``COVER_KNOWN`` and ``MUTANT_KNOWN`` in the Makefile must
be named here.

- A cut is timed from an earlier record of another channel by the spacing that the calibration
  pass measured, and an earlier cut can change that spacing. A first record that was still
  presented came up to 7 clocks earlier than planned after earlier cuts, so a point of
  ``reenable_first_record`` can lie that much later against its record than its offset says.
  Last records came exactly when planned in a run whose cuts all fell after them. The
  testbench prints the distance of every presented record from its disable.
- The two cases with cuts use seed 302. With seed 301 the same stimulus, without cuts, counts
  ``DETECTED`` 2 and ``NO_HEADER`` 1 on channel 2 and sets the ``HEADER`` cause, with every
  record exact, and so does channel 2 alone. The model's floating-point receiver also declares
  a second burst there, whose UW window ends about 6 symbols after the sent burst's last symbol,
  and its header fails. The counter checks of the model expect one detection per sent burst, so
  they do not follow such a declaration.
- At a symbol-clock offset of 100 ppm, a run of equal symbols gives the timing loop no error to
  track, so the sampling phase drifts by the offset times the run's length. The payload of the
  longest rate-1/2 burst (4,108 symbols) can drift about 0.41 symbol, and by an ideal
  raised-cosine estimate a single flipped bit among equal bits takes a hard-decision error from
  about 0.42 symbol.
- A timing seed that moves the sampling earlier than the interpolator's window allows is cut,
  and the timing loop must take up the rest of the move, less than one interpolant period (design
  guide, Timing).
- The receiver performance targets ran before the scheduler's aging rule, the unit split and the
  register change of release 1.1, and before the disable marks of the records path and the
  restart timing. None of these changes a decoded bit, and the performance cases disable no
  channel and restart no ring (Results).
- The specification's floating-point baselines (3.50 dB, and 3.34 dB counting decoded bursts only)
  were measured with the floating-point receiver's earlier timing seed. With its corrected seed
  ``model-mer`` gives 3.53 dB and 3.46 dB. The targets keep the specification's figure.
- The lane model cannot follow a write to ``AGC`` while channels run, and no lane case makes one
  (Lane testbench).
- At ``LOCK_THR`` 0xFFFF a noiseless burst falls out of lock after nearly every payload symbol and
  counts in ``LOCK_LOSS``, because the phase table's derotation leaves about 3 LSBs of Q'. The
  top-level cases check lock only well away from the threshold (Checks on every record).
- No lane case reaches the ±64 limit of a timing seed's slip. The slips of the lane cases in the
  simulator lie from −18 to +13 LSBs.
- The record checker leaves out the fields that the model cannot predict: the SNR of noisy bursts
  outside ``perf-snr``, the frequency below Es/N0 10 dB, the bit errors of a noisy channel and the
  alarm where noise or a cut burst can change the CRC count. The specification gives no
  per-record bound of the SNR field that the ports can show (Checks on every record).
- The ports show a record only on AW, and the specification gives no delay from the ring stage
  to AW, so ``ring_restart_readback`` cannot show in which clock after the enable write the
  restarted ring first admits a record. It requires its probes to split at one offset after a
  stop and after an error stop alike, and prints the offset (a first record written from 3 clocks
  after the enable write completes to its address handshake). Its probe after the error stop is
  placed at that offset, so a change of the delay from the ring stage to AW can leave the probe
  below the offset, and the case would then no longer test the error stop's restart there.
- The lane comparator takes a channel's enable and epoch when an item reaches a unit, not at the
  unit's liveness tests, so a disable is compared bit for bit only where the two agree (Lane
  testbench).
- Five cover points cannot be reached from the ports and are listed in ``COVER_KNOWN``:
  ``rb_tim_chk.c_mb_meet``, ``rb_det_chk.c_mb_meet``, ``rb_car_chk.c_mb_meet``,
  ``rb_car_chk.c_header_all_seeded`` and ``rb_fifo_chk.c_full_push_pop``. The reason for each is
  an argument, not a run (Coverage).
- Mutant 16 is killed only by ``lane_last_ticket`` in the simulator, because the lane comparison
  does not check the clock of a released ticket. Mutant 22 is killed only while
  ``back_to_back_stall`` holds the write channels, and no unit testbench holds the parity unit's
  burst information (Mutants).
- The register block's per-channel event sums hold only because of the event spacing that the
  design guide derives (Statistics events). ``rb_reg_tb`` drives every port at its peak at once in
  one pattern (every port from the first clock, highest channel first), not in every pattern that
  the spacing rules allow.
- The scheduler's wait bound is proved at four channels in accepted clocks: a ready chunk within
  181 and a due marker within 8, however often other channels post (``bound``, depth 2, with the
  ``prove`` properties as assumptions). The chunk bound is loose, and the harness keeps its rule of
  at most four waiting tickets per channel, counting tickets of aborted bursts. At 64 channels the
  bound (18,721 and 68 accepted clocks) is checked in simulation only (Formal proofs).
- The ``reach`` task does not show an aged head that is stuck behind an aborted burst calling its
  channel's marker. A longer run reached that case at step 14, past the task's time.
- That the decoder and the records unit never both count one burst in ``ABORTED`` rests on the
  decoder's last-message flag: the decoder sends a marker only for a burst whose final message it
  did not emit, and the records unit counts only a cut message that carries the flag. The records
  proof takes the flag from its message source and does not prove the decoder's side of the rule.
  ``disable_last_record`` and ``reenable_first_record`` check the count at the ports.
- The records unit keeps each channel's waiting ``ABORTED`` events in a 3-bit count. With write
  backpressure held for about 1.2 ms, one channel can have about 11 one-message bursts in flight
  past the decoder, and a disable discards all of them within about 40 clocks. While a ring stop
  keeps the records port on its ``DROPPED`` events, that count could pass 7 and lose events. No
  assertion watches the count and no case reaches it (design review, row D6).
- A message of an old enable whose CRC check completes after the channel is enabled again counts
  in ``MESSAGES`` and in the new enable's first alarm window, as the specification's rule for these
  counts reads (a message counts when its check completes while its channel is enabled). Its
  record is discarded.
- The records proof holds at two channels and small index widths and does not prove progress.
  By the unit's rule a burst cut by a disable can count in ``DROPPED`` as well as in ``ABORTED``
  (Formal proofs).
- ``make formal`` can fail on a heavily loaded machine. The scheduler's ``prove`` and ``bound``
  tasks took 684 s and 710 s side by side at a load average of about 17 on eight cores, and both
  passed the former 900 s limit per task at a load of about 23. The limit is now 1,800 s.
- The carrier unit, the register block, the parity unit and the decoder's output unit meet hold
  only with a second hold repair and a larger buffer budget. In the carrier unit and the register
  block hold buffers are about a third of the cells after layout (Synthesis and layout).
- The synthesis estimate of the layout misses the full design's clock by 6 ps on the product of
  the moment count and M4 in the header unit's SNR estimate (lane 1). The same path has +228 ps
  once wide nets are buffered, and the header unit meets the clock in its own layout with
  +91.6 ps (Synthesis and layout).
- The scheduler's setup slack in its own layout is +80.2 ps, on the port path from the fill
  queue's read pointer through the aged-head decision to ``sc_start_o``.
- CI misses 90 minutes on two cores. There ``make lint test elab`` alone took about 74 minutes
  and the whole run 92 minutes at a load average of 5 to 31, most of it in the build of the
  top-level testbench and its 37 cases in Verilator (Results). That run came before the LDPC
  pool's tests, the scheduler's longer proofs and the three cases of the disable and restart
  rules joined CI, so a run on two cores now will take longer, and it has not been measured. On
  eight cores the last whole run took 38 minutes.
- Under random initial state a reset net that starts low never falls in Verilator, so the flops
  behind it take their reset value only at the first clock edge. The port checkers therefore check
  the outputs in reset from the second edge on.
