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

Whole-chain error floor
~~~~~~~~~~~~~~~~~~~~~~~

The dual-reader chain used to level off near 1% bit errors from ADC samples.
We split that floor into its sources with the float model, removing one
source after another on the same plant, and kept each step that helped.
The runs use two sectors of 16,384 columns at +0.1% frequency offset, and
the BER counts columns that are not erased (``python3
dv/model/interp_study.py``, about 40 minutes on a loaded machine).

.. list-table::
   :header-rows: 1

   * - Float chain, each row on top of the one above
     - BER at 22 dB
     - BER at 30 dB
     - Erased columns at 30 dB
   * - Before: no filter, ADC gain 48, Catmull-Rom, tables designed on
       centred samples, baseline loop at ``bl_shift`` 6
     - 1.23e-2
     - 1.01e-2
     - 1.19%
   * - ADC clipping removed (no range limit)
     - 1.23e-2
     - 1.01e-2
     - 0.42%
   * - Baseline wander removed (``bl_shift`` 0)
     - 9.33e-3
     - 6.77e-3
     - 0.42%
   * - Tables designed on the recovered lanes
     - 3.67e-3
     - 1.52e-3
     - 0.42%
   * - Interpolator error removed (12-tap least-squares Farrow)
     - 3.27e-3
     - 1.17e-3
     - 1.22%
   * - Loop jitter removed (same interpolator at the column centres)
     - 2.68e-3
     - 8.50e-4
     - 1.22%
   * - Aliasing removed (plant at the column centres)
     - 1.47e-3
     - 1.07e-4
     - 0.21%

Clipping itself costs little, but at a gain of 48 the converter clips on
long runs of large samples, and the thermal-asperity detector also fires on
them (the 0.42% left without a range limit), so 1.2% of the columns were
erased. The ingress baseline loop was the first real cost. Its slicer sits
at a fixed level of 48 while the data levels spread from about 10 to 140,
so the loop turns the data into about 7 LSB rms of baseline wander, more
than the noise at 30 dB (1.2 LSB rms). The largest step is the tables.
Tables designed on centred samples fit neither the interpolator's error
nor the jitter of the recovered instants, and designing them on the lanes
the equalizer actually receives cuts the 30 dB rate by more than four. What
is left splits roughly evenly between the interpolator, the loop's phase
jitter (about 0.55 nm) and aliasing.

We then tried anti-aliasing filters ahead of the converter, each with its
own least-squares rows and its own tables (``python3
dv/model/interp_study.py --filters``, two sectors per point, gain 38,
``bl_shift`` 0):

.. list-table::
   :header-rows: 1

   * - Filter
     - BER at 22 dB
     - BER at 30 dB
     - Interpolation error
   * - None
     - 3.51e-3
     - 1.37e-3
     - 10.8 LSB²
   * - Butterworth, order 5, 1.2 GHz
     - 4.30e-3
     - 2.87e-3
     - 7.0 LSB²
   * - Butterworth, order 5, 1.4 GHz
     - 3.77e-3
     - 2.70e-3
     - 9.0 LSB²
   * - Bessel, order 5, 0.9 GHz
     - 5.95e-3
     - 2.98e-3
     - 4.1 LSB²
   * - Bessel, order 5, 1.2 GHz
     - 4.47e-3
     - 3.11e-3
     - 6.2 LSB²
   * - Bessel, order 5, 1.6 GHz
     - 4.07e-3
     - 2.09e-3
     - 7.8 LSB²
   * - Bessel, order 5, 2.0 GHz
     - 3.95e-3
     - 2.01e-3
     - 8.7 LSB²

