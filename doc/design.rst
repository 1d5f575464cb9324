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

A sector whose mark is missed must still end where its data ends, because
the next sector's sync window counts from that end. We count the sector's
recovered samples on its own NCO rather than scale its length by
``nco_step``, so the frequency the loop has learned is in the count. At a
0.1% offset a 65,535-column sector drifts by 79 samples against the nominal
step, which is more than the sync window can take at a short preamble. The
hardware is a 19-bit down-counter in the timing block that takes 0 to 8 per
clock, with the instants of the first ``2 * qv + 21`` clocks counted twice
to stand in for the part of the sector before its run, and a compare of the
sector clock with the end of the sync window.

A sector's markers travel with its samples, 19 clocks from the ports to the
column assembly. The run after an abort can start 16 clocks after it, so when
a run is aborted in its second or third clock the next one starts before the
first opens in the assembly. The tag, slot, mode and length of each run therefore
wait in a two-entry queue from the run start to the opening. An aborted
sector also closes in the assembly well after its abort, and a sector
paired in that time can be aborted itself before its run starts. It
has no clocks in the pipeline to carry its empty beat, so the timing block
keeps its tag and slot from the pairing and puts the beat into the
assembly's queue of empty packets at the abort, where retired descriptors
wait too. Each entry leaves once the sectors that ran before it have closed.
The queue has 16 entries. Only the one aborted sector ahead can hold it, and
that sector closes at most 29 clocks after its abort (the pipeline and eight
beats of the sample ring). A sector can be aborted at most every second
clock, so no more than 14 entries wait. The timing case ``abort_burst``
aborts 16 one-sector reads in a row behind a truncated sector and queues 10.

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
parentheses). The dual-reader rows are the two draws of 16 sectors of
16,384 columns per point that the target judges, the others have two
sectors.

.. list-table::
   :header-rows: 1

   * - Mode
     - 24 dB
     - 28 dB
     - 32 dB
     - 36 dB
     - 40 dB
   * - Dual-reader, sectors 0 to 15
     - 2.75e-3 (2.70e-3)
     - 1.44e-3 (1.41e-3)
     - 1.14e-3 (1.14e-3)
     - 9.96e-4 (9.59e-4)
     - 8.89e-4 (8.64e-4)
   * - Dual-reader, sectors 16 to 31
     - 2.70e-3 (2.59e-3)
     - 1.55e-3 (1.50e-3)
     - 1.10e-3 (1.09e-3)
     - 9.88e-4 (9.61e-4)
     - 9.80e-4 (9.42e-4)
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

The dual-reader chain levels off near 1e-3 from 32 dB up. The first draw
crosses 1e-3 at 35.04 dB in float and 35.87 dB fixed, a loss of 0.83 dB,
and the second at 34.72 dB and 35.53 dB, a loss of 0.81 dB. On that flat
end a few percent more errors on the fixed side move the crossing by most
of a dB, and the two fixed crossings lie 0.34 dB apart, so the target
fails both its loss and its stability check. Conventional and SRTR mode stay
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
not followed by the loop, and the directed asperity tests measure relock
with that tail in the data. The asperity sweep leaves ``FE_LOOP`` at its
reset value, so both loops follow the tail there.

While an erasure freezes the timing loop, the NCO runs at the loop's
average frequency instead of its integrator. The average is one more
33-bit register next to the integrator. Each clock adds a 256th of the
difference between the integrator plus the proportional term and the
average, which is two adders after the integrator's select, about as deep
as the integrator's own update. It loads the integrator in every
acquisition clock and at a run's first error, and it holds in a frozen
clock, whose step then takes it in place of the integrator and the
proportional term.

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
front end is about 102,100 cells and 12,900 um2, and it meets 600 MHz at the
slow corner before placement with 18.6 ps to spare, from ``first_loop_q``
through the integrator's select and add into ``integ_q``. The loop
synthesized alone keeps 266.2 ps on the same path. In an earlier synthesis of the same loop, between
registers the term sums kept 148.9 ps,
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

Noise ahead of the filter
~~~~~~~~~~~~~~~~~~~~~~~~~

The testbench plant adds its noise at the converter, behind the filter. In
a real front end the reader and preamplifier noise passes through the
filter, and only the converter's rounding comes after it. The float plant
can model that (``--noise reader`` in ``srdc_float.py`` and
``interp_study.py``). The noise is then white ahead of the filter, with the
power 10^(-SNR/10) of the unfiltered island peak in the band up to half the
column rate, so a column-synchronous sampler behind an ideal low-pass at
that frequency would see exactly the deviation 10^(-SNR/20). This keeps
the convention of the final report "Design of Advanced Joint Signal
Processing Scheme for Multi-head Multi-track Recording Channels in BPMR and
other High Areal Density Recording Systems" (the paper "Study of Detectors
with Noise Predictor for High Areal Density BPMR Systems", sections II and
IV), which adds white Gaussian noise of deviation sigma to the bit-rate
samples of the readback and defines SNR as 20 log10(Vp/sigma) with a
readback peak Vp of 1. The specification and the testbench still place the
noise at the converter.

We swept filter type, order and cutoff against the column-rate Nyquist
frequency (1.0 GHz in dual-reader mode) with the noise on either side. Each
filter gets its own four-tap Farrow rows fitted to the band it passes and
its own tables designed on its recovered lanes, and the timing loop is the
shipped one. The runs use six 16,384-column dual-reader sectors at +0.1%
(``python3 dv/model/interp_study.py --filters --jobs 2 --sectors 6``, with
``--noise reader --snr 30``, ``--noise reader --snr 36`` and ``--noise
converter --snr 30 36``, and the table's filters in ``--filter-list`` as
``bessel:4:1.0`` and so on, 1.5 to 3 minutes each). A sector that loses
lock is left out of its rate and noted. The noise gain is the deviation at
the converter per unit of noise in the column-rate band.

.. list-table::
   :header-rows: 1

   * - Filter
     - Reader noise, 30 dB
     - Reader noise, 36 dB
     - Converter noise, 30 dB
     - Converter noise, 36 dB
     - Noise gain
     - Interpolation error
   * - Bessel, order 3, 1.0 GHz
     - 1.93e-3
     - 1.09e-3
     - 1.85e-3
     - 1.14e-3
     - 1.04
     - 4.9 LSB²
   * - Bessel, order 4, 1.0 GHz
     - 1.89e-3
     - 1.01e-3
     - 1.93e-3
     - 1.23e-3
     - 1.02
     - 4.8 LSB²
   * - Bessel, order 5, 1.0 GHz
     - 1.68e-3, one sector lost lock
     - 1.05e-3
     - 1.97e-3
     - 1.22e-3
     - 1.02
     - 4.9 LSB²
   * - Bessel, order 5, 1.2 GHz
     - 1.75e-3, one sector lost lock
     - not run
     - not run
     - not run
     - 1.12
     - 6.2 LSB²
   * - Bessel, order 5, 1.6 GHz (shipped)
     - 2.12e-3
     - 1.15e-3
     - 2.10e-3
     - 1.07e-3
     - 1.29
     - 7.8 LSB²
   * - Butterworth, order 3, 1.0 GHz
     - 1.90e-3
     - 1.11e-3
     - 1.96e-3, one sector lost lock
     - 1.17e-3
     - 1.02
     - 4.6 LSB²
   * - Butterworth, order 5, 1.0 GHz
     - 2.55e-3, one sector lost lock
     - not run
     - not run
     - not run
     - 1.01
     - 4.2 LSB²
   * - Butterworth, order 5, 1.2 GHz
     - 1.91e-3
     - 1.03e-3
     - 1.74e-3
     - 1.12e-3
     - 1.10
     - 7.0 LSB²

