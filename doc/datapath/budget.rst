Tracking MER budget
-------------------

The requirement is a tracking MER within 1 dB of the input Es/N0, at
35 dB for 256-QAM and at 38 dB for 1024-QAM, over 20,000 symbols after
lock. At 38 dB this leaves about -44 dB of error power, relative to the
signal, for everything the implementation adds. We split that error by
source with the bit-accurate model of one channel, and we measure the
result at the top level with ``tb_top_acq``.

Method
~~~~~~

``dv/budget/budget.py`` runs the model's sample path and symbol path on
one case per row, with the register settings at their reset values
(``EQ_STEP`` 0x7000C988, ``PROFILE`` 0x16430861, ``TIMING_LOOP``
0x02585026, ``AGC_LOOP`` 0x0004CEEE). The script schedules the gears in
place of the recovery controller: CMA with the ACQ gear from symbol 0,
the NARROW gear from symbol 4,000, and DD with the TRACK gear from symbol
8,000. It sends the track on command at symbol 8,000 as well, so the AGC
takes the ``AGC_TRACK`` shifts where a field is not zero (reset 0, which
keeps every AGC loop geared) and the timing loop its lock gear from where
the command lands. The cases have 50 ppm of timing drift, roll-off 0.15 and no
carrier offset. The MER is taken over the 20,000 symbols after symbol
16,000.

A source's share is the error power that disappears when that source
alone is held at its ideal state from symbol 16,000 on, with the same
input and noise:

* Carrier: the loop is frozen at zero frequency, which is exact for these
  cases.
* Equalizer: the taps are set to their average over the previous 4,000
  symbols and frozen.
* Timing: the loop output is fixed at the value that matches the drift
  exactly.
* AGC: DC and I/Q corrections take their ideal values and the gain its
  average.

The rest is the error left with all four held, less the channel noise.
Two more columns bound the sample path on its own. They give the MER of
the best fixed FFE and DFE (same lengths as the design) fitted by least
squares to the sent symbols on the T/2 stream, once with the loops as set
and once with the AGC held from symbol 2,000. Note that the figures below
were measured before the model followed the AGC and timing gears, so the
table shows the design with the new TRACK gains but with the AGC and
timing loops at their programmed shifts, and without the tracking
command. They have not been measured again since.

Results
~~~~~~~

Figures from the ``budget`` test (``python3 dv/run_tests.py --kind long
budget``), in dB. Shares are error powers relative to the signal.

.. list-table::
   :header-rows: 1
   :widths: 16 8 8 8 8 8 8 8 9 9 10

   * - Case
     - MER
     - Added
     - Carrier
     - Equalizer
     - Timing
     - AGC
     - Rest
     - Fixed point
     - LS
     - LS, AGC held
   * - 256-QAM, 35 dB, 5 Msym/s
     - 31.28
     - -33.7
     - -45.6
     - below -60
     - -45.1
     - -38.1
     - -34.5
     - -75.2
     - 32.11
     - 33.96
   * - 256-QAM, 35 dB, 6.952 Msym/s
     - 31.94
     - -34.9
     - -45.6
     - below -60
     - -50.0
     - -39.6
     - -35.1
     - -75.5
     - 33.06
     - 34.52
   * - 1024-QAM, 38 dB, 5 Msym/s
     - 30.10
     - -30.9
     - below -60
     - below -60
     - below -60
     - below -60
     - -30.9
     - -76.9
     - 33.05
     - 35.85
   * - 1024-QAM, 38 dB, 6.952 Msym/s
     - 30.05
     - -30.8
     - -51.8
     - below -60
     - below -60
     - below -60
     - -30.6
     - -76.6
     - 34.74
     - 37.49

The fixed-point column is the sample path against the float twin at the
model's own interpolation phases, both with the AGC age gear off because
the twin has none. The MER register reads within 0.05 dB
of the measured MER in every row, so the estimate adds no visible bias.
The ``budget`` test fails if the fixed-point error is above -60 dB or the
register is more than 0.25 dB off. ``budget_short`` runs two of the rows
over 4,000 symbols in CI.

What the budget shows
~~~~~~~~~~~~~~~~~~~~~

* The blind DC, I/Q and AGC loops are the largest term on 256-QAM
  (-38 to -40 dB). Holding the AGC raises the least-squares bound by 1.5
  to 2.8 dB on every row.
* The carrier loop adds -45.6 dB on 256-QAM with the TRACK gains of the
  reset profile (Kp shift 4, Ki shift 11). The previous reset gains (3
  and 9) gave -42.5 dB in the same test.
* The timing loop adds -45 to -50 dB with its wide gains.
* Fixed-point loss in the sample path is below -75 dB, and the MER
  estimate is unbiased to 0.05 dB. Neither needs work.
* Freezing the equalizer never helps. Its taps probably follow the slow
  wander of the AGC and carrier loops. In separate model runs, outside
  the tests, a smaller DD step in TRACK lowered the MER, so we did not add
  an equalizer gear.
* On 1024-QAM the rest dominates at -31 dB. In model runs without noise,
  outside the tests, the MER stays near 30 dB. The CMA phase leaves so
  many wrong 1024-QAM decisions that DD-LMS drifts slowly instead of
  converging, and a longer CMA phase, a smaller CMA step or a larger DD
  step did not change this. On 256-QAM the DD phase converges, but slowly.

Changes
~~~~~~~

From these results we changed the loops below. Their arithmetic is in
the AGC and timing sections, and the fields are in the register map.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Source
     - Change
   * - AGC, DC and I/Q loops
     - Each shift grows with the bit length of the channel's sample age,
       up to ``AGC_LOOP.GEAR`` (reset 4) steps beyond its programmed
       value.
   * - Timing loop
     - In lock the shifts grow by ``KP_TRACK`` and ``KI_TRACK`` (reset 1
       and 2).
   * - Carrier loop
     - TRACK gains of the reset profile narrowed from shifts 3 and 9 to 4
       and 11.

TRACK gears
~~~~~~~~~~~

