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
     - write, read, poll and check tasks, and the interpreter for ``setup.txt`` and ``final.txt``
   * - ``rb_axi_mem``
     - AXI4 write subordinate with random ``awready`` and ``wready``, a settable write response
       latency, an error response on a chosen write, and reset with the block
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
``PASS rb_tb <case>`` as its last line. A failure ends with ``$fatal``.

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
   of the same names, and ``+max_errors=N`` (default 20) stops the run after that many errors.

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

Error response and reset in traffic
-----------------------------------

With ``axi_error N`` the write response of the N-th write after reset (from 0) is SLVERR. The
records before it are checked as usual, so each channel's records must be the first of its expected
list, in order. At the end the checker reads ``STATUS``, ``RING_PROD``, ``RING_FAIL`` and
``AXI_ERR`` and requires ``RING_STOPPED`` and ``RING_IDLE`` set, ``RING_PROD`` and
``RING_FAIL.SLOT`` at the failed slot, ``RING_FAIL.LATER`` equal to the number of later writes
that the memory answered with OKAY, and one error counted.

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

Port checkers
-------------

The checkers in ``dv/sva`` are bound to ``rb_top`` in ``dv/sva/rb_bind.sv`` and use only its port
names. They run in every top-level test. Unit checkers are added to the same bind file and to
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
   reads once and checks, ``D <clocks>`` (decimal) waits. A transfer that ends with ``pslverr`` is
   an error. ``final.txt`` is optional and runs after the last ring drain.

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
      * - ``H <clocks>``
        - software stops advancing ``RING_CONS`` for that many clocks; meanwhile it reads
          ``RING_PROD`` and ``RING_RSVD`` to measure how long the ring has no room for the
          case's largest burst
      * - ``A <clocks>``
        - the memory holds ``awready`` and ``wready`` low for that many clocks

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
        - number of the write, from 0 after reset, that gets an SLVERR response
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

Unit testbenches
----------------

Only the decoder, the CRC engine and the record unit get a testbench of their own. Each is
``dv/tb/unit/<name>_tb.sv`` with its file list ``dv/tb/unit/<name>_tb.f``, takes ``+seed=N``,
prints its progress and ends with ``PASS <name>``. ``make test`` builds and runs every file list it
finds there in Verilator and in the simulator. A run passes only with exit status 0 and its PASS
line.

Tests
-----

``make test`` runs the unit testbenches, the cases of ``TOP_CASES`` in Verilator and the cases of
``SIM_CASES`` in the simulator. A case in ``KNOWN_FAIL`` runs and reports, but does not fail the
target, and must be listed in the README's known issues.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - what it checks beyond every record
   * - ``rb_par_crc`` (unit)
     - CRC engine alone
     - the checks of its own testbench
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
   * - ``axi_error_restart``
     - SLVERR on the eleventh write with six channels writing four-message bursts, then a ring
       restart by software while bursts are half written
     - ``RING_FAIL``, ``RING_PROD``, ``STATUS`` and ``AXI_ERR`` at the stop, reservations
       cleared, no record of a cut burst after the restart, ``DROPPED`` per burst, later bursts
       decode
   * - ``ring_stop_restart``
     - ring stopped by its enable bit with six channels writing, idle, reprogrammed and enabled
     - as ``axi_error_restart`` without the error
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
   * - ``pm_wrap_r12``
     - noiseless eight-message rate-1/2 bursts at full level with all-zero, all-one and random
       messages
     - bit-exact records over 2,054 steps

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

The receiver's figures are measured by the performance targets (``make perf-mer``,
``perf-mer-1m``, ``perf-detect``, ``perf-false``, ``perf-jitter``, ``perf-idle`` and
``perf-freq``), which run outside CI and print each figure beside its target. A check that a
disable meets a chunk in the decoder is not written, because the ports do not show it.

Formal proofs
-------------

``make formal`` runs every proof of ``formal/`` with SymbiYosys, one task at a time, and prints
each task's mode, its depth where it has one, and its result. A task passes only when SymbiYosys
reports PASS. A failed task, an undecided proof, a crash or a task that runs past
``FORMAL_TIMEOUT`` (900 s) fails the target. The proofs read the RTL of the scheduler and of the
records unit unchanged. The harnesses state each property as an immediate assertion, because the
proof front end takes no temporal operators. The checkers ``rb_dec_chk`` and ``rb_rec_chk`` carry
the properties as concurrent assertions, so every top-level test checks them at full size, with
the exceptions given below.

