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
       reset mid-segment, and flush and reset after a segment's last column
       while its steps are still in the pipeline (``tail_abort``). In
       ``room`` the testbench takes the output room away for random spans of
       up to 50 clocks, and no block may start without it. Every state's
       survivor, runner-up and metric difference is compared with the model
       on every step.
   * - Soft output
     - ``make test-sova``
     - First and warm-up segments of every length class around block and
       segment edges, all LLR shifts, conventional mode, erasures, pad slots,
       mid-segment waits, flush and reset, and an output-buffer overrun
       (``overrun``, assertions on), where the reader is held until the
       stream ends. The five blocks that find no free area must not be
       written, and the first sixteen must read back intact. In ``room`` the
       reader is held for 3,000 clocks while the driver, like the engine,
       starts no body block while ``ob_room_o`` is low. It must wait, and
       every block must read back intact.
   * - Equalizer
     - ``make test-eq``
     - 16 back-to-back 4 KiB sectors at 3.34 columns per clock in all modes
       with a bank and table-copy change on every sector, 65,535-column
       sectors, lengths around segment edges, empty sectors, table rewrites,
       flush and reset. LMS cases: ``lms`` (every mode and segment length
       class, erasures, a flush, the same bank back to back), ``lms_flip`` (a
       bank change at every segment, forced on the segment bank by the
       testbench) and ``lms_freeze``, which also compares the coefficients of
       every beat with the model and checks on the model that they hold
       across an erased run, equal the table with ``lms_en`` clear, and
       restart from the table at a sector start and at a bank change.
       ``stale_entries`` queues bank entries that a ``bank_auto`` sector
       never takes ahead of the next sectors' entries, which then stall
       unless the equalizer drops the entries of a sector it has closed.
       ``overrun`` takes the dispatch's record room away for 400 clocks
       inside segment 1 of the third of five sectors, so the equalizer waits
       and the elastic buffer overruns. That sector
       must come out cut, ending with ``OVERRUN``, and every other sector
       bit-exact. Every case also fails on a drop mark of the elastic buffer
       that comes without a written beat or before the buffer has been full,
       and on a stream or empty packet without a claimed record place.
   * - Detector and output
     - ``make test-detector``
     - Input buffers at legal rates and in overrun, reassembly with random
       and long backpressure, overflow cut to a prefix with one closing beat,
       exhausted reserve, empty sectors, datapath reset in every output state
       and on an overflowed packet (which must keep ``OVERFLOW``), hardware
       reset, the whole detector on mixed, conventional, edge-length
       and 1,100-column sectors. The stimulus claims a record place before
       each stream as the equalizer does. ``det_hold`` holds the output for
       12,000 clocks behind 300 slotless empty sectors, which fill the output
       FIFO and its reserve, so the reassembly stops. The engines must wait
       for output areas and the stimulus for record places, and every packet
       must be bit-exact, cut with ``OVERFLOW``, or shaped right with
       ``OVERRUN``. ``det_short_reset_0`` to ``det_short_reset_3`` hold the
       first reset for zero to three clock edges (zero releases it before the
       first edge) and send nothing for 300 to 500 clocks after it, so every
       assertion must hold while the pipelines without reset still carry
       their power-up contents.
   * - Sequencer and registers
     - ``make test-seqregs``
     - Every register's reset value and access, unmapped and refused
       accesses, table ports (a threshold word read over APB and over the
       estimator port right behind its write, also after the write waited
       for the port), swaps and busy copies, full queue, late descriptors, a
       gate held past a ``last`` sector, abandoned reads, gate edges on
       deciding clocks, no free slot, the shortest sector,
       full status FIFO, 40 sectors behind a held output (the descriptor port
       closes at 32 in flight, with and without a datapath reset), datapath
       resets with and without an open packet and with every slot live,
       hardware reset, counters, interrupts, and a
       random run that checks one record per descriptor in order.
       ``counter_hold`` gives each global counter a count (for
       ``CNT_STAT_LOST``, four records dropped by a full status FIFO), reads
       each twice in a row, writes other registers and sends refused
       partial-strobe writes to the counters. Every count must hold until a
       write to its own address, which clears that counter and no other.
       ``deadline`` checks the gate-rise flag of a read's first and chained
       sectors, a late descriptor taken in sector clock qd-3 (paired) and
       qd-2 (``DESC_LATE``, abort in qd, no start while the gate stays high,
       the rest of the read ``ABANDONED`` and nothing more at the later gate
       fall), and a gate fall in qd-1. ``pair_lost`` runs 255 reads without a
       descriptor and a 256th, then checks ``STATUS.PAIR_LOST``, no start,
       and every descriptor retired. It then writes a datapath reset whose
       flush the output holds for 5,000 clocks. ``STATUS.PAIR_LOST`` and the
       owed count must be clear from the first ``flush_req_o`` clock, and a
       read that starts 1,000 clocks into the flush must get no sector and
       be owed, so that its descriptor is retired ``DESC_LATE`` and the next
       read pairs normally. ``dp_reset_late`` closes the packet of a
       400-clock sector that is still on the media, and the front-end
       stand-in sends every kind of counter report to its freed slot in each
       clock until ``flush_o``. The closed packet's record must hold only the
       reports before its ``sector_done_i``, and the next sector, which takes
       the same slot, only its own. ``late_last_fall`` takes a late read's
       two descriptors after its deadline, alone and after an abandoned read,
       and drops the gate 0 to 5 clocks after its ``last`` descriptor is
       taken, across the clock of that descriptor's retire. The next read's
       two descriptors, queued before its gate rises, must pair with its two
       sectors. ``kill_flush_fall`` and ``kill_fall_flush`` end a waiting
       chained sector by a datapath reset and then a gate fall, or the other
       way round, and the owed descriptor must be retired ``DESC_LATE``, the
       rest of its read ``ABANDONED``, and the next read must pair.
       ``fall_retire_last`` retires a read's ``last`` descriptor in the clock
       of its gate fall, after a deadline abort and after a reset.
       Every test also fails on an abort pulse while the front-end stand-in
       holds no sector.
   * - Timing recovery
     - ``make test-timing``
     - Each mode with frequency offset, modes changing with no gap, the sync
       mark at every sample position of a clock, sync miss, abort in the data
       and before the mark, restart right after an abort, late context, no
       slot and retire, asperities on the used and on the unused reader,
       phase step, resets. Every back-to-back pair checks the loop
       integrator handed from one sector to the next, including the start
       value that a run short of the first narrow gear hands on. ``slip`` jumps the
       phase by 0.55 of a column in the data of the second of two sectors,
       which takes the integrator over, and expects at least one counted
       slip there and none in the first. ``gate_rise`` starts the second of
       two sectors at a gate rise after a normal end, and its lanes must
       match the model run from a zero integrator. ``integ_clamp`` runs a
       dual-reader and a conventional sector with both integral shifts at 0
       and ``acq_len`` 1, which makes the loop unstable. The integrator must
       sit at its upper and at its lower limit in some clocks, and the lanes
       must match the model. ``miss_fast`` and ``miss_slow`` (+0.1% and
       -0.1%) run a missed 6,000-column sector on time and a missed
       2,500-column sector whose context comes 30 clocks late, each followed
       by a sector whose sync window is cut to 24 samples either side of
       where its mark lies after a found mark, so each later mark is found
       only if the missed sector ended on its own count. ``abort_wait``
       aborts paired sectors whose run still waits after an earlier abort:
       one on time, one paired two clocks late, one in the clock its run
       would start and one without a slot. Each must give one empty beat
       with ``TRUNCATED`` and no sync result, in order with a retire, and a
       sector whose context never came must give nothing. ``abort_burst``
       aborts 16 one-sector reads every second clock behind a truncated
       sector. ``abort_short`` aborts a run in its second clock and starts
       the next run, in another mode and without a slot, 16 clocks after the
       abort, before the first has opened in the column assembly. Every
       retire beat is checked against the sectors around it.
       The plant passes every pulse through the
       top-level plant's anti-aliasing filter and quantizes at its ADC gain
       of 38. Media and noise come from the testbench's own random source,
       so a seed gives the same samples in the plain and the coverage build.
   * - Ingress
     - ``make test-ingress``
     - Constant input with fast loops: the baseline driven past either rail
       (``base_high``, ``base_low``), the gain climbing to its top on silence
       (``gain_high``) and stepping below zero on a large input
       (``gain_low``), and both loops held by ``freeze``. Clipped input must
       be erased and unclipped input must not.
   * - Counters
     - ``make test-counters``
     - Erased columns, slips and one head-offset histogram bin driven past
       their limits on one slot, which must hold there while the
       neighbouring slot stays clear, reports to a slot that is not live
       during a pending flush, which must change nothing, a clear in the
       clock of a report, and the NCO's sector clock count held at its top
       after 2^20 clocks.
   * - Head-offset estimator
     - ``make test-offset``
     - Beats and table words from ``dv/offset/gen_vectors.py``, with the
       model's decisions. Directed sectors in dual-reader and SRTR mode with
       the offset rising every segment, erasure bursts that erase a window
       and scattered erased columns, both table copies, ``bank_auto`` clear,
       a conventional sector, an empty beat, a sector shorter than a window,
       a sector ending on an ``eos`` beat of ``ncol`` 0, and two runs of 24
       random sectors at 14, 18 and 30 dB. ``mode_three`` sends one
       4,096-column dual-reader sector, with the offset stepped to 2.2 nm at
       column 1,500, twice with the same samples, under descriptor mode 2 and
       then 3, and both must give the mode-2 decisions and bank entries.
       Every window report and bank entry is compared with the model, and
       the time from the beat carrying the deciding column is checked on
       each (31 clocks to the report, one more to the bank entry).

