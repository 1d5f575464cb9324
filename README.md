# Suevite-RDC

Version 1.0 (`VERSION` reads 0x00010000).

Suevite-RDC is a two-reader, two-track read-channel datapath for an
array-reader hard disk drive, written in SystemVerilog for one 600 MHz clock
on ASAP7. It takes four 8-bit AFE samples per clock from each of two readers,
recovers timing, equalizes two tracks with a 2D equalizer, detects them
jointly with four 16-state noise-predictive Viterbi engines, and sends hard
decisions with 6-bit LLRs on AXI4-Stream. Software sets it up through an APB4
register port.

```
                                           +-> offset estimator -+ bank of the next segment
 afe_r0 -> ingress -+                      |                     v                  +-> engine 0 -> SOVA 0 -+
 afe_r1 -> ingress -+-> timing recovery ---+-> elastic -> 2D EQ + LMS -> dispatch   ...                     +-> reassembly -> output -> AXI4-Stream
                        (interp, MM loop,      buffer   (FIR)                       +-> engine 3 -> SOVA 3 -+                 FIFO
                         sync search)
 read gate, descriptors -> sequencer (8 context slots) <-> registers (APB4, bank and threshold tables, status FIFO, irq)
```

## Features

- Three modes chosen per sector by descriptor (conventional, single-reader
  two-track, dual-reader two-track), changing between back-to-back sectors.
- Per-reader ingress with baseline and gain loops, MR asymmetry correction,
  saturation and thermal-asperity erasure flags with loop freeze.
- One NCO and Mueller-Muller loop for both readers, cubic Farrow
  interpolation with least-squares coefficients for the band behind the
  AFE's anti-aliasing filter, sync-mark search at every sample position of
  a clock. A run that starts a read tracks one gear wider while it learns
  the frequency offset, the frequency carries over between the sectors of a
  read, an erasure lets the NCO coast at the loop's average frequency, a
  missed sector ends on its own NCO's count of recovered samples, and loop
  slips are counted from the loop's excess phase.
- 2D equalizer, 12 taps per lane and output track with 10-bit coefficients
  from a 16-entry bank table. Every segment is equalized with one bank,
  warm-up and tail included.
- Sign-sign LMS of the equalizer coefficients per sector (`lms_en` and
  `DET.LMS_EN`), from decision-feedback slicer errors on body columns, frozen
  on erasures, restarted at each sector and bank change.
- Head-offset estimator: in dual-reader mode a decision-aided cross-track
  correlation, in SRTR mode the energy ratio of the even and odd lanes, over
  256-column windows with a seven-window decision, a 16-bin threshold table
  per mode compared without a divide, hysteresis, automatic bank per segment
  (`bank_auto`), offset-bin histogram and final bin in the status record.
- Four engines over 1,024-column segments with 64-column warm-up and tail,
  16-state joint trellis, 2-tap noise prediction per track from
  survivor-stored noise, modulo path metrics.
- SOVA over a 16-column window, 6-bit LLRs, in-order reassembly, output FIFO
  with overflow handling that keeps exactly one `TLAST` per sector. The
  equalizer claims a dispatch-record place before each segment stream, and
  an engine starts no block without a free output area, so neither the
  dispatch-order FIFO nor an engine output buffer can overflow.
- Sequencer with a descriptor queue, strict sector and descriptor pairing,
  late descriptors up to a sync deadline fixed by the sync window, abandoned
  reads, a bound of 32 sectors in flight, table swaps between sectors,
  per-sector status records and a software datapath reset that keeps every
  status bit already raised on the packet it cuts. A datapath reset that
  ends given-up pairing counts every read that starts during its flush as
  owed.
- C register header in `sw/srdc_regs.h`.