The sample side now follows the channel's TRACK state (see the sample
scheduler), so the DC, I/Q and AGC loops take the ``AGC_TRACK`` shifts and
the timing loop keeps its lock gear while the channel tracks. The
allocation for each of the two terms is -50 dB on 256-QAM at 35 dB and
-53 dB on 1024-QAM at 38 dB.

``dv/budget/track_gears.py`` measures both shares as above. The script
sends the track on command at the first TRACK symbol (6,000), as the
recovery controller would, and the model's sample side switches the gears
where it lands, 8 symbols later. The shares are taken over the 20,000
symbols from symbol 6,500, which is the requirement's window. The figures
below, in dB, are from runs of the script with ``--track 6000 --freeze
6500 --measure 20000`` and the ``--shifts`` of the first column. They
were measured before the model followed the tracking bit, with the script
switching the gears itself at symbol 6,000, and have not been measured
again. The ``long`` test
``budget_track_gears`` runs the reset value on three cases.

.. list-table::
   :header-rows: 1
   :widths: 34 22 12 16 16

   * - ``AGC_TRACK`` (DC, gain, phase, AGC)
     - Case
     - MER
     - AGC share
     - Timing share
   * - none, the ``AGC_LOOP`` gear goes on
     - 256-QAM, 35 dB, 5 Msym/s
     - 30.82
     - -42.5
     - -49.4
   * - 15, 15, 15, 13
     - 256-QAM, 35 dB, 5 Msym/s
     - 30.74
     - -41.2
     - -51.7
   * - 15, 15, 15, 15
     - 256-QAM, 35 dB, 5 Msym/s
     - 30.73
     - -41.3
     - -49.6
   * - 16, 16, 16, 16
     - 256-QAM, 35 dB, 5 Msym/s
     - 30.74
     - -41.4
     - -49.8
   * - 17, 17, 17, 15
     - 256-QAM, 35 dB, 5 Msym/s
     - 30.82
     - -40.2
     - -51.6
   * - 16, 16, 16, 16
     - 256-QAM, 35 dB, 6.952 Msym/s
     - 31.50
     - -42.6
     - -56.3
   * - 16, 16, 16, 16
     - 1024-QAM, 38 dB, 5 Msym/s
     - 29.94
     - below -60
     - -53.5

The timing row varies by 2 dB between runs whose timing settings are the
same, which is the resolution of a share taken as a difference of two
error powers. The timing loop at its lock gear (``KP_TRACK`` 1,
``KI_TRACK`` 2) is at -49.4 to -51.7 dB at 5 Msym/s and -56.3 dB at
6.952 Msym/s on 256-QAM, so it meets its allocation within that
resolution, and at -53.5 dB on 1024-QAM, just within its allocation. On
1024-QAM the AGC share is below -60 dB.

No ``AGC_TRACK`` value meets the AGC allocation, and every fixed setting
we measured is worse than letting the age gear go on. The cases carry no
DC or I/Q error, so what the blind loops leave is the error of their own
estimates. The DC estimate of a zero-mean signal averaged over N symbols
has an error power of about 1/N of the signal, which is -38 dB after the
6,000 symbols before TRACK and reaches -50 dB only after about 100,000. A
fixed shift either keeps the loop noise of its window or, when it is
larger, freezes the error that the estimate had at TRACK entry, while the
age gear keeps widening the window. The best fixed setting measured
on 256-QAM at 5 Msym/s (16 for every loop) is 1.1 dB short of the gear
and 8.6 dB short of the allocation (7.4 dB short at 6.952 Msym/s). The
reset value of ``AGC_TRACK`` is therefore 0, which leaves every AGC loop
on its age gear in TRACK, and the AGC term stays at -42.5 dB against its
allocation of -50 dB.

The TRACK shifts also break two top-level tests. In ``toprec_diverge``
and ``toprec_backpressure`` channel 1 sends a burst of wrong valid
records (12 of the 16 up to record 10,558) about 270 records after it
became valid, with ``AGC_TRACK`` at 16 and at 18 alike. With the AGC
shifts left at their geared values and the timing loop still held at its
lock gear, the burst is gone, so the AGC TRACK shifts cause it. The
mechanism is not known yet. At the reset value no AGC loop takes a TRACK
shift.

Top-level result
~~~~~~~~~~~~~~~~

``tb_top_acq`` runs one 256-QAM channel at 5 Msym/s with a 20 kHz offset
and 3 ppm of drift. The testbench writes ``AGC_LOOP`` and ``PROFILE0``
itself, so the runs below pass them as plusargs (``+esn0=35``,
``+agc_loop=4CEEE``, ``+profile=16430861``). The MER is measured against
the sent symbols over the valid records.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Settings
     - Valid records
     - MER
     - Requirement
   * - Previous reset values (0x0000CEEE, 0x12330861, 0x02581006)
     - 4,000
     - 30.40 dB
     - 34 dB
   * - Reset values
     - 4,002
     - 31.51 dB
     - 34 dB
   * - Reset values
     - 20,014
     - 32.09 dB
     - 34 dB
   * - Reset values, Es/N0 30 dB
     - 2,010
     - 27.16 dB
     - none

The requirement is not met. The fixes gain 1.1 dB over the same records
at 35 dB, and the MER is still rising at the end of the long run (the
register reads 32.71 dB). At 30 dB they change nothing that the run can
show, because the channel noise dominates there. The equalizer's DD convergence from the CMA state is the next
term to work on, and on 1024-QAM it is the whole shortfall.

Where the rest goes
~~~~~~~~~~~~~~~~~~~

The rest term of the budget is not a floor of the arithmetic. It is the
equalizer, which starts from tap 8 alone and has to learn the shape of
the matched filter from the decisions. On the T/2 stream the halfbands
pass the noise up to 1 / T, nearly twice the signal band, so the FFE has
to become the matched filter. It must shape the roll-off band and cut
the noise beyond it, where the signal gives the LMS update little or no
gradient, only the noise power itself. Those tap modes converge over
tens of thousands of symbols, so the taps are still far from their best state
when the MER is measured, and the noise they let through grows with the
channel noise. The same modes wander while the channel tracks, which
makes the error bursts. We measured this in three steps, each with a
script under ``dv/budget``.

