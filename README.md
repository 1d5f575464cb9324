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
  interpolation, sync-mark search at every sample position of a clock. The
  loop frequency carries over between the sectors of a read, and loop slips
  are counted from the loop's excess phase.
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
  with overflow handling that keeps exactly one `TLAST` per sector.
- Sequencer with a descriptor queue, strict sector and descriptor pairing,
  late descriptors up to a sync deadline fixed by the sync window, abandoned
  reads, a bound of 32 sectors in flight, table swaps between sectors,
  per-sector status records and a software datapath reset that keeps every
  status bit already raised on the packet it cuts.
- C register header in `sw/srdc_regs.h`.

The specification is `doc/interface.rst` and the design notes are
`doc/design.rst`. The review findings with their tests are in
`doc/design_review.rst` and the test plan, with the formal proofs and the
coverage figures, is `doc/test_plan.rst`. What does not work yet is listed in
`doc/known_issues.rst`. In short: offset tracking misses its target in
both two-track modes, the first conventional sector of a read can still lose
timing lock at 0.1% frequency offset, the whole chain has an error floor near
1% on the testbench's plant, so the fixed-point loss cannot be shown at BER
1e-3 on it, and the engines, the equalizer FIR and the front end are too large
to lay out on the machines here.

## Running the checks

The test command is

```
make lint test elab coverage formal mutants
```

`lint` runs Verilator `-Wall` and slang on every shipped file list. `test`
runs the model self-checks, the unit testbenches (engine, soft output,
equalizer, detector, sequencer and registers, timing recovery, ingress,
counters, head-offset estimator) and the top-level tests against the
bit-exact Python model. Every testbench except the estimator's is built with
Verilator coverage, so these runs also leave the coverage data.
`TOP_JOBS` sets how many top-level tests run at once (2 unless set, every
core in `.ci/run`). `elab` reads the whole design with Yosys and fails on a
latch, a combinational loop, an undriven or a multiply driven net.
`coverage` merges the data that `test` left and checks line, branch and
test-plan cover-point coverage of the RTL. It fails if the data is missing or
older than the RTL. `formal` runs the SymbiYosys proofs of `dv/formal/` and
the equivalence proofs of the mutants marked as proved. `mutants` applies
each planted test bug of `dv/mutants/mutants.tsv` to a copy of the tree and
runs the test named for it (MUTANT_SUMMARY). `.ci/run` installs the Python
packages in `dv/requirements.txt` and runs the same command. Verilator 5.052
with `verilator_coverage`, slang, Yosys with `read_slang`, SymbiYosys with
yices and bitwuzla, and Verible must be on `PATH`.

Outside CI, `make test-long` adds the long seeds of the top-level tests,
`make fxloss` measures the fixed-point loss with the two models,
`make offset-study`, `make lms-study` and `make slip-study` run the float and
model studies of the estimator, the LMS step and the slip rule, `make synth`
synthesizes and times the design (or one unit, with `SRDC_FILELIST` and
`SRDC_TOP` set), and `make pnr` lays out the units listed in `PNR_BLOCKS`
with the OpenROAD flow (`FLOW_HOME` must point to it) and checks the reports
with `syn/pnr_report.py`.

## Measured results

Each figure names the make target that measured it. Timing is before
placement, at the slow ASAP7 corner with ideal wires.