Top-level tests
---------------

``make test-top`` runs the default list of ``dv/tests/cases/tests.txt``,
``TOP_JOBS`` at a time (2 unless set, and every core in ``.ci/run``), and
``make test-long`` adds the long seeds. Each test compares every output beat
with the model and also checks, without the model, one packet per sector in
order, column counts, the bit error rate against the written bits, the
AXI4-Stream rules and the latency from a column's last sample to its beat.
Where a test reads status records, their loop slip counts are compared with
the model's.
The runner also compares the bank of every segment stream at the
equalizer's output, the bin after every deciding window and the estimator
fields of every status record read with the model, and the testbench checks
that a segment stream keeps one bank.

``.ci/run`` sets ``TOP_JOBS``, ``FORMAL_JOBS`` and ``MUTANT_JOBS`` to the
core count and runs every target under one ``make -j`` of that count. Each
top-level test, formal task and mutant run then takes a job from make's
jobserver, and so does every Verilator compile, so the targets share the
cores without loading the machine past that count.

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
       guaranteed sector followed by a shorter one. These runs end before
       the first narrow gear, so each hands on the integrator it started
       from.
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
   * - ``counter_hold``
     - 20 back-to-back sectors with no record read, so that four records are
       dropped. ``CNT_STAT_LOST`` must read 4 through its own reads, writes
       to the interrupt registers, ``STATUS`` and another counter, a refused
       narrow write of its own and reads of its neighbours, and 0 after a
       write of its own. The first 16 records are then read in order.
   * - ``hw_reset``, ``dp_reset``, ``dp_reset_late``
     - Each reset alone in mid-traffic, with a descriptor and an APB access
       in the first clock after it ends. Status records are read over APB.
   * - ``dp_reset_overflow``
     - A datapath reset while the packet at the port has already overflowed.
       Its closing beat and record must carry ``OVERFLOW`` and ``TRUNCATED``,
       and the next read must be bit-exact.
   * - ``empty_flood``
     - Output held not ready while 47 slotless empty sectors (``NO_SLOT``,
       a cut read's 39 retired descriptors and a ``DESC_LATE`` read) queue
       behind eight sectors that hold every slot and overfill the output
       FIFO, so the closing beats use its reserve. The descriptor port must
       close at 32 sectors in flight, the reassembly must never wait for a
       closing-beat place, and after the release every packet must leave
       once, in descriptor order, with its status and its record.
   * - ``eq_overflow``
     - 40 back-to-back 24-column sectors at the minimum preamble, each with
       its own bank, so that each one waits for a bank load. No sector may be
       cut, and the worst elastic buffer fill is reported. Then the testbench
       stalls the equalizer for 400 clocks inside a 3,000-column sector,
       which must come out cut with ``OVERRUN`` and counted in
       ``CNT_EB_LOST``, and the next sector must be bit-exact.
   * - ``asperity``
     - A 256-sample full-scale asperity on reader 0 of a dual-reader sector,
       which must erase at least 200 columns, and one on the unused reader of
       a conventional sector, which must change nothing.
   * - ``asperity_overlap``
     - Asperities over the overlap between two segments (tail of one engine,
       warm-up of another) and across segment edges, bit-exact, with zero
       LLRs on every erased column.
   * - ``asperity_relock``
     - 64- and 256-sample asperities on one and on both readers in
       dual-reader mode at 30 dB, measuring the relock column against the
       block and run bounds of the specification's relock rule.
   * - ``asperity_relock_all``
     - One mode per entry at the plant's 18 dB and 0.1% frequency offset,
       three 6,144-column sectors with asperities on both readers: 64 and
       256 samples from column 1,600, and 256 samples from column 0, right
       after the sync mark. Relock is checked against the block and run
       bounds of the specification's rule and the relock column of each
       sector is printed.
   * - ``asperity_sweep``
     - One draw per seed, at 28 to 32 dB and 0 or +-0.1% frequency offset
       set by the seed, with the registers at reset but for the rate, the
       sync window and ``FE_ACQ``. Four reads (dual-reader, dual-reader,
       SRTR, conventional) of two 6,144-column sectors, each gate rising 80 to
       87 samples into its preamble, with a 256-sample asperity on both
       readers in every sector (columns 1,200 to 2,700 in the first sector,
       960 to 1,020 in the second). The same reads are then played again
       from the samples without the asperities, and every asperity is judged
       by the specification's relock rule against that decode, with the
       levels of ``srdc_tb_relock_levels.svh``. A replayed first sector must
       give the same columns up to the erased run. A replay that has lost
       lock is reported and counted. Seeds 1 to 4 run in ``make test``,
       seeds 5 to 128 (1,024 asperities in all) in ``make test-long``.
   * - ``lock_hold``
     - One 32,768-column sector per entry in the mode given by the entry, at
       +0.1% or -0.1% frequency offset, with its bit errors against the
       written data held to the lock limits below. There are four seeds per
       mode and sign, 24 entries, which take about 75 s together at ``-j 2``.
   * - ``throughput``
     - 16 back-to-back 4 KiB sectors mixing all modes at their highest
       rates, 0.1% frequency offset, ready dropped for 10% of cycles. The
       32,768-column conventional sectors late in the read check that the
       carried loop frequency holds lock. Seeds 18, 25 and 26 are long runs.
   * - ``lms``
     - One read of four sectors with ``lms_en`` set, dual-reader, SRTR,
       conventional and dual-reader again, the dual-reader head 0.3 nm off
       the bank's bin, bit-exact, with the bit-error limit. Seed 29 runs
       the same read with ``DET.LMS_EN`` clear, where the model expects the
       table coefficients throughout.
   * - ``slip``
     - Three dual-reader sectors with a 0.55-column phase jump in the middle
       one. Reads the status records and expects at least one loop slip in
       that sector and none in the others. Bits are not checked, since the
       jumped sector can decode one column off.
   * - ``offset_switch``, ``offset_switch_srtr``
     - Automatic banks in a 6,144-column dual-reader (SRTR) sector whose head
       offset rises 0.5 nm per segment, so that the bank changes at every
       segment boundary, at 2.0 (1.15) G columns/s.
   * - ``offset_directed``, ``offset_directed_srtr``
     - In dual-reader (SRTR) mode, an offset step at column 768 that first moves the bin in the window
       ending on segment 0's last body column, a 256-sample asperity that
       excludes more than half of a window's columns, and a slow ramp over 1.6 nm where the
       hysteresis holds the bin against the count at least once. Note that
       clipped samples are erased too, so many windows in every test make no
       decision.
   * - ``offset_track``, ``offset_track_srtr``
     - The offset-tracking target at 18 dB in dual-reader (SRTR) mode: head
       offset stepped to values drawn between 0 and 2.5 nm, 15 steps to a
       sector with ``bank_init`` 0. Every step after a sector's first starts
       at a random column 0 to 255 past a multiple of 4,096. A step settles
       when the bin in force is within one bin of the bank offset nearest the
       truth from the last window that ends by the step's column 2,047 to
       the last window before the next step. ``make test`` runs 30 steps and
       ``make test-long`` the full 200, and both must reach 95%.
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
   * - ``eq_cut_auto``
     - Four back-to-back 4,096-column dual-reader sectors with ``bank_auto``.
       The testbench stalls the equalizer for 400 clocks from column 1,100 of
       the second, which must come out with ``OVERRUN`` and a cut inside
       segment 1. The estimator's reports and record for it must be those of
       the windows before the cut, and the sectors after it must be bit-exact
       and must not hang.
   * - ``desc_stall``
     - Output held not ready over a read of 40 back-to-back 4 KiB
       dual-reader sectors, so that the descriptor port closes at 32 in
       flight and sector 32 starts without a descriptor. The output resumes
       2,000 clocks into sector 35, past the whole extent of sector 32, which
       must be ``DESC_LATE`` at its sync deadline, with the rest of the read
       ``ABANDONED``. A read of two sectors follows. Every sector has its tag written into
       data columns 64 to 127, four columns of both tracks to a bit, and the
       runner decodes it from every packet long enough and checks it against
       the packet's tag.
   * - ``gate_fall_end``
     - A read at +0.1% whose gate falls in the ``sec_end`` clock of its
       second sector, placed from the sequencer's ports at the first
       sector's end, then a read at -0.1%. The second sector must end
       normally and the third be ``ABANDONED``. The next read must start
       with a fresh loop, decode within the bit-error limit, and count no
       loop slip.
   * - ``pair_lost``
     - 257 one-sector reads whose descriptors are held back until the last
       gate fall. The first 255 sectors become ``DESC_LATE`` and are owed a
       descriptor, the 256th gives up pairing and the 257th read must start
       no sector. ``STATUS.PAIR_LOST`` must be set then and after all 257
       descriptors are retired ``DESC_LATE``. A datapath reset must clear
       it, and the next read, whose descriptor comes after the reset, must
       pair and decode.
   * - ``pair_lost_flush``
     - The reads of ``pair_lost``, whose retired packets leave slowly while
       their records are read. The output is held with eight of them still
       in flight, so that one waits at the port, and the datapath reset is
       written 1,000 clocks before the next read's gate rises. The output
       stays held for 5,000 clocks after the reset, so that read rises and
       falls while the flush is pending, and ``STATUS.FLUSH_BUSY`` must
       still be set at its rise. Its descriptor, offered from the reset on,
       must be retired ``DESC_LATE``, and three later reads must pair and
       end clean. Every sector carries its tag in its data, as in
       ``desc_stall``, and no status record may be lost.
   * - ``miss_cascade``
     - Three back-to-back dual-reader sectors of 65,535 columns, the longest
       a descriptor allows, at +0.1% and at -0.1%, with the first mark
       destroyed. The first sector must end ``SYNC_MISS``, and the two after
       it must find their marks, end clean and keep every 1,024-column block
       within the ``lock_hold`` block bound. Two seeds use the testbench's
       window and two (``sync_win_reset``) leave ``FE_SYNC_WIN`` at its reset
       value.
   * - ``obuf_hold``
     - Sixteen back-to-back dual-reader sectors at +0.1% of one to four full
       segments and a short last one of 1 to 49 columns, so that an engine
       can finish a short segment ahead of the full one dispatched before
       it. Three seeds take one or two full segments at most (``full``), two
       with a longer short segment (``short``). The output is held
       not ready for 100 to 1,500 clocks at a time, with 300 to 1,500 clocks
       between. Every packet must match the model or be a prefix of it that
       ends with ``OVERFLOW`` (or carry ``OVERRUN``), each sector must give
       one ``TLAST`` before the drain watchdog, the run must give both whole
       and cut packets, and ``CNT_OVF_COLS`` must equal the columns missing
       from the ``OVERFLOW`` packets. The test reports the clocks in which an
       engine had no output area left to promise. Seeds 73 and 77 reach that
       limit for 269 clocks each and seed 82 for 40 (``make test-top``).
       With the engines' wait forced off (``dut.u_detector.ob_room`` forced
       high in a copy of the testbench), seed 73 still passes, so the
       stimulus fills the promised areas but no output buffer really
       overruns, and the test does not show that it would catch a stale
       block. Seeds 78, 79 and 80 fail on the bit-error limit alone. Each
       has one clean sector of 1,025 to 1,088 columns with 14 to 23 errors,
       spread over its first 800 columns, and the model matches every byte.
   * - ``abort_before_run``
     - Reads whose gate falls in the data of their second sector, each
       followed two clocks after that abort by a one-sector read whose gate
       stays high for 1 to 18 clocks. That sector is paired at its start, or
       in a second pass (5 to 18 clocks) with a descriptor taken in its sector
       clock 2, and its abort comes before its run could start in sector
       clock 14, in that clock or just after. Each must give one empty beat
       with ``TRUNCATED`` after the packet of the cut sector and a record
       with ``SYNC_VALID`` clear and zero counters, and the reads after it
       must match the model.
   * - ``mode3_offset``
     - A 4,096-column sector with descriptor mode 3, ``bank_auto`` set,
       ``bank_init`` 0 and the head stepped to 2.2 nm at column 1,500, then
       the same read with mode 2 on a copy of its samples. Both must match
       the model, which treats mode 3 as 2, and give the same packet and
       record, with ``BIN_VALID`` set and 16 deciding windows.
   * - ``short_reset``
     - Power-up from random flop contents with the reset low over one, two
       or three clock edges (by seed) and released 0.3 ns after an edge. An
       ``ID`` read whose setup phase is the first clock after the release
       must complete with no wait state, and after 300 idle clocks two reads
       of sectors in all three modes must match the model.
   * - ``late_last_fall``
     - Six pairs of reads. In each, a read's gate rises with the queue empty
       and stays high past the sync deadline, its two descriptors are taken
       60 clocks later, and the gate falls 0 to 5 clocks after the ``last``
       one is taken, which crosses the clock of that descriptor's retire. The
       next read's two descriptors are queued while the gate is low. The late
       read's descriptors must leave as empty packets with ``DESC_LATE`` and
       ``ABANDONED``, the next read's must pair with its two sectors and match
       the model, and packets and records must follow descriptor order. The
       test also fails if no gate fall meets that retire in the same clock.
   * - ``wait_kill``
     - Two reads of three sectors whose chained second sector waits for its
       descriptor, with a sync window wide enough that no deadline comes. The
       first is ended by ``CTRL.DP_RESET`` with the gate high and the gate
       falls after the flush. The second is ended by its gate fall and a
       reset follows with no sector running. The owed descriptors, taken
       after that, must be retired ``DESC_LATE`` and the rest of each read
       ``ABANDONED``, and a one-sector read after each must pair and match
       the model. The first sector of the reset read may leave whole, closed
       with ``TRUNCATED`` or ``FLUSHED``, as the reset finds it.
   * - ``dp_reset_cut``
     - Eight one-sector reads of 3,000 to 6,000 columns with ``bank_auto``,
       dual-reader and SRTR by turns. The output takes one to four beats of
       each packet and is then held, ``CTRL.DP_RESET`` is written 0 to 100
       clocks later and the output released 0 to 300 clocks after that,
       while the sector is still arriving, so its windows go on deciding
       after the closing beat has freed its slot. Each packet must be a
       prefix of the model's closed with ``TRUNCATED`` (and ``OVERFLOW`` if
       the hold cut it), with its record, and a read after the last reset
       must match the model. The seeds of the list are ones in which a
       window report falls between a closing beat and ``flush_o``.

