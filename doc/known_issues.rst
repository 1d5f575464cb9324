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
   * - LMS step
     - The step (6 fraction bits) is fixed. LMS runs when the descriptor's
       ``lms_en`` and ``DET.LMS_EN`` are both set, and no register sets the
       step.
   * - Layout
     - ``make pnr`` lays out the units that fit in this machine's memory.
       The ingress and the reassembly are routed with no DRC violation and
       positive setup, hold, recovery and removal slack at both corners. The
       SOVA, sequencer, estimator, registers, LMS and output FIFO are in the
       flow's block list but have not been laid out yet. An engine (186,400
       cells, ACS 106,600, whose loop closes in one clock so it cannot be
       split along a pipeline register), the equalizer FIR (138,900) and the
       front end (75,600) are past the 60,000 cells that route in 24 GB and
       have no layout. Only the SOVA, ingress and output FIFO netlists have
       been started from X in Icarus, and no netlist has run a top-level
       test.
   * - Mutants of the newest features
     - The later draws are random lines of the units that hold the newest
       features. They did not land on the bound of 32 sectors in flight
       itself, on the equalizer's drop of stale bank entries or on the
       gate-rise fresh loop start, so no mutant exercises those lines.

Targets missed or not measured
------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - State
   * - Offset tracking
     - Not met. With steps at random columns and a seven-window decision,
       ``offset_track`` settles 43.5% of 200 steps in dual-reader mode at
       18 dB (``make test-long``, seed 28) and 56.7% of 30 (``make test``,
       seed 27). The front end's lanes carry about 1.6 times the noise power
       of ideally sampled ones, mostly baseline wander of the testbench's
       baseline-loop setting, and the float study with the front end in the
       loop settles 45.5% (``offset_study.py --front-end``) against 97.5%
       with ideal sampling. In SRTR mode the even and odd energy ratio
       settles 2.0% of 200 steps (seed 64) and 6.7% of 30 (seed 63), because
       the two energies differ by only about 3% over the bank range. Windows,
       bins and banks match the model in every run.
   * - Timing lock, first sector of a read
     - The loop frequency is carried between the sectors of a read, so
       ``throughput`` seeds 17, 18, 25 and 26 hold lock in every sector. The
       first sector of a read still learns a 0.1% offset from zero, and in
       conventional mode it can lose lock: ``lock_hold`` seeds 31 and 36 fail
       (6 of 8 conventional entries hold, every SRTR and dual-reader entry
       holds), and 4 of 24 fresh 32,768-column model sectors lose lock
       (``python3 dv/model/lock_study.py``). The float model loses lock in
       the same sectors, so the loop design is at fault.
       A doubled conventional integral gain holds every fresh model sector
       and ``lock_hold`` seed 36, but lifts the conventional sector of
       ``lms`` seed 25 over the testbench's 5% limit, so it is not used. An
       initial frequency or phase estimate from the preamble is the likely
       fix and is not built.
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
       readback aliases. A float study removed the sources in turn (30 dB,
       dual-reader): the baseline loop's wander, tables designed on centred
       samples and the Catmull-Rom interpolator account for most of the
       floor, and with all three fixed the float chain reached 0.1%. That
       change (an anti-aliasing filter in the plant, tables designed on the
       front end's lanes and least-squares interpolator coefficients) made
       the first dual-reader sector of ``throughput`` seed 17 lose lock and
       moved the estimator's bins, so it is not in the design.
   * - 600 MHz on ASAP7
     - Missed on the whole design. ``make synth`` of the whole top level as
       it stood before the estimator rework and the review fixes gives
       -163.1 ps worst slack and -39.7 ns in total on 681 endpoints at the
       slow corner before placement. The worst paths run from the
       estimator's tail flag into its decision sums (``e_dec``) and from the
       elastic buffer's end-record FIFO into its write pointer and erasure
       flags. The ACS loop and the decision-to-candidate stage meet it. Every
       unit meets 600 MHz alone (``make synth`` with ``SRDC_TOP`` set), the
       thinnest being the front end, the engine (+17.4 ps, 835 ps of its
       worst path a buffer chain on one flag that placement rebuilds) and
       the FIR (+18.3 ps), so the whole-design misses come from the wider
       netlist and are not fixed yet. The whole design has not been
       synthesized since the estimator rework. The design notes state no
       margin for placement.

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
   * - ``offset_track`` seeds 27 and 28, ``offset_track_srtr`` seeds 63 and
       64 (``make test-top``, ``make test-long``)
     - Offset tracking, see above.
   * - ``offset_directed_srtr`` seed 62 (``make test-top``)
     - In SRTR mode the ratio of the first windows moves by a bin or more at
       a fixed offset, so the bin moves before the step's window (bins 0, 1,
       2, 6 in windows 0 to 3).
   * - ``lms`` seed 29 (``make test-top``)
     - The read of ``lms`` with ``DET.LMS_EN`` clear. Its conventional sector
       decodes 5.2% bit errors against the testbench's 5% limit for
       conventional sectors. The output matches the model, which keeps the
       table coefficients. See "Bit error rate near the testbench's limits".
   * - Mutants M54 and M56 (``make mutants``)
     - Both set a reset value in ``srdc_timing_loop`` (``run_clk_q`` all
       ones, ``slip_o`` set). They survive and are likely equivalent, because
       ``run_clk_q`` is ignored until the first live clock and a slip pulse
       reaches the column assembly only for an open sector, but no proof
       exists yet. ``dv/mutants/run.py`` lists them as known survivors.
   * - Mutants M60 and M62 (``make mutants``)
     - Both are in ``srdc_offset_est`` and survive its unit testbench. M60
       sets ``ld_copy_q`` at reset and is likely equivalent, because the
       register is read only while ``ld_busy_q`` is set, but it is not
       proved. M62 sets the first beat's previous decisions to ones instead
       of zeros, and whether that can reach a window sum has not been worked
       out. ``dv/mutants/run.py`` lists both as known survivors.
   * - ``make offset-study``
     - Exits 1 because both modes miss the offset-tracking target.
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
   * - Dispatch-order FIFO
     - Its 16 segment-record places rest on the 1,800-clock latency limit
       (at most 15 records), not on a structural bound, and the detector's
       formal proof assumes it never overflows.
   * - Engine output buffer overrun
     - A block that finds all four areas of the engine output buffer full is
       not written, so unread blocks keep their data (soft-output
       ``overrun``, every assertion on). That the top level never reaches
       this is not proved. More than 16 blocks of one engine waiting unread
       would also overflow the reassembly's block FIFO.
   * - Input buffer debt
     - While an engine input buffer still owes erased beats of an overrun
       segment, every later segment is written as erasures too, to keep the
       order. Those segments carry ``OVERRUN``.
   * - Coverage limits
     - No test drives the timing-loop integrator or its run clock count to
       saturation, a slip length above 15, or a 32-bit global counter of the
       registers to its maximum. No top-level test produces ``OVERRUN`` from
       an engine input buffer, so that closing-beat cover point is excluded
       with its reason. The estimator's unit testbench is not built with
       coverage, so the estimator's figures come from the top-level tests.
   * - Formal gaps
     - Not proved: that the detector's dispatch-order FIFO never overflows
       (see above), and that the top level never fills an engine output
       buffer. The M33 equivalence proof takes about 230 s on a quiet machine
       and can pass its 600-second limit on a loaded one.
   * - Architecture changes without a review
     - The sync deadline of a late sector, the given-up pairing
       (``STATUS.PAIR_LOST``), the drop mark from the elastic buffer to the
       estimator, the seven-window decision, the SRTR energy ratio and the
       unwritten block of a full engine output buffer changed the design
       after its last review and have not had an independent review of their
       own.
   * - Reference model limits
     - The model refuses a read gate rise within 2,000 clocks of a datapath
       reset, and stops with an error where a sector would become
       ``DESC_LATE`` with 255 already owed (``STATUS.PAIR_LOST`` is not
       modelled). ``NO_SLOT``, ``OVERFLOW`` and refused table writes depend
       on output timing the model cannot see, so the runner compares cut
       packets as prefixes, and ``OVERRUN`` packets by tag, status and column
       count only.
   * - CI time
     - ``.ci/run`` took 71 minutes on a clean clone on an 8-core machine,
       against the 45 minutes it aims at, although the top-level suite now
       runs once. The unit testbenches run one after another with coverage
       builds (about 20 minutes), the top-level suite with every core takes
       about 15, and ``make mutants`` about 35, because each of its 62 rows
       rebuilds a unit testbench and runs it at most three at a time.
   * - Macro behaviour
     - The RAM wrappers assume the ASAP7 macros hold their read data across
       write and idle cycles and use active-high enables. The Liberty files
       do not state either.
   * - Engine start after reset
     - After a hardware reset an engine waits one 64-step slot before it
       takes its first column. After a flush it can start at once. The
       specification defines no start latency.
