Runner-BDM design review
========================

The plan was reviewed before design work by reviewers who had no part in it. They worked concrete
cases through it and reported the faults they could show. The plan was fixed as the table says. A
test marked not yet written does not exist yet, and a test that exists but fails is listed in the
verification document's known issues.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - 1
     - With traceback at one step a clock, a 320-step chunk, then a 262-step final chunk, lets the
       next chunk's ACS overwrite the start of the first survivor bank before the traceback has
       read it, and the bit LIFO is overwritten too. Messages fail their CRC only at full load.
     - high
     - Traceback at two steps a clock from even and odd survivor banks, an interlock that holds
       the ACS off a bank not yet released, an assertion that the interlock never waits in normal
       traffic, and a double-buffered LIFO.
     - ``rb_dec`` unit testbench: non-final, final and non-final chunks back to back on different
       channels, every bit checked, clocks per chunk and interlock waits reported, and the
       interlock assertion in the decoder checker. Same channel alone and at full load, records
       compared:
       ``full_load_alone`` and ``load_alone.compare`` (``make load``).
   * - 2
     - A lag-one differential UW correlation at Es/N0 2 dB finds only 91% to 98% of bursts at the
       threshold that keeps false alarms within 2 per 64 channel-ms.
     - high
     - Four coherent 16-symbol segments combined differentially, with a power-normalized
       threshold.
     - Detection and false-alarm baselines of the floating-point model (``model-detect``,
       ``model-false``), and the same runs on the RTL: ``perf-detect`` (1,472 bursts at 2 dB,
       all found) and ``perf-false`` (no false burst in 80 channel-ms).
   * - 3
     - Frequency from lag-one products has a spread of about 1% of the symbol rate at 2 dB, so
       the carrier loop would need ±3.3% pull-in and slips or locks wrong in 3% to 7% of bursts.
     - high
     - Coarse frequency from the angle of the segment products, which span 16 symbols: about
       0.02% accuracy and ±3.1% pull-in.
     - ``perf-freq``: coarse frequency error over ±1% at 2 dB on 200 bursts, 0.0805% of the
       symbol rate rms in the RTL and in the floating-point receiver on the same bursts.
       ``offsets_10db`` decodes bursts at ±1% offset at 10 dB, and every record's frequency
       field is checked against the true offset.
   * - 4
     - A data-aided training loop started near 180 degrees locks to 0 within the UW, and a π flip
       from the UW correlation sign then inverts a correct lock. Every message of the burst
       fails, noiseless ones included.
     - high
     - No training and no flip. The coherent UW correlation, derotated by the coarse frequency,
       gives the starting carrier phase with its sign, and the Costas loop starts from it at the
       header.
     - ``phase_sweep``: noiseless bursts over the full circle, densely near 90, 180 and 270
       degrees, every bit checked.
   * - 5
     - A 70-symbol carrier delay line makes the last-symbol-to-record time about 131 µs at 1
       Msym/s with 64 aligned burst ends, over the 100 µs limit.
     - high
     - A delay line of about 8 symbols that only covers the detector's latency. The budget is
       about 56 µs at 4 Msym/s and 68 µs at 1 Msym/s.
     - Latency is measured on every record of every top-level case against ``latency_us``.
       ``full_load`` and ``latency_1msym`` (64 channels at 1 Msym/s with aligned burst ends) in
       ``make load``.
   * - 6
     - Tickets that name only a channel outlive an abort. After a disable and re-enable, or an
       overflow, a stale ticket decodes chunk 0 of the next burst before its data is written, and
       the free pointer can pass the write pointer.
     - high
     - Tickets carry the burst tag and are discarded at the queue head when their burst is gone.
       A per-channel count of pending tickets gives the drained status.
     - ``reconfig`` (disable and re-enable of six channels near the time their first chunk is
       ready; whether a chunk is in the decoder at the disable is not visible at the ports) and
       ``axi_stall_overflow`` (overflow with chunks ready behind a stalled write channel).
       Scheduler proof at four channels with aborts, by induction: ``make formal``.
   * - 7
     - A reset while an AXI4 burst is half sent leaves the subordinate expecting beats, so later
       records are shifted by two beats and stale responses are taken for new writes.
     - high
     - The specification requires the subordinate to be reset with the block. A ring enable bit
       and an idle status let software stop the ring cleanly before a reset.
     - ``reset_traffic``: reset in traffic with the memory reset too, and the first APB access
       and lane samples in the first clock after each release. Ring stop and idle
       (``ring_stop_restart``), then a reset: not yet written.
   * - 8
     - After an error response, writes completed behind it are never published or counted,
       every later record counts as a dropped burst, and admitted bursts never return their
       reservations.
     - medium
     - Stop after the outstanding writes, report the failed slot and the number of later
       completed writes, clear all reservations, count a drop once per burst.
     - ``axi_error_restart``: error on the eleventh write with six channels writing, checks of
       ``RING_FAIL``, ``RING_PROD``, ``STATUS``, ``AXI_ERR`` and ``RING_RSVD``, ``DROPPED`` per cut
       burst, restart by software and later bursts decoded.
   * - 9
     - The timing loop integrator random-walks on noise between bursts and after 100 ms of idle is
       about 0.9% off, so the next burst's UW is smeared and its payload slips.
     - high
     - Clamp the integrator to the channel's nominal rate plus or minus a little over 100 ppm.
     - ``perf-idle``: 20 ms of noise at 1 Msym/s, then bursts at +100 ppm and −100 ppm, all
       decoded. ``offsets_10db`` has ±100 ppm bursts after a short lead-in.
   * - 10
     - At 4 Msym/s the first payload symbol can follow the last header symbol by 64 clocks, not
       90, so a header and SNR path sized to 90 corrupts the first payload step in about 19% of
       bursts.
     - medium
     - Budget 64 clocks, keep the carrier delay constant for the whole burst, and assert the
       bound.
     - The assertion in the header checker (result and SNR scale at most 61 clocks after the
       decode starts), bound in every top-level case, with bursts at 4 Msym/s and random timing
       phase in ``offsets_10db`` and ``full_load``.
   * - 11
     - The Hadamard decoder always returns a codeword, so most false alarms gate the detector for
       a bogus burst of up to 4,204 symbols, blinding it about 1.1% of the time.
     - medium
     - Reject a header whose largest coefficient is below a programmed fraction of its energy,
       abort it as no header and re-arm the detector at once.
     - ``header_errors``: a UW with a header far from every codeword (a forced false alarm)
       followed after the 16-symbol guard by a real burst that must be found, ``NO_HEADER``
       counted. Noise-only run counting no-header aborts: not yet written.
   * - 12
     - Resampling to two samples per symbol without a low-pass filter folds the wideband noise of
       the 11.25 MS/s input into the band of a slow channel. At 1 Msym/s the noise in the matched
       filter output rises by several dB and the decoding target is missed.
     - high
     - A low-pass filter ahead of the interpolator in the timing unit, with its band chosen from
       the channel's symbol rate.
     - ``perf-mer-1m``: the message error rate at 1 Msym/s reaches 1% at 4.00 dB Eb/N0, 0.50 dB
       above the floating-point point at 4 Msym/s, where several dB would be lost without the
       filter.
   * - 13
     - A burst admitted before the ring is stopped and restarted keeps writing its remaining
       records after the restart into slots that the new ring never reserved, and can overwrite
       records that software has not read.
     - high
     - On a stop or an error response every admitted burst is marked dropped, its remaining
       records are discarded even if the ring is enabled again before they arrive, and the drop
       is counted once (interface specification, Descriptor ring, Stop).
     - ``ring_stop_restart`` and ``axi_error_restart``: the ring is restarted while bursts are
       half written, and a record of such a burst after the restart is an error. The memory model
       flags any write into a slot holding an unread record.
   * - 14
     - The SNR estimate takes the UW moments from matched-filter outputs sampled before the timing
       seed moves the sampling phase. A noiseless burst reads 7 to 34 dB and a burst at Es/N0
       10 dB reads 6 to 10 dB, and the soft-value scale follows the same wrong estimate.
     - medium
     - Moments only from symbols taken after the move: the record's field over the seeded header
       symbols and the first 96 payload symbols, leaving out those whose filter window spans the
       move, and the soft scale over the seeded header symbols (interface specification,
       Receiver parameters, SNR estimate).
     - ``perf-snr`` (field against the floating-point estimate at 4 to 16 dB, noiseless bursts at
       20 dB), the lane cases (carrier moments and burst information bit by bit), ``perf-mer``
       and ``perf-mer-1m`` rerun. Rows 17 and 18 give the two causes that still kept some
       noiseless bursts below 20 dB.
   * - 15
     - The timing loop's integrator is left near its clamp by the pull-in on the UW. A run of
       equal symbols gives the loop no error, so the sampling phase drifts by up to half a symbol
       over a long payload and a noiseless burst gets channel bit errors.
     - high
     - The integrator restarts from 0 at the first on-time output after a timing seed's move
       (interface specification, Receiver parameters, Timing loop).
     - ``pm_wrap_r12`` and ``noiseless_rates`` (``BIT_ERRORS`` 0 at 1 to 4 Msym/s and at every
       anti-alias band edge, ±1% carrier and ±100 ppm clock offsets), ``perf-jitter`` rerun.
   * - 16
     - A window that holds the end of a payload followed by input samples of exactly zero keeps a
       high ratio of abs(D) to its power and declares a burst on silence.
     - medium
     - A floor, ``DET_FLOOR``, on the power of each of the four segments of the window
       (interface specification, Receiver parameters, Detection).
     - ``silence`` (``DETECTED`` equal to the bursts sent, two channels silent throughout),
       ``latency_1msym`` and ``ring_hold``, ``perf-detect`` and ``perf-false`` rerun.
   * - 17
     - The detector measures the timing fraction over the unique word while the timing loop is
       still pulling in. The seed's move is applied at the end of the unique word, so it also
       undoes the pull-in since the window centre, and the header and first payload symbols are
       sampled 0.03 to 0.125 symbol off centre. A noiseless burst after a short guard or at some
       rates reads 17 to 19.9 dB.
     - medium
     - The NCO keeps each channel's drift (the sum of step minus nominal step) with a snapshot
       every 8 symbols, and the seed's move adds back the drift since the window centre, clamped
       to a quarter symbol (interface specification, Receiver parameters, Timing seed).
     - ``back_to_back``, ``noiseless_rates``, ``back_to_back_busy`` and the other cases whose
       noiseless bursts must read 0x1400, the lane cases bit by bit, ``perf-snr`` and
       ``perf-mer`` rerun.
   * - 18
     - On input samples of exactly zero the AGC raises the gain to its limit, so the next burst
       clips in the matched filter and its seed lands off centre. A burst after 1,500 symbols of
       silence reads 15.3 dB.
     - medium
     - A sample whose rails both lie within the hold level (``AGC`` bits 31:24, reset 0, so exact
       zeros) leaves the gain unchanged (interface specification, Receiver parameters, AGC).
     - ``silence`` and ``lane_agc_hold``.
   * - 19
     - With the ring held full the datapath accepts rarely, so a wait can outlast the spacing of
       other channels' descriptors. Their burst-end tickets, which went first, then hold a fill
       ticket off without limit, and channels below a due marker, which went lowest first, can do
       the same to it. A head ticket that waits for its channel's marker can be made to wait again
       each time the channel posts and aborts a new burst.
     - medium
     - A queue head that has waited AGE = NCH + 5 accepted clocks goes before markers and the
       other queue, fill head first, and a held aged head calls its own channel's marker. Markers
       are taken round robin. A head behind an aborted burst waits only while the channel's live
       younger burst may need its ticket, and is discarded otherwise (design guide, Decoder, Order
       of service).
     - ``rb_dec_sched`` ``bound`` (``make formal``): a ready chunk within 181 and a due marker
       within 8 accepted clocks at four channels, with no limit on posting. ``a_bounded`` and
       ``a_ticket_order`` in the decoder checker at 64 channels, ``make load``.

