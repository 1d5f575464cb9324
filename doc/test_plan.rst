Test plan
=========

Every expected value comes from the bit-exact reference model
(``dv/model/srdc_model.py``), which is written from the interface
specification, or from the testbench's own stimulus bookkeeping. Tests run
with assertions on and from random initial flop and RAM contents, on fixed
seeds. ``make test`` runs everything below except where a row says
otherwise.

Unit testbenches
----------------

.. list-table::
   :header-rows: 1
   :widths: 22 28 50

   * - Unit
     - Command
     - Cases
   * - Engine
     - ``make test-engine``
     - Random data at a realistic SNR, erasure bursts, sync-mark starts from
       every initial state, conventional segments that wrap the metrics many
       times, short segments (1, 10, 63, 64, 65), back-to-back segments at one
       column per clock, mid-segment gaps, saturating residuals, flush and
       reset mid-segment. Every state's survivor, runner-up and metric
       difference is compared with the model on every step.
   * - Soft output
     - ``make test-sova``
     - First and warm-up segments of every length class around block and
       segment edges, all LLR shifts, conventional mode, erasures, pad slots,
       mid-segment waits, flush and reset, output-buffer overrun.
   * - Equalizer
     - ``make test-eq``
     - 16 back-to-back 4 KiB sectors at 3.34 columns per clock in all modes
       with a bank and table-copy change on every sector, 65,535-column
       sectors, lengths around segment edges, empty sectors, table rewrites,
       flush and reset.
   * - Detector and output
     - ``make test-detector``
     - Input buffers at legal rates and in overrun, reassembly with random
       and long backpressure, overflow cut to a prefix with one closing beat,
       exhausted reserve, empty sectors, datapath reset in every output state,
       hardware reset, the whole detector on mixed, conventional, edge-length
       and 1,100-column sectors.
   * - Sequencer and registers
     - ``make test-seqregs``
     - Every register's reset value and access, unmapped and refused
       accesses, table ports, swaps and busy copies, full queue, late
       descriptors, a gate held past a ``last`` sector, abandoned reads,
       gate edges on deciding clocks, no free slot, the shortest sector,
       full status FIFO, datapath resets with and without an open packet and
       with every slot live, hardware reset, counters, interrupts, and a
       random run that checks one record per descriptor in order.
   * - Timing recovery
     - ``make test-timing``
     - Each mode with frequency offset, modes changing with no gap, the sync
       mark at every sample position of a clock, sync miss, abort in the data
       and before the mark, restart right after an abort, late context, no
       slot and retire, asperities on the used and on the unused reader,
       phase step, resets.

Top-level tests
---------------

``make test-top`` runs the default list of ``dv/tests/cases/tests.txt`` and
``make test-long`` adds the long seeds. Each test compares every output beat
with the model and also checks, without the model, one packet per sector in
order, column counts, the bit error rate against the written bits, the
AXI4-Stream rules and the latency from a column's last sample to its beat.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Case
   * - ``smoke``, ``smoke_conv``, ``smoke_srtr``
     - One sector in each mode.
   * - ``back_to_back``
     - Back-to-back dual-reader sectors in one read.
   * - ``lengths``
     - Lengths of whole segments plus 0, 1, 10, 63, 64 and 65 columns.
   * - ``gate_fall``
     - Read gate falling in a body and in a tail.
   * - ``ready_hold``
     - Output ready held low for long stretches across sector ends.
   * - ``short_sectors``, ``min_sectors``
     - 1,100-column sectors at the minimum preamble, and the shortest
       guaranteed sector followed by a shorter one.
   * - ``sync_miss``
     - A destroyed first sync mark in back-to-back sectors, and one between
       good sectors.
   * - ``no_desc``, ``late_desc``
     - A read whose descriptor comes after its gate fell, and a descriptor
       that is late but inside the sync window.
   * - ``swap_every``
     - A table swap on every sector with two different tables, and refused
       shadow writes while busy.
   * - ``registers``
     - Reset values and access of every register.
   * - ``hw_reset``, ``dp_reset``, ``dp_reset_late``
     - Each reset alone in mid-traffic, with a descriptor and an APB access
       in the first clock after it ends. Status records are read over APB.
   * - ``asperity``
     - A 256-sample full-scale asperity on reader 0 of a dual-reader sector,
       which must erase at least 200 columns, and one on the unused reader of
       a conventional sector, which must change nothing.
   * - ``asperity_overlap``
     - Asperities over the overlap between two segments (tail of one engine,
       warm-up of another) and across segment edges, bit-exact, with zero
       LLRs on every erased column.
   * - ``asperity_relock``
     - 64- and 256-sample asperities on one and on both readers, measuring
       where the bit errors per 64-column block return to their level before
       the asperity, against the relock rule of the specification.
   * - ``throughput``
     - 16 back-to-back 4 KiB sectors mixing all modes at their highest
       rates, 0.1% frequency offset, ready dropped for 10% of cycles.
   * - ``mode_change``
     - One read of back-to-back sectors that changes mode at every start.
   * - ``slots_full``
     - Ready held low over twelve short sectors, so that all eight slots are
       live and the last four get ``NO_SLOT``, then a shadow write with a
       swap pending, which must be refused.
   * - ``gate_fall_early``
     - Read gate falling in the preamble, which gives an empty ``TRUNCATED``
       packet, and at the first data column.
   * - ``gain_loop``
     - The gain loop running with a slow gain (``gain_shift`` 12), where
       every other test holds it at exactly 1.