* ``frontend.py`` builds the T/2 stream in floating point at the exact
  symbol clock, with the design's rate-plan filter, cubic Farrow and
  decimating halfband, and fits the best fixed equalizers to the sent
  symbols by least squares.
* ``lms.py`` runs the model's equalizer and slicer on that stream, with
  the carrier held at the right phase from the DD entry and no AGC. It
  shows what the adaptation loses against the least-squares bound.
* ``bursts.py`` runs the model's whole symbol side, carrier loop
  included, on the model's sample path (AGC and timing loops at their
  reset settings, 50 ppm of drift) or on the float stream, and logs the
  error, the DFE output, the FFE taps, the carrier, the AGC gain and the
  timing loop of every symbol.

Three tests run them. ``budget_frontend`` (long) fails when the noise
after the ideal matched filter is more than 0.1 dB off the programmed
Es/N0. ``budget_lms_steady`` (long) fails when the equalizer, started at
the least-squares taps, ends more than 1 dB below the Es/N0 on 256-QAM
at 35 dB or 1024-QAM at 38 dB. ``budget_bursts`` (an expected failure)
applies the same 1 dB to the model channel of 256-QAM at 35 dB over
21,000 symbols, and reads 31.23 dB today.

Every case has roll-off 0.15, no carrier offset and seed 3, and the
register settings are the reset values except where a row says
otherwise. The gears follow the budget's schedule, with CMA in the ACQ
gear from symbol 0 and in the NARROW gear from symbol 2,000, and DD
with the TRACK gear from symbol 4,000 (``lms.py``) or 6,000
(``bursts.py``).

Noise scaling
~~~~~~~~~~~~~

The generator (``gen_case.py``) makes a signal of unit power per sample
at 14 Msample/s and adds complex noise of variance (Fs / Rs) / (Es/N0)
over the whole 14 MHz, so a matched filter sees exactly the programmed
Es/N0. ``frontend.py`` checks this with an ideal RRC matched filter at
the exact symbol instants. The noise it passes is within 0.03 dB of the
programmed Es/N0 at 30, 35 and 38 dB, with 0 and 50 ppm of drift, and
the script fails beyond 0.1 dB.

Without noise the same filter reads 49.1 dB, because the generator cuts
the pulse at 16 symbols either side (63.3 dB with 32). This floor is in
every figure measured on generated signals, and it costs 0.17 dB of the
1 dB margin at 35 dB and 0.32 dB at 38 dB. ``channel_gen.sv`` cuts its
pulse at the same span (``PULSE_SPAN``), which we have not measured.

Terms
~~~~~

Each term below is the error power it adds, relative to the signal, over
what the ideal matched filter (or, for the LMS, the least-squares bound)
leaves on the same input, so the generator's floor is not counted. A
least-squares fit over 5,000 symbols has an estimation error of about
0.05 dB of its own, which reads as -48 dB at 30 dB and -55 dB at 35 and
38 dB, so terms below that are given as below it.

.. list-table::
   :header-rows: 1
   :widths: 34 11 11 11 11 22

   * - Term
     - 256-QAM, 30 dB
     - 256-QAM, 35 dB
     - 1024-QAM, 38 dB
     - Allocation
     - Measured by
   * - Cubic Farrow against an exact interpolator
     - below -60
     - below -60
     - below -60
     - -52
     - ``frontend.py``
   * - Rate-plan filter and decimating halfband, 24-tap FFE after them
     - below -48
     - below -55
     - below -55
     - -52
     - ``frontend.py``
   * - Least-squares 16-tap FFE
     - -43.2
     - -45.2
     - -46.4
     - -47 and -50
     - ``frontend.py``
   * - The same with the 16-tap DFE (sent symbols fed back)
     - -46.3
     - -55.2
     - below -55
     - -47 and -50
     - ``frontend.py``
   * - LMS at the reset ``EQ_STEP`` started at the least-squares taps,
       against the FFE and DFE bound
     -
     - -51.6
     - -46.4
     - -47 and -50
     - ``lms.py --start ls``
   * - The same with the DD steps 2 smaller (``EQ_STEP`` 0x7000CAA8)
     -
     -
     - -49.1
     - -50
     - ``lms.py --start ls``
   * - DD after 4,000 CMA symbols from tap 8 alone, 14,000 DD symbols
     - -32.1
     - -36.3
     - diverges
     - -47 and -50
     - ``lms.py``
   * - The same from RRC start taps
     -
     - -50.4
     - -47.3 (1)
     - -47 and -50
     - ``lms.py --start rrc``
   * - The same from tap 8 with a fixed RRC at T/4 (4 symbols)
     - -51.5
     - -52.7
     - -48.4 (1)
     - -47 and -50
     - ``lms.py --shaping 4``

(1) With the CMA step at 12 (``EQ_STEP`` 0x7000C98C). At the reset CMA
step of 8, and at 10, the DD phase diverged on 1024-QAM from every start
we tried.

With the sent symbols, the least-squares bound of the 16-tap FFE is
29.73, 34.45 and 37.11 dB in the three cases, and 24 taps reach the
matched filter (29.86, 34.81 and 37.77 dB). The drift of 50 ppm changes
no figure by more than 0.07 dB. The interpolator and the halfbands cost
nothing we can measure, and the 16 taps cost 0.2 to 0.55 dB, less than a
quarter of the shortfall. The rest is the adaptation. Started at the
least-squares taps, the LMS equalizer holds the bound on 256-QAM
(34.70 dB at 35 dB), so the misadjustment of the reset steps and the
leakage are small there. On 1024-QAM they are not (37.21 dB against
37.77 dB, see 1024-QAM). Started from tap 8 alone, the equalizer is
still 2.3 dB below the bound after 14,000 DD symbols on 256-QAM at 35 dB
(32.50 dB, 112 wrong decisions where the noise explains none) and 2.0 dB
below at 30 dB (27.87 dB, 546 wrong decisions where the noise explains
18). The top-level bench reads about the same (32.09 and 27.16 dB).

Adaptation
~~~~~~~~~~

