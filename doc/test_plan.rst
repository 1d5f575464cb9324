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
   * - A TLAST is pushed only the clock after ``close_ready_i`` was high,
       and a TKEEP-zero beat is always a TLAST outside a packet
     - ``srdc_reassembly``, block FIFO depth 2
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

The output FIFO order proof tracks one RAM entry the way the FIFO proof
tracks a word, through the RAM, its read register and the two prefetch
flops. abc pdr did not finish it within minutes, so we give k-induction
the location of the tracked entry, the level as the RAM count plus the
prefetched entries, and the write pointer as the read pointer plus the
count. Together with the closing-beat proof, this gives one TLAST per
sector at the port for every run without a datapath reset request. The
closing beat that such a request adds is not proved.

The sequencer proof counts the sectors that hold each slot, from the slot
grants and frees, and follows one slot that the solver picks and keeps.
For that slot it also states where the holder is recorded: in exactly one
entry of the tracking FIFO younger than the last datapath reset, or with
the current sector while it waits for its descriptor. It assumes what the
sequencer's own input assertions say about the datapath. A sector is done
in pairing order, and never in the flush pulse, the drain or the clock of
the flush acknowledge. The acknowledge comes only on request, a sector
ends only once its context arrived, and the tracking FIFO never
overflows. The control run drops the pairing order and frees a slot that
nobody holds at step 1.

The survivor bank proof is inductive in one step because the write, seek
and decode banks are ``slot_q``, ``slot_q - 1`` and ``slot_q - 3``. Its
control run only shows that the banks are written, since a bank read needs
three slots of 64 steps first.

``make formal`` also runs ``dv/mutants/equiv/prove.py``, which proves the
two waived mutants of the mutant table equivalent. M13 is proved on
``srdc_engine`` with abc pdr. M28 (``found_q`` reset to 1 in
``srdc_col_assembly``) is proved on a miter of the original and the mutated
module at full size, by k-induction with smtbmc yices at depth 1. The miter
starts both copies in reset with the same contents in the registers that
have no reset (the sample ring and the retire holding registers). It checks
that all outputs match, that every other register matches and that
``found_q`` differs only while ``open_q`` and ``abort_q`` are low. Its
control puts the same fault on the clear at the run start and must fail,
which it does on the outputs at step 3. ``prove.py --controls`` runs every
control. ``make formal`` fails when a row of the mutant table is waived
without an equivalence proof in the runner's list.

A whole ``make formal`` took 3 minutes 10 seconds on two cores in the last
run, most of it in the M13 proof. Not yet proved: that the reassembly
pushes the words of the records in dispatch order, and the dispatcher's
side of the assumptions above.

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

Cover points
------------

Coverage collection is not set up yet. When it is, these points must be hit:
every mode, every status bit on a closing beat, a mode change between
back-to-back sectors, each segment length class of the ``lengths`` test, a
sync mark at each of the four sample positions, an empty sector of every
cause, an output overflow, a datapath reset with a packet open and with none,
all eight slots live, a table swap refused while busy, and each engine taking
a segment.