Neither the place of the noise nor the filter moves the rates by more than
about 20%, which six sectors cannot resolve. Moving the
cutoff down to the column-rate Nyquist frequency lowers the interpolation
error from 7.8 to 4.8 LSB² and keeps the reader noise at the converter
close to its in-band value, but the rates at 36 dB stay near 1e-3. The
lock losses happen in the float front end, so they belong to the shipped
loop on that plant and not to its arithmetic, and the acquisition has to be
judged again on any new plant.

The candidate with the lowest rate at 36 dB is a fourth-order Bessel
low-pass at 1.0 GHz with the noise at the reader. Its Farrow rows over ``z[m-1]`` to
``z[m+2]`` are, in 1/64 (``interp_study.py --filters --filter-list
bessel:4:1.0 --noise reader``):

.. list-table::
   :header-rows: 1

   * - Row
     - ``z[m-1]``
     - ``z[m]``
     - ``z[m+1]``
     - ``z[m+2]``
   * - mu
     - -41
     - -10
     - 62
     - -19
   * - mu²
     - 62
     - -110
     - 59
     - -4
   * - mu³
     - -22
     - 56
     - -57
     - 23

We split its floor the same way as above, removing one source after
another on the same sectors and with the shipped timing loop (``python3
dv/model/interp_study.py --split FILTER --jobs 2 --sectors 16 --snr 30
36``, with ``bessel:4:1.0 --noise reader`` and ``bessel:5:1.6 --noise
converter``, about 8 minutes each). Nothing was erased and no sector lost
lock in these runs.

.. list-table::
   :header-rows: 1

   * - Float chain, each row on top of the one above
     - Candidate, 30 dB
     - Candidate, 36 dB
     - Shipped plant, 30 dB
     - Shipped plant, 36 dB
   * - Whole chain, four-tap least-squares rows, tables on the recovered
       lanes
     - 1.61e-3
     - 1.12e-3
     - 1.62e-3
     - 1.11e-3
   * - Interpolator error removed (12-tap least-squares Farrow)
     - 1.50e-3
     - 1.00e-3
     - 1.39e-3
     - 1.07e-3
   * - Loop jitter removed (same interpolator at the column centres)
     - 8.01e-4
     - 4.60e-4
     - 8.18e-4
     - 5.66e-4
   * - Aliasing removed (plant at the column centres)
     - 3.45e-4
     - 1.70e-4
     - 1.91e-4
     - 8.20e-5

Most of what the loop costs comes at the start of a sector, while it
learns the 0.1% offset. The same runs with the first 4,096 data columns of
every sector left out of the count (``--skip 4096``) give:

.. list-table::
   :header-rows: 1

   * - Float chain, columns 4,096 on
     - Candidate, 30 dB
     - Candidate, 36 dB
     - Shipped plant, 30 dB
     - Shipped plant, 36 dB
   * - Whole chain
     - 1.07e-3
     - 6.69e-4
     - 1.03e-3
     - 8.01e-4
   * - Interpolator error removed
     - 9.77e-4
     - 6.05e-4
     - 9.36e-4
     - 6.99e-4
   * - Loop jitter removed
     - 7.99e-4
     - 4.48e-4
     - 7.99e-4
     - 5.44e-4
   * - Aliasing removed
     - 3.38e-4
     - 1.68e-4
     - 1.88e-4
     - 8.39e-5

Over the whole sector the loop is the largest source on both plants, and
taking the recovered instants away roughly halves the rate at 30 dB. From
column 4,096 on the loop costs only a fifth to a quarter, and the whole
chain at 36 dB stays below 1e-3 on both plants. So the pull-in at the start
of each sector lifts the floor to 1e-3, and the candidate filter does not
change it. Over 16 sectors the two plants give the same whole-sector rates
(1.61e-3 and 1.62e-3 at 30 dB). Only from column 4,096 on does the
candidate come out lower at 36 dB (6.69e-4 against 8.01e-4). Its last row
is higher than the shipped plant's, which we put down to the noise
definition and the cutoff. At the same SNR the reader noise puts all of its
power into the column band, where the converter noise puts five sixths of
it, and the lower cutoff also takes some signal out of the band.

The candidate's whole chain crosses 1e-3 only near 38 dB and stays flat
above 34 dB (12 sectors per point, ``python3 dv/model/interp_study.py
--filters --filter-list bessel:4:1.0 --noise reader --jobs 2 --sectors 12
--snr 28 30 32 34 36 38 40``, about 4 minutes). The rows from column 4,096
on add ``--skip 4096``, and the shipped plant's row has ``--filter-list
bessel:5:1.6 --noise converter``.

.. list-table::
   :header-rows: 1

   * - Float BER
     - 28 dB
     - 30 dB
     - 32 dB
     - 34 dB
     - 36 dB
     - 38 dB
     - 40 dB
   * - Candidate, whole sector
     - 1.78e-3
     - 1.69e-3
     - 1.28e-3
     - 1.07e-3
     - 1.16e-3
     - 9.84e-4
     - 9.74e-4
   * - Candidate, columns 4,096 on
     - 1.26e-3
     - 1.08e-3
     - 9.63e-4
     - 6.92e-4
     - 6.61e-4
     - 6.21e-4
     - 6.37e-4
   * - Shipped plant, columns 4,096 on
     - 1.23e-3
     - 1.02e-3
     - 1.01e-3
     - 7.09e-4
     - 8.14e-4
     - 7.05e-4
     - 6.51e-4

Without the pull-in both plants still level off, near 6.5e-4 from 34 dB
up, so a crossing at 1e-3 would sit between 31 and 32 dB on a curve that
is only a little steeper. What is left there is mostly what the
column-centred plant takes away (aliasing and the interpolated noise), then
the loop's tracking jitter and, least, the interpolator. So the filter and
the noise's place will not make the fixed-point loss a stable figure. The
pull-in has to go first. ``make fxloss`` and this study meet it in every
sector, because each of their sectors starts a read with no learned
frequency. The rest of the floor then lies in how the plant is sampled and
in the loop's tracking.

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