``lms.py`` shows the MER over windows of 2,000 symbols. The figures
below are the last window (symbols 18,000 to 20,000) and the MER of the
CMA state at the DD entry, with the carrier phase set right. The fixed
RRC rows put a constant-coefficient RRC filter (roll-off 0.15, the given
span) in place of the decimating halfband at T/4, or after it at T/2.

.. list-table::
   :header-rows: 1
   :widths: 40 15 15 15 15

   * - Front end and start
     - 256-QAM, 35 dB
     - 256-QAM, 30 dB
     - 1024-QAM, 38 dB, CMA step 12
     - CMA state, 1024-QAM
   * - Halfband, tap 8 alone (the design)
     - 32.50
     - 27.87
     - diverges (13.79)
     - 21.19
   * - Halfband, RRC start taps
     - 34.71
     -
     - 37.21
     - 28.95
   * - RRC at T/4, 2 symbols either side
     - 34.65
     -
     - diverges (12.45)
     - 24.99
   * - RRC at T/4, 3 symbols either side
     -
     -
     - diverges (15.97)
     - 26.06
   * - RRC at T/4, 4 symbols either side
     - 34.76
     - 29.90
     - 37.31
     - 29.87
   * - RRC at T/2 after the halfband, 4 symbols either side
     - 34.73
     -
     - 37.28
     - 30.83
   * - RRC at T/4, 8 symbols either side
     - 34.87
     -
     - 37.46
     - 32.73

Any front end or start whose taps begin close to the matched filter
reaches the bound within 2,000 DD symbols on 256-QAM. On 1024-QAM the DD
phase converges when the CMA state is at 29 dB or better and diverges
at 26 dB or worse. With the CMA step at 8 the CMA state is 18.91 to
19.40 dB on every front end and start we ran with it, and at 10 it is at
most 25.31 dB, so at the reset step DD cannot start on 1024-QAM. This answers
why DD does not converge from the CMA state. It starts from too many
wrong decisions, not from a rotation, since the carrier is right in
these runs.

The RRC start taps depend on the roll-off. A signal at roll-off 0.12
with the 0.15 start taps reads 34.44 dB at 35 dB and 36.79 dB at 38 dB
on 1024-QAM (0.27 and 0.42 dB below the matched case), and a signal at
0.25 reads 34.89 and 37.58 dB. The fixed RRC at T/4 (4 symbols) loses
about as much at 0.12 (34.62 and 37.05 dB).

Error bursts
~~~~~~~~~~~~

``bursts.py`` marks a burst where the error over 32 symbols exceeds 1.5
times its mean over the run, as ``dv/monitor/hit_design.py --loop``
does, and compares the logged quantities in and out of bursts. With
Gaussian errors 0.6% of the windows would be above 1.5. The runs are
256-QAM at 30 dB, measured over the 23,000 symbols from symbol 7,000.

.. list-table::
   :header-rows: 1
   :widths: 40 12 16 16 16

   * - Run
     - MER
     - Wrong decisions (noise 26)
     - Windows above 1.5
     - FFE gain beyond the band, correlation
   * - Model, tap 8 start (the design)
     - 27.30
     - 778
     - 3.7%
     - +0.55
   * - The same, DFE fed the sent symbols
     - 27.29
     - 780
     - 3.6%
     -
   * - The same, AGC held from the DD entry
     - 27.51
     - 590
     - 2.3%
     -
   * - The same, AGC and timing held
     - 27.54
     - 553
     - 2.3%
     -
   * - Float stream (no AGC, exact timing), tap 8 start
     - 27.57
     - 493
     - 1.4%
     - +0.48
   * - Float stream, fixed RRC at T/4 (4 symbols)
     - 29.63
     - 40
     - 0.2%
     - +0.07
   * - Model, RRC start taps
     - 29.33
     - 63
     - 0.9%
     - -0.04

The DFE does not start the bursts. Fed the sent symbols, it leaves the
bursts and the wrong decisions as they were. The timing loop does not
either. Its output does not correlate with the window error (0.00), and
holding it together with the AGC changes nothing over holding the AGC
alone. Holding the timing loop alone at the exact rate raised the windows
above 1.5 to 7.3% (27.09 dB), which we have not explained.

What rises in a burst is the FFE's gain beyond the signal band (0.93 in
bursts against 0.80 outside, correlation +0.55) with the tap energy
(0.90 against 0.85), so the FFE lets more of the out-of-band noise
through. The AGC loop adds to it (the AGC gain correlates at +0.46, and
holding it takes the windows above 1.5 from 3.7% to 2.3%). The carrier
phase and the FFE's rotation also follow the window error (+0.53 and
+0.55 in the model run, +0.29 and +0.31 on the float stream), which the
anchor being built for the rotation may reduce. With the taps started at
the matched filter, the FFE's gain beyond the band is 0.002 instead of
0.80 and no longer follows the error (correlation -0.04), and most of
the bursts and of the excess of wrong decisions go away. A fixed RRC
ahead of the FFE removes that noise before the taps see it, with the
same result (+0.07). About 60% of the burst onsets have a wrong decision
within 8 symbols before to 4 after, but the wrong decisions follow the
raised error rather than start it, as the DFE run shows.

Tracking runs with the change
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``bursts.py --sources model --init rrc`` runs the whole model channel
with the RRC start taps, measured over the 23,000 symbols from symbol
7,000.

.. list-table::
   :header-rows: 1
   :widths: 34 14 14 14 24

   * - Case
     - Tap 8 start
     - RRC start taps
     - Requirement
     - Settings
   * - 256-QAM, 30 dB, 5 Msym/s, seed 3
     - 27.30
     - 29.33
     - none
     - reset values
   * - The same, seed 1
     -
     - 29.54
     - none
     - reset values
   * - The same, seed 2
     - 24.03 (unlocked)
     - 23.97 (unlocked), 29.47 with ``--align-dd``
     - none
     - reset values
   * - 256-QAM, 35 dB, 5 Msym/s, seeds 3, 1 and 2
     - 31.23 (seed 3, 21,000 symbols)
     - 33.67, 34.13, 34.11
     - 34
     - reset values
   * - 256-QAM, 35 dB, 6.952 Msym/s, seed 3
     - 31.72
     - 33.80
     - 34
     - reset values
   * - 1024-QAM, 38 dB, 5 Msym/s, seeds 3, 1 and 2
     - 30.10 (budget)
     - 35.48, 29.98 and 30.02 (unlocked)
     - 37
     - CMA step 12
   * - The same, DD from symbol 12,000, over the 20,000 symbols from
       symbol 13,000
     -
     - 35.49, 36.07 and 30.01 (lost)
     - 37
     - CMA step 12