Lock limits
-----------

``lock_hold`` holds a sector to the error level that the floating-point
model reaches on the same plant. We run the float whole chain (ADC samples
through the float front end, equalizer and detector) on the testbench plant
at 30 dB with +0.1% and -0.1% frequency offset, four 32,768-column sectors
per sign and mode, and count the errors of every 1024-column block on the
detected tracks over columns that are not erased. Float sectors in which a
block has a quarter of its bits wrong have lost lock themselves and are left
out. With ``M`` and ``V`` the mean and variance of the errors per
1024-column block, a sector may have at most ``32 * M + 3.09 * sqrt(32 * V)``
errors, a one-sided normal bound at 99.9%. Taking the variance of
1024-column blocks rather than of single columns allows for the bursts of
error events.

Every block may have at most the larger of ``M + 5 * sqrt(V)`` and 1.25
times the worst float block. The block bound is looser because the first
block of a sector holds the end of the loop's pull-in and has a longer tail
(the worst float dual-reader block, 65 errors, lies 6.6 standard deviations
up, and in the testbench the worst dual-reader block is often the one at
column 0). A block that has lost lock has about half of its bits wrong, far
outside either bound. Both limits are rounded to whole errors.

.. list-table::
   :header-rows: 1

   * - Mode
     - Float sectors in lock
     - Float error rate
     - ``M``
     - ``V``
     - Sector limit
     - Block limit
   * - Conventional
     - 5 of 8
     - 4.01%
     - 41.1
     - 103.2
     - 1,492
     - 148
   * - SRTR
     - 8 of 8
     - 4.93%
     - 101.0
     - 325.9
     - 3,547
     - 191
   * - Dual-reader
     - 8 of 8
     - 0.98%
     - 20.1
     - 46.8
     - 761
     - 81