The FIR (``srdc_eq_fir``) is too large to be laid out whole, so it holds no
logic of its own and connects ten units that can each be laid out alone.
The window unit (``srdc_eq_fir_window``) shifts the buffer beats into a
window of five beats. For every output beat each of the eight column and
track pairs takes the 24 window samples and 24 coefficients it needs into a
multiply-accumulate unit of its own (``srdc_eq_fir_col``). That unit registers its samples and
coefficients, forms the 24 products in the next stage, adds them in threes
in the stage after and sums the eight group sums in the last one. The
output unit (``srdc_eq_fir_out``) runs the valid and sideband pipelines
beside those four stages, drives the column units' stage enables from them,
and rounds and saturates each sum into the output beat. A window beat
therefore leaves as an output beat five clocks later. We register the inputs
inside the column unit so that a unit laid out alone starts its multiplies
from its own flops rather than from a port with 500 ps in front of it. That
costs 432 flops in each unit. The output unit rounds the sums straight from
its port, because the column units' sums are flops.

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

The RTL follows the pipeline. ``srdc_offset_est`` follows the sectors, loads
the words and holds the delay line, ``srdc_offset_products`` takes the beats
from the delay line through the slicer, the cancellation and the products,
``srdc_offset_windows`` forms the pair, window and seven-window sums, and
``srdc_offset_dec`` compares them with the thresholds.

Every finished window streams seventeen threshold words of its mode through
one pipelined 21-by-17 multiplier, so the decision takes the same 31 clocks
whatever its outcome. SRTR has its own thresholds in words 39 to 54, where
the upper threshold of a bin is the next bin's lower one, so sixteen words
hold the set. With ``bank_auto`` set, the bin after the window that
ends a segment goes into a small FIFO as the bank of the next segment, and
the equalizer loads that bank's coefficient set while the current segment
still streams.

Bank over both offset signs
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A head can drift to either side of its track pair, so the bank is meant to
span -2.5 nm to +2.5 nm in 16 steps of 1/3 nm. The tables and words in the
repository still span -0.2 nm to 2.7 nm, and the testbench places its
offsets and truth bins on that span. We have designed the wider bank with
``design_tables.py --span both --modes dual srtr`` and studied the words
with ``offset_study.py --span both``, both on the lanes of the fixed-point
front end as it stands now. The front end's acquisition is about to change,
which changes the lanes, so the wider tables are not committed and every
figure below will be measured again on the new lanes.

The seven-window ratio over the span is given below at 18 dB, with its
spread. The spread is the standard deviation of one seven-window group,
counted in bins (the change of the mean ratio from one bin to the next).
The dual-reader column is the estimator the RTL builds (outer track
cancelled), measured with ``offset_study.py --mode dual --span both
--front-end --design-snr 18 30 --hyst-fraction 0.75 --ratio``, and the SRTR
column the rounded energy ratio, measured with ``--mode srtr`` and the same
design SNRs. Each point has 16 groups.

.. list-table::
   :header-rows: 1

   * - Offset (nm)
     - Dual-reader ratio
     - Spread (bins)
     - SRTR ratio
     - Spread (bins)
   * - -2.50
     - 0.795
     - 1.9
     - 0.9663
     - 1.2
   * - -2.17
     - 0.782
     - 6.7
     - 0.9711
     - 2.8
   * - -1.83
     - 0.803
     - 1.3
     - 0.9713
     - 2.1
   * - -1.50
     - 0.821
     - 1.0
     - 0.9785
     - 1.2
   * - -1.17
     - 0.862
     - 0.6
     - 0.9848
     - 0.9
   * - -0.83
     - 0.897
     - 0.6
     - 0.9920
     - 1.3
   * - -0.50
     - 0.938
     - 0.5
     - 0.9940
     - 2.1
   * - -0.17
     - 0.976
     - 0.5
     - 0.9976
     - 1.3
   * - +0.17
     - 1.026
     - 0.6
     - 1.0021
     - 1.6
   * - +0.50
     - 1.072
     - 0.4
     - 1.0080
     - 1.1
   * - +0.83
     - 1.140
     - 0.5
     - 1.0132
     - 2.2
   * - +1.17
     - 1.167
     - 0.8
     - 1.0154
     - 1.6
   * - +1.50
     - 1.210
     - 0.8
     - 1.0235
     - 1.4
   * - +1.83
     - 1.234
     - 1.8
     - 1.0259
     - 1.5
   * - +2.17
     - 1.262
     - 1.6
     - 1.0310
     - 1.8
   * - +2.50
     - 1.294
     - 1.4
     - 1.0333
     - 2.8

Both mean ratios rise with offset over most of the span, but they flatten
towards both ends, so a bin there is a small change of ratio and the spread
grows to one or two bins. In dual-reader mode the mean at -2.17 nm reads
below the one at -2.5 nm, so the measured ratio is not monotonic at the
negative end, and one group at -2.17 nm reads 16 bins off. The SRTR ratio
moves by only 7% over the whole span, a bin is about 0.4% of ratio, and the
spread is one to three bins everywhere.

Running off the nearest entry costs little. The table gives the bit error
rate of the whole chain, bit-exact from the ADC samples, with the
equalizer and detector held on one entry of the wider bank and the plant's
head offset on the entry and half a step or a whole step to either side
(``design_tables.py --cost`` on the tables of ``design_tables.py --span
both --modes dual srtr``). Each point has four sectors of 16,384 columns, and
a sector that lost lock (five of the 480) is left out.