Seed 2 at 30 dB does not lock with either start, because the script
hands over to DD at a fixed symbol with the carrier wherever it is and
has no recovery controller to retry. With the carrier right at the DD
entry it reaches 29.47 dB.

1024-QAM
~~~~~~~~

A slicer error spread evenly over the decision cell reads 30.1 dB on
1024-QAM (24.1 dB on 256-QAM). The 1024-QAM rows of the budget, and the
runs without noise that stay near 30 dB, are therefore channels whose DD
phase never found the constellation, not channels that converge slowly.
``lms.py`` shows why when the carrier is right. The CMA state at the
reset CMA step is below 20 dB, and DD needs about 29 dB to start. With
the RRC start taps and the CMA step at 12 the CMA state is at 28.95 dB
and DD converges to 37.21 dB within 2,000 symbols.

With the carrier loop closed it is not yet reliable. Of three seeds of
``bursts.py --cases qam1024:38:5 --sources model --init rrc --eq-step
0x7000C98C``, seed 3 converged to 35.48 dB with 55 wrong decisions and
seeds 1 and 2 stayed at 29.98 and 30.02 dB, the reading of an unlocked
channel. In those runs the carrier loop frequency sits at -130 to
-190 Hz (a loop word of -1.1e5 to -1.6e5) although the signal has no
offset. The rotation anchor (``--anchor 1``, emulated as the
architecture states it) changed nothing. We then handed DD a right
carrier (``--align-dd`` turns the FFE taps to the sent symbols' phase at
the DD entry) on seed 1.

.. list-table::
   :header-rows: 1
   :widths: 50 16 16

   * - Seed 1, RRC start taps, CMA step 12, carrier right at the DD entry
     - MER
     - Wrong decisions
   * - Float stream, carrier loop running
     - 29.94
     - 22,912
   * - Float stream, carrier loop held at zero frequency
     - 37.20
     - 6
   * - Model stream, carrier held, AGC and timing loops running
     - 30.05
     - 21,854
   * - Model stream, carrier held, AGC held
     - 37.12
     - 4
   * - Model stream, carrier held, timing loop held
     - 36.21
     - 26

The equalizer converges on 1024-QAM once the other loops leave it alone.
With the carrier held, the sample-side loops decide it. ``bursts.py``
logs the CMA state at the DD entry when it aligns the carrier. With DD
from symbol 6,000 it is 26.3 to 27.3 dB on the float stream and 23.3 to
25.1 dB on the model stream (seeds 1 to 3), and every float run
converges (36.98 to 37.19 dB) while no model run does, although on seed
1 holding either the AGC or the timing loop is enough. Handing over
later helps. With DD from symbol 12,000 (10,000 CMA symbols in the
NARROW gear) and every loop running, without any help, the model channel
converged on seeds 1 and 3 and measured 36.07 and 35.49 dB over the
20,000 symbols from symbol 13,000. Seed 2 converged (36.53 dB over
symbols 13,000 to 20,000) and then lost the constellation again before
symbol 33,000, as the float stream does with the carrier loop running.
So on 1024-QAM two things remain, both outside the equalizer.

* The DD entry (the TRACK entry that the recovery controller sets) comes
  too early for 1024-QAM while the AGC and timing loops are still on
  their wide gears.
* The carrier loop in its TRACK gear can lose a 1024-QAM constellation
  that it was handed right. The case for the carrier owner is
  ``bursts.py --cases qam1024:38:5 --sources halfband --init rrc
  --align-dd --eq-step 0x7000C98C --seed 1``, which reads 29.94 dB, and
  37.20 dB with ``--hold-carrier``.

These are runs of one to three seeds, and we have not found either
mechanism.

At the reset DD steps the LMS misadjustment on 1024-QAM is -46.4 dB
against the bound, more than the equalizer's allocation of -50 dB. The
steps are not scaled with the constellation's power, which is four
times that of 256-QAM, so the same shifts give four times the
misadjustment. Two more shifts on both DD steps (FFE 10, DFE 10) bring
it to -49.1 dB (37.46 dB against a bound of 37.77 dB) in ``lms.py``. In
the model channel with DD from symbol 12,000 the same steps lost the
constellation on seed 1 (29.73 dB), where the reset steps held it, so
the smaller steps must wait until the carrier holds 1024-QAM.

Recommended change
~~~~~~~~~~~~~~~~~~

We recommend the changes below, in this order. The gains are from the
runs above, at 5 Msym/s and roll-off 0.15.

