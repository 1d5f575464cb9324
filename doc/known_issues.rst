Known issues
============

This is the one list of what does not work yet: features not built, targets
missed, tests that fail, and weaknesses found by tests, probes or reading.
Each line gives the reason. A figure names the command that measured it.

Features not built
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - State
   * - Head-offset estimator
     - Specified in the interface specification (head-offset estimator
       section) but not built. Every segment uses ``bank_init``, so
       ``bank_auto`` acts as 0 and the offset-bin histogram and final bin of
       the status record stay zero.
   * - LMS adaptation
     - Not built and not specified. ``lms_en`` has no effect.
   * - Formal proofs and coverage
     - ``make formal`` and ``make coverage`` do not exist yet. They join CI
       once every unit runs at the top level, which needs the two units
       above.
   * - Layout
     - ``make pnr`` does not exist yet.

Targets missed or not measured
------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - State
   * - Offset tracking
     - Not met, because the estimator is not built. The float study of the
       specified estimator (``make offset-study``) settles 98.5% of 200 steps
       in dual-reader mode on its fixed seed, but two of six other seeds fall
       below 95%, and the study uses ideal sampling. In SRTR mode every
       estimator tried settles about 6%, so SRTR has no estimator at all.
   * - Throughput
     - The throughput test (``make test-top``, ``throughput`` seed 17) moves
       every sector through bit-exact with the model and without overflow,
       but conventional sector 268 loses timing lock near column 1,000 and
       decodes at about 47% bit errors. The conventional-mode timing loop
       still slips in its first tracking gear.
   * - Asperity relock within 512 columns
     - Met in ``asperity_relock`` (``make test-top``), but the relock rule is
       checked only in dual-reader mode at 30 dB with no frequency offset,
       and its margin of five errors per 64-column block is loose at the
       plant's error rate, so a small leftover phase error would pass.
   * - 600 MHz on ASAP7
     - Every unit meets it alone before placement (``make synth`` per unit),
       but the whole-design synthesis did not finish in the time we gave it,
       and no layout was run. The engine's ACS loop keeps about 106 ps.
   * - Bit error rate near the testbench's limits
     - In the throughput run dual-reader sectors reach 1.5 to 1.9% bit
       errors against the testbench's 2% limit and conventional ones 4.3 to
       4.6% against 5%. The bank tables are designed on column-synchronous
       samples, not on the front end's interpolated output.
   * - Fixed-point loss
     - Met (``make fxloss``), but only on column-synchronous samples. The
       front end's fixed-point arithmetic is not part of the comparison.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - ``throughput`` seed 17 (``make test-top``)
     - Conventional-mode timing lock, see above. It is listed as a known
       issue in ``dv/run_tests.py`` and does not fail the run.
   * - ``make offset-study``
     - Exits 1 because SRTR misses the offset-tracking target.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Weakness
     - Detail
   * - Area
     - Each engine is about 187,000 cells, mostly the 128 branch-metric
       candidates per track that the one-clock ACS loop needs. Four engines
       are two thirds of the design.
   * - Loop slips
     - The slip counter never fires on the plant, because the timing error
       looks the same whether the loop is locked or slipping.
   * - Datapath reset status
     - The closing beat of a packet cut by a datapath reset carries
       ``TRUNCATED`` only, so an ``OVERRUN`` or ``OVERFLOW`` already seen for
       that sector is lost from its status.
   * - Empty-sector floods
     - The dispatch-order FIFO (32 records) and the engine header FIFOs take
       no backpressure. A burst of slotless empty sectors behind a stalled
       output is caught only by assertions. When the output FIFO's reserved
       entries are used up the reassembly waits, and an engine output buffer
       could overrun meanwhile (flagged and counted).
   * - Elastic buffer
     - An overflow of the equalizer's elastic buffer is caught by an
       assertion but has no run-time status. Back-to-back bank changes on
       sectors shorter than about 31 clocks make the equalizer wait.
   * - Datapath reset with many sectors
     - With more than 32 sectors in flight a datapath reset cannot write a
       ``FLUSHED`` record for each of them. This is counted and flagged, not
       prevented.
   * - Reference model limits
     - The model does not cover automatic banks or LMS, and it refuses a
       read gate rise within 2,000 clocks of a datapath reset. ``NO_SLOT``,
       ``OVERFLOW`` and refused table writes depend on output timing the model
       cannot see, so the runner compares cut packets as prefixes.
   * - Reset false path
     - ``syn/constraint.sdc`` sets a false path from ``rst_ni`` for
       synthesis timing. It must not be used for layout, where recovery and
       removal checks are needed.
   * - Macro behaviour
     - The RAM wrappers assume the ASAP7 macros hold their read data across
       write and idle cycles and use active-high enables. The Liberty files
       do not state either.
