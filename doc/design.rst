Suevite-RDC design
==================

Suevite-RDC turns two streams of AFE samples into hard decisions and 6-bit
LLRs for one or two tracks. The whole block runs on one 600 MHz clock, the ADC
sample clock divided by four, so each reader delivers four samples on every
clock. Nothing upstream of the output FIFO can wait, because the converter is
free running. Every unit is therefore scheduled to keep up with the highest
input rate, and the output FIFO is the only place where the decoder's
backpressure is absorbed.

Block diagram
-------------

.. code-block:: text

   afe_r0 -> ingress --+                                  +-> engine 0 -> sova 0 --+
   afe_r1 -> ingress --+-> timing -> elastic -> eq2d -> dispatch  ...              +-> reassembly -> out FIFO -> AXI4-Stream
                          recovery   buffer    (FIR)      +-> engine 3 -> sova 3 --+
   read gate, descriptors -> sequencer <-> regs (APB4, bank tables, status FIFO, irq)

The sequencer pairs every sector on the media with one descriptor and gives
it one of eight context slots. The slot number travels with the data, and
every unit looks up the sector's mode and settings by slot, so modes can
change between back-to-back sectors without a gap.

Front end
---------

Each reader has an ingress unit with a baseline loop, a gain loop and a
quadratic MR asymmetry correction. Saturated samples and thermal asperities
set per-sample erasure flags, and while a reader that the sector uses is
flagged every loop in the block holds. Timing recovery runs one NCO and one
second-order loop for both readers and interpolates each reader with a cubic
Farrow filter. It finds the sync mark, then assembles columns into beats of
four columns numbered from the sector's first data column. The exact
arithmetic is in the interface specification.

Interpolation error floor
~~~~~~~~~~~~~~~~~~~~~~~~~

In dual-reader mode the whole chain levels off near 1% bit errors
(``make fxloss``), and we looked for the cause in the float model with
``python3 dv/model/interp_study.py``. At 2.0 G columns per second the ADC
takes 1.2 samples per column, and the plant has no low-pass filter ahead of
the converter. The readback still carries energy above the converter's
Nyquist frequency of 0.6 cycles per column, and that energy folds into the
band. No interpolator on these samples can remove it. The best fixed 12-tap
filter at a fraction of one half still leaves an error power of 19.1 LSB²,
while the ADC noise power at 23 dB is 11.5 LSB². The Catmull-Rom
interpolator (40.5 LSB²) and bank tables designed on centred samples add
to this.

The study compares the following cases on the same plant. The noiseless
runs use 16,384 columns of two tracks. The whole-chain runs use two sectors
of 16,384 columns at +0.1% frequency offset with the float front end,
equalizer and detector. "ls6" is a cubic Farrow interpolator on
``z[m-2]`` to ``z[m+3]`` with coefficients fitted by least squares to the
noiseless plant, and "retrained" means dual-reader tables designed by
``design_tables.py`` on noisy ADC samples interpolated to the column centres.

.. list-table::
   :header-rows: 1

   * - Samples into the equalizer
     - Noiseless errors in 32,768 bits
     - Interpolation error power
     - BER at 21 dB
     - BER at 23 dB
     - BER at 30 dB
   * - Catmull-Rom, shipped tables
     - 188
     - 40.5 LSB²
     - 1.47e-2
     - 1.26e-2
     - 1.06e-2
   * - Catmull-Rom, retrained tables
     - 43
     - 40.5 LSB²
     - 8.50e-3
     - 6.82e-3
     - 4.82e-3
   * - ls6, shipped tables
     - 38
     - 11.8 LSB²
     - 8.40e-3
     - 6.63e-3
     - 4.64e-3
   * - ls6, retrained tables
     - 28
     - 11.8 LSB²
     - 7.66e-3
     - 6.16e-3
     - 3.88e-3
   * - Plant at the recovered instants
     - 2 (column centres)
     - 0
     - 2.73e-3
     - 1.35e-3
     - 5.71e-4

