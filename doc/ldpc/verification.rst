rb_ldpc verification
====================

The decoder pool is verified against the rb_ldpc interface specification and the Decoding
arithmetic section of the LDPC design guide. A Python bit-true model, written from those two
documents, generates every case: the code tables, the packets or codewords and every expected
output bit. Two module-based SystemVerilog testbenches play the cases. The core testbench drives
one ``rb_ldpc_core`` at its unit interface, so that the hardest unit is checked codeword by
codeword with every stall the pool can cause. The pool testbench drives ``rb_ldpc`` at its ports
as an integrator would. Every case runs in Verilator and in the simulator. The model and its
case generator are described in the rb_ldpc reference model document.

Core testbench
--------------

The top module is ``rb_ldpc_core_tb`` in ``dv/ldpc/tb/rb_ldpc_core_tb.sv``. It reads
``core.txt`` from the case folder and plays the three parts of the core's interface (LDPC design
guide, Unit interfaces) as the pool's units would.

.. list-table::
   :header-rows: 1

   * - interface
     - what the testbench does
   * - table copy
     - holds a 2,048-entry copy filled from the case's ``T`` lines, with every other entry set to
       random values as the table RAM is after reset. It drives ``tbl_gnt_i`` at random in each
       clock, high in 70% of clocks by default, to play the register port's accesses. The entry
       at ``tbl_addr_o`` arrives on ``tbl_data_i`` in the clock after a granted request, and
       ``tbl_data_i`` carries random values in every other clock.
   * - loading
     - loads the codewords in file order. For each it waits until ``ld_free_o`` is high, writes
       columns 0 to nb − 1 with random idle clocks between them (20% of clocks by default),
       then raises ``ld_start_i`` for one clock with the codeword's parameters on
       ``ld_params_i``. Idle clocks carry random data and columns.
   * - results
     - waits for ``res_valid_o``, for a quarter of the codewords after leaving the results
       unread for up to 20,000 clocks so that the core fills both output slots and stops. It
       compares ``res_status_o`` with the ``E`` line, then reads the
       information beats in order through ``res_rd_i`` and ``res_beat_i`` with random idle clocks
       (30% by default) and, now and then, an extra read of a random beat. It compares each
       ``res_data_o`` in the clock after its read with the ``B`` line. It pops the codeword with
       ``res_done_i`` in the clock of the last read for 30% of the codewords, and after the last
       beat's data and a random delay for the others.

The testbench also checks the following on every clock after reset:

- a table request that is not granted stays with the same address until granted;
- ``ld_free_o`` falls only in the clock after ``ld_start_i``;
- ``busy_o`` is high from the clock after ``ld_start_i`` until the clock after the
  ``res_done_i`` of the last codeword held, and low while the core holds none (a codeword that is
  only partly loaded may show either);
- ``res_valid_o`` and ``res_status_o`` do not change from the clock in which the testbench takes a
  result until its ``res_done_i``, and the next result is read from the clock after
  ``res_done_i``;
- ``ld_free_o``, ``tbl_req_o``, ``res_valid_o`` and ``busy_o`` are never unknown,
  ``tbl_addr_o`` is known with ``tbl_req_o`` and ``res_status_o`` with ``res_valid_o``;
- after the last codeword the core is empty: ``res_valid_o`` and ``busy_o`` low, ``ld_free_o``
  high.

Plusargs are ``+case=<folder>`` (required), ``+seed=N`` (default 1), ``+grant=P`` (percent of
clocks granted, 50 to 100), ``+load_gap=P`` and ``+read_gap=P`` (0 to 90), ``+hold=P`` (percent
of codewords whose results wait, default 25) and ``+watchdog=N``. The default watchdog is 20,000
clocks plus 4·(I + 1)·(256 + 32·mb) + 4·nb + 20,000 clocks for each codeword, where I is its
iteration limit.

Pool testbench
--------------

The top module is ``rb_ldpc_tb`` in ``dv/ldpc/tb/rb_ldpc_tb.sv``. It holds ``rb_ldpc`` with two
cores and an order queue of 8, and one model for each port.