.. list-table::
   :header-rows: 1
   :widths: 24 36 40

   * - Change
     - Expected gain
     - Cost in RTL
   * - FFE start taps: after reset, ``reinit``, a parity error of the
       tap RAM or divergence, the FFE taps take an RRC matched filter
       (roll-off 0.15, 16 real taps, unit gain, tap 8 on the symbol
       centre) in place of tap 8 alone
     - 256-QAM in the model channel from 27.30 to 29.33 dB at 30 dB
       (wrong decisions from 778 to 63, noise 26) and from 31.23 dB to
       33.67 to 34.13 dB at 35 dB (three seeds, the present design on
       seed 3 alone). Bursts from 3.7% to 0.9% of
       the windows. 1024-QAM reaches 37.21 dB with the carrier right.
     - A generated constant table of 16 taps of 24 bits (imaginary parts
       zero) in ``sdm_eq``, selected where the reset value of tap 8 is
       selected today. No datapath change. The model, ``doc/datapath/eq.rst``
       and the unit tests of the reset taps change with it.
   * - CMA step by modulation: the CMA shift grows by a constant per
       modulation, 4 for 1024-QAM and 0 up to 256-QAM
     - Lets a 1024-QAM channel reach DD (CMA state 28.95 dB against
       21.19 dB)
     - A 3-bit constant by ``MOD`` and a 4-bit add on the CMA shift in
       ``sdm_eq_cma``. The 512-QAM value is not measured.
   * - Later DD entry on 1024-QAM: the recovery controller holds a
       1024-QAM channel in NARROW for a minimum number of symbols
       (10,000 in the runs above) before TRACK
     - Model channel converged on two seeds of three (36.07 and
       35.49 dB), none at the present entry
     - A per-modulation minimum NARROW dwell, a compare on the attempt
       timer that the controller already keeps, in ``sdm_recovery``. Not
       measured through the recovery controller.
   * - DD steps by modulation: both DD shifts grow by 2 for 1024-QAM,
       once the carrier holds 1024-QAM
     - Misadjustment from -46.4 to -49.1 dB on 1024-QAM
     - The same constant table and a 4-bit add on each DD shift in
       ``sdm_eq_update``.
   * - A fixed RRC at T/2 after the decimating halfband (roll-off 0.15,
       4 symbols either side), only if the start taps leave the bursts
       too frequent for the phase-hit detector
     - The same MER as the start taps in ``lms.py`` (34.73 dB at 35 dB,
       37.28 dB at 38 dB), and it takes the out-of-band noise away
       whatever the taps do (0.2% of the windows above 1.5 on the float
       stream with the T/4 variant)
     - 17 taps at T/2, 9 constant multiplies per component for each T/2
       sample, each split over two stages. A 17-entry line of 32 bits per
       channel (544 bits, 17,408 bits for 32 channels) in a context RAM,
       and 4 symbols more latency. The Gardner detector would see an RC
       pulse instead of an RRC one, so the timing loop gains need a new
       look if it is placed ahead of the detector.

We do not recommend a longer FFE. 24 taps recover 0.36 dB of bound at
35 dB, but the slow tap modes are those of the roll-off band, which a
longer FFE keeps (not measured), and with the start taps 16 taps already
leave the equalizer at -50.4 dB on 256-QAM.

The start taps suit roll-off 0.15. At roll-off 0.12 they cost 0.27 dB
on 256-QAM at 35 dB and 0.42 dB on 1024-QAM at 38 dB against matched
taps, and at 0.25 they cost nothing on 256-QAM. If channels at 0.12 must
meet the 1024-QAM target, a second table chosen by a per-channel field
costs 384 constant bits more.

With the start taps, 256-QAM at 35 dB meets 34 dB on two seeds of three
in the model channel at 5 Msym/s (34.13 and 34.11 dB) and misses it on
seed 3, by 0.33 dB at 5 Msym/s and 0.20 dB at 6.952 Msym/s. The budget with the start taps in the model
(``budget.py --cases qam256:35:5 --track 6000 --freeze 10000 --measure
10000 --start-taps rrc``) splits what is left. The first row is the
first table's, which was measured on an earlier state and over the
20,000 symbols from symbol 16,000, so the two rows differ in more than
the start taps.

.. list-table::
   :header-rows: 1
   :widths: 16 10 10 10 10 10 10 10 14

   * - FFE start
     - MER
     - Added
     - Carrier
     - Equalizer
     - Timing
     - AGC
     - Rest
     - Allocation
   * - Tap 8 (first table)
     - 31.28
     - -33.7
     - -45.6
     - below -60
     - -45.1
     - -38.1
     - -34.5
     - -42.5 in all
   * - RRC
     - 33.74
     - -39.7
     - -48.5
     - below -60
     - -51.8
     - -42.1
     - -43.1
     - -42.5 in all

The rest falls by 8.6 dB and now holds little more than the 16-tap bound
and the generator's floor (-45.2 and -49.1 dB, together -43.7 dB). The
AGC at -42.1 dB against its -50 dB is the largest term left, and with
the carrier and the rest it takes the added error to -39.7 dB. On
1024-QAM the DD entry and the carrier loop's TRACK gear come first (see
1024-QAM).

Phase anchor
~~~~~~~~~~~~

The FFE taps and the carrier loop share one rotation, and without the
phase anchor nothing restores it (``doc/datapath/eq.rst``, Tap updates).
We measured the anchor with ``tb_top_acq`` and the tap probe
(``SEED=1 dv/vsim tb_top_acq dv/eq/acq_probe.f build/tests/top_acq_probe
+esn0=35 +valid=20000 +agc_loop=4CEEE +profile=16430861 +trace
+poll=20000``), 256-QAM at 5 Msym/s with a 20 kHz offset, and with
``top_mer``.

.. list-table::
   :header-rows: 1
   :widths: 46 27 27

   * - Figure
     - Without the anchor
     - With the anchor (s = 14)
   * - Angle of tap 8 over about 28,000 jobs
     - drifts from 0 to 1.81 degrees
     - within 0.005 degrees
   * - ``LOOP_FREQ`` in TRACK, mean and rms
     - 20,009.7 Hz, 16.9 Hz
     - 20,008.6 Hz, 16.5 Hz
   * - MER over 20,030 valid records
     - 31.69 dB
     - 31.69 dB
   * - ``top_mer``, 256-QAM at 35 dB, 5 and 6.952 Msym/s
     - 31.61 and 31.60 dB
     - 31.60 and 31.60 dB
   * - ``top_mer``, 1024-QAM at 38 dB
     - no valid record
     - no valid record

The anchor removes the random walk of the common phase, but neither that
walk nor the loop frequency's wander limits the MER, which the sections
above trace to the FFE's start. The common phase with a strong echo has
not been measured.

AGC in TRACK with the start taps
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

We measured the AGC share again with the RRC start taps emulated, for the
reset value of ``AGC_TRACK`` (every loop on its age gear) and for fixed
TRACK shifts. ``track_gears.py`` sends the track on command at symbol
6,000, so the model's sample side takes the ``AGC_TRACK`` shifts from
where it lands, and it takes the share as above over the 20,000 symbols
from symbol 6,500. ``--start-taps rrc`` gives the FFE the start taps and
``--seeds`` runs each case on several noise and data seeds. The 1024-QAM
rows run with the CMA step at 12 and DD from symbol 12,000 (see
1024-QAM), measured over the 20,000 symbols from symbol 13,000, because
at the reset CMA step that channel does not lock. The shifts are given as
the fields of ``AGC_TRACK`` (DC, I/Q gain, I/Q phase, AGC), and figures
are in dB with one value per seed.

