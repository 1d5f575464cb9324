# Suevite-RDC

Suevite-RDC is a two-reader, two-track read-channel datapath for an
array-reader hard disk drive, written in SystemVerilog for one 600 MHz clock
on ASAP7. It takes four 8-bit AFE samples per clock from each of two readers,
recovers timing, equalizes two tracks with a 2D equalizer, detects them
jointly with four 16-state noise-predictive Viterbi engines, and sends hard
decisions with 6-bit LLRs on AXI4-Stream. Software sets it up through an APB4
register port.

```
 afe_r0 -> ingress -+                                    +-> engine 0 -> SOVA 0 -+
 afe_r1 -> ingress -+-> timing  -> elastic -> 2D EQ -> dispatch    ...           +-> reassembly -> output -> AXI4-Stream
                        recovery   buffer    (FIR)       +-> engine 3 -> SOVA 3 -+      FIFO
 read gate, descriptors -> sequencer (8 context slots) <-> registers (APB4, bank tables, status FIFO, irq)
```

## Features

- Three modes chosen per sector by descriptor (conventional, single-reader
  two-track, dual-reader two-track), changing between back-to-back sectors.
- Per-reader ingress with baseline and gain loops, MR asymmetry correction,
  saturation and thermal-asperity erasure flags with loop freeze.
- One NCO and Mueller-Muller loop for both readers, cubic Farrow
  interpolation, sync-mark search at every sample position of a clock.
- 2D equalizer, 12 taps per lane and output track with 10-bit coefficients
  from a 16-entry bank table. Every segment is equalized with one bank,
  warm-up and tail included.
- Four engines over 1,024-column segments with 64-column warm-up and tail,
  16-state joint trellis, 2-tap noise prediction per track from
  survivor-stored noise, modulo path metrics.
- SOVA over a 16-column window, 6-bit LLRs, in-order reassembly, output FIFO
  with overflow handling that keeps exactly one `TLAST` per sector.
- Sequencer with a descriptor queue, strict sector and descriptor pairing,
  late descriptors, abandoned reads, table swaps between sectors, per-sector
  status records and a software datapath reset.
- C register header in `sw/srdc_regs.h`.

The specification is `doc/interface.rst` and the design notes are
`doc/design.rst`. The review findings with their tests are in
`doc/design_review.rst` and the test plan is `doc/test_plan.rst`. What does
not work yet is listed in `doc/known_issues.rst`: the head-offset estimator
and LMS are not built, so `bank_auto` and `lms_en` have no effect.

## Running the checks

The test command is

```
make lint test elab mutants
```

`lint` runs Verilator `-Wall` and slang on every shipped file list,
`test` runs the model self-checks, the unit testbenches (engine, soft output,
equalizer, detector, sequencer and registers, timing recovery) and the
top-level tests against the bit-exact Python model, and `elab` reads the
whole design with Yosys and fails on a latch, a combinational loop, an
undriven or a multiply driven net. `mutants` applies each of the 30 planted
test bugs of `dv/mutants/mutants.tsv` to a copy of the tree and runs the test
named for it. 28 are killed and two are waived as equivalent, each with its
reason in the table. `.ci/run` installs the Python packages in
`dv/requirements.txt` and runs the same command. Verilator 5.052, slang,
Yosys with `read_slang` and Verible must be on `PATH`.

Outside CI, `make test-long` adds the long seeds of the top-level tests,
`make fxloss` measures the fixed-point loss with the two models,
`make offset-study` runs the head-offset estimator study, and `make synth` synthesizes and times the design.

## Measured results

Each figure names the make target that measured it. Timing is before
placement, at the slow ASAP7 corner with ideal wires.

| Target | Requirement | Measured | Target that measured it |
| --- | --- | --- | --- |
| Throughput, 16 back-to-back 4 KiB sectors, all modes, 0.1% offset, ready dropped 10% | no sample lost, no overflow, bit-exact | all sectors complete, no overflow, bit-exact with the model; one conventional sector (seed 17) loses timing lock and fails the testbench's bit-error check, seed 18 passes whole | `make test-top`, seed 18 in `make test-long` |
| Latency, last sample to LLR | at most 1,800 clocks | 1,138 clocks worst | `make test-top` |
| Fixed-point loss at BER 1e-3, dual-reader | at most 0.3 dB | -0.07 dB (22.61 dB against 22.68 dB), on column-synchronous samples | `make fxloss` |
| Offset tracking, one bin in 2,048 columns | 95% of 200 steps | estimator not built; float study 98.5% dual-reader (one seed), 6% SRTR | `make offset-study` |
| Asperity relock | within 512 columns | 64 to 192 columns after the erased run (dual-reader, 30 dB, 64 and 256 samples) | `make test-top` (`asperity_relock`) |
| Clock | 600 MHz | every unit meets it alone, worst +106 ps in the engine's ACS loop; whole-design run not finished | `make synth` per unit |
| Size | | about 1.15 M cells and 181,000 um2 with 59 macros, summed over units; each engine about 187,000 cells | `make synth` per unit |

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | RTL, one module per file, file lists `*.f` |
| `dv/` | testbenches, the reference models (`dv/model`), test inputs (`dv/tests/cases`) |
| `doc/` | specification, design notes, review table, known issues |
| `syn/` | elaboration check, synthesis and timing scripts |
| `sw/` | C register header |