.. list-table::
   :header-rows: 1

   * - task
     - size
     - method
     - properties
   * - ``rb_dec_sched`` ``prove``
     - 4 channels on 2 lanes, 16-deep ticket queues, at most 4 tickets waiting per channel,
       2-bit tags, bursts of 1 to 4 chunks
     - k-induction, depth 3 (Bitwuzla)
     - every chunk is issued once, in order, with its burst's tag, index, final flag and start;
       one marker per aborted burst; a ticket leaves only from a channel that has one; whenever
       work waits and the datapath takes both kinds of item, one ticket or marker leaves; the
       pending counts, busy flags and queue contents match the reference; no ticket or
       descriptor is lost
   * - ``rb_dec_sched`` ``bound``
     - as ``prove``, with each lane posting at most one event every 4 clocks and neither ready
       input low for two clocks running
     - bounded model check from reset, depth 29 (ABC ``bmc3``)
     - a channel with a chunk or marker due is served within 24 clocks
   * - ``rb_dec_sched`` ``cover``
     - as ``prove``
     - cover, depth 16
     - final chunk after earlier ones, both kinds of marker, a discarded ticket, a chunk issued
       from the burst-end queue
   * - ``rb_rec`` ``bmc``
     - admission, record queue and AXI4 manager at 2 channels, ring of 4 to 8 slots, bursts of
       1 to 4 records, at most 4 writes outstanding
     - bounded model check from reset, depth 10 (ABC ``bmc3``)
     - see below
   * - ``rb_rec`` ``cover``
     - as ``bmc``
     - cover, depth 14
     - a complete burst published, an error response with writes outstanding, a refused burst, a
       stop that cuts an admitted burst, a write launched while an earlier one is unanswered

The ``bound`` task takes the assertions of the ``prove`` task as assumptions. That is sound
because ``prove`` shows them in every reachable state, and ``bound`` only narrows the inputs. It
then checks the wait bound alone. Because the check is bounded, it only covers waits that start
in the first few clocks after reset. The bound applies to the harness's 4-clock lane spacing and
1-clock ready gaps. At full size, simulation checks ``a_bounded``, counted in issue opportunities.

The records harness drives the units with a parity-side source and an AXI4 subordinate. The
source sends, per channel, bursts of 1 to 4 records in index order, or an abort after the first
record, and nothing for a disabled channel. The subordinate stalls the address and data channels
at will and may return SLVERR or hold a response for any time, but answers only a write whose
address and last beat have both arrived. Software moves ``RING_CONS`` forward over published
records only, and restarts the ring only from idle. Up to the depth of the ``bmc`` task, the
harness checks that:

- every write goes to a slot from ``RING_PROD`` up to the slot before ``RING_CONS``, so it never
  touches a record that software has not read, and the ring never fills completely;
- ``RING_RSVD`` plus the unread records never exceeds ``RING_SIZE`` − 1, and covers every
  outstanding write while the ring runs;
- the records of each burst are written in index order and each once, and a channel's next burst
  starts only after the previous one was written in full or was cut by an abort, a disable, a
  stop or an error response;
- each dropped-burst count is attributed to one burst (refused at admission, cut by a stop, or
  ending in a write at or after a failed one), no burst is counted twice, and no burst whose last
  record was published is counted.

The message bits are left free. The unit's 16-bit burst number is cut to 3 bits in the harness,
so the source is kept from reusing a number while a record with it is still in the unit, which
the full-width number guarantees. The top-level glue of the records unit (the clock of delay on
a stop and the sum of the drop counts) is restated in the harness, not read from ``rb_rec``.

In simulation, ``rb_rec_chk`` checks the first three items as ``a_ring_slot``,
``a_reserved_free``, ``a_record_order`` and ``a_record_complete``. It checks the drop count only
as a total (``a_drop_once``): no channel counts more dropped bursts than bursts that reached the
ring stage. ``rb_dec_chk`` holds its own reference of the scheduler with the ordering properties,
and ``a_bounded`` bounds the wait in issue opportunities, not in clocks, because the lanes of the
full design are not spaced as in the harness.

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
   * - each rate, each message count 1 to 8, a CRC failure, back-to-back bursts on one channel,
       a burst dropped at the ring, an overflow, a disable in mid-burst, a reset in traffic, ring
       wrap
     - not yet written