The specification is `doc/interface.rst` and the design notes are
`doc/design.rst`. The review findings with their tests are in
`doc/design_review.rst` and the test plan, with the formal proofs and the
coverage figures, is `doc/test_plan.rst`. What does not work yet is listed in
`doc/known_issues.rst`. In short: the whole design met 600 MHz before
placement in its last synthesis, which predates this release's RTL changes,
the zero-phase start of the timing loop is not built,
offset tracking misses its target in both two-track modes,
the loops miss the asperity relock target on about 1.3% of asperities and
first sectors of a read slip now and then, the whole-chain
fixed-point loss misses its target and moves between draws of sectors, four
tests that passed on the earlier AFE plant fail on the filtered one, and
the equalizer control misses setup by 202 ps when laid out alone, seven
units are globally but not detail-routed and four were not laid out again, so `make pnr` has not been seen to pass as a
whole.

## Running the checks

The test command, as `.ci/run` gives it with N the core count (capped at
one job per 2 GB of memory), is

```
make -jN --output-sync=target test-top elab formal test mutants lint \
  TOP_JOBS=N FORMAL_JOBS=N MUTANT_JOBS=N
make coverage
```

`lint` runs Verilator `-Wall` and slang on every shipped file list. `test`
runs the model self-checks, the unit testbenches (engine, soft output,
equalizer, detector, sequencer and registers, timing recovery, ingress,
counters, head-offset estimator) and the top-level tests against the
bit-exact Python model. Every testbench is built with Verilator coverage,
so these runs also leave the coverage data. `TOP_JOBS`, `FORMAL_JOBS` and
`MUTANT_JOBS` set how many top-level tests, proofs and mutant runs go at once
(2, 2 and 3 unless set). Under one `make -jN` they share make's N job slots,
Verilator builds included. `elab` reads the whole design with Yosys and fails on a
latch, a combinational loop, an undriven or a multiply driven net.
`coverage` merges the data that `test` left and checks line, branch and
test-plan cover-point coverage of the RTL. It fails if the data is missing or
older than the RTL. `formal` runs the SymbiYosys proofs of `dv/formal/` and
the equivalence proofs of the mutants marked as proved. `mutants` applies
each planted test bug of `dv/mutants/mutants.tsv` to a copy of the tree and
runs the test named for it (MUTANT_SUMMARY). `.ci/run` installs the Python
packages in `dv/requirements.txt` and runs the command above. Verilator 5.052
with `verilator_coverage`, slang, Yosys with `read_slang`, SymbiYosys with
yices and bitwuzla, and Verible must be on `PATH`.

Outside CI, `make test-long` adds the long seeds of the top-level tests,
`make fxloss` measures the fixed-point loss with the two models,
`make offset-study`, `make lms-study` and `make slip-study` run the float and
model studies of the estimator, the LMS step and the slip rule,
`python3 dv/model/relock_study.py` runs the asperity sweep on the model (with
`--levels` it measures the clean levels that the relock tests use), `make synth`
synthesizes and times the design (or one unit, with `SRDC_FILELIST` and
`SRDC_TOP` set), and `make pnr` lays out the units listed in `PNR_BLOCKS`
with the OpenROAD flow (`FLOW_HOME` must point to it), each to its own last
stage, and checks the reports with `syn/pnr_report.py`. The design is laid
out unit by unit: each of the 29 units that hold logic of their own is a
block of its own, none larger than 40,000 cells, and the parents above them
hold only instances and wiring. One unit at a time is
`make pnr PNR_BLOCKS=<file list>:<unit>:route`. `make pnr-ports`
reports the hold at a laid-out unit's ports. `make gl` synthesizes each unit
alone, starts its netlist from X in Icarus, and runs one top-level test with
the netlist in place of the unit's RTL.

## Measured results

Each figure names the make target that measured it. Outside the layout
row, timing is before placement, at the slow ASAP7 corner with ideal wires.

