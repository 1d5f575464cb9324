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
       flush and reset. LMS cases: ``lms`` (every mode and segment length
       class, erasures, a flush, the same bank back to back), ``lms_flip`` (a
       bank change at every segment, forced on the segment bank by the
       testbench) and ``lms_freeze``, which also compares the coefficients of
       every beat with the model and checks on the model that they hold
       across an erased run, equal the table with ``lms_en`` clear, and
       restart from the table at a sector start and at a bank change.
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
       phase step, resets. Every back-to-back pair checks the loop
       integrator handed from one sector to the next. ``slip`` jumps the
       phase by 0.55 of a column in the data and expects at least one
       counted slip.

Top-level tests
---------------

``make test-top`` runs the default list of ``dv/tests/cases/tests.txt`` and
``make test-long`` adds the long seeds. Each test compares every output beat
with the model and also checks, without the model, one packet per sector in
order, column counts, the bit error rate against the written bits, the
AXI4-Stream rules and the latency from a column's last sample to its beat.
Where a test reads status records, their loop slip counts are compared with
the model's.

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
     - 64- and 256-sample asperities on one and on both readers in
       dual-reader mode at 30 dB, measuring the relock column against the
       relock rule of the specification.
   * - ``asperity_relock_all``
     - One mode per entry at the plant's 18 dB and 0.1% frequency offset,
       three 6,144-column sectors with asperities on both readers: 64 and
       256 samples from column 1,600, and 256 samples from column 0, right
       after the sync mark. Relock is checked against the specification's
       rule and the relock column of each sector is printed.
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
       the bank's bin, bit-exact, with the bit-error limit.
   * - ``slip``
     - Three dual-reader sectors with a 0.55-column phase jump in the middle
       one. Reads the status records and expects at least one loop slip in
       that sector and none in the others. Bits are not checked, since the
       jumped sector can decode one column off.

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
-0.1%. In the testbench two of the eight conventional entries (seeds 31
and 36) lose lock, and they are listed as known issues in
``dv/run_tests.py`` until the timing loop is fixed. The
erased columns (0.5 to 1.3% of every clean sector, see the known issues)
count as columns without errors, as in the testbench.

The figures come from ``python3 dv/model/srdc_float.py --clean --snr 30
--freq 0.001 -0.001 --columns 32768 --sectors 4``.

Fixed-point loss
----------------

``make fxloss`` compares the bit-exact model with the floating-point model
in dual-reader mode, in two ways, and passes only if both reach BER 1e-3 and
the bit-exact one needs at most 0.3 dB more SNR there.

The first comparison feeds both detectors the same column-synchronous
samples. The plant is sampled at the column centres and quantized by the
ADC, so only the equalizer and detector differ. Each SNR point counts
262,144 bits (eight 16,384-column sectors, two tracks).

The second runs the whole chain from ADC samples on the testbench plant
with +0.1% frequency offset and the testbench's register settings: ingress,
timing recovery, equalizer and detector. The float side uses the front end
of ``dv/model/srdc_float.py``, which has the loop structure of the
specification's front end in floating point with no quantization of
internal values (the ADC codes stay 8-bit, because the converter belongs to
the plant). Each point counts about 127,000 bits (four 16,384-column
sectors, two tracks, over the columns that are not erased). Both sides see
the same erasure flags, because the flags come from the raw ADC codes.

.. list-table::
   :header-rows: 1

   * - Samples
     - Bits per point
     - SNR at BER 1e-3, bit-exact
     - SNR at BER 1e-3, float
     - Loss
   * - Column-synchronous
     - 262,144
     - 22.61 dB
     - 22.68 dB
     - -0.07 dB
   * - Whole chain, +0.1%
     - about 127,000
     - not reached
     - not reached
     - 0.00 dB at BER 2e-2 (17.85 dB against 17.84 dB)

The whole chain never reaches BER 1e-3 in either model. Its error rate
falls from 4.2% at 13 dB to 1.5% at 21 dB and is still 0.98% at 30 dB in
the float model, so we give the gap at BER 2e-2 as well. At every point the
error rates of the two models are within 2% of each other, so the front
end's fixed-point arithmetic costs nothing measurable and no stage needs to
be widened. A noiseless run, also printed by ``make fxloss``,
shows where the floor comes from: the float equalizer and detector make no
error on samples taken at the column centres, but 99 errors in 16,384 bits
(0.6%) on cubic interpolation from the 1.2 samples per column of
dual-reader mode at 2.0 G columns per second. The design notes (interpolation
error floor) trace it to aliasing at 1.2 samples per column, to the tables
and to the loop's phase jitter, as measured by
``python3 dv/model/interp_study.py`` (about three and a half minutes).
``make fxloss`` exits 1 until the whole chain reaches
1e-3. It takes about five minutes.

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
   * - LMS with automatic banks
     - Top-level sectors with ``lms_en`` and ``bank_auto`` set and the head
       offset stepped, so that the working copy restarts at bank changes
       chosen by the estimator, bit-exact.

Cover points
------------

Coverage collection is not set up yet. When it is, these points must be hit:
every mode, every status bit on a closing beat, a mode change between
back-to-back sectors, each segment length class of the ``lengths`` test, a
sync mark at each of the four sample positions, an empty sector of every
cause, an output overflow, a datapath reset with a packet open and with none,
all eight slots live, a table swap refused while busy, and each engine taking
a segment.