The float model loses lock in three of the four conventional sectors at
-0.1%. In the testbench every conventional ``lock_hold`` entry holds
lock. The erased columns (0.5 to 1.3% of every clean sector, see the known
issues) count as columns without errors, as in the testbench.

The figures come from ``python3 dv/model/srdc_float.py --clean --snr 30
--freq 0.001 -0.001 --columns 32768 --sectors 4``. They were measured on
the plant before the AFE filter and the gain of 38, where the error rates
were higher, so they still hold as upper bounds and have not been
measured again.

Bit-error limits
----------------

Every test that checks bits at 25 dB or more holds each sector's bit-error
rate, over the columns that are not erased, to a limit per mode
(``bit_error_limit_ppm`` in ``dv/tb/srdc_tb_checker.sv``). The limit is the
float model's whole chain on the same plant at 30 dB, two 16,384-column
sectors at 0 and two at +0.1% per mode: with ``M`` and ``V`` the mean and
variance of the errors per 1024-column block, the limit is ``M + 5 *
sqrt(V)`` over the bits of one block. A sector of 1,024 columns or more in
lock stays below it, and a sector that has slipped or uses the wrong bank
is near one half. Float sectors that lose lock themselves are left out, as
for the lock limits.

.. list-table::
   :header-rows: 1

   * - Mode
     - Float sectors in lock
     - Float error rate
     - ``M``
     - ``V``
     - Limit
     - Limit before
   * - Conventional
     - 3 of 4
     - 1.81%
     - 18.6
     - 31.6
     - 45,600 ppm
     - 50,000 ppm
   * - SRTR
     - 4 of 4
     - 1.46%
     - 29.9
     - 111.5
     - 40,400 ppm
     - 100,000 ppm
   * - Dual-reader
     - 4 of 4
     - 0.10%
     - 2.1
     - 3.8
     - 5,800 ppm
     - 20,000 ppm

The figures come from ``python3 dv/model/srdc_float.py --clean --snr 30
--freq 0 0.001 --columns 16384 --sectors 2``, which prints the limit per
mode. The asperity tests keep their own dual-reader limit of 3%.

Fixed-point loss
----------------

``make fxloss`` compares the bit-exact model with the floating-point model
in dual-reader mode, in two ways. It passes only if both reach BER 1e-3
with the bit-exact one needing at most 0.3 dB more SNR there, and if the
whole-chain figure holds from one draw of sectors to the next.

The first comparison feeds both detectors the same column-synchronous
samples. The plant is sampled at the column centres and quantized by the
ADC, so only the equalizer and detector differ. It uses the tables designed
on centred samples (``centred_sets`` in ``bank_tables.json``). Each SNR
point counts 262,144 bits (eight 16,384-column sectors, two tracks).