Planned cases
-------------

These cases wait for parts that are not built yet.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Test to add
   * - Bank change at every segment boundary
     - Automatic banks with head offset stepped so that the bin moves at
       every segment, bit-exact, with the one-bank-per-segment invariant.
   * - Offset switch requested in a segment's last column
     - A window decision that changes the bin on the last body column of a
       segment, which must take effect exactly at the next segment.
   * - Offset tracking in dual-reader mode
     - 200 head-offset steps between 0 and 2.5 nm at 18 dB, settling within
       one bin inside 2,048 columns in at least 95% of them, with the
       decision-aided estimator of the specification.
   * - LMS
     - Adaptation on body columns only, frozen on erasures and when disabled,
       restarted at each sector and bank switch.

Coverage
--------

``make coverage`` runs ``dv/coverage.py``. It builds every unit testbench
and the top-level testbench a second time with Verilator's
``--coverage-line --coverage-user`` in ``build/coverage``, runs their tests,
merges the data files with ``verilator_coverage`` and checks the figures.
Every runner has a coverage switch for this (``--coverage``, or
``COVERAGE=1`` for ``dv/eq/run.sh`` and ``dv/seqregs/run.sh``), so the
coverage run uses the same tests, and a test or RTL file added later is
picked up without edits. The top-level part runs the default list of
``tests.txt`` less its known issues, because a failing test stops its
simulation before Verilator writes the data. Coverage builds compile their
C++ at ``-O0``, since here the builds take longer than the simulations.

