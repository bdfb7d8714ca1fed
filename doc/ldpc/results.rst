LDPC performance results
========================

The pool's throughput, latency and error-rate targets are measured on the RTL in Verilator, in the
pool testbench (``rb_ldpc_tb``) with a monitor bound to it (``rb_ldpc_perf_mon``). The monitor
watches the two streams and the ports of each core (``busy_o``, ``ld_start_i``, ``res_valid_o``,
``res_done_i``) and prints one line per event. ``dv/ldpc/model/perf.py`` writes the cases through
the case generator and reads the figures from the logs. Every run is a normal pool case, so the
sink checks every output beat against the bit-true model, and a figure counts only from a log
that holds the testbench's PASS line.

The runs are outside CI. Run each with ``-j 4``:

.. list-table::
   :header-rows: 1

   * - make target
     - what it measures
     - time on 4 cores
   * - ``make ldpc-perf-load``
     - throughput and latency at 512 Mbit/s, and clocks per iteration, both reference codes
     - about 2 minutes
   * - ``make ldpc-perf-sat``
     - rate at saturation, and clocks per iteration, both reference codes
     - about 2 minutes
   * - ``make ldpc-perf-fer``
     - frame error rate against the floating-point decoder, both reference codes
     - about 5 minutes
   * - ``make ldpc_perf_cores.ldpc-perf``, ``make ldpc_perf_cores.ldpc-perf-sim``
     - one codeword decoded alike on both cores, in Verilator and in the simulator, also part
       of ``make test``
     - about a minute

Each target fails when a target is missed or a log is missing, incomplete or fails its checks.
``SEED`` sets the testbench seed and the noise of the error-rate cases, and each seed keeps its
cases and logs in ``build/ldpc-perf/seed<SEED>``.

Throughput and latency
----------------------

The load case holds 500 packets of one reference code (n = 2,048, iteration limit 10, early
termination off, offset 2 for rate 1/2 and 1 for rate 3/4) at Eb/N0 2.5 dB or 3.5 dB. The source
offers header p no earlier than p × 4 µs after the start of play (``+schedule_ps=4000000``), which
is 512 Mbit/s of coded bits over 2 ms. The sink takes a beat in 75% of clocks at random. The
testbench's register and table reads in traffic stay on, so a core now and then waits a clock
for its table port. The
source is behind its schedule by the packets that are due and not yet sent, counted at each
header. The latency of a packet runs from its input's last beat to the first clock in which its
status beat is offered. Core occupancy is the share of clocks with ``busy_o`` high, from the first
header to the last output packet. Note that ``busy_o`` is also high while a codeword waits
loaded, so a core that always holds the next codeword shows 100%.

.. list-table:: ``make ldpc-perf-load``, seed 1
   :header-rows: 1

   * - code
     - lost
     - most packets behind (limit 2)
     - latency worst / mean (limit 20 µs)
     - occupancy core 0 / core 1
     - packets on core 0 / core 1
   * - ``r12_n2048``
     - 0 of 500
     - 0
     - 9.53 µs / 7.11 µs
     - 100.0% / 24.9%
     - 404 / 96
   * - ``r34_n2048``
     - 0 of 500
     - 0
     - 3.68 µs / 3.67 µs
     - 92.4% / 0.0%
     - 500 / 0

In these runs the pool gave a packet to core 0 whenever core 0 could load it. At 512 Mbit/s core 1
therefore took only the rate-1/2 packets that found core 0 full, and no rate-3/4 packet, because
one core decodes the rate-3/4 code at about 560 Mbit/s.

Saturation and clocks per iteration
-----------------------------------

For the rate at saturation the same cases are played with no schedule and the same backpressure,
and the rate is counted over the output packets after the first 16. Clocks per iteration come
from a separate case of lone codewords (one every 20 µs, so each meets an idle core) at iteration
limits 10 and 5: the difference of the mean clocks from ``ld_start_i`` to ``res_valid_o``, divided
by 5. The rest is the fixed cost of a codeword (final pass, syndrome pass and result).

.. list-table:: ``make ldpc-perf-load`` (clocks) and ``make ldpc-perf-sat`` (rate), seed 1
   :header-rows: 1

   * - code
     - clocks per iteration
     - fixed clocks a codeword
     - clocks a codeword at 10 iterations
     - rate at saturation (target 512 Mbit/s)
     - occupancy core 0 / core 1
   * - ``r12_n2048``
     - 159.9
     - 184
     - 1,784
     - 828.8 Mbit/s
     - 100.0% / 100.0%
   * - ``r34_n2048``
     - 114.2
     - 174
     - 1,316
     - 1,123.7 Mbit/s
     - 100.0% / 99.8%