The second runs the whole chain from ADC samples on the testbench plant
with +0.1% frequency offset and the testbench's register settings: ingress,
timing recovery, equalizer and detector, with the bank tables. The float
side uses the front end of ``dv/model/srdc_float.py``, which has the loop
structure of the specification's front end in floating point with no
quantization of internal values (the ADC codes stay 8-bit, because the
converter belongs to the plant). Both sides see the same erasure flags,
because the flags come from the raw ADC codes. The chain runs on two
disjoint draws of 16 sectors of 16,384 columns per point (sectors 0 to 15
and 16 to 31, about 524,000 bits per point and draw). Each draw must cross
BER 1e-3 with a loss of at most 0.3 dB, and the bit-exact crossings of the
two draws must lie within 0.1 dB of each other. The float crossings are
printed but not judged against each other.

On the current plant the target fails both ways:

.. list-table::
   :header-rows: 1

   * - Samples
     - SNR at BER 1e-3, bit-exact
     - SNR at BER 1e-3, float
     - Loss
   * - Column-synchronous
     - 23.34 dB
     - 23.18 dB
     - 0.16 dB
   * - Whole chain, +0.1%, sectors 0 to 15
     - 35.87 dB
     - 35.04 dB
     - 0.83 dB
   * - Whole chain, +0.1%, sectors 16 to 31
     - 35.53 dB
     - 34.72 dB
     - 0.81 dB

.. list-table:: Whole chain, dual-reader, +0.1%, bit-exact BER (float in parentheses)
   :header-rows: 1

   * - SNR
     - Sectors 0 to 15
     - Sectors 16 to 31
   * - 24 dB
     - 2.75e-3 (2.70e-3)
     - 2.70e-3 (2.59e-3)
   * - 28 dB
     - 1.44e-3 (1.41e-3)
     - 1.55e-3 (1.50e-3)
   * - 32 dB
     - 1.14e-3 (1.14e-3)
     - 1.10e-3 (1.09e-3)
   * - 36 dB
     - 9.96e-4 (9.59e-4)
     - 9.88e-4 (9.61e-4)
   * - 40 dB
     - 8.89e-4 (8.64e-4)
     - 9.80e-4 (9.42e-4)

The two crossings lie 0.34 dB apart. The chain reaches 1e-3 only on the
flat end of its curve. From 28 dB up the bit-exact side lies within 4% of
the float side, above it at all but one point, and there a few percent in
BER move the crossing by most of a dB. The design notes (whole-chain error floor) give what is left
of the floor. The run took 11 minutes 39 seconds with two jobs (the
default) on a machine shared with other loaded jobs, and it prints the
conventional and SRTR whole-chain curves (two sectors each, not judged)
after the judged rows.

Formal proofs
-------------

``make formal`` runs SymbiYosys on small wrappers in ``dv/formal/``. Each
wrapper instantiates one RTL module at reduced parameters where the module
has them, adds the bookkeeping a property needs (a reference level, a
tracked word, the port state one clock back) and states every property as
one expression. Outside the formal build the same expressions become
concurrent assertions, and ``make formal`` lints every wrapper with
Verilator (``-Wall --assert``) so that they stay valid. No simulation runs
the wrappers yet.

The FIFO order proof tracks one word. The wrapper picks any accepted push
as the tracked word, remembers its data and counts the words ahead of it.
The word must stay inside, and once nothing is ahead of it, it must be at
the head. Since the word and its data are free choices of the solver, this
covers every word, so the FIFO delivers exactly what was accepted, in order,
with nothing lost or repeated.

Each proof has a control run that drops an assumption or shifts the
bookkeeping by one, and the control must fail. The runner fails on any
failed, undecided, missing or timed-out proof and on a control that passes.

.. list-table::
   :header-rows: 1
   :widths: 34 20 16 14 16

   * - Property
     - Module and size
     - Engine
     - Depth
     - Result
   * - ``count_o``, ``full_o`` and ``empty_o`` match a reference level
     - ``srdc_fifo``, depth 4 and 3, 4-bit words
     - abc pdr
     - unbounded
     - proved
   * - The tracked word stays inside and is at the head once the words
       ahead of it have left
     - ``srdc_fifo``, depth 4 and 3, 4-bit words
     - abc pdr
     - unbounded
     - proved
   * - A refused beat keeps TVALID and the same TDATA, TKEEP, TLAST and
       TUSER until TREADY, unless ``flush_i`` is asserted
     - ``srdc_out_fifo``, data area 4, reserve 2
     - abc pdr
     - unbounded
     - proved
   * - Every pushed TLAST is written to the RAM, as a data beat or as a
       closing beat from the reserve
     - ``srdc_out_fifo``, data area 4, reserve 2
     - abc pdr
     - unbounded
     - proved
   * - After a dropped data beat, every later write of that packet has
       TKEEP zero, so the written columns are a prefix
     - ``srdc_out_fifo``, data area 4, reserve 2
     - abc pdr
     - unbounded
     - proved
   * - The level never exceeds the RAM depth
     - ``srdc_out_fifo``, data area 4, reserve 2
     - abc pdr
     - unbounded
     - proved
   * - The tracked RAM entry leaves at the port once, after exactly the
       entries written before it, until a datapath reset request
     - ``srdc_out_fifo``, data area 4, reserve 2
     - smtbmc yices
     - unbounded (3-induction)
     - proved
   * - Under a datapath reset request, every beat but the one presented
       when the request came is the TKEEP-zero TLAST of the open packet
       with ``TRUNCATED``, at most two beats leave, the acknowledge comes
       with no packet open and nothing leaves after it
     - ``srdc_out_fifo``, data area 4, reserve 2
     - abc pdr
     - unbounded
     - proved
   * - A TLAST is pushed only the clock after ``close_ready_i`` was high,
       and a TKEEP-zero beat is always a TLAST outside a packet
     - ``srdc_reassembly``, block FIFO depth 2
     - smtbmc yices
     - unbounded (2-induction)
     - proved
   * - Every read takes the next word of the head record's engine, each
       block is released after its last word, the record is popped with its
       last word, and each beat carries the columns, data, tag and slot of
       the word read the clock before
     - ``srdc_reassembly``, block FIFO depth 2
     - smtbmc yices
     - unbounded (2-induction)
     - proved
   * - Every pushed segment record has a body, no empty-sector record is
       pushed between the segments of a sector, the head of the record FIFO
       holds until it is popped, and the record FIFO never overflows
     - ``srdc_dispatch`` and its record FIFO (48 entries) inside
       ``srdc_detector``, the other units left open
     - smtbmc yices
     - unbounded (2-induction)
     - proved
   * - A context slot is given only when no sector holds it, and a held
       slot is freed exactly once, by its sector's ``sector_done_i`` or by
       the end of its wait for a descriptor. ``live_q`` matches the held
       slots.
     - ``srdc_sequencer``, full size
     - smtbmc bitwuzla
     - unbounded (1-induction)
     - proved
   * - The tracking FIFO never overflows. The queue and the tracked sectors
       never take more than its 32 places, and the descriptor port is open
       only while one is left.
     - ``srdc_sequencer``, full size
     - smtbmc bitwuzla
     - unbounded (1-induction)
     - proved
   * - No survivor bank sees more than one of the ACS write, the seek read
       and the decode read in a clock
     - ``srdc_sova``, full size
     - smtbmc yices
     - unbounded (1-induction)
     - proved

