rb_ldpc reference model
=======================

The reference model of the LDPC pool is a set of Python modules in ``dv/ldpc/model`` that use
NumPy and SciPy. It is written from the interface specification and the design guide, and it never
reads the RTL. It predicts every bit that the pool sends, generates the test cases of the core and
top-level testbenches, and sets the error-rate baseline.

Modules
-------

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - ``ldpccode.py``
     - A profile's code (Z, nb, mb and its raw table entries), the table legality rules, the
       parity check, the encoder and a source of random codewords
   * - ``bittrue.py``
     - The bit-true decoder of the design guide (Decoding arithmetic): decoded bits, iterations,
       parity flag, flips and table error, vectorized over Z
   * - ``floatdec.py``
     - The floating-point layered sum-product decoder, in table layer order, over a batch of
       frames
   * - ``packets.py``
     - Profiles and their register words, BPSK on AWGN, LLR scaling, and the beats of input,
       loading, status and information data
   * - ``ldpcgen.py``
     - The case generator
   * - ``baseline.py``
     - Frame error rates of the floating-point and bit-true decoders
   * - ``selftest.py``
     - The model's own test

The code reader takes a code file (``read_code_file``), a list of core table words
(``code_from_words``, as ``LDPC_TE_*``) or register words (``register=True``, as
``TABLE[p][e]``). A table is checked when it is read, and the decoders return the table error
status for an illegal one without decoding.

The encoder is systematic. For a table whose parity columns kb to nb − 1 form the dual-diagonal
structure in table layer order (the first parity column of weight 3 with shifts a, x, a in the
first, a middle and the last layer, the others pairs of shift 0 on the diagonal), it solves the
parity by back-substitution. Any other table whose parity part is invertible is encoded by GF(2)
elimination. A table whose parity part is singular has no systematic encoder, and the model then
draws random codewords from a basis of the null space of H instead, so that every legal table can
carry codewords. The decoded information bits are still the first k bits of the decision.

The bit-true decoder follows the layer update, early termination and result rules of the design
guide one for one. It works on whole layers at a time with NumPy arrays of shape (blocks, Z), which
gives the result of strictly sequential layers.

The floating-point decoder runs the same layers in the same order with the exact tanh rule, from
unquantized channel LLRs 2·y/σ². It stops a frame once its hard decisions satisfy every check and
otherwise at the iteration limit.

LLR scaling
-----------

Packets carry BPSK symbols y = ±1 (bit 0 as +1) with noise of variance σ² = 1/(2·R·Eb/N0), R =
k/n. The input LLR of a coded bit is 2·y/σ² × 4, rounded to the nearest integer and clamped to
−127 to 127. The floating-point decoder takes 2·y/σ² without the factor 4 or rounding.

Reference codes
---------------

``scripts/gen_ldpc_codes.py`` builds the four reference codes at Z = 64 with a fixed seed and
writes them to ``dv/tests/cases/ldpc/codes/<name>.txt`` and ``sw/rb_ldpc_codes.h``. Each base
matrix has the dual-diagonal parity part. The information columns are placed by quasi-cyclic
progressive edge growth: every edge goes to the lightest row that is not next to another row of
the same column, with a shift that closes no 4-cycle and as few 6-cycles as possible. Each layer
lists first the columns that it shares with the next layer only, then its own columns, and last
the columns that it shares with the previous layer.

The script prints the girth, the degrees and the read clocks per iteration of the layer overlap.
The clock model reads one block a clock, writes a layer back one block a clock from P clocks after
its last read and in layer order, and lets a read of a pending column go in the clock after its
write-back. The syndrome pass is not counted. The figures below are for P = 10
(``python3 scripts/gen_ldpc_codes.py --latency 10``).

.. list-table::
   :header-rows: 1

   * - code
     - n
     - k
     - blocks
     - girth
     - row weights
     - clocks per iteration
   * - ``r12_n2048``
     - 2,048
     - 1,024
     - 121
     - 8
     - 7 and 8
     - 176
   * - ``r34_n2048``
     - 2,048
     - 1,536
     - 105
     - 6
     - 13 and 14
     - 113
   * - ``r23_n1536``
     - 1,536
     - 1,024
     - 81
     - 6
     - 9 to 11
     - 125
   * - ``r56_n1536``
     - 1,536
     - 1,280
     - 69
     - 6
     - 17 and 18
     - 88

A code file begins with the generated-by line, then ``z``, ``nb`` and ``mb`` lines, then one
``layer`` line per layer with its blocks as ``column:shift`` in table order. The header gives
``RB_LDPC_<NAME>_Z``, ``_NB``, ``_MB`` and ``_ENTRIES`` and the table as ``TABLE[p][e]`` words.

Test cases
----------

A case description is a JSON file in ``dv/tests/cases/ldpc``. You turn it into the case files of
the testbenches with::

   python3 dv/ldpc/model/ldpcgen.py dv/tests/cases/ldpc/ldpc_mixed.json build/ldpc/cases/ldpc_mixed

A core case (``"kind": "core"``) gives ``core.txt``, and a top-level case (``"kind": "top"``)
gives ``apb.txt``, ``in.txt``, ``out.txt``, ``final.txt`` and ``tb.txt``. The generator prints
the expected result of every codeword and ends with ``PASS ldpcgen <case>``, or with ``FAIL
ldpcgen`` and exit status 1 when a table cannot be built or a required property does not hold.