No filter beats none on this plant. The plant's noise enters at the
converter, so a filter only takes signal away, and a cutoff near the
converter's Nyquist frequency (0.6 cycles per column, 1.2 GHz in
dual-reader mode) takes more signal in the band than it saves in aliasing.
A Butterworth filter also rings, which lengthens the pulse past what the
12-tap equalizer and the three-column target can follow. We ship a
fifth-order Bessel low-pass at 1.6 GHz (0.8 cycles per column at 2.0 G
columns per second). It removes what would fold near DC, leaves the band
alone, has no overshoot, and its pulse reaches only four columns either
side, so the testbench plant costs no more than before. The rates with a
filter differ from the no-filter row by about as much as two sectors of
noise allow, so the choice among the gentle filters is not sharp.

The interpolator keeps the four-tap cubic Farrow structure, with rows fitted
by least squares to the band behind the filter (``interp_study.py
--design``). Its error power is 7.9 LSB² against 13.2 LSB² for Catmull-Rom.
The ADC gain is 38, so the largest clean readback (about 2.9) stays 3.4
noise deviations at 18 dB below full scale. ``design_tables.py`` designs the
bank tables on the fixed-point front end's lanes of a plant sector at zero
frequency offset, every mode and bin, at 24 dB. A conventional sector that
learns a 0.1% offset from zero can slip, and a slipped training sector
spoils its bin, so the training sectors run at zero offset, and any
1024-column block whose residual is over three times the median is left out
as well. The column-synchronous comparisons (``make fxloss`` and the
model's detector tests) keep tables designed on centred samples, written
beside the bank tables as ``centred_sets``.

The whole chain from ADC samples at +0.1% gives these bit error rates with
the loop as it now stands (``make fxloss``, bit-exact model, float in
parentheses). The dual-reader row has four 16,384-column sectors per point,
the others two.

.. list-table::
   :header-rows: 1

   * - Mode
     - 24 dB
     - 28 dB
     - 32 dB
     - 36 dB
     - 40 dB
   * - Dual-reader
     - 2.82e-3 (2.82e-3)
     - 1.76e-3 (1.61e-3)
     - 1.14e-3 (1.16e-3)
     - 9.46e-4 (9.23e-4)
     - 9.08e-4 (8.77e-4)
   * - SRTR
     - 3.25e-2 (3.29e-2)
     - 1.94e-2 (1.92e-2)
     - 1.61e-2 (1.60e-2)
     - 1.28e-2 (1.14e-2)
     - 1.21e-2 (1.21e-2)
   * - Conventional
     - 2.41e-2 (2.43e-2)
     - 2.01e-2 (2.03e-2)
     - 1.83e-2 (1.71e-2)
     - 1.72e-2 (1.65e-2)
     - 2.42e-1 (2.42e-1)

The dual-reader chain reaches 1e-3 near 34.6 dB in float and 34.8 dB fixed,
a loss of 0.24 dB, and then levels off near 9e-4. On that flat end a few
percent more errors on the fixed side move the crossing by a dB, so the
figure depends on the sectors drawn. With eight sectors per point
(``--chain-only --chain-sectors 8 --curve-modes``) the same row crosses at
36.0 dB in float and 37.1 dB fixed, a loss of 1.06 dB, with the fixed side
3% to 7% above the float side from 28 dB up. Conventional and SRTR mode stay
above 1%, limited by the neighbouring tracks that their detectors treat as
noise. At 40 dB one of the two conventional sectors loses lock in both
models. From the sync mark on, its NCO step sits 0.1% to 0.14% above
nominal where it should sit 0.1% below, and the loop from before the
changes described below does the same on that sector.

Clean media must set saturation or thermal-asperity erasures on fewer than
1 in 10,000 data columns. We count them on the testbench plant with the
bit-exact front end (``python3 dv/model/srdc_float.py --erasures --snr 18
24 30 --freq 0 0.001 --sectors 16``, about 7 minutes with two jobs). An
erased column is charged to saturation when a clipped ADC sample lies under
the interpolator's taps and to the asperity detector when a flagged sample
that is not clipped lies there. Each point has 16 sectors of 16,384
columns, and none of the 262,144 columns was erased, by either flag, so the
share is below 1.1e-5 at 95% confidence. The table also gives the largest
ADC code seen on the used readers (full scale is 127).

.. list-table::
   :header-rows: 1

   * - Mode
     - Frequency offset
     - Erased columns at each SNR
     - Largest code at 18 dB
     - 24 dB
     - 30 dB
   * - Conventional
     - 0
     - 0
     - 117
     - 113
     - 110
   * - Conventional
     - +0.1%
     - 0
     - 120
     - 112
     - 112
   * - SRTR
     - 0
     - 0
     - 123
     - 114
     - 114
   * - SRTR
     - +0.1%
     - 0
     - 125
     - 112
     - 112
   * - Dual-reader
     - 0
     - 0
     - 121
     - 111
     - 112
   * - Dual-reader
     - +0.1%
     - 0
     - 120
     - 112
     - 112

The margin is thinnest at 18 dB, where the noise tail reaches 125 in SRTR
mode, two codes short of clipping. From 24 dB up the readback itself sets the
largest code near 112 (about 2.95 times the gain), which leaves some 13%
headroom.

The testbench writes ``bl_shift`` 0 as well as ``gain_shift`` 0, so neither
ingress loop moves on clean data. The asperity's decaying baseline is then
not followed by the loop, and the asperity tests measure relock with that
tail in the data.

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

The first sector of a read has no learned frequency, so its loop learns the
offset on data. Three changes make that hold on the plant with the AFE filter.
The conventional detector now drops terms with a sample below 16 instead of
24. Behind the filter and at ADC gain 38 the level of 24 dropped so many
useful terms that the slope halved, and the slope per unit of noise fell
below that of the plain detector. We measured the S-curve with the loop
open at 0.4% offset, on one 32,768-column conventional sector at 30 dB:

.. list-table::
   :header-rows: 1

   * - Strong level
     - Slope per bit and clock
     - Noise per clock
     - Ratio
   * - none
     - 68
     - 53
     - 1.29
   * - 12
     - 60
     - 38
     - 1.58
   * - 16
     - 56
     - 34
     - 1.65
   * - 20
     - 43
     - 30
     - 1.47
   * - 24
     - 29
     - 25
     - 1.16

A run that starts a read also holds its integrator through all of
acquisition and then tracks one gear wider up to 4 times ``acq_len``. The
wide gear doubles the loop's natural frequency at the same damping, so the
phase excursion while the integrator learns a 0.1% offset roughly halves.
It ends at 4 rather than 8 times ``acq_len`` so that the gears stay one step
apart. Going from the wide gear straight into the first narrow gear left
the integrator's noise to a loop four times slower, and one conventional
sector in 16 slipped there. The full hold is for starts near half a bit,
where the detector has no slope and the pull-in can take the whole
preamble. One such sector learned 0.07% of the wrong sign in the second half
of acquisition and never pulled in. The later runs of a read keep the
programmed gains, also when they take over the zero integrator of a short
first run. We first widened those as well, and in ``short_sectors`` seed 6,
where every run of the read is 1,100 columns long and none reaches the
first narrow gear, a dual-reader sector then went over its bit-error limit
(14 errors in 2,200 bits).

The wide gear costs a short first sector at zero offset some jitter. The
1,500-column dual-reader first sector of ``no_desc`` seed 8 carries 0.091
of a bit rms of phase error over its first 1,024 columns, against 0.047
without the wide gear (replayed through the model), and goes over its
bit-error limit with 21 errors in 3,000 bits. Keeping the wide gear for
conventional mode alone does not pay, because at 0.1% offset the dual-reader
loop then learns the offset too slowly after the longer hold. ``make
fxloss`` gave 1.18e-3 at 36 dB and 1.45e-3 at 40 dB on the dual-reader row,
which no longer reached 1e-3, and the lock study's dual-reader rate rose
from 1.12e-3 to 1.59e-3.

In conventional mode the loop also acquires with the proportional shift one
smaller than programmed, because the conventional detector, on one reader,
has about half the slope of the dual-reader one (56 against 101 per bit and
clock on data at 30 dB). With the programmed shift 7, ``lock_hold`` seed 31
was still pulling in at the sync mark and slipped a bit early in the
sector. We first lowered the reset value to 6 for every mode. That also
held seed 31, but the dual-reader sectors then ended acquisition with
about twice the phase jitter (0.20 against 0.085 of a bit rms over the
first 1,024 columns of seed 54, replayed through the model), and seed 54
went over its first-block bound, so the smaller shift is for conventional
mode only. The wide gear and this shift are worked out one clock ahead
with the other shifts, so the error clock does not change. The front end has
not been synthesized again since.

``python3 dv/model/lock_study.py --modes 0 2 1 --seeds 1 2 3 4 5 6 7 8``
runs fresh 32,768-column sectors through the bit-exact front end at 30 dB,
both signs of a 0.1% offset and eight start phases per mode, with the
testbench's ingress setting. Bit error rates are of the detector on the
bank entry nearest the head, in sectors that held lock.

.. list-table::
   :header-rows: 1

   * - Mode
     - In lock, earlier loop
     - In lock
     - Largest phase error (bits)
     - Bit error rate
   * - Conventional
     - 8 of 16
     - 16 of 16
     - 0.35
     - 1.67e-2
   * - SRTR
     - not run
     - 16 of 16
     - 0.24
     - 1.53e-2
   * - Dual-reader
     - 16 of 16
     - 16 of 16
     - 0.27
     - 1.12e-3

The loop works out its gains one clock ahead. The run index of the next
clock and the configuration give the acquisition and hold flags, the gear
and both shift amounts, and the conventional-mode gate of weak terms, all
into registers. The terms are summed before their register, once in full and
once without the weak terms, and the gate picks one of the two sums. The
error clock then has only that select and a barrel shift in front of
``prop_q`` and ``integ_step_q``. The configuration used
there is one clock old, which matters only for the last errors of the
previous run after the next run has started at the input, and the loop
drops that work at the run start. Synthesized alone
(``make synth SRDC_FILELIST=srdc_frontend.f SRDC_TOP=srdc_frontend``), the
front end is about 76,200 cells and 9,710 um2, and it meets 600 MHz at the
slow corner before placement with 88.9 ps to spare, from the ``flush_i``
port into the gain shifts. Between registers the term sums keep 148.9 ps,
the error clock into ``integ_step_q`` and ``prop_q`` more than 1 ns, and the
integrator 398.1 ps. Before the sums moved ahead of their register the error
clock kept only 14.8 ps. The slip excess accumulator had 324 ps to spare,
so it was left as it is.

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
history beat into one of two register sets, and the beats wait three clocks in
a delay line so that the words are in place before the first column reaches
the slicer. The slicer registers the columns and the sector's taps before
it multiplies, which takes the tail flag and the set selection out of the
filter's clock. The previous sector keeps its own set while its last columns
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
then met 600 MHz with 14.8 ps to spare, at 75,600 cells, with its worst paths
from the error terms through the term sum and the shifts. The sums now sit
ahead of their register (see `Front end`_).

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
meet 600 MHz. The only other paths under +50 ps ran from the timing loop's
error terms into ``prop_q`` and ``integ_step_q`` (+38.8 ps).

Each of the two failing groups now has a register in its path. The estimator
registers the slicer's columns and the selected taps before the filter sums,
and takes the clock from its delay line, so every decision keeps its
specified time. The tail flag and the set selection now end at those
registers, and the filter sums start from them with 341.8 ps to spare when
the estimator is synthesized alone. The elastic buffer registers the
equalizer's oldest needed position before the fill compare. The path from
the end-record FIFO through the equalizer's sequencing then ends at that
register (+427.1 ps in ``make synth SRDC_FILELIST=srdc_eq2d.f
SRDC_TOP=srdc_eq2d``), and the write decision starts from it (+681.5 ps
into the write pointer). The cost is that a released beat is free one clock
later, which the interface specification states. The error terms of the
timing loop are summed ahead of their register (see `Front end`_).
The whole design has not been synthesized again with these changes.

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
     - 76,200
     - 88.9 ps
     - ``flush_i`` to the timing loop's gain shifts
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
     - 33,200
     - 244.6 ps
     - Threshold word port to the decision operand
   * - ``srdc_eq2d`` (``srdc_eq2d.f``)
     - 202,400
     - 232.4 ps
     - End-record FIFO to the bank entry pop port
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
tree. A block whose last stage is ``route`` goes through detailed routing
and is timed by ``syn/pnr_timing.tcl`` at both corners with the extracted
parasitics. A block whose last stage is ``cts`` is timed after CTS with
placement parasitics. A block whose last stage is ``grt`` stops after
global routing and is timed by the same script inside the global-route
step, with the router's parasitics, because those are not kept in the
database. The
script also times the endpoint groups that ``syn/config.mk`` names for a
block on their own (the engine's ACS step and candidate registers).
``syn/pnr_report.py`` then prints, per block, the stage reached, slack,
area, utilization, cells, router DRC violations, power, run time and the
peak memory of the largest step. It fails on a missing report or line, and
a block that stops short of its last stage or is not routed is a miss.

Ports of a unit
~~~~~~~~~~~~~~~

Inside the design, a port of one unit is driven or loaded by a flop of
another unit on the same clock tree. When a unit is laid out alone, its
ports are therefore timed from the clock as it arrives at one of the unit's
own flops (``set_input_delay -reference_pin``), not from the ideal edge at
``clk_i``. The 500 ps input and output budgets and the 60 ps and -50 ps
hold budgets are unchanged, so before CTS nothing moves. After CTS a
port-fed hold check sees the launch at the unit's insertion delay and the
capture at the endpoint's, and the difference is the skew of the tree, as
it will be in the top. We chose a reference pin rather than a virtual clock
with a latency, because the insertion delay differs by about 100 ps between
the corners and one latency cannot fit both. Ports that the interface
specification budgets (``rst_ni``, the AFE, controller, AXI4-Stream and
APB ports) stay on ``clk_i``, because in the top they are pins of the chip.

The engine shows the effect best, because its tree is 360 to 630 ps deep
at the slow corner. After CTS and before any repair, ``make pnr-ports
PNR_BLOCKS=srdc_engine.f:srdc_engine:cts`` finds the figures below. The
last row times the same inputs from the ideal edge, as all unit ports were
timed before.

.. list-table::
   :header-rows: 1

   * - Worst hold slack
     - WC
     - BC
   * - Inputs, from the reference flop
     - 57.9 ps
     - 49.0 ps
   * - Outputs, to the reference flop
     - 63.8 ps
     - -4.3 ps
   * - Inputs, from the ideal edge
     - -510.4 ps
     - -347.0 ps

Results per unit
~~~~~~~~~~~~~~~~

Each table below comes from ``make pnr`` with ``PNR_BLOCKS`` set to that one
block. Slack is the worst at each corner, WC the slow and BC the fast one.
The ingress, reassembly, output FIFO, SOVA and sequencer runs were made
before the ports were timed from a flop and have not been repeated, and
their run time and peak memory were not recorded. The estimator
(33,000 cells after synthesis), the registers (40,900), the LMS (about
43,000), the FIR (138,900) and the front end (76,200) have not been laid
out.

The ingress (``make pnr PNR_BLOCKS=srdc_frontend.f:srdc_ingress:route``)
goes through the whole flow with every net routed. Its routed netlist leaves
reset with ``mark_o`` known when started from X in Icarus (``python3
dv/gl/run_reset_x.py srdc_ingress <netlist>``).

.. list-table::
   :header-rows: 1

   * - Figure
     - WC
     - BC
   * - Stage reached
     - route
     -
   * - Worst setup slack
     - 124.6 ps
     - 684.8 ps
   * - Worst hold slack
     - 16.7 ps
     - 23.9 ps
   * - Reset recovery and removal
     - 1,102.3 ps and 18.4 ps
     -
   * - Cells and utilization
     - 8,472 in 1,072 um2, 41.4% of the core
     -
   * - Router DRC violations
     - 0
     -
   * - Power
     - 6.1 mW
     - 10.2 mW

The reassembly (``make pnr PNR_BLOCKS=srdc_detector.f:srdc_reassembly:route``)
also routes.

.. list-table::
   :header-rows: 1

   * - Figure
     - WC
     - BC
   * - Stage reached
     - route
     -
   * - Worst setup slack
     - 235.7 ps
     - 474.7 ps
   * - Worst hold slack
     - 7.2 ps
     - 34.0 ps
   * - Reset removal
     - 18.1 ps
     -
   * - Cells and utilization
     - 1,622, 50.3% of the core
     -
   * - Router DRC violations
     - 0
     -

The output FIFO (``make pnr PNR_BLOCKS=srdc_detector.f:srdc_out_fifo:route``)
routes with every net routed. Its six register-file macros leave the macro
placer no tiling in a 40% core, so the block sets its own utilization of 30%
in ``syn/config.mk``. Its clock tree is also built without dummy loads,
because the macros and their halos fill the top of the core and the detailed
placer finds no site within reach for the large dummy inverter that CTS puts
there. Its routed netlist leaves reset with every control output known in
Icarus (``python3 dv/gl/run_reset_x.py srdc_out_fifo <netlist>``).

.. list-table::
   :header-rows: 1

   * - Figure
     - WC
     - BC
   * - Stage reached
     - route
     -
   * - Worst setup slack
     - 513.5 ps
     - 851.9 ps
   * - Worst hold slack
     - 21.5 ps
     - 10.3 ps
   * - Reset removal
     - 42.7 ps
     -
   * - Cells and utilization
     - 4,026 and 6 macros in 2,124 um2, 31.6% of the core
     -
   * - Router DRC violations
     - 0
     -

The SOVA was placed but stopped in CTS when its ports were still timed from
the ideal edge at ``clk_i``. Its clock tree is 320 to 360 ps deep at the slow
corner and 220 to 340 ps at the fast one, so about 1,550 port-fed endpoints
(every bit of ``stp_row_i`` at the survivor macros among them) missed hold by
up to 297 ps, and hold repair stopped at its limit of 3,557 buffers. Setup
was met with 246.0 ps to spare at the slow corner after CTS, with placement
parasitics. A few register paths into the output buffer's register file also
missed hold, by 105 ps at the fast corner, because the macro clock arrives
late, and repair would normally cover those. With its ports timed from a
flop, the SOVA (``make pnr PNR_BLOCKS=srdc_sova.f:srdc_sova:route``) now
passes CTS. Hold repair there found 622 endpoints and inserted 1,392
buffers, after which CTS reports no hold violation and 246.0 ps of setup
slack at the slow corner with placement parasitics. The run was stopped in
global routing for lack of session time, after 8 minutes and 0.8 GB at its
largest step, so the SOVA has no routed figures yet. Its synthesized netlist passes all
seven cases of its unit testbench against the model (``python3
dv/sova/run_sova.py --netlist <netlist>``) and leaves reset with its done and
overrun flags known in Icarus. The SOVA testbench also passes with the RAM
wrappers built from the macro models (``--macros``).

The sequencer (``make pnr PNR_BLOCKS=srdc_seqregs.f:srdc_sequencer:route``)
has been taken through CTS and global routing, but not through detailed
routing. Hold repair in CTS cleared 3,063 endpoints with 2,988 buffers (5.4%
of its area), most of them fed from ports timed from the ideal edge. Its
worst setup path runs from ``read_gate_i`` straight to ``swap_take_o``
through the port budgets on both sides. Global routing had no overflow, and
with its parasitics the flow found 18.2 ps of setup slack at the slow corner
and no hold violation. The table gives the figures after CTS with placement
parasitics.

.. list-table::
   :header-rows: 1

   * - Figure
     - WC
     - BC
   * - Stage reached
     - grt
     -
   * - Worst setup slack
     - 34.0 ps
     - 364.0 ps
   * - Worst hold slack
     - 27.0 ps
     - 0.4 ps
   * - Reset removal
     - 10.8 ps
     -
   * - Cells and utilization
     - 34,690 in 4,181 um2, 47.2% of the core
     -

An engine fits in the 13 GB that layout has on our build machine. The
engine (``make pnr PNR_BLOCKS=srdc_engine.f:srdc_engine:grt``) has been
taken through placement, CTS and global routing, and it misses 600 MHz.
It has 190,134 cells in 24,467 um2 (41.6% of a 58,852 um2 core), and its
clock tree is 360 to 630 ps deep at the slow corner. Global routing has no
overflow. The flow's largest step (global routing) peaked at 4.6 GB.
Synthesis, floorplan, placement and CTS took 76 minutes with four threads,
and global routing with its pin access another 35 minutes. The
table gives the figures after global routing with the router's parasitics,
and after CTS with placement parasitics (``make pnr
PNR_BLOCKS=srdc_engine.f:srdc_engine:cts``).

.. list-table::
   :header-rows: 1

   * - Figure
     - WC after grt
     - BC after grt
     - WC after CTS
     - BC after CTS
   * - Worst setup slack
     - -432.1 ps
     - 425.0 ps
     - -393.7 ps
     - 480.5 ps
   * - Total negative setup slack
     - -221.5 ns
     - 0
     - -188.8 ns
     - 0
   * - ACS step (672 endpoints)
     - -432.1 ps
     - 589.4 ps
     - -393.7 ps
     - 624.5 ps
   * - Candidate stage (3,072 endpoints)
     - -75.4 ps
     - 742.8 ps
     - -31.5 ps
     - 764.4 ps
   * - Worst hold slack, reset removal included
     - -309.7 ps
     - -175.8 ps
     - -425.8 ps
     - -285.1 ps

After CTS the worst ACS path runs from a one-hot decision register
(``dec_hot_q``) through the square select, the path-metric add, the compare, the select and
the lag-two select into ``l2_cur_q``. Of its 2,025 ps, nine buffers that
the resizer put in during placement take 598 ps, because the decision
drives 18 loads and its select lines cross the ACS. The worst candidate path
starts at the engine's control register (``ctl_q``) and fans out through
four placement buffers to the lag-two select ahead of the subtract and the
saturated square. Its launch clock arrives 66 ps later than its capture
clock. After global routing the worst ACS path starts instead at a control
flag of the engine (``ctl_q``), whose placement buffer tree (fanouts of 34
and 10) feeds the path-metric add and compare into ``pm_o``, again with
nine placement buffers.

Setup repair in CTS was tried on this placement. It brought the ACS step
from -393.7 ps to -314.1 ps in its first few hundred moves and then did not
move it in 45 minutes of further work (25 minutes on all 711 failing
endpoints, and in a second try 20 minutes on the worst 35), so the engine
now goes through CTS and global routing without repair (``syn/config.mk``).
For the same reason hold is not repaired, and the hold figures above are
the unrepaired ones. The removal misses come from ``rst_ni``, which is a pin
of the chip and is therefore timed from the ideal edge at ``clk_i``. The
ACS loop needs about 430 ps more after global routing, which the resizer
cannot find. The
decision registers should be duplicated per group of consumers, the 16
state slices grouped so that a decision stays near its loads, or the
candidate stage moved to the look-ahead form. None of these has been made.