Only ``rtl/*.sv`` is measured, and the figures count Verilator's points, not
source lines:

- A line point (``t=line`` in the data file) is one straight run of
  statements, such as the body of a process or of one ``if`` or ``case`` arm
  up to the next branch. It counts once however many lines it spans.
- A branch point (``t=branch``) is one arm of an ``if``, ``case`` or ``?:``.
  The two arms of an ``if`` are two points, even when no ``else`` is
  written.

A point is hit when any instance of its module reaches it in any run, so the
four engines, the engine testbench and the top level add up to one figure
per source point. Continuous assignments and port connections give no line
point, which is why ``srdc_top.sv`` and ``srdc_frontend.sv`` have none.

The script fails when the line or the branch figure is below 90%, a
test-plan cover point is not hit, a test fails, a run left no data file, an
RTL file with processes has no data, or an exclusion is malformed or matches
nothing. It leaves the merged data (``merged.dat``, and ``merged.info`` for
lcov), the per-file table (``summary.txt``), every point not hit
(``missed.txt``) and annotated sources in ``build/coverage``.

Results
~~~~~~~

One ``make coverage`` run with two jobs on a shared machine gave the
figures below. It took 16 minutes, of which the unit testbenches took 12 and
the 24 top-level tests 4, most of it in builds.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Measure
     - Goal
     - Measured
   * - Line points
     - 90%
     - 615 of 621 (99.0%)
   * - Branch points
     - 90%
     - 637 of 644 (98.9%)
   * - Test-plan cover points
     - all
     - 39 of 39, one more excluded

Every file not listed below has all its points hit. The points not hit are
mostly saturation limits that no test drives into.

.. list-table::
   :header-rows: 1
   :widths: 28 16 56

   * - File
     - Lines, branches
     - Points not hit
   * - ``srdc_ingress.sv``
     - 92.3%, 100%
     - Saturation of the baseline and gain loops.
   * - ``srdc_timing_loop.sv``
     - 93.8%, 98.1%
     - Saturation of the loop integrator, and the run clock count held at
       its maximum.
   * - ``srdc_nco.sv``
     - 100%, 95.5%
     - The sector clock count held at its maximum.
   * - ``srdc_regs.sv``
     - 100%, 95.0%
     - A global counter at its maximum, and a ``STATUS`` write with
       ``STAT_LOST`` clear.
   * - ``srdc_sector_counters.sv``
     - 100%, 87.5%
     - The erased-column count at its maximum, and a head-offset histogram
       bin at its maximum.
   * - ``srdc_detector.sv``
     - 100%, 96.2%
     - A segment that meets an engine input-buffer overrun, which no
       top-level test can cause (see ``CoverCloseOverrun`` under
       `Exclusions`_).

Exclusions
~~~~~~~~~~

``dv/coverage_exclusions.txt`` names each excluded source line by its text,
with a reason. Every point on such a line is left out.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Lines
     - Reason
   * - ``build_square_table`` in ``srdc_engine_acs.sv`` (3 lines)
     - A constant function that fills ``SquareTable`` at elaboration and
       never runs in simulation.
   * - The saturation tests of ``saturated_square`` (``srdc_engine_acs.sv``)
       and of ``pick`` (``srdc_engine_best.sv``), 4 lines
     - Verilator 5.052 never counts an ``if`` arm whose body returns from a
       function. We checked this on a five-line function called with a true
       condition, which showed zero hits on the arm. The ``else`` points of
       these lines go with them.
   * - ``default`` of the flush state machine in ``srdc_sequencer.sv``
     - ``flush_state_e`` uses all four encodings of its two bits.
   * - ``CoverCloseOverrun`` (cover point)
     - The four engines keep up at every column rate of the specification,
       so no top-level test can overrun an engine input buffer. The overrun
       itself is hit in the input-buffer testbench (``inbuf_overrun``, design
       cover point ``CoverOverrun``).

Cover points
~~~~~~~~~~~~

The test-plan cover points are in ``dv/tb/srdc_tb_cover.sv``, which is bound
into ``srdc_top`` and built only for coverage, because it reaches into the
design by hierarchical names. A renamed signal therefore stops
``make coverage`` and not ``make test``. The design's own cover points in the
RTL are listed by the script but not required.

.. list-table::
   :header-rows: 1
   :widths: 38 62

   * - Points
     - Case
   * - ``CoverModeConv``, ``CoverModeSrtr``, ``CoverModeDual``
     - A sector of every mode is paired with its descriptor.
   * - ``CoverModeChangeBackToBack``
     - A back-to-back sector starts in another mode than the previous one.
   * - ``CoverClose*`` (7), ``CoverRecordFlushed``
     - Every status bit on a closing beat. A ``FLUSHED`` sector has no
       packet, so its bit is taken from the status record.
   * - ``CoverEmpty*`` (5)
     - An empty packet (one beat, ``TKEEP`` zero) for each cause:
       ``SYNC_MISS``, ``DESC_LATE``, ``TRUNCATED``, ``NO_SLOT`` and
       ``ABANDONED``.
   * - ``CoverOutputOverflow``
     - The output FIFO drops a beat.
   * - ``CoverResetPacketOpen``, ``CoverResetNoPacket``
     - ``flush_req`` rises with a packet open at the port, and with none.
   * - ``CoverAllSlotsLive``
     - All eight slots are live.
   * - ``CoverShadowRefusedBusy``, ``CoverShadowRefusedPending``
     - A shadow table write is refused while the old copy is busy, and while
       a swap is pending.
   * - ``CoverSyncLane0`` to ``CoverSyncLane3``
     - The sync mark is found at each of the four sample positions of a
       clock.
   * - ``CoverEngine0`` to ``CoverEngine3``
     - Each engine takes a segment.
   * - ``CoverLastBody*`` (7), ``CoverTailCut``, ``CoverTailFull``
     - The segment length classes of the ``lengths`` test: a last body of 1,
       2 to 62, 63, 64, 65, 66 to 1,023 and 1,024 columns, and a tail cut
       short or complete.