The output FIFO proofs assume what the reassembly promises: a closing beat
is pushed one clock after ``close_ready_o`` was seen high, and a TKEEP-zero
beat is always a closing beat and never falls inside a packet. The
reassembly proof shows these three on ``srdc_reassembly``, assuming in turn
that the dispatch FIFO head holds until popped, that a segment record has
a body, and that an empty-sector record never falls between the segments
of one sector. Without the first output FIFO assumption the control run
loses a TLAST within 7 clocks, and without the last dispatch assumption the
reassembly control pushes an empty beat inside a packet at step 4.

The detector proof shows the dispatcher's side of those three. It reads
``srdc_detector`` and ``srdc_dispatch`` with port-only stand-ins for the
input buffers, engines, soft-output units, reassembly and output FIFO
(``dv/formal/srdc_detector_stubs.sv``), whose outputs the solver drives
freely. It assumes the stream rules that the dispatch asserts on its input,
that the equalizer sends the segments of a sector back to back with no
empty sector between them, and that it claims a record place, only while
``rec_room_o`` is high, before each stream or empty sector. The wrapper
counts the claims whose first beat has not come, and the proof states that
the dispatch's claim count equals the records in the FIFO plus the streams
and empty sectors on their way in plus those claims, which gives the
overflow bound. The head property follows from the record FIFO's pointers,
which the proof also states. Its control drops the back-to-back rule and
pushes an empty record inside a sector at step 4, because a stream needs its
claim a clock ahead. A second control (``control_room``) drops the
room rule with the FIFO cut to four places, so that bmc reaches the
overflow, which it does at step 7.

The reassembly order proof counts the columns read for the head record and,
per engine, the finished blocks and the words read in the open block, and
checks every read address, block release, record pop and pushed beat
against them. Records leave only from the head, so the words of the records
leave in dispatch order, each once. Its control expects a record to end one
word later than it does and fails at step 2.

The output FIFO order proof tracks one RAM entry the way the FIFO proof
tracks a word, through the RAM, its read register and the two prefetch
flops. abc pdr did not finish it within minutes, so we give k-induction
the location of the tracked entry, the level as the RAM count plus the
prefetched entries, and the write pointer as the read pointer plus the
count. Together with the closing-beat proof, this gives one TLAST per
sector at the port for every run without a datapath reset request.

The flush proof follows the packet open at the port through a reset
request. The beat presented when the request comes may still leave, and
any other beat under the request must be the closing beat of the open
packet. With the order proof this gives one TLAST per sector at the port
with a request as well. Its control takes the presented beat for a closing
beat and fails at step 4.

The sequencer proof counts the sectors that hold each slot, from the slot
grants and frees, and follows one slot that the solver picks and keeps.
For that slot it also states where the holder is recorded: in exactly one
entry of the tracking FIFO younger than the last datapath reset, or with
the current sector while it waits for its descriptor. It assumes what the
sequencer's own input assertions say about the datapath. A sector is done
in pairing order, and never in the flush pulse, the drain or the clock of
the flush acknowledge. The acknowledge comes only on request, and a sector
ends only once its context arrived. The control run drops the pairing order
and frees a slot that nobody holds at step 1.

The same proof shows that the tracking FIFO never overflows, from the
places the descriptor port reserves. Its control claims that the places
never fill. Filling them takes 34 clocks, so the control holds the inputs
that play no part at zero and runs on yices, which took about 3 minutes on
a shared machine.

The survivor bank proof is inductive in one step because the write, seek
and decode banks are ``slot_q``, ``slot_q - 1`` and ``slot_q - 3``. Its
control run only shows that the banks are written, since a bank read needs
three slots of 64 steps first.

``make formal`` also runs ``dv/mutants/equiv/prove.py``, which proves nine
mutants of the mutant table equivalent. M13 is proved on
``srdc_engine`` with abc pdr. M28 (``found_q`` reset to 1 in
``srdc_col_assembly``) is proved on a miter of the original and the mutated
module at full size, by k-induction with smtbmc yices at depth 1. The miter
starts both copies in reset with the same contents in the registers that
have no reset (the sample ring and the queue of empty packets). It checks
that all outputs match, that every other register matches and that
``found_q`` differs only while ``open_q`` and ``abort_q`` are low. Its
control puts the same fault on the clear at the run start and must fail,
which it does on the outputs at step 3. ``prove.py --controls`` runs every
control. ``make formal`` fails when a row of the mutant table is waived
without an equivalence proof in the runner's list.

M33 and M34 set ``l2_valid_q`` and ``l4_valid_q`` of ``srdc_eq_lms`` at
reset. A stray valid flag can let the unit write one update from stale
pipeline registers into a slot, and M33 can also leave a stale slicer state.
Neither reaches ``coef_o``, because the first beat into the window after a
reset is a first segment's sos beat, which restarts the working copy and
clears every slot before any update is applied. The miter
(``dv/mutants/equiv/lms_miter.sv``) runs the original and the mutated unit
at full size (the unit has no parameters of its own) from reset, with the
same contents in every register without a reset. It assumes the following
of the equalizer around the unit:

* The first non-empty beat into the window after a reset or a flush is the
  sos beat of a sector's first segment, because a flush ends every sector
  in flight.
* The first FIR output beat after a reset or a flush carries ``sos``.
* For M33 only, no beat enters the window in the first two clocks after
  reset. The sequencing needs a sector record, a segment wait and a token
  register first, so the earliest beat comes in the fifth clock. Without
  this, a stray update could be written after the first beat has already
  cleared the slots.

Besides ``coef_o``, the miter checks as invariants that the working copy and
every datapath register match, that a valid flag differs only in its own
clock after reset, that the late stages and the slicer state may differ only
until the first beat has passed them, and that an extra slot flag exists
only while no beat has entered since the last reset or flush. Both proofs
close by k-induction with smtbmc bitwuzla at depth 1 (yices had not
finished the induction step after three minutes).

.. list-table::
   :header-rows: 1
   :widths: 20 30 50

   * - Run
     - Result
     - Note
   * - M33 proof
     - PASS, 228 s
     - k-induction, depth 1
   * - M34 proof
     - PASS, 63 s
     - k-induction, depth 1, without the two-clock assumption
   * - M33 control
     - FAIL at step 5, 37 s
     - drops the two-clock assumption
   * - M34 control
     - FAIL at step 3, 25 s
     - drops the first-beat assumption

The controls check ``coef_o`` and also the working copy at full precision,
because one stray update moves it by at most four of its six fraction bits
and can take many beats to reach ``coef_o``. The times are those of one
``prove.py --controls M33 M34`` run (5 minutes 56 seconds in all) on a
shared machine.