LDPC decoder pool
-----------------

The plan of the LDPC decoder pool was reviewed in the same way, by a reviewer who had only the
requirements and the plan, and fixed as the table says. The pool's tests are described in the
rb_ldpc verification document.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - L1
     - While layers overlap, one clock reads a column for layer L + 1 and writes one back for
       layer L. A posterior memory of 16,384 bits on a one-port macro gives every block two
       clocks, 220 to 260 of the 288 allowed per iteration before any stall, and the differences
       held from read to write-back have no buffer at all.
     - high
     - Posterior memories and a difference buffer, both one-read-one-write, listed with their
       sizes.
     - The throughput run at the target rate with core occupancy printed, ``make ldpc-perf-load``
       (outside CI), with its figures in the LDPC performance results.
   * - L2
     - Layers {0,1,2,3}, {4,5,6,7}, {0,8,9,10}: a check of the next layer against the current
       one only lets the third layer read column 0 five clocks before the first layer writes it
       back, so the result differs from sequential layers. A 2-block layer after a 4-block one
       also gives two write-backs in one clock.
     - high
     - A pending bit per block column, set at read and cleared at write-back, that stalls or
       bypasses any later read. Write-backs one block a clock in layer order. A duplicate column
       is caught by a per-layer mask first, or it would stall on itself.
     - ``ldpc_core_shared``, ``ldpc_core_full_layer``, ``ldpc_core_short_after_long`` and
       ``ldpc_core_dup``, every bit against the model, in the core testbench, with the core
       checker's assertion that no pending column is read (the core stalls and has no bypass)
       and that write-backs leave one a clock in layer order.
   * - L3
     - The dual-diagonal reference codes share a parity column between every two consecutive
       layers. In ascending column order a layer costs about P + b + 1 ≈ 18.5 clocks, 296 per
       iteration, and the exact parity flag needs a syndrome pass of about 130 clocks more:
       about 477 to 503 Mbit/s against 512.
     - high
     - The reference tables place a shared column early in the writing layer and late in the
       reading layer. The syndrome pass is budgeted. The core count may rise to three if two miss
       the target.
     - The throughput run at 512 Mbit/s, iteration limit 10, early termination off, rates 1/2
       and 3/4, with core occupancy printed (``make ldpc-perf-load``), and clocks per iteration
       from lone codewords (``make ldpc-perf-load``, ``make ldpc-perf-sat``), both outside CI,
       with their figures in the LDPC performance results.
   * - L4
     - A packet of profile 3 is still loading when software disables the profile, reads busy as
       0, rewrites it with another Z and enables it again. The packet then fails its length check
       or decodes with the new table on LLRs packed for the old Z, a wrong codeword with no error
       code.
     - medium
     - A profile is busy from the acceptance of its header beat to the departure of its status
       beat. The enable is sampled once at the header, and the profile's parameters are latched
       with the packet.
     - The pool case ``ldpc_reconfig`` (``make ldpc_reconfig.ldpc-verilator`` and
       ``make ldpc_reconfig.ldpc-sim``, also with a reset in traffic) disables profile 3 while
       its packets load and decode and packets of two other profiles run, finds its writes
       refused while it is enabled or busy, waits for it to go idle, rewrites it with another
       Z, nb, mb and table and enables it again, with every output checked against the model.
       ``ldpc_err_format`` disables a profile with packets in flight, and ``ldpc_table_stall``
       writes the table of an idle profile while both cores decode.
   * - L5
     - nb = 32, mb = 2, Z = 64 is legal and gives k = 1,920 bits, but an output buffer slot held
       1,792 bits, so the last beat is lost or overwrites the other slot.
     - medium
     - Output buffer slots of 1,920 bits.
     - ``ldpc_core_mb2``, all 15 information beats of every codeword checked.