| Target | Requirement | Measured | Target that measured it |
| --- | --- | --- | --- |
| Throughput, 16 back-to-back 4 KiB sectors, all modes, 0.1% offset, ready dropped 10% | no sample lost, no overflow, bit-exact | all sectors complete, no overflow, bit-exact with the model, every sector within the testbench's per-mode bit-error limits; seed 17 decodes 5,121 bit errors in 524,288 bits over its three modes | `make test-top`, seeds 18, 25 and 26 in `make test-long` |
| Latency, last sample to LLR | at most 1,800 clocks | 1,140 clocks worst in `throughput` | `make test-top` |
| Fixed-point loss at BER 1e-3, dual-reader | at most 0.3 dB | missed: whole chain from ADC samples at 0.1% offset on two disjoint draws of 16 sectors per point, 0.83 dB (35.04 dB float, 35.87 dB fixed) and 0.81 dB (34.72 dB, 35.53 dB), fixed crossings 0.34 dB apart against at most 0.1 dB; column-synchronous 0.16 dB | `make fxloss` (11 min 39 s with two jobs on a loaded machine) |
| Whole-chain bit error rate at 40 dB, 0.1% offset | | dual-reader 8.9e-4 and 9.8e-4 (two draws of 16 sectors); in the previous release's run, SRTR 1.2e-2 and conventional 1.7e-2 at 36 dB (one of two conventional sectors loses lock at 40 dB) | `make fxloss` |
| Saturation erasures on clean media | fewer than 1 in 10,000 columns | none in 262,144 columns per mode, SNR (18, 24, 30 dB) and offset (0, +0.1%), so below 1.1e-5 | `srdc_float.py --erasures --snr 18 24 30 --freq 0 0.001 --sectors 16` |
| Offset tracking, one bin in 2,048 columns | 95% of 200 steps | missed: dual-reader RTL 63.5% of 200 steps at random step columns, SRTR RTL 3.5%; with a bank over -2.5 to +2.5 nm the float study on the fixed-point front end settles 61.0% of steps in 0 to 2.5 nm and 60.0% in -2.5 to 0 nm dual-reader, 28.5% and 34.0% SRTR, at best 96.5% and 86.0% with the written bits as decisions | `make test-long` (`offset_track` seed 28, `offset_track_srtr` seed 64), `offset_study.py --span both` (see the design notes) |
| Timing lock, 32,768-column sectors at +/-0.1% | the float model's error level | missed: model 48 of 48 fresh sectors over the three modes and both signs; RTL 23 of 24 `lock_hold` entries (seed 56, dual-reader at 30 dB, misses its sync mark); over more sectors first sectors slip, 20 of the 1,024 6,144-column sectors that `asperity_sweep` decodes without an asperity lose lock (12 of 128 conventional first sectors), and the model loses 3 of 96 conventional sectors at +0.1% | `python3 dv/model/lock_study.py --modes 0 2 1 --seeds 1 2 3 4 5 6 7 8`, `make test-top` (`lock_hold`), `make test-long` (`asperity_sweep`), `lock_study.py --modes 0 --offsets 0.001 --length 6144` (seeds 1 to 96) |
| Asperity relock | within 512 columns | missed: 13 of 1,024 asperities at 28 to 32 dB and 0 or +-0.1% offset miss the rule (3 never relock, 10 relock 576 to 2,176 columns after the erased run) and 2 cannot be judged, against 14 misses without the average frequency in frozen clocks; directed tests at 18 dB, 0.1% offset: SRTR 0 columns, dual-reader 0 to 64, conventional 0 in two of three reads (the third loses lock before its asperity); 30 dB without offset: dual-reader 128 to 384 | `make test-long` (`asperity_sweep` seeds 1 to 128), `make test-top` (`asperity_relock`, `asperity_relock_all`) |
| Loop slips | clean sectors count none, a forced slip counts | on the earlier plant: 0 in 28 clean carried sectors (peak 0.18 of a recovered sample against a threshold of 0.27), 8 of 8 forced 0.55-column jumps counted; not rerun on the filtered plant | `make slip-study`, `make test-top` (`slip`) |
| LMS, dual-reader 18 dB, head between bins | does not raise the bit-error rate | on the earlier plant: 7.29e-3 to 7.17e-3 half a bin off, 1.01e-2 to 9.10e-3 six and a half bins off (131,072 bits per point); not rerun on the filtered plant | `make lms-study` |
| Empty-sector flood behind a held output | every packet once, in order, with its status | 55 packets (47 slotless) in order with their records, descriptor port closed at 32 in flight | `make test-top` (`empty_flood`) |
| RTL coverage | 90% of lines and branches, every cover point | 100% of line points (870 of 870), 99.1% of branch points (882 of 890), 58 of 58 test-plan cover points, from the runs of `make test` | `make test`, then `make coverage` |
| Layout | every net routed, no DRC violation, no negative setup or hold slack at both corners | missed as a whole: 17 of 29 units routed with 0 DRC and positive setup, hold, recovery and removal slack at both corners, among them the engine's ACS unit (setup +19.1 and +623.0 ps, hold +79.5 and +18.8 ps, 35,313 cells at 43.2%, 11.2 GB peak), its control, lag-two, runner-up, best-state and input-buffer units, the dispatch, the reassembly, the FIR's window and output units, timing recovery's control, NCO, interpolator, sync search and column assembly, the ingress (setup +27.2 ps slow) and the bank; seven stopped after global routing for lack of time and memory with positive setup there (branch metrics +54.9 ps, candidates +3.3 ps, FIR column, SOVA, registers, elastic buffer, output FIFO); equalizer control routed but setup -201.7 ps at the slow corner on port-to-port paths; timing loop not laid out; estimator, sequencer and LMS routed in the previous release on the same RTL but not with the 20 ps hold margin | `make pnr` with `PNR_BLOCKS` set to one unit |
| Gate-level checks | the synthesized netlist passes one top-level test, and from X leaves reset with every control output known | sixteen units' netlists, from the 1,199-cell reassembly to the 186,406-cell engine, leave reset with their control outputs known in Icarus and each passes one top-level test bit-exact with the model in place of its RTL (`smoke` seed 1, `lms` seed 25 for the LMS, `slip` seed 27 for the counters, `asperity_relock_all` seed 27 for timing recovery), the sequencer, the sector counters and the estimator on this release's RTL, the engine, the FIR and timing recovery whole on their RTL before they were split into units, the other units on the RTL before the structural bounds and counted extent, the register block on its RTL before the registered threshold-table write; the new units (the dispatch among them) have not been run alone at gate level, the whole netlist was not simulated, and the routed netlists were only taken out of reset from X | `make gl` |
| Mutants | 30 one-line faults, at most two waived | 73 rows: 64 killed, 9 proved equivalent by proofs that `make formal` runs, none waived, no survivors | `make mutants` |
| Formal proofs | every proof passes | 36 of 36 runs as expected (each proof passes, each control fails), the detector's record-FIFO bound without an overflow assumption and the equivalence proofs of the nine proved mutants included | `make formal` |
| Clock | 600 MHz | before placement the whole design met it with +37.7 ps worst slack (ACS loop) and the decision-to-candidate stage with +83.4 ps, on the RTL before this release's structural bounds, counted extent, queue of empty packets in the front end, mode-3 decode in the estimator, dropped reports in the sector counters, the sequencer's end of a read at a gate fall or reset, its end of given-up pairing at a datapath reset and the timing loop's average frequency in frozen clocks, none of which have been synthesized as a whole; alone with them the front end meets it by +18.6 ps, the equalizer by +199.4 ps, the sequencer by +358.9 ps and the SOVA by +525.8 ps; after routing 17 of the 18 units routed here meet it at both corners (see Layout) | `make synth` (whole design, 119 minutes on 8 cores; units with `SRDC_TOP` and `SRDC_FILELIST` set) |
| Size | | whole design 1,243,354 cells and 194,020 um2 with its RAM macros in its last synthesis, before the units were split; each engine is seven units, the largest the candidate unit at 39,590 cells after synthesis, the FIR ten units of at most 17,534 cells, timing recovery six units of at most 16,801 cells (routed) | `make synth`, `make pnr` |
| CI time | aimed at half an hour | 27 minutes on a clean clone of this release with an empty HOME on an otherwise idle 8-core machine; fewer cores not tried with this suite | `.ci/run` |

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | RTL, one module per file, file lists `*.f` |
| `dv/` | testbenches, the reference models (`dv/model`), test inputs (`dv/tests/cases`) |
| `doc/` | specification, design notes, review table, known issues |
| `syn/` | elaboration check, synthesis and timing scripts |
| `sw/` | C register header |