The last row runs the loop on the Catmull-Rom samples as usual but gives
the equalizer the plant evaluated exactly at the recovered instants, plus ADC
noise. It shows what the timing loop alone costs. There is no static phase
offset. The recovered instants of both readers sit within 0.1 nm of the
column centres on average (``r1_phase`` is 0 in dual-reader mode), and they
scatter by about 0.55 nm, or 3.8% of a bit. That scatter matters because the
detector is sensitive to phase. Without noise, moving every sample by 0.75 nm
already gives 10 errors in 32,768 bits and by 1.5 nm gives 50.

A better interpolator and retrained tables together cut the 30 dB error rate
from 1.06e-2 to 3.9e-3, which is still far from 1e-3, so we built neither.
Retrained tables also cost on column-synchronous samples, where the
fixed-point loss is measured. At 23 dB the float BER there rises from
1.03e-3 with the shipped tables to 3.10e-3 with tables designed on
Catmull-Rom samples, and to 1.35e-3 with tables designed on ls6 samples.
The interpolator pays off only once the readback is band-limited. Behind a
fifth-order Butterworth low-pass at 0.5 cycles per column, the error power
of ls6 falls from 12.0 to 2.5 LSB² (Catmull-Rom from 40.8 to 15.7), and at
0.45 cycles per column to 1.3 LSB². Such a filter also changes the channel
the tables and the Mueller-Muller loop see, and we have not studied that. The
loop's phase scatter must shrink as well before the whole chain can reach
1e-3 near 22.6 dB.

The loop integrator is not cleared between the sectors of a read. The
preamble left after a sector starts is too short to learn a 0.1% frequency
offset behind the 12-clock loop delay, and in conventional mode the detector
on data is too noisy to pull it in before the phase drifts past half a
sample. So each run takes over the frequency that the previous one learned.
The snapshot is taken when the new run starts at the input, while the last
errors of the old run are still in the loop pipeline, because those are
processed with the new sector's mode and gains. A reset, an abort or a
descriptor with ``last`` clears it, since the next read may be on another
track.

A run hands its own integrator on only after it has reached the first
narrow gear (8 times ``acq_len`` clocks of errors). Before that the wide
tracking gains leave the integrator noisy. In back-to-back dual-reader
sectors of 1,100 columns, one sector that took such an integrator over had
48 bit errors in 2,200 bits instead of 32. A short run therefore passes on the value it started
from, so the estimate of the last long run travels through it unchanged.

The loop works out its gains one clock ahead. The run index of the next
clock and the configuration give the acquisition and hold flags, the gear
and both shift amounts, and the conventional-mode mask of weak terms, all
into registers. The error clock then has only the term sum and a barrel
shift in front of ``prop_q`` and ``integ_step_q``. The configuration used
there is one clock old, which matters only for the last errors of the
previous run after the next run has started at the input, and the loop
drops that work at the run start. Synthesized alone
(``make synth SRDC_FILELIST=srdc_frontend.f SRDC_TOP=srdc_frontend``), the
front end is about 75,600 cells and 9,645 um2, of which the loop takes 6,150
cells, and it meets 600 MHz at the slow corner before placement with 14.8 ps
to spare. The worst paths all run from ``term_q`` through the term sum and
the shift into ``integ_step_q`` and ``prop_q``. The slip excess
accumulator has 324 ps to spare, so it was left as it is. The margin of the
error clock is thin, and the term sum is the stage to split if placement
takes it away.

Slips are found from inside the loop. We add up, clock by clock, how far the
NCO step differs from a slow trend of the integrator (a one-pole filter of
about 1,000 clocks), with a leak of about the same length, and count a slip
when that excess phase passes the threshold. The timing error itself is no
use here, because it looks the same before and after a slip. A fresh run
does not count, since at 0.1% offset its integrator is still learning and
the excess passes a recovered sample in every sector. A run after a change
of ``nco_step`` does not count either, because the carried integrator is then
off by the offset times the change, and in the throughput test three such
sectors counted a false slip. ``make slip-study``
runs the bit-exact rule on plant sectors of 8,192 columns. With the reset
threshold (0.27 of a recovered sample in conventional and dual-reader mode,
0.36 in SRTR mode), the results were:

