Known issues
============

This is the one list of what does not work yet: features not built, targets
missed, tests that fail, and weaknesses found by tests, probes or reading.
Each line gives the reason. A figure names the command that measured it.

Features not built or incomplete
--------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - State
   * - Head-offset estimator in SRTR mode
     - No window decides in SRTR mode, so every SRTR segment uses
       ``bank_init``. In the float study (``make offset-study``) a 7-tap
       slicer settles 10.5% of 200 steps, and even the written bits used as
       decisions settle only 87%.
   * - LMS step
     - The step (6 fraction bits) is fixed. LMS runs when the descriptor's
       ``lms_en`` and ``DET.LMS_EN`` are both set, and no register sets the
       step.
   * - Layout
     - ``make pnr`` does not exist yet. An engine is about 184,000 cells and
       the equalizer FIR about 148,000 (``make synth``), both far past the
       60,000 cells that route in this machine's memory, so layout needs
       reduced sizes or a smaller engine.
   * - Mutants of the newest units
     - The 30 rows of the first draw lie in the units that existed then. A
       later draw added four rows in LMS (``srdc_eq_lms``). The head-offset
       estimator and the loop-slip counter have no mutants, because the
       estimator has no testbench of its own and a top-level build per
       mutant does not fit the time CI aims at.

Targets missed or not measured
------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - State
   * - Offset tracking
     - Not met on the RTL. ``offset_track`` settles 56.0% of 200 steps in
       dual-reader mode at 18 dB (``make test-long``, seed 28) and 66.7% of
       30 (``make test``, seed 27). Windows, bins and banks match the model.
       The float study settles 98.5% with ideal sampling but 58% with the
       model's fixed-point front end in the loop (``offset_study.py
       --front-end``), because the recovered sampling instants narrow the
       ratio range by about a fifth. SRTR has no estimator.
   * - Timing lock, first sector of a read
     - The loop frequency is carried between the sectors of a read, so
       ``throughput`` seeds 17, 18, 25 and 26 hold lock in every sector. The
       first sector of a read still learns a 0.1% offset from zero, and in
       conventional mode it can lose lock: ``lock_hold`` seeds 31 and 36 fail
       (6 of 8 conventional entries hold, every SRTR and dual-reader entry
       holds), and 4 of 24 fresh 32,768-column model sectors lose lock
       (``python3 dv/model/lock_study.py``). The float model loses lock in
       the same sectors, so the loop design is at fault.
   * - Asperity relock within 512 columns
     - Met in SRTR mode (0 columns after the erased run in all three cases of
       ``asperity_relock_all``, 18 dB, 0.1% offset) and in dual-reader mode
       (0, 64 and 0 columns, the last after a 256-sample asperity at column
       0). Conventional mode loses lock before its asperities (seed 25), so
       relock cannot be judged there.
   * - Fixed-point loss on the whole chain
     - On column-synchronous samples the loss is -0.07 dB at BER 1e-3
       (``make fxloss``). From ADC samples through the whole chain at 0.1%
       offset neither model reaches BER 1e-3, so the target cannot be shown
       there. The two models are 0.00 dB apart at BER 2e-2 (17.85 against
       17.84 dB), and ``make fxloss`` exits 1.
   * - Whole-chain error floor
     - Dual-reader bit errors level off near 1% (4.2% at 13 dB, 1.5% at
       21 dB, 0.98% at 30 dB, ``make fxloss``). The plant is sampled at 1.2
       samples per column with no low-pass filter ahead of the ADC, so the
       readback aliases and no interpolator removes that error. The
       Catmull-Rom interpolator, tables designed on centred samples and about
       0.55 nm of loop phase scatter add to it
       (``python3 dv/model/interp_study.py``). Tables trained on interpolated
       samples halve the whole-chain rate but triple the column-synchronous
       one at 23 dB, so they are not used.
   * - 600 MHz on ASAP7
     - The whole design was synthesized once (``make synth``), before the
       head-offset estimator, LMS and the loop-slip counter went in and
       before the timing loop's gain selection was registered. It then
       missed 600 MHz by 208.8 ps at the slow corner before placement, on 45
       endpoints in that gain selection, with the ACS loop at +111.7 ps and
       the decision-to-candidate stage at +600.2 ps. The front end with the
       registered gains now meets it alone with 14.8 ps to spare in the
       timing loop's error clock (``make synth SRDC_FILELIST=srdc_frontend.f
       SRDC_TOP=srdc_frontend``), the estimator alone with 145.7 ps and the
       LMS alone with 203 ps. The whole design has not been synthesized
       again, and no layout was run.

Failing tests
-------------