At 512 Mbit/s with two cores, a core may spend 288 clocks per iteration at 10 iterations, so both
codes leave a margin.

Error rate
----------

Each point is 2,000 frames of random information bits, encoded by the model, sent as BPSK on AWGN
and scaled to 8-bit LLRs as the model does (LDPC model description, LLR scaling). The pool decodes
them with iteration limit 10 and early termination on, offset 2 for rate 1/2 and 1 for rate 3/4.
A frame is in error when the information bits that the pool sends differ from those sent, and
the sink still checks every beat against the bit-true model. The floating-point layered
sum-product decoder decodes the same noisy frames, unquantized, with the same iteration limit,
early termination and layer order, and gives the baseline.

The 1% crossing of each decoder is interpolated linearly in log10 of the frame error rate between
the two grid points around it. A point without errors counts as half an error, which moves the
crossing up. The mean iterations at the pool's crossing are interpolated linearly between the
same two points. The grid is 0.1 dB apart around the crossings that the model's error-rate
baseline found.

.. list-table:: Frame error rate at each point, ``make ldpc-perf-fer``, seed 1, 2,000 frames a point
   :header-rows: 1

   * - code
     - Eb/N0
     - pool FER
     - pool mean iterations
     - floating-point FER
   * - ``r12_n2048``
     - 1.8 dB
     - 0.0475
     - 7.44
     - 0.0230
   * - ``r12_n2048``
     - 1.9 dB
     - 0.0190
     - 6.94
     - 0.0080
   * - ``r12_n2048``
     - 2.0 dB
     - 0.0030
     - 6.45
     - 0.0025
   * - ``r12_n2048``
     - 2.1 dB
     - 0.0015
     - 6.06
     - 0.0010
   * - ``r12_n2048``
     - 2.2 dB
     - 0.0020
     - 5.74
     - 0.0005
   * - ``r34_n2048``
     - 2.8 dB
     - 0.0655
     - 6.33
     - 0.0275
   * - ``r34_n2048``
     - 2.9 dB
     - 0.0290
     - 5.70
     - 0.0110
   * - ``r34_n2048``
     - 3.0 dB
     - 0.0125
     - 5.23
     - 0.0035
   * - ``r34_n2048``
     - 3.1 dB
     - 0.0030
     - 4.79
     - 0.0010
   * - ``r34_n2048``
     - 3.2 dB
     - 0.0005
     - 4.52
     - 0.0010

.. list-table:: Eb/N0 at frame error rate 1%, ``make ldpc-perf-fer``, seed 1
   :header-rows: 1

   * - code
     - pool
     - floating point
     - gap (limit 0.3 dB)
     - pool mean iterations there
   * - ``r12_n2048``
     - 1.93 dB
     - 1.88 dB
     - 0.06 dB
     - 6.77
   * - ``r34_n2048``
     - 3.02 dB
     - 2.91 dB
     - 0.11 dB
     - 5.16

A second draw of the noise (``make ldpc-perf-fer SEED=2``) put the pool at 2.00 dB and the
floating-point decoder at 1.89 dB for rate 1/2 (gap 0.11 dB, 6.43 iterations), and at 2.98 dB and
2.93 dB for rate 3/4 (gap 0.05 dB, 5.31 iterations). The spread between the two draws, up to
0.07 dB, comes from the 2,000 frames a point. ``make ldpc-perf-load SEED=2`` gave the same load
figures within 0.02 µs.

The ten points run as ten simulations in parallel. With ``-j 4`` the target took about 5 minutes
on a loaded 8-core machine, most of it in the case generation, which runs both decoders of the
model on every frame. You can set the frames a point with ``LDPC_PERF_FRAMES``.

Two-core case
-------------

``ldpc_perf_cores`` sends one noisy rate-1/2 codeword (Eb/N0 2.0 dB, iteration limit 10, early
termination off) 16 times, first one every 20 µs and then
back to back with 25% output backpressure. The sink checks every copy against the bit-true model,
with the status beat's ``CORE`` field masked, and the check fails unless both cores decoded copies
in the run at full load. Alone, the pool puts every copy on core 0, so core 1 is seen decoding the
codeword only with other copies in the pool.

Known issues
------------

- A codeword alone in the pool always goes to core 0, so the two-core case cannot show core 1
  decoding a codeword with the pool otherwise empty.