M41 clears ``next_valid_q`` of ``srdc_out_fifo`` where the original loads it
with ``rd_arrive``, in the clock that moves the second prefetch entry to the
port. A RAM read never lands in that clock, because a read is issued only
when the two prefetch flops and the read register hold at most one entry
after the clock's pop, so both lines write 0. The miter
(``dv/mutants/equiv/m41_miter.sv``) runs the original and the mutated FIFO
with a data area of 4 and a reserve of 2, from reset and with the same RAM,
read register and prefetch contents. The prefetch logic does not depend on
the depth. Besides the outputs, it checks that every register and RAM word
match, that the pointers stay inside the RAM and that ``next_valid_q`` and
``inflight_q`` are never set together. It closes by 1-induction with smtbmc
yices in 26 s. Its control puts the same fault on the set of
``next_valid_q`` by a read that lands behind a held beat and fails on the
outputs at step 6 (11 s).

M54 resets ``run_clk_q`` of ``srdc_timing_loop`` to all ones. Until the
next run start this only moves the gain and gear flags, ``drop_q``, the
average frequency's load flag and, through them, the slip excess, the armed
flag and the average frequency, while the error is zero
because no run is live. The run start clears the run index, and the run's
first loop clock overwrites the excess and the armed flag. The miter
(``dv/mutants/equiv/loop_miter.sv``) runs the original and the mutated loop
from reset, with the same contents in the registers without a reset. It
assumes that after a reset or a flush ``run_i`` rises only together with
``run_start_i``. This holds in ``srdc_timing``, because the run marks reach
the loop from registers of ``srdc_timing_ctrl`` that a reset and a flush
clear, and a mark with ``run`` but without ``run_start`` needs a run start
before it. Counting the clocks since the first run start, the miter checks
that the outputs and every other register match, and that each moved
register matches again by its own clock (``run_clk_q`` and ``freq_follow_q`` two clocks after the
start, ``excess_q``, ``armed_q`` and ``freq_q`` three), and that no clock
before the third coasts. It closes by 1-induction with smtbmc yices. Its control
drops the run assumption and fails on the outputs at step 5.

M56, M60 and M62 set a register that is read in few places, so their proofs
run on one copy of the unit with a check that the changed value is never
read. ``prove.py`` first checks that the lines naming the register and the
signals it feeds are exactly the ones the argument covers, and stops
otherwise, so an edit of those lines makes ``make formal`` fail until the
proof is looked at again.

* M56 sets ``slip_o`` of the timing loop in the clock after a flush clock.
  The loop never reads ``slip_o``, ``srdc_timing`` only connects it to the
  column assembly, and both units take the same reset and flush. The column
  assembly passes a slip only while ``open_q`` is set, and the flush has
  cleared it. The check runs on ``srdc_col_assembly``. Its control moves the
  stray slip one clock later, where a run start can have opened a sector,
  and fails at step 3. Should the row land on the reset clear of
  ``slip_o`` instead, the same check covers the first clock after reset.
* M60 resets ``ld_copy_q`` of ``srdc_offset_est`` to 1. It is read only
  through ``thr_copy_o`` while ``ld_busy_q`` is set, and the clock that
  sets ``ld_busy_q`` also loads it. The check states that the register has
  been loaded whenever it is read. Its control shows that the read happens
  (step 2).
* M62 takes the decisions before column 4j-2 of a sector's first step as
  -1 instead of 0. They reach only that column's residual, and ``f_prod``
  reads the residual only against the other track's decision of column
  4j-1, which is 0 in a first step. The check states that decision is 0.
  It runs on ``srdc_offset_products`` alone with its inputs free, which
  covers every beat the rest of the estimator can send. Its control puts
  the same fault on column 4j-1 and fails at step 4.

All three close by k-induction with smtbmc yices at depth 2.

.. list-table::
   :header-rows: 1
   :widths: 20 30 50

   * - Run
     - Result
     - Note
   * - M54 proof
     - PASS, 54 s
     - k-induction, depth 1
   * - M56, M60, M62 proofs
     - PASS, 1 to 7 s each
     - k-induction, depth 2
   * - Controls
     - FAIL at steps 5, 3, 2 and 4
     - M54, M56, M60 and M62 in that order

A row whose equivalence is proved this way is marked ``proved`` in the
mutant table. M13, M28, M33, M34, M41, M54, M56, M60 and M62 are such rows.
``make mutants`` still runs them and fails if one is killed, and ``make
formal`` fails if a ``proved`` or ``waived`` row has no proof in the
runner's list. A proved row is not a waiver, so no row of the table is
waived now.

In the last whole ``make formal`` run, on two cores of a machine loaded
about twice over, 29 of the 30 runs ended as expected in 20 minutes 30
seconds. The M33 equivalence proof hit the 600-second limit, against 228
seconds on a quiet machine, and the tracking-place control took 410 seconds
of the rest. Still not proved: that the record FIFO of the detector never
overflows. Its 16 places for segment records rest on the latency limit, and
the detector proof assumes it.

Mutants
-------

``dv/mutants/mutants.tsv`` holds the planted test bugs, each a one-line
fault with the test that must catch it. Most rows were drawn at random with
``shuf`` by ``dv/mutants/draw.py``. Random lines missed the features added
last, so ``draw.py --at`` also puts rows on lines named by hand, with an
operator from the same list. These rows sit on the line that implements
each feature.

.. list-table::
   :header-rows: 1
   :widths: 8 30 32 30

   * - Row
     - Line
     - Fault
     - Caught by
   * - M63
     - ``srdc_sequencer.sv``, the bound of 32 sectors in flight on
       ``desc_ready_o``
     - ``<`` becomes ``<=``, so a 33rd descriptor is taken
     - ``in_flight`` of ``dv/seqregs/run.sh`` (assertion
       ``TrackPlaceReserved``)
   * - M64
     - ``srdc_eq_ctrl.sv``, ``seg_bank_pop_o``
     - the pop of stale bank entries is dropped
     - ``stale_entries`` of ``dv/eq/run.sh`` (the next sector never leaves)
   * - M65
     - ``srdc_eq_ctrl.sv``, reset of ``closed_valid_q``
     - reset to 1, so the first sector's entries count as stale
     - ``stale_entries`` of ``dv/eq/run.sh`` (no sector leaves)
   * - M66
     - ``srdc_timing_ctrl.sv``, the ``fresh`` flag of the ingress mark
     - ``sec_first_i`` is dropped, so a gate-rise start keeps the old
       integrator
     - ``gate_rise`` of ``dv/timing/run_timing.py`` (model mismatch)
   * - M72
     - ``srdc_timing_loop.sv``, ``freq_hold_q``
     - stuck at 0, so a frozen clock runs at the integrator and the
       proportional term again
     - ``asperity_r0`` of ``dv/timing/run_timing.py`` (model mismatch)
   * - M73
     - ``srdc_timing_loop.sv``, ``freq_follow_q``
     - acquisition is dropped, so the average frequency starts at a run's
       first error and then averages the pull-in
     - ``asperity_r0`` of ``dv/timing/run_timing.py`` (model mismatch)
   * - M71
     - ``srdc_regs.sv``, the clear of ``CNT_STAT_LOST``
     - ``&&`` becomes ``||``, so any full-word write, and any clock with the
       counter's address on ``paddr_i``, clears it
     - ``counter_hold`` of ``dv/seqregs/run.sh`` (the second read returns 0)

Planned cases
-------------