These tests stay in the suite and are listed in ``dv/run_tests.py``, so they
do not fail the run.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - ``lock_hold`` seeds 31 and 36 (``make test-top``)
     - The first conventional sector of a read loses lock at 0.1% offset, see
       above.
   * - ``asperity_relock_all`` seed 25 (``make test-top``)
     - Conventional lock, see above.
   * - ``offset_track`` seeds 27 and 28 (``make test-top``, ``make
       test-long``)
     - Offset tracking, see above.
   * - ``lms`` seed 29 (``make test-top``)
     - The read of ``lms`` with ``DET.LMS_EN`` clear. Its conventional sector
       decodes 5.2% bit errors against the testbench's 5% limit for
       conventional sectors. The output matches the model, which keeps the
       table coefficients. See "Bit error rate near the testbench's limits".
   * - Mutants M33 and M34 (``make mutants``)
     - Both set an LMS pipeline valid flag at reset. They survive, and
       ``dv/mutants/equiv/prove.py`` proves them equivalent at the
       coefficient output (k-induction, smtbmc bitwuzla, depth 1, with the
       assumptions given in the test plan). They are not waived, because M13
       and M28 already take the two waivers allowed, so ``dv/mutants/run.py``
       lists them as known survivors.
   * - ``make offset-study``
     - Exits 1 because SRTR misses the offset-tracking target.
   * - ``make fxloss``
     - Exits 1 because the whole chain never reaches BER 1e-3.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Weakness
     - Detail
   * - Area
     - Each engine is about 184,000 cells (ACS 105,000, branch metrics
       77,000), mostly the 128 branch-metric candidates per track that the
       one-clock ACS loop needs. The equalizer FIR is about 148,000 cells.
       The whole design was about 1.14 M cells and 181,000 um2 with 59 macros
       before the estimator (31,000 cells alone) and LMS (43,000 alone) went
       in (``make synth``).
   * - Loop slips
     - Counted only in a run that takes the integrator over at the same
       ``nco_step``. The first sector of a read and a sector after a change
       of ``nco_step`` count none. A phase move of about 0.3 bit or more in a
       carried run counts whether or not the data slip, and the margins are
       1.5 times below and 1.33 times above the threshold
       (``make slip-study``).
   * - Bit error rate near the testbench's limits
     - Conventional sectors decode 4.0% to 5.2% bit errors on the testbench's
       plant at 30 dB against its 5% limit, and dual-reader sectors up to
       about 2% against its 2% limit, so a sector can fail the limit on one
       seed and pass on another. The error floor above is the main cause.
   * - Erasures on clean data
     - The ADC clips about 0.2% of data samples at the testbench's ADC gain,
       and each clipped sample erases several columns, 0.5% to 1.3% of every
       sector.
   * - Elastic buffer loss path
     - Back-to-back bank changes make the equalizer wait about 31 clocks per
       sector. At a preamble of 128 columns or more this cannot fill the
       buffer (worst fill 29 of 128 beats, ``eq_overflow``). A shorter
       preamble could, and the sector is then cut with ``OVERRUN`` and
       counted in ``CNT_EB_LOST``. That path is tested only through an
       equalizer stall forced by the testbench, because the testbench's
       front end does not lock on shorter preambles.
   * - Late descriptors
     - The sequencer counts sectors that still owe a descriptor in 8 bits.
       More than 254 outstanding is caught only by an assertion.
   * - Dispatch-order FIFO
     - Its 16 segment-record places rest on the 1,800-clock latency limit
       (at most 15 records), not on a structural bound.
   * - Engine output buffer overrun
     - When a block starts with all four areas full, the buffer writes over
       an unread area, and a read can hit the word being written, which the
       register-file macros leave undefined. ``obuf_overrun`` flags it, but
       the buffer's own assertions must be switched off to run the
       soft-output ``overrun`` case.
   * - Input buffer debt
     - While an engine input buffer still owes erased beats of an overrun
       segment, every later segment is written as erasures too, to keep the
       order. Those segments carry ``OVERRUN``.
   * - Estimator decision latency
     - 31 clocks, counted from the pipeline stages and not measured by a
       test.
   * - Coverage limits
     - No test drives the saturation limits of the ingress baseline and gain
       loops, the timing-loop integrator, the clock counts or the counters.
       No top-level test produces ``OVERRUN`` from an engine input buffer, so
       that closing-beat cover point is excluded with its reason. A failing
       top-level test leaves no coverage data, so ``make coverage`` leaves
       out the tests listed above.
   * - Formal gaps
     - Not proved: that the reassembly pushes each record's words in dispatch
       order, the dispatcher's side of the reassembly assumptions, the
       closing beat that a datapath reset adds in the output FIFO, and that
       the sequencer's tracking FIFO never overflows (assumed in the slot
       proof).
   * - Architecture changes without a review
     - The frequency carried between sectors, the bound on sectors in
       flight, the ``OVERRUN`` cut on an elastic-buffer overflow, LMS and the
       estimator's erasure rule changed the plan after its review and have
       not had an independent review of their own.
   * - Reference model limits
     - The model refuses a read gate rise within 2,000 clocks of a datapath
       reset. ``NO_SLOT``, ``OVERFLOW`` and refused table writes depend on
       output timing the model cannot see, so the runner compares cut
       packets as prefixes, and ``OVERRUN`` packets by tag, status and column
       count only.
   * - CI time
     - ``.ci/run`` took 76 minutes on a clean clone on an 8-core machine,
       against the half hour it aims at. The top-level suite runs twice, once
       in ``make test`` and once in the coverage build of ``make coverage``,
       and every top-level test also runs the Python model.
   * - Reset false path
     - ``syn/constraint.sdc`` sets a false path from ``rst_ni`` for
       synthesis timing. It must not be used for layout, where recovery and
       removal checks are needed.
   * - Macro behaviour
     - The RAM wrappers assume the ASAP7 macros hold their read data across
       write and idle cycles and use active-high enables. The Liberty files
       do not state either.
   * - Engine start after reset
     - After a hardware reset an engine waits one 64-step slot before it
       takes its first column. After a flush it can start at once. The
       specification defines no start latency.