.. list-table::
   :header-rows: 1

   * - Sectors
     - Peak excess, recovered samples
     - Slips
   * - Clean, carried, every mode, +-0.1%, 30 and 18 dB, two seeds (24)
     - 0.18 or less
     - 0
   * - Clean, fresh, every mode, +-0.1%, 30 and 18 dB, two seeds (24)
     - 1.31 to 1.57
     - not counted
   * - 0.55-column jump, carried, conventional and dual-reader, 30 dB (8)
     - 0.36 to 0.54
     - 1 in each

Four carried 32,768-column sectors (conventional and dual-reader, +-0.1%,
30 dB) peaked at 0.12. In SRTR mode a 0.55-column jump is 1.1 recovered
samples, so the loop moves by 0.1 of a sample and nothing is counted. Note that the loop follows the
short way after a jump, so a jump of 0.55 of a bit and one of -0.45 give the
same count, and only the first leaves the data one bit off.

Equalizer and banks
-------------------

The equalizer cuts each sector into segments of 1,024 body columns and
equalizes every segment as a stream of its own: a 64-column warm-up, the body
and a tail of up to 64 columns. Each stream uses a single bank for all its
columns, so the 128 overlap columns between two segments are read twice,
once with each neighbour's bank. That costs 1,152 equalized columns per 1,024
arriving, which is 3.75 of the equalizer's four columns per clock at the
highest dual-reader rate. The elastic buffer in front of the equalizer holds
the columns that are read twice. If it ever fills, the beat that finds it
full and the rest of its sector are dropped, the sector is closed on the beats
it kept and marked ``OVERRUN``, and the next sector starts clean. When a
segment starts, the bank's targets and
predictor taps are sent to the engine with the segment header, so a later
table swap never reaches a segment in flight.

The FIR never multiplies with a table set directly. It uses the LMS working
copy, which is loaded from the set at a sector's first segment and at every
bank change, and otherwise carries on from one segment to the next, overlap
columns included. The LMS unit (``srdc_eq_lms``) follows the FIR output with
five stages of its own: the slicer ISI of every state from the segment's
taps, sixteen compares per column and track, the decision-feedback chain over
the beat's four columns, the error signs, and the sums of sign products that
make one update per coefficient. An update lands in one of sixteen slots,
indexed by the low bits of its beat number, and is applied when the beat
sixteen places later reaches the FIR window. We count in beats rather than
clocks so that the result never depends on gaps in the input. At the full
rate an update is ready about five clocks before it is needed, and an
assertion (``UpdateArrivesInTime``) checks that no update is still in flight
when its slot is read. Updates of a stream that is abandoned at a restart are
dropped by a 3-bit epoch that travels with each beat.

The LMS step was picked with ``make lms-study``, which runs the bit-exact
model on the plant at 18 dB with the head halfway between two bins (see the
LMS section of the interface specification for the result). Synthesized
alone (``make synth SRDC_TOP=srdc_eq_lms SRDC_FILELIST=srdc_eq2d.f``), the
LMS unit is about 43,000 cells and 5,750 um2 and meets 600 MHz at the slow
corner with 203 ps to spare. Its worst path runs from the segment header
through the bank compare of a restart into the working copy, timed from an
input port with 500 ps of input delay. Most of its area is the sixteen update
slots. The whole equalizer has not been synthesized again with it.
Head-offset estimator
---------------------