.. list-table::
   :header-rows: 1

   * - module
     - role
   * - ``rb_ldpc_axis_src``
     - plays ``in.txt``: offers each beat in turn and holds it until ``s_axis_tready``, with an
       idle clock before a share of the beats set by ``in_idle``. It holds back a header beat
       that an operation of ``traffic.txt`` waits for.
   * - ``rb_ldpc_axis_sink``
     - drives ``m_axis_tready`` low in a random share of clocks set by ``out_busy``, optionally
       holds it low for ``out_hold`` clocks from the start of the traffic, and checks every beat
       taken against ``out.txt``. The testbench can raise ``m_axis_tready`` past it for a race
       write (``force_ready``).
   * - ``rb_ldpc_apb_master``
     - runs ``apb.txt``, ``traffic.txt`` and ``final.txt`` with their ``pslverr``
       expectations, and polls
   * - ``rb_ldpc_tb_pkg``
     - case file reading and parsing

A run goes as follows. The testbench reads ``tb.txt``, ``in.txt`` and ``out.txt`` and stops with a
failure if a file is missing or holds a line it cannot parse. It holds ``rst_n`` low for 20
clocks, releases it between clock edges and starts ``apb.txt`` in the first clock after the
release. When ``apb.txt`` is done it starts the input and the output backpressure together, and
times a ``STAT_CLEAR`` write to complete in the clock in which the first header beat is taken
(from the clocks that a first ``STAT_CLEAR`` write took). The clear goes first, so ``final.txt``
still finds every header counted.

While packets flow, the APB master reads a register or a table entry every 1 to 100 clocks:
``ID`` (compared with its value), ``STATUS`` and ``PROF_BUSY`` (no ``pslverr``), and table entries
that ``apb.txt`` wrote (compared in their fields). Table reads are always allowed and take a core's
table port for a clock, which must change no output bit.

If the case has a ``traffic.txt``, its operations run one after another while packets flow, each
once its trigger is met. An operation triggered at header N runs before header beat N (counted
from 0) is offered: the source holds that header until every operation triggered at it has
completed, so packet N and later ones see their effect and earlier ones do not. This is what lets
the model know the profile in force at each header. An operation triggered at status N runs once N
output packets have been taken, and one triggered at clock N runs N clocks after the previous
operation. ``HOLD N`` holds ``m_axis_tready`` low for N clocks from then on. ``RACE <addr>
<data>`` waits until an output beat waits under backpressure, then writes and drives
``m_axis_tready`` high in exactly the access-phase clock in which ``pready`` is high, so that the
beat leaves in the clock in which the write completes. The testbench checks that exactly that
beat left with the write.

With ``early_input 1`` in ``tb.txt`` the source offers the first header beat in the first clock
after the reset is released, while ``apb.txt`` starts in that clock too. The header waits for
``CTRL.ENABLE``, which ``apb.txt`` sets after every profile, and the run has no timed
``STAT_CLEAR``.

After the last expected output beat has been checked the testbench polls ``STATUS.IDLE`` until it
reads 1, runs ``final.txt``, reads ``IRQ_STATUS`` and ``IRQ_ENABLE`` and compares ``irq`` with the enabled
causes. The run passes only if every check passed and every expected beat was checked, and then
prints ``PASS rb_ldpc_tb <case>`` as its last line. It stops with ``$fatal`` at the watchdog
or after 40 errors. Without a ``watchdog`` line in ``tb.txt`` the limit is 200,000 clocks plus
``out_hold`` plus 2,000 clocks per input beat.

The testbench checks these rules of the interface specification:

- every output beat taken matches the next line of ``out.txt``: ``(tdata & mask) == data`` and
  ``tlast`` equal. A beat past the last expected one is an error;
- ``m_axis_tvalid``, ``m_axis_tdata`` and ``m_axis_tlast`` do not change while a beat waits;
- a beat inside a packet, after its header beat has been taken, waits at most one clock for
  ``s_axis_tready``;
- an APB access completes at most four clocks after its setup phase. The first access after the
  reset may wait up to 64 clocks while the reset synchronizer holds the block;
- each ``W`` and ``R`` completes without ``pslverr``, each ``WE`` and ``RE`` with it, and a read
  with ``pslverr`` returns 0;
- ``s_axis_tready``, ``m_axis_tvalid``, ``pready`` and ``irq`` are low while ``rst_n`` is low,
  from its second clock edge on, and never unknown after the reset;