.. list-table::
   :header-rows: 1
   :widths: 18 22 18 18 10 14

   * - ``AGC_TRACK``
     - Case
     - MER
     - AGC share
     - Allocation
     - Options
   * - 0 (reset, age gear)
     - 256-QAM, 35 dB, 5 Msym/s, seeds 3, 1, 2, 4
     - 33.64, 33.96, 34.03, 33.97
     - -41.9, -45.3, -46.2, -44.0
     - -50
     - A
   * - 14, 14, 14, 14
     - 256-QAM, 35 dB, 5 Msym/s, seeds 3, 1
     - 33.09, 33.14
     - -39.1, -39.1
     - -50
     - A
   * - 16, 16, 16, 16
     - 256-QAM, 35 dB, 5 Msym/s, seeds 3, 1, 2, 4
     - 33.48, 34.10, 33.99, 34.00
     - -40.9, -46.3, -45.5, -44.3
     - -50
     - A
   * - 17, 17, 17, 17
     - 256-QAM, 35 dB, 5 Msym/s, seeds 2, 4
     - 33.86, 33.95
     - -44.0, -43.8
     - -50
     - A
   * - 18, 18, 18, 16
     - 256-QAM, 35 dB, 5 Msym/s, seeds 3, 1
     - 33.28, 34.03
     - -39.9, -45.3
     - -50
     - A
   * - 20, 20, 20, 18
     - 256-QAM, 35 dB, 5 Msym/s, seeds 3, 1
     - 33.19, 33.94
     - -39.5, -44.2
     - -50
     - A
   * - 20, 20, 20, 20
     - 256-QAM, 35 dB, 5 Msym/s, seeds 3, 1
     - 33.19, 33.93
     - -39.5, -44.1
     - -50
     - A
   * - 0 (reset, age gear)
     - 256-QAM, 35 dB, 6.952 Msym/s, seeds 3, 1, 2, 4
     - 33.77, 34.04, 34.12, 33.96
     - -42.3, -44.7, -46.6, -43.8
     - -50
     - A
   * - 16, 16, 16, 16
     - 256-QAM, 35 dB, 6.952 Msym/s, seeds 3, 1, 2, 4
     - 33.79, 34.26, 34.18, 34.17
     - -42.4, -48.3, -47.7, -46.3
     - -50
     - A
   * - 17, 17, 17, 17
     - 256-QAM, 35 dB, 6.952 Msym/s, seeds 2, 4
     - 34.11, 34.17
     - -46.4, -46.3
     - -50
     - A
   * - 0 (reset, age gear)
     - 256-QAM, 35 dB, 1 Msym/s, seed 3
     - 32.87
     - -38.1
     - -50
     - A
   * - 16, 16, 16, 16
     - 256-QAM, 35 dB, 1 Msym/s, seed 3
     - 32.69
     - -37.5
     - -50
     - A
   * - 0 (reset, age gear)
     - 1024-QAM, 38 dB, 5 Msym/s, seeds 3, 1
     - 35.47, 36.02
     - -40.9, -43.5
     - -53
     - B
   * - 16, 16, 16, 16
     - 1024-QAM, 38 dB, 5 Msym/s, seeds 3, 1
     - 35.44, 35.97
     - -40.8, -43.2
     - -53
     - B

Options A are ``track_gears.py --start-taps rrc --track 6000 --freeze
6500 --measure 20000 --sources agc`` with the case, seeds and shifts of
the row (``gear`` for the reset value). Options B add ``--eq-step
0x7000C98C`` and take ``--track 12000 --freeze 13000``. The requirement
is 34 dB on 256-QAM and 37 dB on 1024-QAM.

No setting meets the allocation, and we keep the reset value of 0. The
mean share over the four seeds is -44.0 dB with the age gear and
-43.7 dB with 16 in every field at 5 Msym/s, and -44.1 and -45.5 dB at
6.952 Msym/s. Every other fixed setting is worse than the gear on every
seed it ran. A setting that keeps the loops narrower than the gear at
the TRACK entry (18 and 20) freezes the error that the estimates had
there, and 14 stays wider than the gear. A fixed 16 helps at 6.952
Msym/s because a channel there has fewer samples per symbol, so the
gear is still at 14 to 16 over the window, and at 5 Msym/s it is
already at 15 to 17. ``AGC_TRACK`` serves every channel, and at lower
rates the gear reaches 17 and 18 within the window, so a fixed 16 widens
those loops. At 1 Msym/s it is 0.6 dB worse than the gear. At the reset value 256-QAM at 35 dB reads 33.64 to
34.12 dB against 34 dB. Three of the eight runs meet it, and the others
miss by 0.03 to 0.36 dB. The 1024-QAM channel locks on
both seeds with the later DD entry. Its AGC share is 10 to 12 dB above
its allocation, and its MER (35.47 and 36.02 dB) misses 37 dB.

Holding the loops one at a time (``--sources agc,agc_dc,agc_iq,agc_gain``,
gear only, seeds 3 and 1) shows where the share comes from. The AGC loop
itself is below -57 dB in every case. The rest is shared about evenly by
the DC loop and the two I/Q loops.

.. list-table::
   :header-rows: 1
   :widths: 30 10 15 15 15 15

   * - Case (age gear)
     - Seed
     - All held
     - DC held
     - I/Q held
     - AGC held
   * - 256-QAM, 35 dB, 5 Msym/s
     - 3
     - -41.9
     - -45.2
     - -44.6
     - -65.1
   * - 256-QAM, 35 dB, 5 Msym/s
     - 1
     - -45.3
     - -49.2
     - -48.3
     - -57.4
   * - 256-QAM, 35 dB, 6.952 Msym/s
     - 3
     - -42.3
     - -45.3
     - -45.3
     - below -60
   * - 256-QAM, 35 dB, 6.952 Msym/s
     - 1
     - -44.7
     - -48.5
     - -46.9
     - below -60