.. list-table::
   :header-rows: 1

   * - Mode
     - SNR
     - Entry (nm)
     - -1/3 nm
     - -1/6 nm
     - 0
     - +1/6 nm
     - +1/3 nm
   * - Dual-reader
     - 18 dB
     - -2.17
     - 2.80e-2
     - 2.45e-2
     - 2.43e-2
     - 2.18e-2
     - 2.08e-2
   * - Dual-reader
     - 18 dB
     - -1.17
     - 1.60e-2
     - 1.51e-2
     - 1.52e-2
     - 1.40e-2
     - 1.35e-2
   * - Dual-reader
     - 18 dB
     - -0.17
     - 1.25e-2
     - 1.20e-2
     - 1.24e-2
     - 1.21e-2
     - 1.23e-2
   * - Dual-reader
     - 18 dB
     - +0.17
     - 1.25e-2
     - 1.21e-2
     - 1.20e-2
     - 1.19e-2
     - 1.25e-2
   * - Dual-reader
     - 18 dB
     - +1.17
     - 1.36e-2
     - 1.41e-2
     - 1.43e-2
     - 1.51e-2
     - 1.68e-2
   * - Dual-reader
     - 18 dB
     - +2.17
     - 2.11e-2
     - 2.24e-2
     - 2.36e-2
     - 2.53e-2
     - 2.69e-2
   * - Dual-reader
     - 30 dB
     - -2.17
     - 9.10e-3
     - 7.14e-3
     - 6.10e-3
     - 5.57e-3
     - 4.55e-3
   * - Dual-reader
     - 30 dB
     - -1.17
     - 2.34e-3
     - 1.88e-3
     - 1.96e-3
     - 1.66e-3
     - 1.46e-3
   * - Dual-reader
     - 30 dB
     - -0.17
     - 1.12e-3
     - 1.14e-3
     - 1.34e-3
     - 1.16e-3
     - 1.37e-3
   * - Dual-reader
     - 30 dB
     - +0.17
     - 1.50e-3
     - 1.21e-3
     - 1.30e-3
     - 1.32e-3
     - 1.35e-3
   * - Dual-reader
     - 30 dB
     - +1.17
     - 1.66e-3
     - 1.69e-3
     - 2.00e-3
     - 2.04e-3
     - 2.42e-3
   * - Dual-reader
     - 30 dB
     - +2.17
     - 3.88e-3
     - 5.36e-3
     - 6.72e-3
     - 6.55e-3
     - 8.14e-3
   * - SRTR
     - 18 dB
     - -2.17
     - 1.10e-1
     - 1.09e-1
     - 1.08e-1
     - 1.06e-1
     - 1.05e-1
   * - SRTR
     - 18 dB
     - -1.17
     - 1.03e-1
     - 9.93e-2
     - 9.73e-2
     - 9.64e-2
     - 9.34e-2
   * - SRTR
     - 18 dB
     - -0.17
     - 8.77e-2
     - 8.72e-2
     - 8.80e-2
     - 8.34e-2
     - 8.39e-2
   * - SRTR
     - 18 dB
     - +0.17
     - 8.85e-2
     - 8.40e-2
     - 8.42e-2
     - 8.54e-2
     - 7.83e-2
   * - SRTR
     - 18 dB
     - +1.17
     - 7.53e-2
     - 7.08e-2
     - 7.11e-2
     - 7.24e-2
     - 7.05e-2
   * - SRTR
     - 18 dB
     - +2.17
     - 6.45e-2
     - 6.16e-2
     - 6.62e-2
     - 6.34e-2
     - 6.51e-2
   * - SRTR
     - 30 dB
     - -2.17
     - 4.44e-2
     - 4.15e-2
     - 3.78e-2
     - 3.68e-2
     - 3.54e-2
   * - SRTR
     - 30 dB
     - -1.17
     - 3.29e-2
     - 3.04e-2
     - 2.78e-2
     - 2.70e-2
     - 2.50e-2
   * - SRTR
     - 30 dB
     - -0.17
     - 2.09e-2
     - 1.82e-2
     - 1.77e-2
     - 1.50e-2
     - 1.43e-2
   * - SRTR
     - 30 dB
     - +0.17
     - 1.83e-2
     - 1.50e-2
     - 1.41e-2
     - 1.24e-2
     - 1.22e-2
   * - SRTR
     - 30 dB
     - +1.17
     - 9.21e-3
     - 9.16e-3
     - 8.14e-3
     - 8.86e-3
     - 8.05e-3
   * - SRTR
     - 30 dB
     - +2.17
     - 7.01e-3
     - 6.38e-3
     - 7.68e-3
     - 7.72e-3
     - 8.35e-3

The rate moves with the plant's offset as much as with the mismatch, so the
fair comparison is between two entries at the same plant offset. Entries
-0.17 nm and +0.17 nm are one step apart. At 30 dB in dual-reader mode each
reads the other's offset at 1.37e-3 and 1.50e-3 against 1.30e-3 and
1.34e-3 on the matched entry, 5% and 12% more, which is near the counting
noise of about 8%. At 18 dB the same pair differs by 3% or less, and in SRTR
mode by 4% or less at both SNRs. Towards the ends the rate rises as the head
moves outward, and this run cannot tell that apart from the mismatch. At
30 dB a whole step outward from +2.17 nm raises the dual-reader rate by 21%,
and from -2.17 nm by 49%.

Tracking over the wider bank was measured in the float study only, with
200 steps at 18 dB drawn from 0 to 2.5 nm and, separately, from -2.5 nm to
0, on the front end's lanes. Every row runs ``offset_study.py --mode dual
--span both --front-end --hyst-fraction 0.75 --steps=0:2.5 --steps=-2.5:0``
with the options given. The RTL has not been run on the wider bank, because
the testbench still holds the old span.