Disable in the records path
---------------------------

The killed mark and last-message flag that carry a disable from the decoder to the records unit,
and the ring restart that takes effect in the clock after the enable write, were reviewed in the
same way from the interface specification and the design guide alone. The reviewer showed no fault
that corrupts a record or keeps a reservation. The rows below are the cases that the documents
left open or stated wrongly, and one bound that does not hold.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - D1
     - A one-message burst's record reaches a stopped ring five clocks after its channel's disable.
       The error-response rule counts it in ``DROPPED``, the admission rule counts a burst aborted
       earlier in neither, and the design table gives both.
     - medium
     - The specification (Channel configuration) now says that a first record that reaches the
       ring stage after its channel's disable is discarded without the admission test, whatever
       the ring's state, and counts in ``ABORTED`` only.
     - Not yet written at the ports. The ``rb_rec`` unit testbench and the records proof check the
       counts of cut bursts with the ring running.
   * - D2
     - The decoder takes a burst's final chunk at t0, and the channel is disabled at t0 + 1 while
       the beats wait on ``dc_ready``. If the decoder then also sent a marker, the burst would
       count twice in ``ABORTED``.
     - medium
     - The design guide (Liveness past the decoder) now states that a final message counts as
       emitted from the clock in which it passes the liveness test, and that the decoder sends no
       marker after it.
     - ``rb_dec`` unit testbench phases that disable a channel while its message waits at the
       output (the mark checked on exactly that message). The count at the ports for this timing
       is not yet written.
   * - D3
     - A last record is first presented three clocks before the disable write completes and
       ``m_axi_awready`` stays low for 40 clocks. "Before its last record is sent" would count it
       in ``ABORTED``, but it is written.
     - medium
     - The specification counts a burst whose last record is written or discarded, and says that a
       record first presented by the clock after the disable write completes is written.
     - ``disable_last_record`` sweeps disables across the last record; its points before the
       record all discard it.
   * - D4
     - With a re-enable two clocks after that disable, the written record completes after the
       enable, which "no record of the old burst appears after the enable" forbids.
     - low
     - The specification now bounds the clock in which an old record's address is first presented
       and allows its write to complete after the enable.
     - ``reenable_first_record``.
   * - D5
     - The clock of a record's launch against ``m_axi_awvalid`` and the first clock in which the
       records unit sees a disable are not given, so an address first presented in the clock after
       the disable write could be read as discarded.
     - low
     - The design guide (Disable in the records path) gives both clocks.
     - ``disable_last_record`` prints the distance of every presented record from its disable.
   * - D6
     - With write backpressure held for about 1.2 ms, one channel can have about 11 one-message
       bursts in flight past the decoder. A disable then discards all of them within about 40
       clocks, while a ring stop can keep the records port on up to 128 ``DROPPED`` events. The
       records unit's 3-bit count of a channel's waiting ``ABORTED`` events could then overflow.
     - low
     - Not fixed. Listed in the verification document's known issues.
     - None.
   * - D7
     - A disable one clock before an error response, with the burst's last record in the record
       queue: the "either count" rule was written for a stop alone.
     - low
     - The specification (Error response) now allows either count, as for a stop.
     - ``rb_rec`` unit testbench (a stop meeting a disable) and the records proof, which allows
       stops and error responses in any clock.