The cases carry no DC and no I/Q error, so the DC and I/Q shares are the
noise of blind estimates of zero. The DC estimate over N symbols has an
error power of about 1/N of the signal, and the I/Q shares measured
about the same, so over the requirement's window (about 6,500 to 26,500
symbols after reset) neither loop can reach -50 dB with any shift. Later
they do. Over the 20,000 symbols from symbol 46,500 (``--freeze 46500``,
seed 3, 5 Msym/s) the age gear gives an AGC share of -51.0 dB and a MER
of 34.25 dB, where the same run reads -41.9 and 33.64 dB over the
window. The age gear already narrows each loop as the age grows, and
``AGC_LOOP.GEAR`` plays no part in the window at 5 Msym/s and above,
because the DC and I/Q loops reach their top shift of 18 only after 2^17
samples (about 47,000 symbols at 5 Msym/s). At 1 Msym/s they reach it
after about 9,400 symbols, but a gear of 7 (``--agc-loop 0x7CEEE``) left
the share there at -38.2 dB. We have not split the share at 1 Msym/s. A
DC error reaches the slicer with the matched filter's gain at zero
frequency, which grows with the samples per symbol, and that may be why
the share is larger there.

Held at their ideal state, the loops would take seed 3 at 5 Msym/s from
33.64 to about 34.3 dB (from the shares above, not measured as a run).
Meeting the allocation within the window therefore needs a change
outside ``AGC_TRACK``, for example a way to hold the DC and I/Q loops
where software knows that the channel has no such error, which we have
not measured.

The burst with TRACK shifts
^^^^^^^^^^^^^^^^^^^^^^^^^^^

The loop state cannot step when the shifts change. In the model
(``agc.py``) and in ``sdm_agc`` every loop keeps its estimate in the
units of the correction (``dc_i``, ``dc_q``, ``iq_phase``, ``iq_gain``,
``gain``), and the shift scales only the step added to it, so a TRACK
entry that moves a loop from its geared shift to a fixed one changes its
bandwidth and nothing else.

In the model channel the TRACK shifts add wrong decisions only with the
tap 8 start. ``bursts.py --cases qam256:35:5 --sources model --symbols
28000 --track 6000 --agc-track <value>`` (with ``--init rrc`` for the
RRC rows) over the 21,000 symbols from symbol 7,000, seed 3, gives the
figures below. The densest column is the largest number of wrong
decisions in any 16 symbols.

.. list-table::
   :header-rows: 1
   :widths: 20 14 12 12 14 14

   * - ``AGC_TRACK``
     - FFE start
     - MER
     - Wrong decisions
     - Densest
     - Windows above 1.5
   * - 0
     - tap 8
     - 31.23
     - 19
     - 3
     - 8.2%
   * - 0x10101010
     - tap 8
     - 30.91
     - 67
     - 6
     - 8.1%
   * - 0x12121212
     - tap 8
     - 30.88
     - 41
     - 5
     - 7.8%
   * - 0x10000000 (AGC loop alone)
     - tap 8
     - 31.08
     - 40
     - 5
     - 8.6%
   * - 0x00101010 (DC and I/Q alone)
     - tap 8
     - 30.92
     - 58
     - 6
     - 8.1%
   * - 0
     - RRC
     - 33.68
     - 0
     - 0
     - 0.9%
   * - 0x10101010
     - RRC
     - 33.51
     - 0
     - 0
     - 0.6%
   * - 0x12121212
     - RRC
     - 33.31
     - 0
     - 0
     - 0.5%

With the tap 8 start every TRACK setting we tried gave two to three times
as many wrong decisions as the reset value and denser runs of them, whether
the AGC loop or the DC and I/Q loops took the shift, while the share of
raised windows stayed at 8%. So the shifts do not start bursts. They
make the bursts of the wandering FFE worse, and a slower loop does so as
well as a faster one. We have not found which path carries it. With the
start taps no setting gives a wrong decision at 35 dB, and the windows
are near the Gaussian share. The figures are from one seed. The
``toprec_diverge`` and ``toprec_backpressure`` runs with shifts of 16 and
18 were made with the tap 8 start. Both benches share their seed and
first acquisition, the notes above give one channel and record for
both, and the first fault comes only after 1,000 valid records in a row,
so the burst was probably in the first tracking period, before either
fault. They have not been run again, and whether the start taps remove
the burst there must be checked once the RTL has them.

At the recommended value of 0 no AGC loop takes a TRACK shift. With the
start taps the model channel at that value leaves no burst of wrong
decisions after the TRACK entry, measured by ``bursts.py --cases
qam256:30:5,qam256:35:5 --sources model --symbols 28000 --track 6000
--init rrc --dense-check`` over the 21,000 symbols from symbol 7,000.
The check fails a run when any 16 symbols hold as many wrong decisions
as the noise would give there with a chance below 1% over the run (4 at
30 dB, 1 at 35 dB).

.. list-table::
   :header-rows: 1
   :widths: 26 10 12 18 18 16

   * - Case
     - Seed
     - MER
     - Wrong decisions
     - Noise alone
     - Densest
   * - 256-QAM, 30 dB, 5 Msym/s
     - 3
     - 29.35
     - 47
     - 24
     - 2
   * - 256-QAM, 30 dB, 5 Msym/s
     - 1
     - 29.56
     - 43
     - 24
     - 2
   * - 256-QAM, 35 dB, 5 Msym/s
     - 3
     - 33.68
     - 0
     - 0
     - 0
   * - 256-QAM, 35 dB, 5 Msym/s
     - 1
     - 34.12
     - 0
     - 0
     - 0

The wrong decisions at 30 dB are still about twice what the noise
explains, as in the tracking runs above, but they come singly or in
pairs. ``budget_track_bursts`` (long) runs this check on seed 3, and
``budget_agc_track`` (an expected failure) fails while the AGC share of
256-QAM at 35 dB at the reset value is above -50 dB.