| Target | Requirement | Measured | Target that measured it |
| --- | --- | --- | --- |
| Throughput, 16 back-to-back 4 KiB sectors, all modes, 0.1% offset, ready dropped 10% | no sample lost, no overflow, bit-exact | all sectors complete, no overflow, bit-exact with the model, every sector within the testbench's bit-error limits on seeds 17, 18, 25 and 26 (conventional 4.0% to 4.1%, SRTR 5.0% to 5.3%, dual-reader 1.0%) | `make test-top`, seeds 18, 25 and 26 in `make test-long` |
| Latency, last sample to LLR | at most 1,800 clocks | 1,140 clocks worst in `throughput`, 1,174 worst over the tests that check it (the tests that hold ready low on purpose do not) | `make test-top` |
| Fixed-point loss at BER 1e-3, dual-reader | at most 0.3 dB | -0.07 dB (22.61 dB against 22.68 dB) on column-synchronous samples; the whole chain from ADC samples at 0.1% offset does not reach 1e-3 in either model (floor near 1%), 0.00 dB apart at BER 2e-2 | `make fxloss` |
| Offset tracking, one bin in 2,048 columns | 95% of 200 steps | missed: dual-reader RTL 43.5% of 200 steps at random step columns, SRTR RTL 2.0%; float study 97.5% dual-reader with ideal sampling, 45.5% with the fixed-point front end | `make test-long` (`offset_track` seed 28, `offset_track_srtr` seed 64), `make offset-study` |
| Timing lock, 32,768-column sectors at +/-0.1% | the float model's error level | SRTR 8 of 8, dual-reader 8 of 8, conventional 6 of 8 (the first sector of a read can lose lock) | `make test-top` (`lock_hold`) |
| Asperity relock | within 512 columns | 18 dB, 0.1% offset: SRTR 0 columns, dual-reader 0 to 64 (0 after an asperity at column 0), conventional not judged (lock lost); 30 dB without offset: dual-reader 64 to 320 | `make test-top` (`asperity_relock`, `asperity_relock_all`) |
| Loop slips | clean sectors count none, a forced slip counts | 0 in 28 clean carried sectors (peak 0.18 of a recovered sample against a threshold of 0.27), 8 of 8 forced 0.55-column jumps counted | `make slip-study`, `make test-top` (`slip`) |
| LMS, dual-reader 18 dB, head between bins | does not raise the bit-error rate | 7.29e-3 to 7.17e-3 half a bin off, 1.01e-2 to 9.10e-3 six and a half bins off (131,072 bits per point) | `make lms-study` |
| Empty-sector flood behind a held output | every packet once, in order, with its status | 55 packets (47 slotless) in order with their records, descriptor port closed at 32 in flight | `make test-top` (`empty_flood`) |
| RTL coverage | 90% of lines and branches, every cover point | 99.8% of line points (832 of 834), 99.0% of branch points (853 of 862), 39 of 39 test-plan cover points, from the runs of `make test` | `make test`, then `make coverage` |
| Layout | every net routed, no DRC violation, no negative setup or hold slack at both corners | ingress and reassembly routed with 0 DRC, setup +124.6 and +235.7 ps, hold +16.7 and +7.2 ps at the slow corner, positive at the fast corner, reset recovery and removal positive; the other units are not laid out, and the engines, FIR and front end do not fit this machine's memory (missed) | `make pnr` |
| Mutants | 30 one-line faults, at most two waived | 62 rows: 53 killed, 5 proved equivalent by proofs that `make formal` runs, none waived, 4 survivors listed as known issues | `make mutants` |
| Formal proofs | every proof passes | 31 of 31 runs as expected (each proof passes, each control fails), the equivalence proofs of the five proved mutants included | `make formal` |
| Clock | 600 MHz | missed: the whole design as it stood before the estimator rework and the review fixes has -163.1 ps worst slack on 681 endpoints, in the estimator's decision sums and the elastic buffer's write side, ACS loop and decision to candidates positive; every unit alone meets it, the thinnest being the front end +14.8 ps, the engine +17.4 ps and the FIR +18.3 ps | `make synth`, the units with `SRDC_TOP` and `SRDC_FILELIST` set |
| Size | | whole design 1.21 M cells and 190,300 um2 with its RAM macros, each engine about 186,000 cells, the FIR 139,000, the front end 76,000 | `make synth` |

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | RTL, one module per file, file lists `*.f` |
| `dv/` | testbenches, the reference models (`dv/model`), test inputs (`dv/tests/cases`) |
| `doc/` | specification, design notes, review table, known issues |
| `syn/` | elaboration check, synthesis and timing scripts |
| `sw/` | C register header |