The estimator sits beside the elastic buffer and sees every front-end beat
once. In dual-reader mode it cancels what it can decide in each lane and
correlates the rest with slicer decisions of the other track, and in SRTR
mode it squares the odd and even samples. Either way it takes four columns a
clock and sums the products over 256-column windows, and it decides on the
sums of the last seven windows, which lie wholly after an offset step by the
time the step is 2,048 columns old. A window's products are complete two
columns after its end, so our pipeline is skewed by two columns and runs one
extra step after a sector's last beat. Each sector's words (decision filters,
weights and the hysteresis of its mode) are read from the threshold table at its first
history beat into one of two register sets, and the beats wait four clocks in
a delay line so that the words are in place before the first column reaches
the slicer. The previous sector keeps its own set while its last columns
drain.

Every finished window streams seventeen threshold words of its mode through
one pipelined 21-by-17 multiplier, so the decision takes the same 31 clocks
whatever its outcome. SRTR has its own thresholds in words 39 to 54, where
the upper threshold of a bin is the next bin's lower one, so sixteen words
hold the set. With ``bank_auto`` set, the bin after the window that
ends a segment goes into a small FIFO as the bank of the next segment, and
the equalizer loads that bank's coefficient set while the current segment
still streams.

Joint detector
--------------

Each segment goes to the engine with the fewest unread columns. An engine
runs one trellis step per clock over 16 states (the last two columns of both
tracks), with four branches per state. The branch metric of each track is the
squared, noise-predicted residual, and the predictor uses the noise values
stored with each survivor path. Two loops would not close in one clock at
600 MHz, so we cut them. Branch-metric candidates are prepared one step ahead
for each of the four possible survivors of the source state, and the decision
just made picks one with a 4:1 mux. The lag-two noise is stored already
multiplied by its tap, so the clock between a decision and its use holds only
a subtract, a 7-bit saturation and a table lookup for the square. Path
metrics are 16 bits and wrap, and two metrics are compared by the sign of
their difference.

Four engines at 1,024 useful steps out of 1,152 give 3.56 columns per clock
against the 3.34 needed in dual-reader mode at 2.0 G columns per second with
0.1% frequency offset.

Soft output and reassembly
--------------------------

The ACS writes the survivor choice, the runner-up choice and the metric
difference of every state into four single-port survivor banks of 64 steps.
The bank comes from a running block count that carries on across segments,
and every block takes a full 64-step slot even when it is partial, so the ACS
and the two traceback units never meet on a bank. A traceback first walks the
following block to reach the maximum-likelihood path, then decodes its own
block. Up to sixteen competitor tracers start from the runner-up branches on
that path and walk back in lockstep, and a column's reliability is the
smallest metric difference among competitors whose bit differs there.

Each engine's output buffer holds sixteen blocks of 64 columns, written in
turn and freed when the reassembly has read them. A block that starts while
all sixteen are unread is not written at all. The unread blocks keep their
data, and no word is ever read in the clock it is written, which the RAM
macros leave undefined. The reassembly still gets the block, with stale
data, and the overrun is counted in ``CNT_OVERRUN``.

The reassembly follows a dispatch-order FIFO, reads each engine's output
buffer in order and pushes beats into the output FIFO. A full FIFO drops the
rest of the sector but keeps a reserved entry for its closing beat, so every
sector still ends with exactly one ``TLAST``.

Nothing behind the sequencer can push back on a sector, so we bound the
sectors instead. The sequencer takes a descriptor only when it can still track
the sector it will become, which caps the sectors in flight at 32. Every
per-sector store downstream is sized for that cap: the elastic buffer's sector
records, the 48-entry dispatch-order FIFO and the 34 reserved entries of the
output FIFO. A flood of empty sectors behind a stalled output therefore waits
at the descriptor port and in the retire path, and the reassembly never waits
for a closing-beat place.

The output FIFO also keeps, per slot, the status bits raised for the sector so
far (segment records and its own drops). A packet cut by a datapath reset
takes them on its closing beat next to ``TRUNCATED``.

Memories
--------

