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
       phase by 0.55 of a column in the data of the second of two sectors,
       which takes the integrator over, and expects at least one counted
       slip there and none in the first.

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
     - 64- and 256-sample asperities on one and on both readers, measuring
       where the bit errors per 64-column block return to their level before
       the asperity, against the relock rule of the specification.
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
