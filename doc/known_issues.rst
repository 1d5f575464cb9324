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
   * - Zero-phase start
     - Not built. Acquisition pulls in from wherever a run starts, a read's
       first sector learns its frequency on data with the wide gear, and
       no frequency preset is taken from the preamble. A zero-phase start
       with a CORDIC on two preamble blocks and a checked preset has been
       designed and made bit-exact with its model, but its first synthesis
       missed 600 MHz by 1,052.6 ps in the front end (424 endpoints, in its
       block sums, position sums, capture products and the loop
       integrator's preset path), so it is not part of this release.
   * - LMS step
     - The step (6 fraction bits) is fixed. LMS runs when the descriptor's
       ``lms_en`` and ``DET.LMS_EN`` are both set, and no register sets the
       step.
   * - Layout
     - ``make pnr`` lays out each of the 29 units that hold logic of their
       own, through detailed routing. In this release's runs, 17 of them
       are routed with no DRC violation and positive setup, hold, recovery
       and removal slack at both corners, the ACS unit among them (+19.1 ps
       at the slow corner), see the design notes. Seven were stopped after
       global routing for lack of time and memory on a shared machine, so
       they have no routed figures: the engine's branch-metric and
       candidate units (+54.9 ps and +3.3 ps setup at the slow corner after
       global routing), the FIR column unit, the SOVA, the register block
       (its detailed route was killed when the machine ran out of memory),
       the elastic buffer and the output FIFO. The equalizer control is
       routed but misses setup at the slow corner by 201.7 ps (total -2,507.7 ps, ``make pnr
       PNR_BLOCKS=srdc_eq2d.f:srdc_eq_ctrl:route``), on paths from its
       port ``end_i`` to its port ``keep_ptr_o`` that spend two unit-port
       budgets, as it did before placement (see the clock row). The
       timing loop has not been laid out. The offset estimator,
       the sequencer and the LMS keep the previous release's RTL and
       routed then, but have not been laid out with the 20 ps hold margin
       that ``syn/config.mk`` now sets. ``make pnr`` therefore has not
       been seen to pass as a whole. The unit-alone netlists of the new
       units (the engine's seven units, the FIR's window, column and
       output units, the dispatch and the units of timing recovery) have
       not been run at gate level. ``make gl`` still synthesizes the
       engine, the FIR and timing recovery whole, and those rows are for
       the RTL before the split. No routed netlist has run a top-level
       test.

Targets missed or not measured
------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - State
   * - Offset tracking
     - Not met. With steps at random columns and a seven-window decision,
       ``offset_track`` settles 63.5% of 200 steps in dual-reader mode at
       18 dB (``make test-long``, seed 28) and 76.7% of 30 (``make test``,
       seed 27). On the front end's lanes the slicer decisions are wrong
       about twice as often as on ideally sampled ones, and the float study
       with the front end in the loop settles 61.5% of its steps
       (``offset_study.py --front-end --design-snr 18 30 --hyst-fraction
       0.75``) against 94% with ideal sampling. In SRTR mode the even and
       odd energy ratio settles 3.5% of 200 steps (seed 64) and 6.7% of 30
       (seed 63), because the two energies differ by only about 3% over the
       bank range. Windows, bins and banks match the model in every run.
       A bank over both offset signs (-2.5 nm to +2.5 nm in steps of 1/3 nm)
       does not meet the target either. On the front end's lanes the float
       study settles 61.0% of steps drawn from 0 to 2.5 nm and 60.0% from
       -2.5 nm to 0 with the RTL's dual-reader estimator, 28.5% and 34.0%
       in SRTR mode, and 96.5% and 86.0% at best with written bits in place
       of the decisions (``offset_study.py --span both``, see the design
       notes). The RTL has not been run on that bank.
   * - Timing lock, first sector of a read
     - Missed. 48 of 48 fresh 32,768-column sectors over the three modes
       and both signs of a 0.1% offset hold lock in the model (``python3
       dv/model/lock_study.py --modes 0 2 1 --seeds 1 2 3 4 5 6 7 8``), and
       every ``lock_hold`` entry but seed 56 passes (``make test-top``).
       Seed 56 is a dual-reader sector at 30 dB that misses its sync mark,
       see the failing tests below. Over more sectors the first sector of a
       read does slip. In the asperity sweep's decodes without the asperity
       (``asperity_sweep`` seeds 1 to 128, ``make test-long``, 28 to 32 dB,
       registers at reset), 20 of 1,024 sectors lose lock: 12 of 128
       conventional first sectors, 3 conventional second sectors, 4 of 128
       SRTR first sectors and 1 of 256 dual-reader first sectors. Seed 38
       also misses a dual-reader first sector's sync mark with and without
       its asperity. The lock study run over 96 conventional 6,144-column
       sectors at +0.1% and 30 dB loses 3 (``python3
       dv/model/lock_study.py --modes 0 --offsets 0.001 --length 6144`` with
       ``--seeds`` 1 to 96). The conventional and SRTR slips come while the
       integrator learns the offset from zero on data, while the phase
       wanders close to half a bit in the wide gear. A tracking integral
       shift one larger in those modes was tried. It broke ``lock_hold``
       seeds 31 and 38 and ``lms`` seeds 25 and 29, so it is not in this
       release.
   * - Asperity relock within 512 columns
     - Missed. ``asperity_sweep`` seeds 1 to 128 (``make test-long``) put
       1,024 asperities of 256 samples into dual-reader, SRTR and
       conventional reads at 28 to 32 dB and 0 or +-0.1% offset. 13 of them
       miss the relock rule, in seeds 18, 25, 43, 46, 55, 72, 89, 98, 109,
       114, 122, 123 and 124, and in seeds 38 and 110 a sector misses its
       sync mark with and without its asperity, so 2 more cannot be judged.
       Three never relock (a conventional and a dual-reader first sector
       and an SRTR second sector), the others relock 576 to 2,176 columns
       after their erased runs. Most are first sectors, whose loop phase
       still wanders while the integrator learns the offset, so that the
       freeze and the asperity's decaying baseline push it past half a bit
       or leave a phase error that takes longer than 512 columns to pull
       in. The NCO's average frequency in frozen clocks halved the sectors
       that never relock (6 before) and fixed four misses, among them
       seed 4, but three seeds that passed before now miss (25, 43 and 98),
       so the count went from 14 to 13. In the model on other draws of the
       same plant, 8 of 1,024 miss against 10 without the average frequency
       (``python3 dv/model/relock_study.py``). The directed tests meet the
       target: SRTR 0 columns after the erased run and dual-reader 0 to 64
       at 18 dB and 0.1% offset, dual-reader 128 to 384 at 30 dB without
       offset, and conventional 0 in seeds 26 and 27. In ``asperity_relock_all``
       seed 25 the conventional first sector passes half a bit near column
       1,150, before its asperity at column 1,596, so relock cannot be
       judged there. The directed tests make no decode without the
       asperity, so they hold every block to ``Q`` and ``m`` without the
       rule's use of that decode. They can fail a sector that the rule
       passes, never the other way.
   * - Fixed-point loss on the whole chain
     - Missed. ``make fxloss`` runs the dual-reader chain from ADC samples at
       0.1% offset on two disjoint draws of 16 sectors of 16,384 columns per
       point and fails both of its checks. The draws cross BER 1e-3 at 35.87
       dB and 35.53 dB fixed (35.04 dB and 34.72 dB float), losses of 0.83
       dB and 0.81 dB against 0.3 dB, and the fixed crossings lie 0.34 dB
       apart against 0.1 dB. The column-synchronous loss is 0.16 dB. The
       run took 11 minutes 39 seconds with two jobs on a loaded machine.
   * - Whole-chain error floor
     - The dual-reader chain levels off near 1e-3 from 32 dB up (8.89e-4 and
       9.80e-4 at 40 dB in the two draws of ``make fxloss``). In the float
       model most of the floor comes from the timing loop's pull-in at 0.1%
       offset at the start of each sector. Leaving out the first 4,096
       columns brings the float chain's 36 dB rate from 1.11e-3 to 8.01e-4
       (``python3 dv/model/interp_study.py --split bessel:5:1.6 --noise
       converter --jobs 2 --sectors 16 --snr 30 36``, with and without
       ``--skip 4096``). Without the pull-in the float chain still levels
       off near 6.5e-4 from 34 dB up. Noise placed ahead of the filter and
       the filters tried leave the whole-sector rate where it is, see the
       design notes. Conventional and SRTR sectors stay above 1% (1.7%
       to 2.4% and 1.2% to 3.3% from 24 to 40 dB), limited by the
       neighbouring tracks that their detectors treat as noise. At 40 dB
       one of the two conventional sectors of ``make fxloss`` loses lock in
       both models.
   * - 600 MHz on ASAP7
     - Met before placement, missed after it. ``make synth`` of the whole
       top level met 600 MHz with +37.7 ps worst setup slack at the slow
       corner and no violating endpoint (1,243,354 cells, 194,020 um2, 119
       minutes on 8 cores). That run predates this release's structural
       bounds in the detector, the counted extent of a missed sector, the
       front end's queue of empty packets, the estimator's decode of mode 3,
       the sector counters' drop of reports to a slot that is not live,
       the sequencer's end of a read at a gate fall or reset, its end of
       given-up pairing at a datapath reset and the timing loop's average
       frequency in frozen clocks, and the whole design has not been
       synthesized with them. The units that these changes touch were
       synthesized alone with them: the front end meets 600 MHz with
       +18.6 ps (102,135 cells, worst path into the loop integrator), the
       equalizer with +199.4 ps (its
       worst path ends at the record claim to the detector), the sequencer
       with +358.9 ps and the SOVA with +525.8 ps (``make synth`` with
       ``SRDC_FILELIST`` and ``SRDC_TOP`` set). The equalizer control taken
       alone misses by 126.6 ps, on paths from its input port ``end_i`` to
       its output ``keep_ptr_o`` that spend the 500 ps budgets of a unit's
       internal ports on both sides; the previous release's control missed
       the same way by 180.3 ps, and inside the equalizer these paths meet.
       The detector and the engine were not synthesized as a whole
       with the change. The engine's ACS unit meets 600 MHz after routing
       (see "Layout"). The whole design has not been synthesized since the
       units were split.

Failing tests
-------------

These tests stay in the suite and are listed by name and seed in
``dv/run_tests.py`` or ``dv/timing/run_timing.py``. Each entry names the
failure lines its run may leave, for example the bit-error check of one tag
or the tracking rate. The run counts as a known issue only when every
failure line it leaves is one of those and it otherwise ran to its end, so
a time-out, an assertion, a model mismatch or a runner error still fails
it. Every one matches the model.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - ``no_desc`` seed 8 (``make test-top``)
     - Passed before the AFE filter and the loop changes. Its 1,500-column
       dual-reader first sector at zero offset has 21 bit errors in 3,000
       (limit 17), at columns 407 to 1,249, from the wide tracking gear of a
       run that starts a read. Lowering only the integral shift in the
       dual-reader wide gear gives 9 errors, but the whole chain then misses
       BER 1e-3 (1.11e-3 at 40 dB, ``make fxloss``). Ending the dual-reader
       wide gear at twice ``acq_len`` passes ``make fxloss`` and the lock
       study but leaves 21 errors just after the gear ends.
   * - ``lock_hold`` seed 56 (``make test-top``)
     - Passed before the AFE filter. The dual-reader sector at 30 dB and
       -0.1% starts near the unstable point half a bit between two sample
       alignments (see "Acquisition hang-up"). At acquisition shift 7 it
       still samples about half a bit off at the sync mark and misses it
       with four mismatches. Shifts 5, 6 and 8 leave that point early and
       match the mark exactly, but shift 6 in dual-reader mode raises the
       error rate of short first sectors.
   * - ``offset_switch_srtr`` seed 61 (``make test-top``)
     - Passed before the AFE filter. The bank of segment 2 stays at bin 0,
       because the window that ends segment 1 sums three windows at -0.2 nm
       with four at 0.38 nm and its ratio (4088) falls short of
       ``LOWER_S_1 + HYST_S`` (4092). The seven-window SRTR ratio spreads by
       about one bin, and every threshold design tried puts ``LOWER_S_1`` at
       4089. Over seeds 1 to 5, 25, 26 and 61 the test passes 3 of 8 now
       and passed 4 of 8 with the words designed at 18 dB alone.
   * - ``positions`` seed 5 (``make test-timing``)
     - Passed in the coverage build before the AFE filter. Sector 2
       (preamble 202, 42 columns) starts its acquisition half a symbol off
       the 2T preamble, at the unstable zero of the timing error detector,
       and stays there past its sync mark. 9 of seeds 1 to 30 fail this way
       on the filtered plant at ADC gain 38, against 3 of 30 on the old
       plant. The plain and coverage builds used to draw different stimulus
       for the same seed and now draw the same. The case fails the same way
       from random initial flop contents as from zero.
   * - ``asperity_relock_all`` seed 25 (``make test-top``)
     - Conventional lock before the asperity, see above.
   * - ``asperity_sweep`` seeds 18, 25, 38, 43, 46, 55, 72, 89, 98, 109,
       110, 114, 122, 123 and 124 (``make test-long``)
     - Asperity relock, see above.
   * - ``offset_track`` seeds 27 and 28, ``offset_track_srtr`` seeds 63 and
       64 (``make test-top``, ``make test-long``)
     - Offset tracking, see above.
   * - ``offset_directed_srtr`` seed 62 (``make test-top``)
     - In SRTR mode the ratio of the first windows moves by a bin or more at
       a fixed offset, so the bin moves before the step's window (bins 0, 1,
       3, 6 in windows 0 to 3).
   * - ``make offset-study``
     - Exits 1 because both modes miss the offset-tracking target.
   * - ``obuf_hold`` seeds 78, 79 and 80 (``make test-top``)
     - New. Clean dual-reader sectors of 1,025 to 1,136 columns go over the
       limit of 5,800 ppm. Seed 78 has one (tag 270, 23 bit errors in
       2,146), and seeds 79 and 80 have three each, with 14 to 45 bit
       errors. In seed 79 one of them is the first sector of its read, like
       ``no_desc`` seed 8. No engine waits for output room in these seeds,
       so the bound that the test is for is not involved.
   * - ``make fxloss``
     - Exits 1, see "Fixed-point loss on the whole chain".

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
       The whole design is 1.23 M cells and 191,700 um2 with its RAM macros
       (``make synth``).
   * - Ingress loops at their reset values
     - With ``bl_shift`` 6 and ``gain_shift`` 8 the clean error level is
       far above that with both loops held, which is how the other
       top-level tests run: a dual-reader read at 30 dB without offset
       averages 0.646 errors per 64-column block against 0.168
       (``python3 dv/model/relock_study.py --levels``). The loops' own
       noise has not been studied.
   * - Loop slips
     - Counted only in a run that takes the integrator over at the same
       ``nco_step``. The first sector of a read and a sector after a change
       of ``nco_step`` count none. A phase move of about 0.3 bit or more in a
       carried run counts whether or not the data slip, and the margins are
       1.5 times below and 1.33 times above the threshold
       (``make slip-study``).
   * - Bit error rate near the testbench's limits
     - The per-mode limits are the float chain's mean plus five standard
       deviations of its 1024-column blocks at 30 dB (45,600 ppm
       conventional, 40,400 SRTR, 5,800 dual-reader). A short sector, or a
       long one whose first blocks carry the wide tracking gear, can pass
       the limit on one seed and not on another (``no_desc`` seed 8).
   * - Estimator words and SNR
     - The words are designed on 18 dB and 30 dB together. At 30 dB the
       directed and switch tests still depend on the spread of one to seven
       windows, which is 1 to 2.6 bins. Over 180 model trials no threshold
       or hysteresis design passes the directed case more than about 66% of
       the time and the switch case more than 33%, so those tests pass on
       some seeds only (``offset_directed`` 5 of 8 seeds, ``offset_switch``
       4 of 8).
   * - Acquisition hang-up
     - The Mueller-Muller detector has an unstable zero half a symbol off
       the 2T preamble. A sector whose acquisition starts there can stay
       there past its sync mark and miss it (``positions`` and ``lock_hold``
       seed 56, see above). An escape was built and taken out again. It
       summed ``||y0[k]| - |y0[k-1]|| - |y0[k]|`` over the first eight error
       clocks, which is positive only near the stuck point, and then kicked
       the phase by about half a bit in the direction of the error sum. It
       made 30 of 30 ``positions`` seeds and ``lock_hold`` seed 56 pass, but
       a kicked run learned about a fifth of the true offset, so
       ``lock_hold`` seeds 31 and 35 lost lock and ``short_sectors`` seed 6
       went over its bit-error limit.
   * - Elastic buffer loss path
     - Back-to-back bank changes make the equalizer wait about 31 clocks per
       sector. At a preamble of 128 columns or more this cannot fill the
       buffer (worst fill 29 of 128 beats, ``eq_overflow``). A shorter
       preamble could, and the sector is then cut with ``OVERRUN`` and
       counted in ``CNT_EB_LOST``. That path is tested only through an
       equalizer stall forced by the testbench, because the testbench's
       front end does not lock on shorter preambles.
   * - Engine header FIFOs
     - The dispatch passes over an engine whose four-entry header FIFO is
       full and asserts that some engine has room (``SomeEngineHasRoom``),
       which the detector proof assumes. That rests on the engines keeping
       up, not on a structural bound. Now that an engine can wait for an
       output area, a reassembly held long enough could fill all four. No
       test has reached it (``det_hold`` sends 14 segments behind its stop).
   * - Engine wait for output room
     - An engine waits once 16 output areas are promised, of which up to
       three are blocks still in its survivor banks, so it can wait while
       only 13 areas hold data. No top-level run has been measured for how
       often that happens.
   * - Input buffer debt
     - While an engine input buffer still owes erased beats of an overrun
       segment, every later segment is written as erasures too, to keep the
       order. Those segments carry ``OVERRUN``.
   * - Coverage limits
     - No test drives the timing loop's run clock count to its top or a
       slip length above 15. The count cannot reach its top through the
       front end's ports, because a run lasts at most about 262,200 clocks
       of its 2.1 million, but that is an argument, not a proof. A 32-bit
       global counter of the registers at its maximum, a STATUS write with
       ``STAT_LOST`` clear and the LMS accumulator clamp are not driven
       either. No top-level test produces ``OVERRUN`` from an engine input
       buffer, so that closing-beat cover point is excluded with its reason,
       and no top-level test drops a stale bank entry, so that cover point
       is hit by the equalizer testbench alone.
   * - Formal gaps
     - Not proved: that an engine's wait for output room keeps its output
       buffer from overrunning and never holds itself up. The bound is
       structural and the ``NoOutputBufferOverrun`` assertion checks it in
       every detector and top-level test, but the argument that an area is
       promised before it is taken is not a proof. The M33 equivalence proof
       takes about 230 s on a quiet machine and can pass its 600-second limit
       on a loaded one.
   * - Architecture changes without a review
     - The sync deadline of a late sector, the given-up pairing
       (``STATUS.PAIR_LOST``), the drop mark from the elastic buffer to the
       estimator, the seven-window decision, the SRTR energy ratio, the
       unwritten block of a full engine output buffer, the wide tracking
       gear and strong-sample level of the timing loop, the registers
       added to the estimator, the elastic buffer and the timing loop for
       timing, the equalizer's claim of a dispatch record place before each
       stream or empty sector (``rec_claim_o``, ``rec_room_o``), the
       engines' wait for a promised output area (``ob_room_o``), and the
       front end's queue of empty packets for retired descriptors and
       sectors aborted before their run, with ``retire_ready_o`` held low
       while a paired sector is at the ports, changed the design after its
       last review and have not had an independent review
       of their own.
   * - Reference model limits
     - A flush waits for the output port, which the model does not see, so
       the model takes the clock of each ``flush_o`` pulse from the
       testbench's log (``flush.txt``) and refuses a read gate rise in the
       100 clocks after it, while the ``FLUSHED`` records drain. Without
       that log it refuses a read gate rise within 2,000 clocks of a
       datapath reset, and a descriptor taken in that time after a reset
       that ends given-up pairing. ``NO_SLOT``,
       ``OVERFLOW`` and refused table writes depend on output timing the
       model cannot see, so the runner compares cut packets as prefixes, and
       ``OVERRUN`` packets by tag, status and column count only.
   * - Mutant table lines
     - Each row of ``dv/mutants/mutants.tsv`` names a line number and its
       text. Many line numbers are stale after later edits, and a row whose
       text appears more than once in its file can land on another copy of
       that text than the one it was drawn on.
   * - Loop slips on the filtered plant
     - ``make slip-study`` has not been run again since the AFE filter and
       the loop changes, so the margins above are from the earlier plant.
   * - CI time
     - CI aims at half an hour. ``.ci/run`` took 27 minutes on a clean
       clone of this release on an otherwise idle 8-core machine, but 44
       minutes for the previous release on the same machine, so the margin
       depends on the machine's load. Each mutant row builds its unit's
       testbench again, which takes about four minutes for each of the 22
       rows of the sequencer and register bench. Fewer cores have not been
       tried with this suite. A mutant run stopped at its time limit can
       take make's job slots with it, which lowers the parallelism for the
       rest of the run.
   * - Macro behaviour
     - The RAM wrappers assume the ASAP7 macros hold their read data across
       write and idle cycles and use active-high enables. The Liberty files
       do not state either.
   * - Engine output room at the top level
     - ``obuf_hold`` fills the engines' output areas until they wait (up to
       269 clocks without room), and every packet is correct or carries its
       status. It does not show that the wait is needed: with the room flag
       forced high in a copy of the tree, seed 73 still passes with no
       overrun, because holding the output alone never makes the
       reassembly stop reading. Only the assertion ``NoOutputBufferOverrun``
       and the soft-output unit's ``room`` case check the bound itself.
   * - Abort in the flush-ack clock
     - A gate fall or sync deadline in the clock in which a datapath reset
       is taken (the ``flush_ack_i`` clock) gives the waiting sector no
       ``sec_abort_o``, because the ``flush_o`` pulse of the next clock ends
       it. The rule for ``sec_abort_o`` does not name that clock. The case
       has no test.
   * - Engine start after reset
     - After a hardware reset an engine waits one 64-step slot before it
       takes its first column. After a flush it can start at once. The
       specification defines no start latency.