.. list-table::
   :header-rows: 1

   * - Memory
     - Count
     - Words x bits
     - Wrapper
   * - Engine input buffer
     - 4
     - 288 beats of four columns
     - ``srdc_ram_1r1w``
   * - Survivor bank
     - 16
     - 64 x 256
     - ``srdc_ram_1p``
   * - Engine output buffer
     - 4
     - 256 x 64
     - ``srdc_ram_1r1w``
   * - Output FIFO
     - 1
     - 290 beats
     - ``srdc_ram_1r1w``
   * - Bank table, active and shadow
     - 1
     - 1,024 x 32
     - ``srdc_ram_1p``

Simulation and lint use the flop array of each wrapper. Synthesis defines
``SRDC_ASAP7_MACROS``, and a wrapper of more than 4,096 bits is then tiled from
ASAP7 macros, single-port ``fakeram7`` behind ``srdc_ram_1p`` and one-read
one-write ``fakeregfile`` behind ``srdc_ram_1r1w``. The macro sizes, their
placed cost and the choice of the cheapest tiling are in ``srdc_ram_pkg``,
which both wrappers import. Elaborating ``srdc_top`` this way in Yosys gives
16 ``fakeram7_64x256`` tiles for the survivor banks, four ``fakeram7_256x32``
for the bank table, and 39 ``fakeregfile_128x64`` for the engine input
buffers (24), the engine output buffers (8), the output FIFO (6) and the
equalizer's elastic buffer (1).

Synthesis
---------

We synthesized the whole design once with ``make synth`` (Yosys with the
slang front end and ``-noabc``, ASAP7, slow corner, ideal wires, data pins
only). That run predates the head-offset estimator, LMS, the loop-slip
counter and the registered loop gains, and it took about two hours. It gave
1.14 M cells and 181,000 um2 with 59 macros.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
   * - Engine, each of four: ACS
     - 105,000
   * - Engine, each of four: branch-metric candidates
     - 77,000
   * - Engine, each of four: best state
     - 1,800
   * - Soft output, each of four
     - 15,700
   * - Equalizer FIR
     - 148,000
   * - Front end (ingress, timing recovery, column assembly)
     - 75,000
   * - Sequencer, registers, status FIFO and threshold table
     - 67,000
   * - Elastic buffer, bank loader and sequencing
     - 15,000
   * - Dispatch, engine input buffers, reassembly and output FIFO
     - 35,000

The worst setup slack was -208.8 ps on 45 endpoints, every one of them in
the timing loop, from the run configuration through the gain selection and
the barrel shifts into the proportional and integral terms. The gains are
now selected one clock ahead from registers, and the front end synthesized
alone (``make synth SRDC_FILELIST=srdc_frontend.f SRDC_TOP=srdc_frontend``)
then meets 600 MHz with 14.8 ps to spare, at 75,600 cells. Its worst paths
now run from the error terms through the term sum and the shifts, so the
eight-term sum is the stage to split if placement eats the margin.

We synthesized the whole design a second time, with the estimator, LMS, the
slip counter and the registered gains in, but before the estimator's
seven-window rework and the fixes of the third review. That run took about
two and a half hours on a shared machine and gave 1.21 M cells and
190,300 um2. The worst setup slack was -163.1 ps, with -39.7 ns in total on
681 endpoints. Two groups of paths fail. The first runs from the estimator's
tail flag through the side-term selection into the decision sums
(``e_dec``), which the estimator alone meets with 170 ps to spare. The
second runs from the elastic buffer's end-record FIFO through the cut and
write decision into the write pointer, the fill count and the erasure-flag
RAM. The ACS loop (+97.1 ps) and the decision-to-candidate stage (+596.4 ps)
meet 600 MHz. Both
failing groups need one more register stage, which has not been added yet.

Units alone
~~~~~~~~~~~

Each unit below was synthesized and timed alone with ``make synth
SRDC_FILELIST=<list> SRDC_TOP=<unit>``, with the port budgets of the interface
specification and 500 ps outside each port of a unit. Every unit meets
600 MHz at the slow corner before placement.