.. list-table:: Case description keys
   :header-rows: 1

   * - key
     - meaning
   * - ``seed``
     - seed of the tables, codewords, noise and tags
   * - ``profiles``
     - profile number to ``table``, ``iter``, ``et``, ``offset`` and ``enabled`` (top cases)
   * - ``table``
     - ``{"ref": name}``, ``{"kind": "dual", z, nb, mb, info_weight}``, ``{"kind": "random", z,
       nb, mb, weights}`` or ``{"kind": "layers", z, nb, mb, layers}``; shifts are random,
       ``bad_shift: [layer, block]`` makes one shift illegal
   * - ``codewords`` or ``packets``
     - in order, each with ``profile``, ``count``, ``llr`` (``awgn`` with ``ebn0``, ``noiseless``
       or ``random`` with ``amplitude``) and, for packets, ``format`` (``good``, ``short``,
       ``long`` or ``header_last``)
   * - ``shuffle``
     - top cases: send the packets in a random order
   * - ``apb``, ``refusals``
     - top cases: extra APB operations before the profiles are programmed, and writes to an
       enabled profile that must be refused
   * - ``require``
     - properties the generator checks, such as ``shared``, ``full_layer``,
       ``short_after_long``, ``dup``, ``z8``, ``mb2``, ``noconv``, ``et1`` and ``reference``
   * - ``tb``
     - top cases: ``out_busy``, ``in_idle`` and ``watchdog``

A top case reads ``ID`` and ``STATUS``, programs every profile (``PROF_CFG``, ``PROF_DEC``, the
table and ``PROF_CTRL``), enables ``IRQ_ENABLE`` and ``CTRL``, and ends in ``final.txt`` with
``STATUS``, ``PROF_BUSY``, the statistics and ``IRQ_STATUS``, which it then clears. A table error
codeword of a core case has the result 0x80000 and no information beats.

Running the model
-----------------

``make ldpc_model.ldpc-selftest`` runs ``selftest.py`` (a few seconds) and passes when it prints
``PASS ldpc_model``. It checks that:

- the committed code files and header equal the generator's output;
- every encoded word of the reference codes satisfies H·c = 0 with H built entry by entry, and
  back-substitution and elimination give the same word;
- random codewords of random tables, with or without a dual-diagonal part, satisfy H·c = 0;
- each table error rule gives the table error result, and entries after the layers are ignored;
- the bit-true decoder equals a plain-loop decoder written separately from the design guide, bit
  for bit with the same iterations, flips and parity, on 24 random tables and LLRs;
- noiseless reference codewords stop after one iteration, and lightly noisy ones decode to the
  codeword with parity 1, before the limit with early termination and at the limit without it;
- the floating-point decoder equals a plain-loop layered sum-product decoder in its decisions and
  iterations on small codes;
- the floating-point decoder and the flooding sum-product decoder of the ``ldpc`` package, both
  at 50 iterations, decode the same word on every frame on which both converge, converge on at
  least half of 100 frames each for the rate-1/2 and rate-3/4 codes, and differ in convergence on
  at most a tenth of them.

The last check compares a layered with a flooding schedule. The two converge on nearly the same
frames once they run to 50 iterations, and a converged word near the threshold is the sent
codeword, so a fault in the check-node rule, a shift or a layer order shows as many disagreements.
The plain-loop comparison is the exact check.

The self-test imports ``numpy``, ``scipy`` and ``ldpc``. The case generator and the other modules
need only ``numpy``.

Error-rate baseline
-------------------

``make ldpc-model-fer`` runs ``baseline.py`` over 2,000 frames a point, on a 0.1 dB grid, for the
rate-1/2 code at offset 2 and the rate-3/4 code at offset 1, with iteration limit 10 and early
termination on. Both decoders see the same noise. It prints the Eb/N0 of frame error rate 1% of
each decoder, interpolated on a log scale between the two grid points around it, and fails when
the bit-true decoder needs more than 0.3 dB above the floating-point one. It takes about 15
minutes and does not run in CI. Because the core is bit-exact to the bit-true decoder, its gap is
the design's gap. You can pass other codes and offsets as ``name:offset``.

.. list-table:: Eb/N0 at frame error rate 1%, iteration limit 10
   :header-rows: 1

   * - code
     - offset
     - floating point
     - bit-true
     - gap
     - measured by
   * - ``r12_n2048``
     - 2
     - 1.92 dB
     - 2.01 dB
     - 0.09 dB
     - ``make ldpc-model-fer``
   * - ``r34_n2048``
     - 1
     - 2.91 dB
     - 3.00 dB
     - 0.09 dB
     - ``make ldpc-model-fer``
   * - ``r12_n2048``
     - 1
     - 1.92 dB
     - 2.19 dB
     - 0.28 dB
     - ``python3 dv/ldpc/model/baseline.py r12_n2048:1``

Offset 1, the reset value of ``PROF_DEC``, leaves the rate-1/2 code 0.02 dB inside the limit,
which is within the statistical spread of 2,000 frames (a run on a 0.2 dB grid gave 0.32 dB), so
program offset 2 for it.