- ``irq`` equals the OR of ``IRQ_STATUS & IRQ_ENABLE`` at the end of the run;
- at most 12 headers have been accepted whose status beat has not yet left: 8 for the order
  queue, which a packet leaves when its last beat enters the output buffer, and 4 for the beats of
  that buffer (LDPC design guide, sections Input and dispatch and Output). ``s_axis_tready``
  therefore stays low at a header while the pool is full. The largest count is printed at the
  end of the run.

With random initial values in Verilator, a synchronized reset that starts low has no falling edge
in simulation, so the flops behind it take their reset at the first clock edge. The reset check
therefore starts at the second edge.

Reset in traffic
   With ``+reset_at=P`` the testbench resets the pool in traffic once, after P percent of the
   input beats have been taken. The output beats taken before the reset must match the start of
   ``out.txt``. It holds ``rst_n`` low for 20 clocks, checks the ports in reset, releases it and
   runs ``apb.txt`` again from the first clock after the release, because the reset clears every
   register and disables every profile. It then plays the whole case again and checks it in full,
   ``final.txt`` included.

Plusargs are ``+case=<folder>`` (required), ``+seed=N`` (default 1), ``+reset_at=P`` (default 0,
no reset in traffic) and ``+schedule_ps=T``, which the performance runs use to offer header beats
no faster than one every T picoseconds.

Case files
----------

The model's case generator, ``dv/ldpc/model/ldpcgen.py``, turns a case description
``dv/tests/cases/ldpc/<case>.json`` into a folder of plain text files. Numbers are hexadecimal
unless stated, and a line that starts with ``#`` is a comment.

.. list-table::
   :header-rows: 1

   * - file
     - lines
   * - ``core.txt``
     - ``T <taddr> <entry>``: a table entry, all before the first codeword. ``P <params>``: a new
       codeword with ``ld_params``. ``L <col> <data>``: a loading column (col decimal, 128
       digits), nb of them. ``E <status>``: the expected ``res_status``. ``B <beat> <data>``:
       an expected information beat (beat decimal), ⌈k/128⌉ of them, none for a table error.
   * - ``apb.txt``, ``final.txt``
     - ``W <addr> <data>`` and ``WE <addr> <data>``: a write without and with ``pslverr``.
       ``R <addr> <data> <mask>``: a read with ``(prdata & mask) == data``. ``RE <addr>``: a read
       with ``pslverr``. ``P <addr> <data> <mask>``: reads until ``(prdata & mask) == data``.
   * - ``traffic.txt`` (optional)
     - ``<trigger> <count> <operation>``: an operation of ``apb.txt``, ``HOLD <clocks>`` or
       ``RACE <addr> <data>``, with
       the trigger ``header``, ``status`` or ``clock`` and a decimal count. Header counts must
       not fall from one line to the next.
   * - ``in.txt``
     - ``<tlast> <data>``: one input beat.
   * - ``out.txt``
     - ``<tlast> <data> <mask>``: one expected output beat. The mask clears only the status beat's
       ``CORE`` field, which the pool chooses.
   * - ``tb.txt``
     - ``out_busy`` (percent of clocks with ``m_axis_tready`` low), ``in_idle`` (percent of beats
       after an idle clock), ``watchdog`` (clocks), ``out_hold`` (clocks with
       ``m_axis_tready`` held low from the start of the traffic) and ``early_input`` (0 or 1),
       decimal. Any other key is an error.

Cases
-----

Every case is generated with its own seed from its description, so its files are the same on
every run. The testbench seed (``SEED``, default 1) sets the grants, gaps, reads and backpressure.