.. list-table::
   :header-rows: 1

   * - Unit (file list)
     - Cells
     - Worst slack
     - Worst path
   * - ``srdc_engine`` (``srdc_engine.f``)
     - 186,400
     - 17.4 ps
     - ACS step-0 flag to the decisions and path metrics
   * - ``srdc_frontend`` (``srdc_frontend.f``)
     - 75,600
     - 14.8 ps
     - Timing loop error terms to ``integ_step_q``
   * - ``srdc_eq_fir`` (``srdc_eq2d.f``)
     - 138,900
     - 18.3 ps
     - Coefficient port to the tap products
   * - ``srdc_ingress`` (``srdc_frontend.f``)
     - 8,300
     - 39.1 ps
     - Configuration port to the baseline loop
   * - ``srdc_sova`` (``srdc_sova.f``)
     - 15,600
     - 580.2 ps
     - Traceback state to the reliability minimum
   * - ``srdc_eq_lms`` (``srdc_eq2d.f``)
     - 43,000
     - 214.6 ps
     - Segment header port to the working coefficients
   * - ``srdc_offset_est`` (``srdc_offset_est.f``)
     - 30,600
     - 170.8 ps
     - Segment tail flag to the decision sums
   * - ``srdc_sequencer`` (``srdc_seqregs.f``)
     - 25,900
     - 445.6 ps
     - Active bank input to ``copy_busy_o``
   * - ``srdc_regs`` (``srdc_seqregs.f``)
     - 41,700
     - 273.1 ps
     - APB4 address to the threshold table read
   * - ``srdc_out_fifo`` (``srdc_detector.f``)
     - 2,600
     - 692.3 ps
     - ``m_axis_tready_i`` to the output register
   * - ``srdc_reassembly`` (``srdc_detector.f``)
     - 1,200
     - 265.6 ps
     - Status record input to the buffer read enable

The engine runs a column through ten registers. The branch metrics take
three (the errors against the 32 labels of each track, the products with
the predictor taps and the lag-one subtraction), the candidate stage one
(the lag-two subtraction and the saturated square), and the ACS one, which
is the only loop. The best state and the metric differences follow, and
three more registers line the row up with its best state. The ACS loop
itself keeps 76.6 ps and the stage from a decision to the next candidates
604.5 ps. The worst engine path is not the loop but the step-0 flag of the
ACS stage, which Yosys drives through a chain of 15 buffers to every path
metric and decision register (835 ps of the 1,612 ps). The resizer replaces
that chain by a tree in placement. If the engine still misses after
placement, the flag should be registered once per state group.

Layout
------

``make pnr`` takes each block of ``PNR_BLOCKS`` (file list, top and last
stage) through the stock OpenROAD flow on ASAP7, one block at a time, from
``syn/config.mk`` and ``syn/constraint.sdc``. Synthesis and layout share
the SDC. The pre-placement timing script adds one exception, a false path
from ``rst_ni``, because reset is still one unbuffered net there. Layout
keeps reset in timing and checks recovery and removal on the buffered reset
tree. After the last stage ``syn/pnr_timing.tcl`` times the block at both
corners, with the extracted parasitics after routing or placement estimates
after CTS, and ``syn/pnr_report.py`` prints slack, area, utilization,
cells, router DRC violations and power per block. The script fails on a
missing report or line and also when a block misses a figure.

About 60,000 cells route in the 24 GB of our build machines, so the whole
top is never laid out in one piece. An engine cannot be brought under that
by cutting it at its registers, because its ACS alone is 107,000 cells and
its loop closes in one clock. The FIR and the front end are past the limit
as well. The units that fit are laid out alone, smallest first.

The ingress (``make pnr PNR_BLOCKS=srdc_frontend.f:srdc_ingress:route``) goes
through the whole flow. After routing it has every net routed and no router
DRC violation, and timed with the extracted parasitics and the buffered
reset tree it gives the figures below.