These cases wait for parts that are not built yet.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Test to add
   * - LMS with automatic banks
     - Top-level sectors with ``lms_en`` and ``bank_auto`` set and the head
       offset stepped, so that the working copy restarts at bank changes
       chosen by the estimator, bit-exact.

Coverage
--------

``make test`` builds every unit testbench and the top-level testbench with
Verilator's ``--coverage-line --coverage-user`` in ``build/coverage`` and
leaves one data file per run there. ``make coverage`` then runs
``dv/coverage.py --report-only``, which merges the data files with
``verilator_coverage`` and checks the figures. The runs that pass or fail
the tests are therefore the runs that are measured, and the top-level suite
runs once. Every runner has a coverage switch (``--coverage``, or
``COVERAGE=1`` for ``dv/eq/run.sh`` and ``dv/seqregs/run.sh``), which the
make targets set, so a test or RTL file added later is picked up without
edits. ``dv/coverage.py`` without ``--report-only`` still runs every bench
itself.

A top-level test that fails its own checks ends with ``$finish`` after the
failure line, because Verilator writes no data after ``$fatal``, and the
runner passes a test only on its pass line. So the known issues add their
data like every other test. The report fails when a test of the default
list has no data file or a data file is older than an RTL source, and it
names a known issue that left none (after a time-out, for example).

The unit testbenches compile their C++ at ``-O0``, where the build takes
longer than the simulations. The top-level testbench compiles its
evaluation code at ``-O1``, because at ``-O0`` its simulations ran about 12
times slower (``throughput`` 190 s of CPU against 15.6 s, and 14.7 s for
the default ``-Os`` build without coverage) and each test, model included,
about 3.2 times slower. The ``-O1`` build takes longer, mostly in one 8 MB
source file of the design's evaluation: 14 minutes against 4 at ``-O0``
with four jobs on a loaded machine, and more than 15 at ``-Os``.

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

The figures below come from the data that the unit runners and
``make test-top`` (each with its coverage switch, as ``make test`` runs
them) left, read by ``make coverage``, in the clean-clone run of ``.ci/run``, where
``make test-top`` ran its 92 tests with eight jobs beside the other
targets.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Measure
     - Goal
     - Measured
   * - Line points
     - 90%
     - 870 of 870 (100%)
   * - Branch points
     - 90%
     - 882 of 890 (99.1%)
   * - Test-plan cover points
     - all
     - 58 of 58, one more excluded

Every file not listed below has all its points hit.

.. list-table::
   :header-rows: 1
   :widths: 28 16 56

   * - File
     - Lines, branches
     - Points not hit
   * - ``srdc_timing_loop.sv``
     - 100%, 97.9%
     - The run clock count held at its maximum, and a slip length above 15.
       The count cannot reach its maximum (2^21 - 1) through the front
       end's ports. A run ends at its sector's end, which the extent puts at
       most about 262,200 clocks after the run start, with every field at
       its largest (65,535 preamble and data columns in SRTR mode at four
       samples per recovered sample).
   * - ``srdc_regs.sv``
     - 100%, 95.0%
     - A global counter at its maximum, and a ``STATUS`` write with
       ``STAT_LOST`` clear.
   * - ``srdc_elastic_buf.sv``
     - 100%, 95.0%
     - A sector closed with no data beat after its history beats, where the end
       record's beat count is zero.
   * - ``srdc_eq_lms.sv``
     - 100%, 93.8%
     - Saturation of a coefficient accumulator, which no test drives into.

Exclusions
~~~~~~~~~~

``dv/coverage_exclusions.txt`` names each excluded source line by its text,
with a reason. Every point on such a line is left out.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Lines
     - Reason
   * - ``build_square_table`` in ``srdc_engine_cand.sv`` (3 lines)
     - A constant function that fills ``SquareTable`` at elaboration and
       never runs in simulation.
   * - The saturation tests of ``saturated_square`` (``srdc_engine_cand.sv``)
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
into ``srdc_top`` in the coverage build only, because it reaches into the
design by hierarchical names. Since ``make test`` builds with coverage, a
renamed signal stops ``make test``, while ``make test-long`` and the mutant
runs build without the file. A case that only a unit testbench reaches has
its cover point in that testbench (``CoverEqStaleEntry`` in
``dv/eq/tb_eq.sv``), and the script counts the cover points of every file
under ``dv/`` as test-plan points. The design's own cover points in the RTL
are listed by the script but not required.

.. list-table::
   :header-rows: 1
   :widths: 38 62

   * - Points
     - Case
   * - ``CoverModeConv``, ``CoverModeSrtr``, ``CoverModeDual``,
       ``CoverModeThree``
     - A sector of every mode is paired with its descriptor, and one whose
       descriptor has mode 3.
   * - ``CoverModeChangeBackToBack``
     - A back-to-back sector starts in another mode than the previous one.
   * - ``CoverClose*`` (7), ``CoverRecordFlushed``
     - Every status bit on a closing beat. A ``FLUSHED`` sector has no
       packet, so its bit is taken from the status record.
   * - ``CoverEmpty*`` (5)
     - An empty packet (one beat, ``TKEEP`` zero) for each cause:
       ``SYNC_MISS``, ``DESC_LATE``, ``TRUNCATED``, ``NO_SLOT`` and
       ``ABANDONED``.
   * - ``CoverAbortBeforeRun``
     - The gate falls inside a paired sector less than 16 clocks after the
       previous fall, so that the sector is aborted before its run starts.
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
   * - ``CoverSyncDeadline``, ``CoverDeadlineAbandoned``
     - A sector reaches its sync deadline without a descriptor, and the
       record after its ``DESC_LATE`` record is the ``ABANDONED`` rest of
       its read.
   * - ``CoverPairLost``, ``CoverPairLostCleared``
     - ``STATUS.PAIR_LOST`` rises, and falls at a datapath reset.
   * - ``CoverLoopFreshGateRise``
     - A sector starts at a gate rise after a sector without ``last``, so
       only ``sec_first`` starts its loop from a zero integrator.
   * - ``CoverLoopCarrySettled``, ``CoverLoopCarryShort``
     - At the start of a back-to-back sector the loop hands on the
       integrator of a run that reached its first narrow gear, and the start
       value of a run that did not.
   * - ``CoverWindowEarly``, ``CoverWindowSeven``
     - A complete estimator window that is neither erased nor dropped, with
       fewer than six windows of its sector before it, and with six or more,
       so that the decision sums seven windows.
   * - ``CoverWindowErased``, ``CoverWindowDropped``
     - A window erased by its excluded columns, and a window that decides
       nothing because the elastic buffer dropped a beat of it (a sector
       cut with ``OVERRUN``).
   * - ``CoverDualBinMove``, ``CoverSrtrBinMove``
     - A decision that moves the bin in force, in dual-reader mode and from
       the SRTR energy ratio.
   * - ``CoverDualHysteresisHold``, ``CoverSrtrHysteresisHold``
     - A decision whose count differs from the bin in force, which the
       hysteresis keeps, in each mode.
   * - ``CoverSrtrBankAuto``
     - An SRTR window gives the bank entry of a later segment
       (``bank_auto``).
   * - ``CoverEqStaleEntry``
     - The equalizer drops a bank entry left for a sector it has closed.