.. list-table::
   :header-rows: 1

   * - case
     - testbench
     - content
   * - ``ldpc_core_shared``
     - core
     - Z = 32, eight short layers of two and three blocks that share columns two and three
       layers apart, so that a later layer reads a column that an earlier layer has not yet
       written back; 8 codewords, noisy and random
   * - ``ldpc_core_full_layer``
     - core
     - a layer of weight nb (10 blocks, then the same columns in reverse order), and a random
       table at Z = 8 with two layers of 32 blocks
   * - ``ldpc_core_short_after_long``
     - core
     - Z = 24, layers of 2 blocks after layers of 14, 12 and 16 blocks
   * - ``ldpc_core_dup``
     - core
     - two tables with a column twice in one layer (table error), each followed by codewords of
       a good profile that must decode normally
   * - ``ldpc_core_z8``, ``ldpc_core_z27``, ``ldpc_core_z64``
     - core
     - the smallest, an odd and the largest lifting size, with dual-diagonal tables of several
       sizes
   * - ``ldpc_core_mb2``
     - core
     - mb = 2, nb = 32, Z = 64, so k = 1,920 bits in 15 beats
   * - ``ldpc_core_noconv``
     - core
     - codewords that never converge, one of them with an iteration limit of 32
   * - ``ldpc_core_et1``
     - core
     - noiseless codewords that stop after one iteration, at LLR magnitudes from 1 to 128
   * - ``ldpc_core_ref``
     - core
     - two noisy codewords of each of the four reference codes
   * - ``ldpc_ref_codes``
     - pool
     - one noisy packet of each reference code
   * - ``ldpc_mixed``
     - pool
     - 24 packets of seven profiles in shuffled order across both cores, with a short, a long, a
       header-only, a disabled-profile and a table-error packet and short noiseless packets,
       refused register writes and an unmapped access, 50% output backpressure and 60% input
       gaps, so that one core's packets follow each other
   * - ``ldpc_z_odd``
     - pool
     - Z = 8, 12, 13, 27, 36 and 45, so that block columns start inside a beat and, for Z = 8 and
       12, the last beat completes two columns, with 5% input gaps
   * - ``ldpc_both_busy``
     - pool
     - ten reference packets at 10 iterations with 90% output backpressure, so that both cores
       hold finished codewords and the input waits
   * - ``ldpc_err_format``
     - pool
     - a short, a long and a header-only packet, a packet of a table with a column twice in one
       layer and one of a disabled profile, each followed by a packet that decodes, and a
       reference profile disabled at a header while its two earlier packets load and decode
       (``PROF_BUSY`` and ``PROF_CTRL`` read busy then). Its next packets, one of them long, end
       with code 3, and a short packet of the bad table ends with code 1
   * - ``ldpc_reconfig``
     - pool
     - profile 3 (Z = 16, nb = 12, mb = 6) is disabled at a header while its packets load and
       decode and packets of two other profiles run. Writes to its ``PROF_CFG``, ``PROF_DEC``
       and table answer ``pslverr`` while it is enabled and while it is busy, and reads show it
       unchanged. Once ``PROF_BUSY`` shows it idle it is rewritten with Z = 32, nb = 16, mb = 8,
       a new table and other decoding settings while the other profiles' packets flow, and
       enabled again. Later packets decode with the new code
   * - ``ldpc_table_stall``
     - pool
     - six reference packets at 10 iterations while the table of an idle, disabled profile is
       rewritten six times (about 60 entries each), so that table writes meet both cores' table
       reads
   * - ``ldpc_regs``
     - pool
     - every register's reset value, a write and a read of every writable register and table
       entries of every profile with their reserved bits, writes to read-only registers, illegal
       ``PROF_CFG`` and ``PROF_DEC`` values, writes to an enabled profile and reads and writes
       of unmapped addresses, all with their ``pslverr``, then four packets
   * - ``ldpc_out_hold``
     - pool
     - 20 packets of two profiles with ``m_axis_tready`` held low for 36,000 clocks (100 µs),
       then 20% backpressure, so that the pool fills and the input waits
   * - ``ldpc_races``
     - pool
     - with the output held, the table-error status beat of the first packet leaves in the clock
       in which a write of 1 to ``IRQ_STATUS.TABLE_ERR`` completes (the bit must stay set), and
       the status beat of the second packet leaves in the clock in which a ``STAT_CLEAR`` write
       completes (it must stay counted, and the first packet and the three headers before must
       not)
   * - ``ldpc_first_clock``
     - pool
     - ten packets of two profiles whose first header beat is offered in the first clock after
       the reset, together with the first APB access of the register setup