.. list-table::
   :header-rows: 1

   * - Estimator
     - Thresholds from
     - Other options
     - 0 to 2.5 nm
     - -2.5 nm to 0
   * - Outer track cancelled (the RTL's)
     - 18 dB and 30 dB
     -
     - 61.0%
     - 60.0%
   * - Outer track cancelled
     - 18 dB
     -
     - 67.5%
     - 66.5%
   * - Outer track cancelled
     - 18 dB and 30 dB
     - ``--design-front-end``
     - 62.5%
     - 57.0%
   * - Outer track cancelled
     - 18 dB and 30 dB
     - ``--reach 3``
     - 66.0%
     - 62.0%
   * - Outer track cancelled
     - 18 dB
     - ``--relative-hyst``
     - 65.5%
     - 59.5%
   * - Outer track cancelled
     - 18 dB and 30 dB
     - ``--oracle``
     - 89.0%
     - 79.5%
   * - Outer track cancelled
     - 18 dB
     - ``--oracle``
     - 90.5%
     - 84.0%
   * - Own track removed only
     - 18 dB
     -
     - 80.0%
     - 71.0%
   * - Own track removed only
     - 18 dB and 30 dB
     -
     - 80.0%
     - 69.5%
   * - Own track removed only
     - 18 dB
     - ``--relative-hyst``
     - 78.0%
     - 76.0%
   * - Own track removed only
     - 18 dB
     - ``--reach 3``
     - 83.5%
     - 75.0%
   * - Own track removed only
     - 18 dB
     - ``--reach 3 --design-front-end``
     - 68.0%
     - 71.5%
   * - Own track removed only
     - 18 dB
     - ``--oracle``
     - 96.5%
     - 86.0%
   * - SRTR energy ratio (the RTL's)
     - 18 dB and 30 dB
     - ``--mode srtr``
     - 28.5%
     - 34.0%

Thresholds from both SNRs take ``--design-snr 18 30``, and the own-track
rows take ``--candidate "cross-track, own removed"``. ``--design-front-end``
designs the decision filters and weights on the front end's lanes instead of
ideally sampled ones, ``--reach 3`` gives the decision filters seven taps,
``--relative-hyst`` gives every bin a hysteresis of 0.75 of its own width
instead of 0.75 of the median width, and ``--oracle`` puts the written bits
in place of the slicer decisions.

No variant reaches the 95% target. Most missed steps lie beyond 1.5 nm on
either side, where the ratio flattens and its spread passes one bin. The
rows with written bits bound what any better decision can give, whether it
comes from a longer slicer filter or from the equalized output of the bank
in force. That bound reaches 95% only for the own-track estimator on
positive steps, so better decisions alone will not meet the target. With
ideal sampling the RTL's estimator settles 79.0% and 77.5% of the same steps
(``--design-snr 18 30`` without ``--front-end``), so the front end's lanes
cost it about 18 points. The own-track estimator's ratio runs from 0.58 to
1.81 over the span, so one hysteresis for all bins is about twice as wide in
bins below zero as above it. A hysteresis per bin evens the two signs for
that estimator but gains little overall, and it costs the RTL's estimator
2 to 7 points.

The hardware each variant would take, against what it gives:

* Designing the filters and weights on the front end's lanes costs nothing
  in hardware. It gives nothing with three taps and loses with seven.
* Seven-tap decision filters add four taps per lane and track, which is 64
  more 5-by-8-bit products per clock in the slicer, four more table words,
  and two more columns of pipeline skew. They give 2 to 5 points.
* Products on the equalized output of the bank in force would move the
  estimator behind the equalizer, which streams every segment with its
  warm-up and tail and reads the overlap columns twice, so the windows would
  have to follow the equalizer's segments. The written-bits rows bound the
  gain of its better decisions.
* Removing only the own track drops the cross-track side terms, the outer
  slicer and the outer subtract, so it is smaller than what we build now.
  It gives 5 to 19 points, most of them on positive steps. It is the change
  we would make first once the new front end is in, after measuring it
  there.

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

An engine (``srdc_engine``) holds no logic of its own either. The control
(``srdc_engine_ctl``) takes the columns, keeps the slot schedule and the
segment header and carries the step flags down the pipeline. Each track has
a branch-metric unit (``srdc_engine_bm``, three registers: the errors against
the 32 labels, the products with the predictor taps and the lag-one
subtraction) and a candidate unit (``srdc_engine_cand``, the lag-two
subtraction and the saturated square). The ACS, the runner-up and lag-two
units follow, and the best-state unit (``srdc_engine_best``) finds the best
state after each step and lines the row up with it.

The ACS (``srdc_engine_acs``) keeps the four candidate sums of every state
instead of the chosen metric. Each candidate is the source metric plus the
two squares in carry-save form, and each of the six pairs is compared by the
sign of their difference. The one-hot decision goes straight into registers.
The next step selects its source metrics from the stored candidates with it,
alongside the square select, so a step is a select, the carry-save compare
and the scan of the six pair bits. The runner-up's metric difference
(``srdc_engine_runner``) and the lag-two select (``srdc_engine_l2``) are formed
from registers a clock later, outside the loop.

Four engines at 1,024 useful steps out of 1,152 give 3.56 columns per clock
against the 3.34 needed in dual-reader mode at 2.0 G columns per second with
0.1% frequency offset.

The dispatch (``srdc_dispatch``) picks the engine, writes the engines' input
buffers and keeps the dispatch-order FIFO. ``srdc_detector`` holds no logic
of its own. It only connects the dispatch, the four engines with their input
buffers and soft-output units, the reassembly and the output FIFO, so each
of them can be synthesized and laid out alone.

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
turn and freed when the reassembly has read them. The soft-output unit
promises an area to every body block as the block's first step comes in from
the engine, and gives it back when the reassembly has read the block. While
all sixteen are promised, it lowers ``ob_room_o`` and the engine starts no
block, neither the next one of its segment nor the first of a new one. The
engine registers that flag a clock early. A promise is counted when the
block's first step reaches the soft-output unit ten clocks after the engine
took its column, and block starts are at least a slot apart, so the flag the
engine sees already holds its previous block. A block is therefore never
decoded into an area that is still unread, and the reassembly's 16-entry
block FIFO holds every decoded block of its engine.

We promise at the engine's side because the areas are taken about three
slots later, when the block is decoded, and the engine cannot be stopped
there. The cost is that up to three promised blocks sit in the survivor
banks, so an engine can wait while only 13 areas hold data. A wait in the
middle of a segment also stops the tracebacks of those three blocks, since
they only move with the engine's steps. At a segment start the engine keeps
sending pad steps, so the previous segment drains completely. With 13
decoded blocks waiting, the oldest is always the next one the reassembly
needs when the head record is on that engine, so the wait cannot hold itself
up (see Backpressure in the interface specification).

The output buffer keeps its own guard for a block that starts with every
area unread, as happens when the unit is driven alone. Such a block is not
written, the unread blocks keep their data, and ``overrun_o`` reports it. No
word is ever read in the clock it is written, which the RAM macros leave
undefined. In the detector the engines' wait keeps the guard from firing,
and an assertion (``NoOutputBufferOverrun``) checks that in every test.

The reassembly follows a dispatch-order FIFO, reads each engine's output
buffer in order and pushes beats into the output FIFO. A full FIFO drops the
rest of the sector but keeps a reserved entry for its closing beat, so every
sector still ends with exactly one ``TLAST``.

Nothing behind the sequencer can push back on a sector, so we bound the
sectors instead. The sequencer takes a descriptor only when it can still track
the sector it will become, which caps the sectors in flight at 32. Every
per-sector store behind the front end is sized for that cap: the elastic
buffer's sector records, the 48-entry dispatch-order FIFO and the 34 reserved
entries of the output FIFO. A flood of empty sectors behind a stalled output therefore waits
at the descriptor port and in the retire path, and the reassembly never waits
for a closing-beat place.

The dispatch-order FIFO does not rely on that sizing. The equalizer claims a
record place (``rec_claim_o``) in the clock it commits to a segment stream or
an empty sector, and only while the detector shows one free
(``rec_room_o``). The dispatch counts the claimed places and frees one with
every record the reassembly pops. Every record in the FIFO, every stream or
empty sector on its way in and every claim whose first beat has not arrived
holds a place, so the FIFO cannot overflow, and the detector proof shows this
without assuming it. When no place is free the equalizer waits between
segments, the elastic buffer fills with the front end's beats, and a sector
that does not fit is cut with ``OVERRUN`` as before. For example, with the
output held, the detector testbench's ``det_hold`` sends 300 slotless empty
sectors that fill the output FIFO and its reserve. The reassembly then waits
for a closing-beat place, the engines wait for output areas and the
equalizer's stand-in waits for record places, and after the output resumes
every packet is bit-exact or carries ``OVERRUN`` or ``OVERFLOW``.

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
   * - Offset threshold table, active and shadow
     - 1
     - 128 x 32
     - ``srdc_ram_1r1w``

Simulation and lint use the flop array of each wrapper. Synthesis defines
``SRDC_ASAP7_MACROS``, and a wrapper of more than 2,048 bits is then tiled from
ASAP7 macros, single-port ``fakeram7`` behind ``srdc_ram_1p`` and one-read
one-write ``fakeregfile`` behind ``srdc_ram_1r1w``. The macro sizes, their
placed cost and the choice of the cheapest tiling are in ``srdc_ram_pkg``,
which both wrappers import. Elaborating ``srdc_top`` this way in Yosys gives
16 ``fakeram7_64x256`` tiles for the survivor banks, four ``fakeram7_256x32``
for the bank table, and 40 ``fakeregfile_128x64`` for the engine input
buffers (24), the engine output buffers (8), the output FIFO (6), the
equalizer's elastic buffer (1) and the threshold table (1). The threshold
table is the only wrapper between 2,048 and 4,096 bits. In flops it took
20,500 of the register block's 40,900 synthesized cells.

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
   * - ``srdc_engine_acs`` (``srdc_engine.f``)
     - 31,700
     - 185.4 ps
     - Square port to the metric select
   * - ``srdc_engine_l2`` (``srdc_engine.f``)
     - 5,100
     - 512.6 ps
     - Lag-two select into its registers
   * - ``srdc_engine_runner`` (``srdc_engine.f``)
     - 2,700
     - 673.5 ps
     - Runner-up metric to the saturated difference
   * - ``srdc_frontend`` (``srdc_frontend.f``)
     - 102,100
     - 18.6 ps
     - Timing loop's first-clock flag to the integrator
   * - ``srdc_eq_fir`` (``srdc_eq2d.f``)
     - 145,500
     - 575.2 ps
     - Coefficient register to the tap products in a column unit
   * - ``srdc_eq_fir_window`` (``srdc_eq2d.f``)
     - 3,100
     - 871.4 ps
     - ``tok_valid_q`` to ``shift_valid_o``
   * - ``srdc_eq_fir_col`` (``srdc_eq2d.f``)
     - 17,500
     - 575.2 ps
     - Coefficient register to the tap products
   * - ``srdc_eq_fir_out`` (``srdc_eq2d.f``)
     - 2,900
     - 872.7 ps
     - Column sum port to the output beat
   * - ``srdc_ingress`` (``srdc_frontend.f``)
     - 8,300
     - 39.1 ps
     - Configuration port to the baseline loop
   * - ``srdc_timing_ctrl`` (``srdc_frontend.f``)
     - 6,700
     - 263.0 ps
     - NCO position port to the interpolator taps
   * - ``srdc_nco`` (``srdc_frontend.f``)
     - 2,300
     - 307.2 ps
     - Mark port to the sample index base
   * - ``srdc_interp`` (``srdc_frontend.f``)
     - 6,100
     - 227.4 ps
     - Tap port to the cubic row's partial sums
   * - ``srdc_timing_loop`` (``srdc_frontend.f``)
     - 8,000
     - 54.5 ps
     - Sample valid port to the error term sums
   * - ``srdc_sync_search`` (``srdc_frontend.f``)
     - 1,400
     - 251.9 ps
     - Mode port to the match flags
   * - ``srdc_col_assembly`` (``srdc_frontend.f``)
     - 17,200
     - 350.0 ps
     - Mark position port to the read index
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
     - 26,400
     - 358.9 ps
     - ``read_gate_i`` to ``swap_take_o``
   * - ``srdc_regs`` (``srdc_seqregs.f``)
     - 20,600
     - 510.5 ps
     - APB4 address to the status FIFO read pointer
   * - ``srdc_out_fifo`` (``srdc_detector.f``)
     - 2,600
     - 692.3 ps
     - ``m_axis_tready_i`` to the output register
   * - ``srdc_reassembly`` (``srdc_detector.f``)
     - 1,200
     - 265.6 ps
     - Status record input to the buffer read enable
   * - ``srdc_dispatch`` (``srdc_detector.f``)
     - 13,300
     - 215.7 ps
     - Engine load port to the header push

Timing recovery (``srdc_timing``) holds no logic of its own. It connects
six units that are each laid out alone: the control (``srdc_timing_ctrl``),
the NCO, eight interpolators, the loop, the sync search and the column
assembly. The control holds the sector state at the ports, the sample
windows and the tap selection, the count of a missed sector's extent, the
marker pipeline and the queue of sector fields. A path from one unit into
another starts at a flop, except for two kinds that stay inside the port
budgets. The sequencer's ports reach flops of the ingress, the loop and the
assembly through the control's run-start logic, and the NCO's positions
reach the interpolators through the tap multiplexers, which take about
360 ps of the control's budget. The loop keeps its own copies of the run
configuration, the dual-reader flag and the recovered samples, and loads
them from their next values (``cfg_next_o`` and ``dual_next_o`` of the
control, ``y_next_o`` of each interpolator). Its error terms and its step
then start from its own flops, and with the samples taken at its port the
loop missed by 307.7 ps alone. Both copies of the configuration reset to
``CfgReset`` of ``srdc_fe_pkg``.

The FIR's figures include all ten of its units. Yosys keeps the column
units and the output unit as submodules and flattens the window unit into
the FIR (2,300 cells), because the window's size estimate falls below the
keep threshold. The ``srdc_eq2d`` row was made before the FIR was split into
units.

The engine's other units (control, branch metrics, candidates and best
state) were not synthesized alone with timing. Their cells after synthesis
and their routed or globally routed timing are in `Results per unit`_.

The 48-entry record FIFO takes 12,100 of the dispatch's cells. The
dispatch's worst path goes from the input buffers' loads through the engine
pick to the header push in one clock, so it has only the 667 ps between the
two port budgets. The pick therefore compares engines 2 and 3 with engines 0
and 1 alongside the two pair compares and then only selects among the
results. As a plain tree, with the second compare after the first, it missed
by 70.6 ps.

The register block writes the threshold table one clock after the APB write
takes the port (its setup edge when the estimator does not ask), from a
register that holds the RAM address, the word and the enable. The address
decode then ends at that register, and no longer fans out to the table's
write enables. An APB read cannot reach the RAM before the write, because the
next setup phase ends two clocks after the take at the earliest. A read by the offset estimator in the clock between takes the word
from the register instead of the RAM, so both ports see the write at the edge
where the interface specification puts it. Register writes are decoded from
the address and strobes alone, because a write that the map refuses has no
register to change, and the global counters apply their clear after the
saturating add.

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
block on their own (the ACS unit's loop registers).
``syn/pnr_report.py`` then prints, per block, the stage reached, slack,
area, utilization, cells, router DRC violations, power, run time and the
peak memory of the largest step. It fails on a missing report or line, and
a block that stops short of its last stage or is not routed is a miss.

Most units are placed in a core of 40% utilization. A few set their own in
``syn/config.mk``. The SOVA takes 25%, because global routing is congested
around its survivor macros' pins at 40%. The output FIFO takes 30% for its
macro tiling, and the FIR's window unit 30% and the equalizer control 8%,
because their ports (about 1,660 and 2,521) do not fit along the edge of a
smaller core. Hold is repaired to a 20 ps margin, because detailed routing
moves the fast corner's hold by a few picoseconds after the last repair.
The bank is repaired to zero, because lifting each of its output ports to
20 ps takes more buffers than the resizer may insert.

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
The ingress takes the AFE pins under its own port name ``afe_i`` straight
into its input register, so the constraints give ``afe_i`` the AFE budget
from ``clk_i`` as well. Timed from one of the ingress's own flops, a sample
that changes 60 ps after the edge would pass the hold check by the clock
tree's insertion delay and still be caught a clock early in the chip.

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

``make pnr`` lays out every unit that holds logic of its own, 29 of them,
one after another. The parents (``srdc_top``, ``srdc_frontend``,
``srdc_timing``, ``srdc_eq2d``, ``srdc_eq_fir``, ``srdc_detector`` and
``srdc_engine``) hold only instances and wiring, so the design is covered
unit by unit and no layout is larger than 40,000 cells. The engine's
branch-metric unit is laid out for track 0. Track 1 differs only in which
label bits feed the same adders.

The table below comes from the flow of ``make pnr`` run on one unit at a
time (``make pnr PNR_BLOCKS=<list>:<unit>:route``), with the RTL, the
constraints and ``syn/config.mk`` of this release. Every unit in it is routed
with no DRC violation, and setup, hold, recovery and removal are positive at
both corners. Slack is in ps, WC the slow and BC the fast corner. Time is the
sum of the flow's steps, on a machine shared with other runs, and memory is
the peak of the largest step.

.. list-table::
   :header-rows: 1

   * - Unit
     - Setup WC / BC
     - Hold WC / BC
     - Cells
     - Util.
     - Time, memory
   * - ``srdc_engine_acs``
     - 19.1 / 623.0
     - 79.5 / 18.8
     - 35,313
     - 43.2%
     - 106 min, 11.2 GB
   * - ``srdc_engine_ctl``
     - 216.5 / 460.3
     - 39.7 / 17.3
     - 1,287
     - 57.4%
     - 8 min, 1.0 GB
   * - ``srdc_engine_l2``
     - 410.0 / 545.0
     - 45.8 / 13.8
     - 6,663
     - 44.9%
     - 50 min, 2.7 GB
   * - ``srdc_engine_runner``
     - 576.1 / 897.7
     - 53.0 / 20.5
     - 3,628
     - 49.5%
     - 16 min, 1.5 GB
   * - ``srdc_engine_best``
     - 579.5 / 908.0
     - 43.4 / 12.5
     - 3,553
     - 45.8%
     - 27 min, 2.6 GB
   * - ``srdc_engine_inbuf``
     - 399.3 / 550.6
     - 82.0 / 23.0
     - 6,056 and 6 macros
     - 41.6%
     - 44 min, 3.1 GB
   * - ``srdc_dispatch``
     - 84.5 / 404.6
     - 89.2 / 18.2
     - 12,941
     - 41.1%
     - 74 min, 5.0 GB
   * - ``srdc_reassembly``
     - 238.4 / 476.1
     - 26.0 / 17.2
     - 1,606
     - 50.0%
     - 10 min, 1.2 GB
   * - ``srdc_eq_fir_window``
     - 720.3 / 920.3
     - 45.8 / 14.7
     - 4,387
     - 37.7%
     - 27 min, 2.0 GB
   * - ``srdc_eq_fir_out``
     - 763.3 / 976.0
     - 53.5 / 18.6
     - 3,637
     - 45.5%
     - 23 min, 1.8 GB
   * - ``srdc_timing_ctrl``
     - 123.2 / 418.2
     - 47.0 / 17.6
     - 8,848
     - 47.5%
     - 48 min, 2.9 GB
   * - ``srdc_nco``
     - 61.7 / 635.9
     - 49.8 / 16.8
     - 2,727
     - 45.6%
     - 18 min, 1.3 GB
   * - ``srdc_interp``
     - 116.5 / 685.5
     - 50.3 / 22.4
     - 6,014
     - 40.6%
     - 28 min, 2.3 GB
   * - ``srdc_sync_search``
     - 148.7 / 698.5
     - 27.3 / 18.0
     - 1,462
     - 42.5%
     - 10 min, 1.2 GB
   * - ``srdc_col_assembly``
     - 214.8 / 731.4
     - 61.8 / 18.2
     - 16,801
     - 40.6%
     - 162 min, 5.9 GB
   * - ``srdc_ingress``
     - 27.2 / 620.2
     - 44.1 / 18.0
     - 8,508
     - 41.6%
     - 48 min, 3.0 GB
   * - ``srdc_eq_bank``
     - 770.9 / 992.2
     - 18.3 / 6.2
     - 5,089
     - 45.0%
     - 40 min, 2.2 GB

The ACS unit's loop registers (1,248 endpoints) keep 19.1 ps at the slow
corner. The units without a reset on their flops after synthesis (the
runner-up and best-state units) have no recovery or removal check. The
bank's hold is repaired to zero (see above) and keeps 6.2 ps at the fast
corner. The ingress takes its AFE input on the AFE budget from ``clk_i``.

Seven units went through global routing but were stopped before detailed
routing for lack of time and memory on the shared machine, so they have no
routed figures. Their setup slack at the slow corner after global routing,
with the global-route parasitics, is in the table. The register block's
detailed route was started and was killed by the system when memory ran
out, at 8.4 GB in its largest step.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells after synthesis
     - Setup WC after global routing
   * - ``srdc_engine_bm``
     - 38,311
     - 54.9 ps
   * - ``srdc_engine_cand``
     - 39,590
     - 3.3 ps
   * - ``srdc_eq_fir_col``
     - 17,534
     - 467.1 ps
   * - ``srdc_sova``
     - 15,600 and 6 macros
     - 183.4 ps
   * - ``srdc_regs``
     - 17,353
     - 148.4 ps
   * - ``srdc_elastic_buf``
     - 12,406
     - 221.1 ps
   * - ``srdc_out_fifo``
     - 2,251 and 6 macros
     - 426.2 ps

The remaining units were not laid out again after this release's changes.
The timing loop (``srdc_timing_loop``, 8,000 cells after synthesis) has not
been laid out at all. The offset estimator, the sequencer and the LMS keep the
RTL of the previous release, whose ``make pnr`` routed them with every check
positive, but with hold repaired to zero rather than to the 20 ps margin
that ``syn/config.mk`` now sets, and they have not been laid out with it.

The equalizer control (``srdc_eq_ctrl``, 3,042 cells at 9.7%) is routed with
no DRC violation but misses setup at the slow corner by 201.7 ps (total
-2,507.7 ps), on paths from its input port ``end_i`` to its output
``keep_ptr_o``. Those paths pass through the unit from port to port, so the
500 ps budgets of both ports leave them 667 ps, and the 8% core that its
2,521 ports need makes the wires long. Hold is +60.8 ps and +21.0 ps, and
the fast corner's setup +264.7 ps. Inside the equalizer these paths start
and end at flops of the elastic buffer and the bank. Registering
``keep_ptr_o`` in the control would end them there, and has not been
done.

Gate-level checks
-----------------

The synthesized netlist must pass one top-level test and, started from X in
Icarus, leave reset with every control output known. The rows of the
sequencer, the sector counters and the estimator are for the RTL of this
release, and the row of timing recovery is for its RTL before it was split
into units. The other rows are for the RTL before the detector's
structural bounds and the counted extent of a missed sector, which changed
the detector, the engine, the SOVA and the equalizer control among them. The
registers' row is also from before the threshold table moved into a RAM
macro. The netlist of the current registers (20,583 cells) passes the reset
check but has not run the top-level test. The whole netlist
(1.24 M cells) is far too slow for either, so ``make gl``
(``dv/gl/run_gate_top.py``) checks it unit by unit. Each unit is synthesized
alone with the flow's synthesis step from ``syn/config.mk``, as ``make synth
SRDC_FILELIST=<list> SRDC_TOP=<unit>`` runs it, into ``build/gl/synth``. The
units are the modules that the file lists and the layout treat as units. Timing
recovery is taken whole (``srdc_timing`` with its control, NCO,
interpolators, loop, sync search and column assembly), and the sector counters are checked alone
as well as inside the sequencer.

For the reset check, ``dv/gl/run_reset_x.py`` puts the unit's netlist in a
small testbench with the ASAP7 RVT cell models and ``empty.v`` of the platform
and the macro models of ``syn/``. It holds every input at zero, asserts reset
for four clocks and runs 200 clocks after it, with every flop starting at X.
The check fails if a control output (the valid, ready, busy and flag outputs
listed per unit in the script) is X in reset or after it, or if a data output
is X while the output that qualifies it is high. The LMS has no control
output, so the script reads its valid registers at their flops instead. An
idle engine sends a pad step on every clock, and its header register is only
loaded by the first step of a segment, so only ``stp_first_o`` qualifies
``stp_hdr_o``.

For the top-level test, Yosys reads the cell functions from the ASAP7 Liberty
files, flattens the unit's netlist into gates and writes it for Verilator,
with the RAM macros left as instances of the models in ``syn/``. It also drops
the nets that only alias a cell pin and the unused internal states of the cell
models, which takes two thirds of the statements out. The runner then builds
the top-level testbench with the unit's RTL file replaced by that netlist
(``dv/run_tests.py --filelist``) and runs the unit's test, which is compared
with the model exactly as the RTL run is. Every instance is replaced, so all
four engines, SOVAs and input buffers and both ingress units run as netlists.
Two probes of the testbench reach into the elastic buffer and the equalizer
control, so a gate-level build (``SRDC_GATE_LEVEL``) leaves them out, and
``eq_overflow`` and ``eq_cut_auto``, which need them, stop there.

A build of the top with a netlist in it takes ten minutes or more, so units
share builds. The twelve smaller units go into one build, the sequencer and
timing recovery into a second, and the FIR and the engine build alone. A test
in a shared build runs with every netlist of the build in place, so a pass
holds for each of them, but a failure would have to be narrowed down with
``make gl GL_UNITS=<unit>``. Smoke seed 1 exercises every unit except three.
The LMS adapts only in ``lms``, so it runs seed 25 of that test. The sector
counters are only read out by tests that pop status records, so they run
``slip`` seed 27, under the RTL sequencer because the sequencer's netlist
holds its own copy of them. Timing recovery's average frequency acts only in
clocks that an erasure freezes after acquisition, so it runs
``asperity_relock_all`` seed 27. The C++ of a
gate-level build is compiled after Verilator has exited, at ``-O1`` and
without Verilator's DFG optimizer (``run_tests.py --split-build``), and the
runner stops a build whose processes together pass 6 GB.

The table gives the results of ``make gl``. Cells are those of the synthesis
report, macros included. Every test that ran matched the model bit for bit.
The simulation times are those of the test alone. Most of a build's time goes
into compiling the testbench, which takes about ten minutes on its own.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Reset from X
     - Top-level test (seed)
     - Result
     - Simulation
   * - ``srdc_reassembly``
     - 1,199
     - Passed
     - ``smoke`` (1)
     - Bit-exact
     - 2 s
   * - ``srdc_eq_ctrl``
     - 2,281
     - Passed
     - ``smoke`` (1)
     - Bit-exact
     - 2 s
   * - ``srdc_out_fifo``
     - 2,624
     - Passed
     - ``smoke`` (1)
     - Bit-exact
     - 2 s
   * - ``srdc_eq_bank``
     - 4,095
     - Passed
     - ``smoke`` (1)
     - Bit-exact
     - 2 s
   * - ``srdc_engine_inbuf``
     - 5,082
     - Passed
     - ``smoke`` (1)
     - Bit-exact
     - 2 s
   * - ``srdc_ingress``
     - 8,300
     - Passed
     - ``smoke`` (1)
     - Bit-exact
     - 2 s
   * - ``srdc_sector_counters``
     - 8,404
     - Passed
     - ``slip`` (27)
     - Bit-exact
     - 4 s
   * - ``srdc_elastic_buf``
     - 12,408
     - Passed
     - ``smoke`` (1)
     - Bit-exact
     - 2 s
   * - ``srdc_sova``
     - 15,622
     - Passed
     - ``smoke`` (1)
     - Bit-exact
     - 2 s
   * - ``srdc_sequencer``
     - 26,398
     - Passed
     - ``smoke`` (1)
     - Bit-exact
     - 2 s
   * - ``srdc_offset_est``
     - 33,237
     - Passed
     - ``smoke`` (1)
     - Bit-exact
     - 2 s
   * - ``srdc_regs``
     - 40,853
     - Passed
     - ``smoke`` (1)
     - Bit-exact
     - 2 s
   * - ``srdc_eq_lms``
     - 42,998
     - Passed
     - ``lms`` (25)
     - Bit-exact
     - 7 s
   * - ``srdc_timing``
     - 83,510
     - Passed
     - ``asperity_relock_all`` (27)
     - Bit-exact
     - 3 s
   * - ``srdc_eq_fir``
     - 138,862
     - Passed
     - ``smoke`` (1)
     - Bit-exact
     - 3 s
   * - ``srdc_engine``
     - 186,406
     - Passed
     - ``smoke`` (1)
     - Bit-exact
     - 5 s

The FIR's row was made before the FIR was split into column units and has
not been repeated since.

The twelve smaller units built and ran their three tests in 18 minutes with
a peak of 3.8 GB. That build still had the DFG optimizer and compiled its C++
in two large files. Timing recovery took 21 minutes and 4.0 GB in a build
of its own (``make gl GL_UNITS=srdc_timing``, after 5 minutes of
synthesis), the sequencer 21 minutes and 3.8 GB in a build of its own
(``make gl GL_UNITS=srdc_sequencer``), the
FIR 13 minutes and 2.8 GB, and the engine 21 minutes and 5.2 GB.
Verilator itself holds most of a peak, about 5.1 GB for the engine. With the
DFG optimizer in, the engine's build passed 6 GB and was stopped, with and
without inlining.
