Design review
=============

The plan was reviewed before design work started, by reviewers who got only
the requirements and the plan and worked concrete cases through it. A second
set of cases was raised later against the same plan. The parts added after
that (the loop frequency carried between sectors, the slip counter, the bound
on sectors in flight, the cut on an elastic-buffer overflow, LMS, the
estimator and the status kept on a datapath reset) had a third review by
reading, together with a code review of the RTL. The acquisition and
pairing changes were reviewed with the plan in a fourth round (R4). Every
case that held is listed here with its fix and the test or run that covers
it. A test named here runs in ``make test`` unless the row says otherwise.
"Not built yet" means the part is not in the design yet, and the case is in
the test plan.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - A bank switch at a segment boundary made one segment's tail and the
       next segment's warm-up use two different targets.
     - Serious
     - Each segment is equalized and detected with its own bank, warm-up and
       tail included. The overlap columns are equalized twice.
     - Top level ``offset_switch`` (bank change at every segment boundary of
       a 6,144-column dual-reader sector at 2.0 G columns/s, bit-exact, with
       the testbench's one-bank-per-stream check and the runner's
       per-segment bank comparison with the model) and ``offset_directed``,
       the ``OneBankPerStream`` and ``SetFixedInStream`` assertions,
       equalizer ``lms_flip`` (LMS restart at a bank change on every
       segment) and ``lms_freeze``
   * - DR-2
     - A table swap taken at one sector's start changed the targets of an
       earlier sector still being detected.
     - Serious
     - Each sector keeps its table copy index. Targets and predictor taps go
       to the engine by value at segment start. The old copy becomes writable
       only when no slot refers to it, and shadow writes are refused with
       PSLVERR until then.
     - Top level ``swap_every``, sequencer tests ``swap`` and ``tables``
   * - DR-3
     - A sector ending inside a segment's tail left the engine waiting for
       columns that never come.
     - Serious
     - The tail is cut at the sector's end and the segment is traced back
       from its best state at the last step.
     - Top level ``lengths`` and ``gate_fall``, detector ``det_edges``, engine ``short``, soft output ``short``
   * - DR-4
     - After a missed sync mark the next search started inside the missed
       sector's data, and a late descriptor shifted every later pairing.
     - Serious
     - Sync windows open at a fixed offset from the sector start, a missed
       sector keeps its nominal extent, and sectors pair with descriptors
       strictly one to one.
     - Top level ``sync_miss`` and ``no_desc``, sequencer ``late``, timing ``sync_miss``
   * - DR-5
     - With the output stalled, the FIFO dropped a sector's last column and
       its ``TLAST``, so packets merged and the slot leaked.
     - Serious
     - After the first drop the rest of the sector is dropped and a reserved
       FIFO entry per slot carries a closing beat with ``OVERFLOW``.
     - Top level ``ready_hold``, ``empty_flood``, ``dp_reset_overflow`` and ``slots_full``, detector ``stalls``, ``stall_short``, ``reserve`` and ``flush_overflowed``, and the output FIFO proofs of ``make formal``
   * - DR-6
     - Survivor banks chosen per segment collided with the previous
       segment's last traceback.
     - Serious
     - The bank comes from a running block count per engine that carries on
       across segments and sectors.
     - ``OneAgentPerBank`` and ``AcsAvoids*`` assertions in every soft-output test, soft output ``full``, top level ``back_to_back``, and the unbounded survivor-bank proof of ``make formal``
   * - DR-7
     - A fixed beat delay in the equalizer held a sector's last beats until
       the next sector's data pushed them out.
     - Serious
     - The equalizer is gated by the bank decision, not by a beat count, and
       FIR inputs past the sector's end are zero.
     - Top level ``smoke`` and ``gate_fall``, equalizer ``edges``
   * - DR-8
     - In conventional mode unreachable states fell behind and, after a
       metric wrap, compared as best.
     - Serious
     - A predecessor mask, initialisation of the four real states, and best
       state and runner-up chosen among them.
     - Engine ``conv_wrap`` with the ``ConvNoMaskedWinner`` and ``MetricSpreadInRange`` assertions, top level ``smoke_conv``
   * - DR-9
     - Round-robin dispatch of 1,100-column sectors gave all long segments
       to two engines, which overran.
     - Serious
     - Each segment goes to the engine with the fewest unread columns, and a
       dispatch-order FIFO keeps the output order.
     - Detector ``det_dr9``, top level ``short_sectors`` (seed 6 also checks that runs too short to reach the first narrow gear pass on the integrator they started from)
   * - DR-10
     - The noise-prediction candidate stage did not fit in one clock.
     - Serious
     - The lag-two noise is stored already multiplied, and the residual is
       saturated to 7 bits and squared by a constant table.
     - ``make synth`` of the whole design (decision to next candidates +600 ps, ACS loop +112 ps before placement), and ``make fxloss`` for the residual width (outside CI)
   * - DR-11
     - A sector without columns never reached the output.
     - Minor
     - A dispatch-order record for every empty sector gives one null beat
       with ``TLAST``.
     - Top level ``sync_miss``, ``empty_flood`` and ``gate_fall_early``, detector ``det_short`` and ``short``
   * - DR-12
     - Four context slots were too few for short sectors.
     - Minor
     - Eight slots, a stated shortest sector, and a ``NO_SLOT`` packet when
       none is free.
     - Sequencer ``min_sector`` and ``no_slot``, top level ``min_sectors`` and ``slots_full``
   * - DR-13
     - In SRTR mode at the highest rate, acquisition could ask for a fifth
       sample in one clock.
     - Minor
     - The phase correction per clock is clamped.
     - Timing ``srtr`` (the clamp engages at the strongest acquisition gain), top level ``smoke_srtr`` and the SRTR entries of ``lock_hold``
   * - DR-14
     - An asperity on a reader that the sector does not use froze every
       loop.
     - Minor
     - Erasure flags of unused readers are ignored.
     - Timing ``asperity``, top level ``asperity``
   * - DR-15
     - A datapath reset lost track of the sectors it flushed.
     - Minor
     - A ``FLUSHED`` status record for each of them.
     - Sequencer ``dp_reset``, ``dp_reset_idle``, ``dp_reset_slots`` and ``in_flight`` (a ``FLUSHED`` record for each of 32 tracked sectors), detector ``flush_*`` and ``det_flush``, top level ``dp_reset`` and ``dp_reset_overflow``
   * - DR-16
     - The lag-two predictor tap at a bank boundary was ambiguous.
     - Minor
     - Resolved by DR-1, since a segment has one bank.
     - No test of its own
   * - R2-1
     - A read gate held a few clocks past a read's last sector started a
       phantom sector, which took the next read's descriptor.
     - Serious
     - The descriptor carries a ``last`` bit. After that sector ends no
       sector starts until the gate falls and rises again.
     - Sequencer ``past_last``
   * - R2-2
     - Descriptors left over from an abandoned read paired with the next
       read, so its data left under the wrong tag.
     - Serious
     - When a read is abandoned, every remaining descriptor of it, queued or
       still to come, is retired as an empty packet with ``ABANDONED``.
     - Sequencer ``abandon`` and ``dp_reset_idle``
   * - R2-3
     - In dual-reader mode the r0 to r1 energy ratio does not move with head
       offset, because both readers move together.
     - Serious
     - The estimator correlates each reader with slicer decisions of the other detected track after cancelling the outer track, and compares the two sums through the threshold table without a divide. It is built in ``srdc_offset_est``, ``srdc_offset_products``, ``srdc_offset_windows`` and ``srdc_offset_dec``, bit-exact with the model. Columns within two of an erasure are excluded and the thresholds are calibrated on the front end's lanes. The tracking target is still missed on the RTL (see the known issues).
     - Top level ``offset_track``, ``offset_switch`` and ``offset_directed``, and ``make offset-study`` (float model, outside CI)
   * - R2-4
     - After a partial block, the next segment on the same engine overwrote
       survivor rows that a traceback had not read yet.
     - Serious
     - Every block, partial ones included, takes a full 64-step slot, and a
       segment starts only at a slot boundary.
     - Soft output ``short`` and ``random_rows`` (partial last blocks followed at once by the next segment), engine ``back_to_back``, ``StartOnSlotBoundary`` assertion
   * - R3-1
     - A dual-reader ``bank_auto`` sector cut by the elastic buffer in
       segment 1 still pushed bank entries for its lost segments. The next
       sector's segment 1 waited behind them for ever, and six or more lost
       segments overflowed the four-entry bank FIFO.
     - Serious
     - The buffer marks every beat it drops and the mark travels with the
       beat to the estimator. Window ``w`` of a cut sector decides, reports
       and pushes its entry only if data beat ``64w + 64`` was kept, so
       entries match the segments the sector keeps. The equalizer also drops
       any entry left for a sector when it closes it.
     - Top level ``eq_cut_auto`` (hung on the RTL before the fix), equalizer
       ``stale_entries``, estimator ``make test-offset``
   * - R3-2
     - During a long output stall a sector started unpaired behind the
       closed descriptor port, and its extent followed the clock at which
       its descriptor paired. The sectors after it were decoded from the
       wrong positions under the wrong tags with clean status.
     - Serious
     - A descriptor pairs only up to a sync deadline fixed by the sync
       window. A sector still unpaired then ends as ``DESC_LATE`` and ends
       its read, whose remaining descriptors retire ``ABANDONED``. When 255
       late sectors already owe a descriptor, pairing is given up
       (``STATUS.PAIR_LOST``) until a datapath reset.
     - Top level ``desc_stall`` (40 sectors, output held to sector 35, each
       packet's decoded sector number checked against its tag), sequencer
       ``deadline`` and ``pair_lost``, model unit tests of the deadline
   * - R3-3
     - A gate fall in the ``sec_end_i`` clock carried the old track's loop
       frequency into the next read, which started up to 0.2% off.
     - Medium
     - The sequencer flags a sector that starts at a gate rise
       (``sec_first_o``), and such a run always starts with a cleared
       integrator.
     - Top level ``gate_fall_end`` (counted a slip before the fix), timing
       ``gate_rise``, model unit test of the gate-rise start
   * - R3-4
     - Offset steps aligned to windows hid the bias of the eight-window
       decision. A step 200 columns into a window left about 1.3 bins of
       bias at the last decision within 2,048 columns.
     - Medium
     - The decision sums seven windows, so the last decision by 2,048
       columns after a step sees only data after it. Steps fall at random
       columns in the study and the tests.
     - Top level ``offset_track`` with random step columns (target still
       missed, see the known issues), ``make offset-study``
   * - R3-5
     - The engine output buffer could write over an unread area and read a
       word in the clock it was written, which the macros leave undefined.
     - Medium
     - A block that finds no free area is not written, so unread blocks
       keep their data. Engines now start no block without a free output
       area, so the top level cannot reach that case.
     - Soft output ``overrun`` and ``room`` and engine ``room`` with every
       assertion on, the detector's ``NoOutputBufferOverrun`` assertion in
       every test, top level ``obuf_hold``. The bound is not proved
       formally.
   * - R3-6
     - The front end's ``freeze`` output was left unconnected at the top.
     - Minor
     - The output is removed.
     - ``make lint``, ``make elab``
   * - R4-1
     - The frequency preset of the zero-phase start counted the phase move
       as a frequency error. A dual-reader run at +0.1% that starts 0.3 bit
       off read -1.4% over two adjacent blocks, fourteen times the largest
       real offset and of the wrong sign.
     - Serious
     - Not built yet. The zero-phase start is not in this release (see the
       known issues).
     - None yet
   * - R4-2
     - The SRTR correlator of the zero-phase start used a period of four
       samples. SRTR has two recovered samples per bit, so the 2T preamble
       repeats every eight and a period-four reference reads zero.
     - Serious
     - Not built yet, as R4-1.
     - None yet
   * - R4-3
     - The frequency preset had no validity check and no bound. A
       late-paired first sector or an asperity over the first preamble gave
       a random preset that carried through the read.
     - Serious
     - Not built yet, as R4-1.
     - None yet
   * - R4-4
     - ``STATUS.PAIR_LOST`` set behind a long output stall made the datapath
       reset that ends it wait for the stalled beat. A read whose gate rose
       during the flush got no sector, but the owed count was zeroed only
       when the flush completed, so its descriptor paired with the next
       read under a clean status and every later read was off by one.
     - Serious
     - ``STATUS.PAIR_LOST`` and the owed count clear as the flush is
       requested, and a gate rise while the flush is pending counts as
       owed. The model takes the flush pulse from the testbench's log, so
       it follows a read that starts during the flush.
     - Top level ``pair_lost_flush`` (``PAIR_LOST``, then a datapath reset
       behind a long output stall with a read starting during the flush,
       every later packet checked against its tag), sequencer
       ``pair_lost`` (flush held 5,000 clocks, read 1,000 clocks into it),
       the ``LostEndsAtRequest`` and ``RiseInFlushOwed`` assertions, model
       unit tests of a read during the flush and of a reset inside a read
       being retired
   * - R4-5
     - A missed sector's nominal extent came from ``nco_step`` and ignored
       the frequency offset. With back-to-back 32,768-column dual-reader
       sectors at 0.1% slow it was 39.5 samples too long, the next mark fell
       before its sync window opened, and every later sector of the read
       missed too.
     - Serious
     - A missed sector ends when its own NCO has made the recovered samples
       of preamble, mark and data, with the instants of the run's first
       ``2 * qv + 21`` clocks counted twice for the part of the sector
       before the run. The reset sync window covers 79 samples of drift
       either way, that of the longest sector at 0.1%, which needs the
       256-column reset preamble.
     - Top level ``miss_cascade`` (back-to-back longest sectors at +0.1%
       and -0.1% with the first mark destroyed, every later mark found),
       timing ``miss_fast`` and ``miss_slow``, model unit tests of the count
       and of late runs

Cases found by tests and probes
-------------------------------

These cases came up outside a review, while the whole chain, the timing
closure and the verification closure were built. Each is listed with its fix
or its entry in the known issues.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T-1
     - Registering the equalizer's oldest needed position in the elastic
       buffer could free a beat the equalizer still reads, if that position
       ever moved back (for example when the sector FIFO is popped while
       idle and the head jumps to the next sector).
     - Serious
     - The position is registered after the select, and an assertion
       (``KeepNeverBack``) checks that it never moves back.
     - Equalizer ``overrun``, top level ``eq_cut_auto``
   * - T-2
     - The timing testbench drew different media, data and noise for the
       same seed in the plain and the coverage build, because Verilator
       merged repeated ``$urandom`` calls in the plain build. Mutant runs
       and coverage runs therefore saw different stimulus.
     - Medium
     - The testbench draws from the top-level package's own random source,
       and its plant is the product's AFE plant.
     - ``make test-timing`` in both builds gives identical samples
   * - T-3
     - The reference model stopped with an error where a sector would
       become ``DESC_LATE`` with 255 already owed, so ``STATUS.PAIR_LOST``
       could not be checked against it.
     - Medium
     - The model gives up pairing as the specification says.
     - Top level ``pair_lost``, model unit tests of the given-up pairing
       and of the datapath reset that ends it
   * - T-4
     - A sector whose acquisition starts half a symbol off the 2T preamble
       sits at the unstable zero of the timing error detector and can reach
       its sync mark still there.
     - Serious
     - Not fixed. A phase kick from a stuck-point detector was tried and
       taken out, because kicked runs learned the wrong frequency (known
       issues, "Acquisition hang-up").
     - Timing ``positions``, top level ``lock_hold`` seed 56, both listed
   * - T-5
     - Laid out alone, the SOVA's port-fed endpoints miss hold by up to
       297 ps against a clock tree 320 to 360 ps deep, and hold repair runs
       out of buffers.
     - Minor
     - Fixed. A unit's ports are timed from one of its own flops (design
       notes, "Ports of a unit"), and the SOVA then passes CTS and global
       routing with no overflow at 25% utilization. Its detailed route has not been run
       in this release (known issues, "Layout").
     - ``make pnr`` with the SOVA
   * - T-6
     - A late read's ``last`` descriptor retired in the clock in which its
       gate falls left the read marked abandoned, so the next read's
       descriptors were retired ``ABANDONED`` before its gate rose and every
       later read paired one read off.
     - Serious
     - A gate fall or reset abandons only the read still open after the
       same clock's pairing and retire.
     - Sequencer ``late_last_fall`` and ``fall_retire_last``, top level
       ``late_last_fall``
   * - T-7
     - A chained sector waiting for its descriptor and ended by a gate fall
       or a datapath reset left its read open, so a later reset or gate fall
       abandoned the read again. The owed descriptor was then retired
       ``ABANDONED``, the next read's first descriptor ``DESC_LATE``, and
       every later read paired one descriptor off.
     - Serious
     - Every end of a waiting sector (deadline, gate fall or reset) closes
       its read.
     - Sequencer ``kill_flush_fall`` and ``kill_fall_flush``, top level
       ``wait_kill``