``ldpc_mixed``, ``ldpc_both_busy``, ``ldpc_reconfig``, ``ldpc_out_hold`` and
``ldpc_first_clock`` also run with a reset after 40% of their input beats, as the tests ``<case>.ldpc-reset-verilator`` and
``<case>.ldpc-reset-sim``. In ``ldpc_mixed`` the reset comes while packets load, decode and
leave. In ``ldpc_both_busy`` it comes while both cores are busy and the input waits, and in
``ldpc_out_hold`` while the output is held and the pool is full. In ``ldpc_first_clock`` the
second pass offers its first header in the first clock after the reset. The operations of
``traffic.txt`` run in the second pass only.

Every error and the statistics are checked at the end of each case by ``final.txt``, which reads
every statistic and ``IRQ_STATUS`` against the model's counts, and ``irq`` is compared with the
enabled causes. ``STAT_CLEAR`` with a header accepted in the same clock is part of every pool
case without ``early_input`` (see the run above).

Checkers
--------

The bound checkers of the units are listed in ``dv/ldpc/sva/rb_ldpc_core_sva.f`` (the core's)
and ``dv/ldpc/sva/rb_ldpc_sva.f`` (the pool's, which also reads the core's list), and are built
into the testbenches with assertions on, so a failed assertion fails the run. Their properties are
given here as their designers state them.

.. list-table:: Core checker (``rb_ldpc_core_chk``)
   :header-rows: 1

   * - property
     - meaning
   * - ``a_load_free``
     - ``ld_we_i`` or ``ld_start_i`` only while ``ld_free_o`` is high
   * - ``a_free_falls``
     - ``ld_free_o`` falls only in the clock after ``ld_start_i``
   * - ``a_table_hold``
     - a table request not granted is held with the same ``tbl_addr_o`` in the next clock
   * - ``a_done_valid``
     - ``res_done_i`` and ``res_rd_i`` only while ``res_valid_o`` is high
   * - ``a_result_stable``
     - ``res_valid_o`` and ``res_status_o`` hold until ``res_done_i``
   * - ``a_busy``
     - ``busy_o`` is high while ``res_valid_o`` is high or ``ld_free_o`` is low
   * - ``a_buffers``
     - while the core holds a codeword, the loading posterior memory is never the decoding one
   * - ``a_slot_write``, ``a_slot_count``
     - no write into an output slot that holds a result not yet popped, and the slot count
       equals the slots held
   * - ``a_pending_read``
     - no read of a column that a pending bit (set at a read of the decoding memory, cleared at
       its write-back) marks as pending. The core stalls and has no bypass.
   * - ``a_read_write``
     - no read and write-back of one column in one clock
   * - ``a_write_pending``
     - every write-back goes to a column read earlier and not yet written back
   * - ``a_wb_order``, ``a_wb_first``
     - write-backs leave one a clock in layer order, and the first of a codeword is block 0 of
       layer 0
   * - ``a_diff_bound``, ``a_diff_pointers``
     - at most 64 entries of the difference buffer reserved, and its pointers agree with that
       count
   * - ``a_rq_bound``, ``a_rq_pop``
     - at most 4 layer results reserved, and none popped from an empty queue
   * - ``c_pending_wait``, ``c_both_slots``
     - cover points: a read stalled on a pending column, both output slots full

.. list-table:: Pool checkers
   :header-rows: 1

   * - checker
     - properties
   * - ``rb_ldpc_axis_chk`` on ``s_axis`` and ``m_axis``
     - ``tvalid`` held until ``tready`` (``a_held``), ``tdata`` and ``tlast`` stable while
       waiting (``a_stable``), ``s_axis_tready`` and ``m_axis_tvalid`` low in reset
       (``a_reset``), no unknown handshake or data (``a_known``); cover ``c_stall``
   * - ``rb_ldpc_apb_chk``
     - ``a_access``, ``a_hold``, completion within four clocks of the setup phase (``a_wait``),
       ``a_known_ready``, ``a_known_response``, ``pready`` and ``irq`` low in the synchronized
       reset after its first clock edge (``a_reset``), ``a_irq_known``; covers ``c_error`` and
       ``c_wait``
   * - ``rb_fifo_chk`` (the demodulator's) on the order queue and the output buffer
     - ``a_no_overflow``, ``a_no_underflow``, ``a_bound``, ``a_flags``, ``a_count``; covers
       ``c_full`` and ``c_full_push_pop``, the second unreachable in the pool because nothing
       pushes into a full queue or buffer
   * - ``rb_ldpc_pool_chk``
     - a status beat leaves only while an accepted header is outstanding (``a_no_extra``), an
       idle pool holds no packet (``a_idle_empty``), information is read only from the core that
       the order queue's head names, and only for error code 0 (``a_read_head``); cover
       ``c_both_held``
   * - ``rb_ldpc_in_chk``
     - one order queue push per accepted header (``a_one_entry``), none into a full queue
       (``a_no_overflow``), a loading header goes to a core with ``ld_free`` high
       (``a_free_core``), a packet starts filling only after its predecessor's last column
       (``a_restart``), at most Z_max + 16 bytes held for repacking (``a_fill_bound``),
       ``s_axis_tready`` inside a packet never low two clocks in a row and low only for Z below
       16 (``a_stall_short``, ``a_stall_z``), and per core: writes only while ``ld_free`` is high
       (``a_write_free``), columns in order (``a_write_order``), ``ld_start`` after exactly nb
       writes (``a_start_full``); covers ``c_stall``, ``c_back_to_back``, ``c_header_last``
   * - ``rb_ldpc_table_chk``
     - every access answered in the next clock (``a_answer``), no table write to an enabled or
       busy profile (``a_table_locked``), the register port takes a core's table port one clock
       at a time (``a_grant``), and per profile: no status beat without a packet in the pool
       (``a_no_underflow``), ``PROF_BUSY`` equal to a packet count (``a_busy``), parameters
       unchanged while enabled or busy (``a_params_locked``); cover ``c_port_taken``
   * - ``rb_ldpc_out_chk``
     - ``tlast`` on a status beat exactly for a nonzero error code (``a_status_last``), one
       departure event per packet (``a_status_marked``), ``tlast`` on the ⌈k/128⌉-th
       information beat (``a_info_last``), a core's status beat only while its ``res_valid`` is
       high (``a_head_finished``), no pop of an empty order queue (``a_pop``), no push into a
       full output buffer (``a_buffer``), and per core ``res_rd`` and ``res_done`` only with
       ``res_valid`` (``a_read_valid``); covers ``c_same_core`` (a core's packet leaving in the
       clock after that core's previous ``res_done``) and ``c_full``
   * - ``rb_ldpc_reg_chk``
     - one table access at a time (``a_one_access``, ``a_done_pending``), ``pready`` only with ``psel``
       and for one clock (``a_ready_selected``, ``a_ready_once``), an interrupt event sets its
       bit whatever the W1C write in the same clock (``a_event_sets``), ``irq`` equal to
       ``|(IRQ_STATUS & IRQ_ENABLE)`` (``a_irq``), ``STAT_PKT_IN`` after ``STAT_CLEAR`` holding
       only the header of the clearing clock (``a_clear``); cover ``c_clear_event``

Running
-------

.. list-table::
   :header-rows: 1

   * - command
     - what it runs
   * - ``make ldpc-lint``
     - Verilator ``-Wall`` and slang on ``rb_ldpc`` and on both testbenches (also part of
       ``make lint``)
   * - ``make ldpc-elab``
     - the design check of ``rb_ldpc`` before synthesis (also part of ``make elab``)
   * - ``make <case>.ldpc-core-verilator``, ``make <case>.ldpc-core-sim``
     - one core case in Verilator or in the simulator
   * - ``make <case>.ldpc-verilator``, ``make <case>.ldpc-sim``
     - one pool case in Verilator or in the simulator
   * - ``make <case>.ldpc-reset-verilator``, ``make <case>.ldpc-reset-sim``
     - one pool case with a reset in traffic (``LDPC_RESET_AT``, default 40 percent)
   * - ``make -k ldpc-test``
     - every LDPC test, with a line for each result
   * - ``make test``
     - every test of the repository, the LDPC tests included

You can run any of these alone, and ``SEED=N`` changes the testbench seed. Each testbench is built
once in Verilator for all of its cases, with the line and branch coverage of ``make coverage``. The simulator compiles the testbench with each run. A case is generated into
``build/ldpc/cases/<case>/`` when its description or the model changes. A missing tool, file or
generator makes the test fail.

Results
-------

The throughput, latency and error-rate runs (``make ldpc-perf-load``, ``make ldpc-perf-sat`` and
``make ldpc-perf-fer``) play the pool testbench outside CI, and their figures are in the LDPC
performance results.

.. list-table::
   :header-rows: 1

   * - command
     - result
   * - ``make -k ldpc-test`` with ``SEED`` 1 to 7, before the error, reconfiguration,
       register, race, hold and first-clock cases were added
     - 34 of 34 tests pass at each seed
   * - ``make -k ldpc-test`` with ``SEED`` 1, 2 and 3, with those cases
     - 54 of 54 tests pass at each seed
   * - ``make <case>.ldpc-verilator`` and, for the cases with a reset, the reset test, for
       ``ldpc_err_format``, ``ldpc_reconfig``, ``ldpc_table_stall``, ``ldpc_regs``,
       ``ldpc_out_hold``, ``ldpc_races`` and ``ldpc_first_clock``, ``SEED`` 1
     - 10 of 10 tests pass
   * - ``make ldpc-lint``
     - no warning in Verilator or slang
   * - ``make ldpc-elab``
     - passes

With ``-j3`` one round of ``make -k ldpc-test`` takes about four minutes.

Known issues
------------

The testbench's bound on headers outstanding at the ports was first 8, the order queue's depth,
and ``ldpc_err_format`` failed it at ``SEED`` 2 and 3 with 9 outstanding while every output beat
matched the model. That bound was stricter than the interface specification, which limits only the
order queue. The LDPC design guide pops the queue when a packet's last beat enters the four-beat
output buffer, so the bound is now 12. A profile's busy count can therefore reach
``QUEUE_DEPTH`` + 5, and its width now allows that. The testbench cannot see the counter, so the
bound is not checked at the ports.

``rb_fifo_chk.c_full_push_pop`` cannot be reached in the pool, because neither the order queue
nor the output buffer is pushed while full. It is listed in ``COVER_KNOWN`` for the demodulator
already.

The generator follows writes in ``traffic.txt`` to ``IRQ_STATUS`` and ``STAT_CLEAR`` only as
race writes at a header with the output held from the start, and refuses other writes to them and
a ``CTRL`` value other than 1. A profile changed by an operation that is not triggered at a header
may not be named by a packet until the next header trigger. Whether a profile is still busy when
a traffic write reaches it is not modelled: the case sets ``W`` or ``WE`` from the timing it was
built for (a packet of 10 iterations just loaded), and the testbench checks the answer.

The pool's first-in, first-out property (every accepted packet yields exactly one output packet,
in input order) is checked in every case and by the pool's checkers, but it has no formal proof
yet. No deliberate test bugs of the pool are in the mutant table yet.

The pool has been synthesized (``make ldpc-synth``) but not laid out, and no equivalence check of
its netlist has run. Its clock target is met only before layout. The synthesis self-check reported
one of 1,664 word groups as simulated rather than proved.

The core evaluates the syndrome of a codeword after its last iteration rather than alongside the
next codeword. It costs 104 to 164 clocks per codeword, within the budget of the LDPC plan.

The core's checker reads two signals of the write-back unit by hierarchical name, so a rename
inside ``rb_ldpc_core_wb`` breaks its bind.

With the pool otherwise empty every packet goes to core 0, so ``ldpc_perf_cores`` shows core 1
decoding only at full load. At 512 Mbit/s core 1 takes no rate-3/4 packet, because one core
decodes that code at about 560 Mbit/s. The occupancy that ``make ldpc-perf-load`` prints counts
the clocks with ``busy_o`` high, which includes a loaded codeword that waits.

At offset 1, the reset value of ``PROF_DEC``, the rate-1/2 reference code's bit-true decoder lies
0.28 dB above the floating-point decoder at 1% frame error rate on a 0.1 dB grid and 0.32 dB on a
0.2 dB grid, at the 0.3 dB limit within its spread. The error-rate runs program offset 2 for that
code (0.06 dB). The rate-2/3 reference code stalls 44 clocks in its 81 blocks an iteration,
because its degree-5 information columns cannot avoid neighbouring layers. It is not one of the
throughput codes.

``scripts/coverage.py`` counts the LDPC files under the demodulator's ``common`` row, because its
``rtl/*.v`` pattern matches ``rtl/ldpc/`` too.