.. list-table::
   :header-rows: 1

   * - Figure
     - Slow corner
     - Fast corner
   * - Worst setup slack
     - 124.6 ps
     - 684.8 ps
   * - Worst hold slack
     - 16.7 ps
     - 23.9 ps
   * - Power
     - 6.1 mW
     - 10.2 mW

Reset recovery keeps 1,102.3 ps and removal 18.4 ps, the worst of both
corners. It has 8,472 cells in 1,072 um2 (41.4% of a 2,590 um2 core). Its routed
netlist leaves reset with ``mark_o`` known when started from X in Icarus
(``python3 dv/gl/run_reset_x.py srdc_ingress <netlist>``). The synthesized
SOVA netlist passes all seven cases of its unit testbench against the model
(``python3 dv/sova/run_sova.py --netlist <netlist>``) and leaves reset with
its done and overrun flags known in Icarus. The SOVA testbench also passes
with the RAM wrappers built from the macro models (``--macros``). The reassembly
(``make pnr PNR_BLOCKS=srdc_detector.f:srdc_reassembly:route``) also routes
with no DRC violation, at 1,622 cells and 50.3% utilization, with 235.7 ps
setup and 7.2 ps hold slack at the slow corner, 474.7 ps and 34.0 ps at the
fast one, and 18.1 ps of reset removal.

The output FIFO (``make pnr PNR_BLOCKS=srdc_detector.f:srdc_out_fifo:route``)
routes with every net routed and no DRC violation. Its six register-file
macros leave the macro placer no tiling in a 40% core, so the block sets its
own utilization of 30% in ``syn/config.mk``. Its clock tree is also built
without dummy loads, because the macros and their halos fill the top of the
core and the detailed placer finds no site within reach for the large dummy
inverter that CTS puts there. It has 4,026 cells and 6 macros in 2,124 um2
(31.6% of a 6,719 um2 core), with 513.5 ps setup and 21.5 ps hold slack at
the slow corner, 851.9 ps and 10.3 ps at the fast one, and 42.7 ps of reset
removal. Its routed netlist leaves reset with every control output known in
Icarus (``python3 dv/gl/run_reset_x.py srdc_out_fifo <netlist>``).

The SOVA is placed but stops in CTS. Its clock tree is 320 to 360 ps deep at
the slow corner and 220 to 340 ps at the fast one, while a port of a unit laid
out alone keeps the 60 ps minimum input delay, taken from the edge at the
clock port. About 1,550 endpoints fed from ports then miss hold by up to 297
ps, among them every bit of ``stp_row_i`` at the survivor macros and the
reset, and hold repair stops at its limit of 3,557 buffers. In the whole
design these ports are driven by registers on the same clock tree, so the miss
belongs to the unit's constraints and not to its RTL. Setup is met with 246.0
ps to spare at the slow corner after CTS, with placement parasitics. A few
register paths into the output buffer's register file also miss hold, by 105
ps at the fast corner, because the macro clock arrives late, and repair would
normally cover those.

The sequencer (``make pnr PNR_BLOCKS=srdc_seqregs.f:srdc_sequencer:route``)
has been taken through CTS and global routing, but not yet through detailed
routing. Hold repair in CTS clears 3,063 endpoints with 2,988 buffers (5.4% of
its area). Timed after CTS with placement parasitics it has 34.0 ps setup and
27.0 ps hold slack at the slow corner, 364.0 ps and 0.4 ps at the fast one,
and 10.8 ps of reset removal, at 34,690 cells in 4,181 um2 (47.2%
utilization). Its worst setup path runs from ``read_gate_i`` straight to
``swap_take_o`` through the port budgets on both sides. Global routing has no
overflow, and with its parasitics the flow finds 18.2 ps of setup slack at the
slow corner and no hold violation. The estimator, registers and LMS (33,000,
40,900 and about 43,000 cells after synthesis) have not been laid out yet.
