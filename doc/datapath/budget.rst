Tracking MER budget
-------------------

The requirement is a tracking MER within 1 dB of the input Es/N0, at
35 dB for 256-QAM and at 38 dB for 1024-QAM, over 20,000 symbols after
lock. Everything the implementation adds must then stay under -40.9 dB
of the signal power on 256-QAM and -43.9 dB on 1024-QAM. The architecture
splits this into the shares below, each measured alone with the other
terms held ideal.

.. list-table::
   :header-rows: 1
   :widths: 52 24 24

   * - Term
     - 256-QAM at 35 dB
     - 1024-QAM at 38 dB
   * - Fixed filters, interpolation and fixed point of the sample path
     - -52 dB
     - -52 dB
   * - DC, I/Q and gain loops in TRACK
     - -50 dB
     - -53 dB
   * - Timing loop jitter in lock
     - -50 dB
     - -53 dB
   * - Carrier loop jitter in TRACK, phase quantization included
     - -50 dB
     - -53 dB
   * - Equalizer misadjustment and tap quantization
     - -47 dB
     - -50 dB
   * - Total
     - -42.5 dB
     - -45.0 dB

Method
~~~~~~

``dv/budget/budget.py`` runs the model's sample path and symbol path on
one generated case per row, at the register reset values. The script
schedules the gears in place of the recovery controller: CMA in the ACQ
gear from symbol 0, CMA in the NARROW gear from symbol ``--track`` less
4,000, and DD in the TRACK gear from symbol ``--track``, where it also
sends the track on command, so the sample side takes its TRACK gears
where the command lands. In TRACK the equalizer follows the phases of
``EQ_PHASE`` at its reset value. On 1024-QAM these are a gated phase for
2,000 symbols, full DD steps for 6,000 symbols and the fine phase after
them, and the other modulations take full DD steps throughout. The cases
have 50 ppm of timing drift, roll-off 0.15, no carrier offset and seed 3. The MER is taken over the
``--measure`` symbols from symbol ``--freeze``.

A loop is held ideal from symbol ``--freeze`` on, with the same input and
noise, as follows:

* Carrier: the loop is frozen at zero frequency, which is exact for these
  cases, and at the phase it had at the freeze. The rotator still
  quantizes the phase.
* Equalizer: the taps are set to their average over the previous 4,000
  symbols and frozen.
* Timing: the loop output is fixed at the value that matches the drift.
* AGC: the DC and I/Q corrections take their ideal values (the cases
  carry neither error) and the gain its average.

With ``--hold others`` a term is the error power that its loop adds while
the other three are held, which is the architecture's definition. With
``--hold one`` (the default) a term is the
error power that disappears when its loop alone is held. The rest is what
is left with all four held, less the channel noise. The sample path is
also compared with the float twin at the model's own interpolation
phases, both with the AGC age gear off, because the twin has none, and
the test fails if that error is above -60 dB or if the ``MER`` register
reads more than 0.25 dB from the measured MER.

Noise and the generator
~~~~~~~~~~~~~~~~~~~~~~~

``gen_case.py`` makes a signal of unit power per sample at 14 Msample/s
and adds complex noise of variance (Fs / Rs) / (Es/N0), so a matched
filter sees exactly the programmed Es/N0. ``frontend.py`` checks this
with an ideal RRC matched filter at the exact symbol instants, and the
noise it passes is within 0.03 dB of the programmed value at 30, 35 and
38 dB with 0 and 50 ppm of drift (``budget_frontend`` fails beyond 0.1
dB). Without noise the same filter reads 49.1 dB, because the generator
cuts the pulse at 16 symbols either side. This floor is in every figure
measured on generated signals. It costs 0.17 dB of the 1 dB margin at
35 dB and 0.32 dB at 38 dB. In the final budget it is part of the rest.

An echo, where a row names one, is added as a delayed copy of the signal
ahead of the noise, so the Es/N0 is that of the main path.

Findings
~~~~~~~~

These are the results of earlier states of the design that still hold.
The tables they came from were measured on states that no longer exist
and have been dropped.

Front end and fixed point
^^^^^^^^^^^^^^^^^^^^^^^^^

* The sample path's fixed point is below -75 dB against the float twin,
  and the ``MER`` register is within 0.05 dB of the measured MER.
* The cubic Farrow is below -60 dB against an exact interpolator, and
  the rate-plan filter and decimating halfband cost nothing that a
  5,000-symbol least-squares fit can resolve (below -55 dB at 35 and
  38 dB).
* The best 16-tap FFE fitted to the sent symbols leaves -45.2 dB on
  256-QAM at 35 dB and -46.4 dB on 1024-QAM at 38 dB, and with the
  16-tap DFE -55.2 dB and below -55 dB. A 24-tap FFE reaches the matched
  filter, so the 16 taps cost 0.2 to 0.55 dB. We did not lengthen the
  FFE, because the slow tap modes are those of the roll-off band, which a
  longer FFE keeps.

FFE start taps
^^^^^^^^^^^^^^

With the FFE started from tap 8 alone, the equalizer had to learn the
matched filter from the decisions. Beyond the roll-off band the LMS
update sees only noise, so those modes converged over tens of thousands
of symbols, and while they wandered the FFE let the out-of-band noise
through in bursts (3.7% of 32-symbol windows above 1.5 times the mean
error on 256-QAM at 30 dB, against 0.6% for Gaussian errors). The DFE and
the timing loop did not start the bursts. The FFE's gain beyond the band
correlated with the window error at +0.55, and the AGC added to it.

The RRC start taps (roll-off 0.15) remove this. In the model channel
256-QAM at 30 dB went from 27.30 to 29.33 dB with 63 wrong decisions
where 778 had been (26 explained by the noise), the raised windows fell
to 0.9%, and at 35 dB the MER rose from 31.23 dB to 33.67 to 34.13 dB
over three seeds. At roll-off 0.12 the start taps cost 0.27 dB on
256-QAM at 35 dB and 0.42 dB on 1024-QAM at 38 dB against matched taps,
and at 0.25 they cost nothing on 256-QAM. A second table chosen by a
per-channel field would cost 384 constant bits more.

1024-QAM
^^^^^^^^

* DD converges on 1024-QAM only when the CMA state reaches about 29 dB,
  and diverges at 26 dB or worse. At the reset CMA step of 256-QAM the
  CMA state stays below 20 dB, which is why the CMA step now grows with
  the constellation's energy.
* Handed a right carrier, the model channel converged once the AGC or the
  timing loop was held, and with every loop running it converged on two
  seeds of three only when DD started after 10,000 CMA symbols in the
  NARROW gear. The carrier loop in its TRACK gear also lost a 1024-QAM
  constellation that it was handed right, on the float stream with no
  other loop (``bursts.py --cases qam1024:38:5 --sources halfband --init
  rrc --align-dd --seed 1``, 29.94 dB, and 37.20 dB with
  ``--hold-carrier``).
* Started at the least-squares taps, LMS at the former DD steps left
  -46.4 dB of misadjustment on 1024-QAM against -51.6 dB on 256-QAM,
  because the steps were not scaled with the constellation. Two more
  shifts on both DD steps brought it to -49.1 dB in ``lms.py``.

AGC loops in TRACK
^^^^^^^^^^^^^^^^^^

* The DC and I/Q loops estimate errors that these cases do not have, so
  their share is the noise of a blind estimate, about 1/N of the signal
  after N symbols. Over the requirement's window (symbols 6,500 to
  26,500) that is -42 to -46 dB on 256-QAM at 35 dB, and only after
  about 46,500 symbols does the age gear bring it to -51 dB. The AGC gain
  loop itself is below -57 dB, and the DC and I/Q loops share the rest
  about evenly.
* No fixed ``AGC_TRACK`` shift does better than the age gear over the
  window. A narrower shift freezes the error that the estimates had at
  TRACK entry, and a wider one keeps the loop noise. The reset value of 0
  therefore keeps every loop on its age gear. Meeting -50 dB within the
  window needs a way to hold the DC and I/Q loops on channels known to be
  free of such errors, which has not been measured.
* With the tap 8 start, TRACK shifts made the FFE's bursts worse. With
  the start taps no setting gave a wrong decision at 35 dB, and at 30 dB
  the wrong decisions come singly or in pairs (``budget_track_bursts``).

Timing and carrier loops
^^^^^^^^^^^^^^^^^^^^^^^^

* The timing loop at its lock gear (``KP_TRACK`` 1, ``KI_TRACK`` 2) was
  measured at -49.4 to -51.7 dB at 5 Msym/s and -56.3 dB at 6.952
  Msym/s on 256-QAM, and -53.5 dB on 1024-QAM. A share taken as the
  difference of two error powers varies by about 2 dB between runs.
* The carrier loop's TRACK gains of the reset profile (Kp shift 4, Ki
  shift 11) replaced 3 and 9, which had given -42.5 dB on 256-QAM.

Recommended change
~~~~~~~~~~~~~~~~~~

The budget notes proposed the changes below to the equalizer and the
recovery controller, in this order.

.. list-table::
   :header-rows: 1
   :widths: 34 26 40

   * - Change
     - Expected gain
     - State
   * - FFE start taps from an RRC matched filter (roll-off 0.15, 16 real
       taps, tap 8 on the symbol centre) after reset, reinit, tap parity
       or divergence
     - 256-QAM at 35 dB from 31.23 dB to 33.67 to 34.13 dB in the model
       channel
     - Built. ``EQ_ANCHOR.SPIKE`` selects tap 8 alone instead.
   * - CMA step by modulation, 4 shifts more for 1024-QAM
     - A 1024-QAM CMA state of 28.95 dB instead of 21.19 dB
     - Built, as a growth that follows the constellation's energy.
   * - Later DD entry on 1024-QAM
     - Convergence on two seeds of three, none at the earlier entry
     - Not built as such. The gated phase of ``EQ_PHASE`` (FFE updated
       only where the DD and blind errors agree) serves the same purpose,
       and it is on by default for 1024-QAM only.
   * - DD steps by modulation, 2 shifts more for 1024-QAM
     - Misadjustment from -46.4 to -49.1 dB
     - Built as the DD defaults that the ``EQ_STEP`` reset value
       selects (both DD fields 0), and the fine phase of ``EQ_PHASE``.
   * - A fixed RRC at T/2 after the decimating halfband, only if the start
       taps leave bursts
     - The out-of-band noise removed whatever the taps do
     - Not built, since the start taps leave 0.9% of raised windows.

Common phase and loop frequency
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The FFE taps and the carrier loop share one rotation, and the phase
anchor turns the FFE towards the nearest axis of its reference tap so
that the rotation settles in the carrier loop. ``dv/budget/common_phase.py``
runs the whole model channel (``channel.py``) from reset to TRACK with
every per-channel word at its recommended value and the global words at
their reset values, so the anchor is as built. It logs the angle of FFE
tap 8 and ``LOOP_FREQ`` on every job of the first TRACK period, leaving
out the first 500 jobs. The signal is 5 Msym/s with no carrier offset,
50 ppm of drift and seed 3, over 20,000 symbols.

The run is ``budget_common_phase`` (xfail). Angles are those of tap 8
from its nearest axis, the common phase is the unwrapped angle of tap 8,
and the jobs are those measured before the channel left TRACK or the
run ended.

.. list-table::
   :header-rows: 1
   :widths: 16 12 10 8 8 14 14 18

   * - Case
     - Echo
     - TRACK entry
     - Jobs
     - MER dB
     - Tap 8, mean and worst deg
     - Common phase, rms and span deg
     - ``LOOP_FREQ``, mean and rms Hz
   * - 256-QAM, no noise
     - none
     - 7,167
     - 12,336
     - 40.31
     - 0.000, 0.012
     - 0.003, 0.024
     - -19.9, 28.0
   * - 256-QAM, 35 dB
     - none
     - 7,167
     - 12,336
     - 33.71
     - -0.001, 0.031
     - 0.006, 0.055
     - -21.1, 29.8
   * - 256-QAM, no noise
     - 0.3 at T/2
     - 7,167
     - 1,548
     - 23.38
     - -0.024, 0.177
     - 0.043, 0.288
     - -153.9, 21.1
   * - 256-QAM, 35 dB
     - 0.3 at T/2
     - 7,167
     - 44
     - 21.34
     - -0.078, 0.144
     - 0.036, 0.127
     - -197.2, 2.7
   * - 256-QAM, no noise
     - 0.3 at 2T
     - 7,167
     - 1,548
     - 23.34
     - -0.019, 0.177
     - 0.041, 0.265
     - -131.0, 26.2
   * - 256-QAM, 35 dB
     - 0.3 at 2T
     - 7,167
     - 40
     - 21.62
     - +0.003, 0.071
     - 0.032, 0.117
     - -205.1, 1.8
   * - 1024-QAM, no noise
     - none
     - 8,191
     - 11,312
     - 38.46
     - +0.024, 0.671
     - 0.083, 0.808
     - +7.3, 10.3
   * - 1024-QAM, 38 dB
     - none
     - 8,191
     - 11,312
     - 35.32
     - 0.000, 0.357
     - 0.062, 0.630
     - +6.4, 8.5
   * - 1024-QAM, no noise
     - 0.3 at T/2
     - 9,215
     - 255
     - 29.23
     - +0.222, 0.695
     - 0.216, 0.814
     - +96.2, 2.2
   * - 1024-QAM, 38 dB
     - 0.3 at T/2
     - 9,215
     - 1,323
     - 29.41
     - +0.554, 1.737
     - 0.478, 1.949
     - +59.3, 7.1

Without an echo both modulations stay in TRACK to the end of the run.
1024-QAM now keeps TRACK too, with tap 8 within 0.03 degrees of its
axis on average and the loop frequency 6 to 7 Hz from the true offset
of zero, at 38.46 dB without noise and 35.32 dB at 38 dB. It used to
leave TRACK on ``LOSS_OF_LOCK`` within the gated phase at about 29 dB,
with tap 8 half a degree off its axis. The loss went away with the
weaker 1024-QAM leakage (m_l = 4) and the anchor turn of taps 7 to 9,
with the FFE still started from the matched filter. The whole channel's
35.32 dB at 38 dB is now close to the 35.62 dB of the final budget
below, whose runs load the carrier loop's centre at exactly zero. Every
case with a 0.3 echo at T/2 or 2T present from the start still leaves
TRACK on ``LOSS_OF_LOCK``, 256-QAM at 21 to 24 dB of MER with the loop
frequency 130 to 210 Hz from zero, and 1024-QAM at about 29 dB. With an
echo at 2T 1024-QAM leaves on the first TRACK job, so these two cases
are not in the table. These cases were not run on the RTL. The
top-level comparisons at the recommended ``SETTLE`` and ``DWELL``
(``topmodel_spacing_recommended``, ``topmodel_level_step_recommended``,
``topmodel_track_cpd``) agree bit for bit with the model, so the RTL is
expected to behave the same.

Final budget
~~~~~~~~~~~~

Each loop's term is measured by ``budget.py --hold others`` with the
other three loops held ideal, and the sample path's own terms by the
float comparisons named in the last column. The run is ``budget.py
--cases qam256:35:5,qam1024:38:5 --track 6000 --freeze 10000 --measure
20000 --hold others`` (``budget_hold_others``, long), so the terms are
taken over the 20,000 symbols from symbol 10,000, 4,000 symbols after
the DD entry. Figures are error powers relative to the signal, in dB.
A loop marked "no added error" gives no more error running than held,
which the script prints as below -60. The Farrow row is the difference between the
best least-squares FFE and DFE fits behind the cubic and behind an exact
interpolator, in float at 0 and 50 ppm of drift.

.. list-table::
   :header-rows: 1
   :widths: 30 10 10 10 10 30

   * - Term
     - 256-QAM, 35 dB
     - Allocation
     - 1024-QAM, 38 dB
     - Allocation
     - Measured by
   * - Sample-path fixed point against the float twin
     - -75.3
     - -52
     - -76.8
     - -52
     - ``budget_hold_others`` (and ``budget_short`` in CI)
   * - Cubic Farrow against an exact interpolator, both before the
       design's decimating halfband
     - below -60
     - -52
     - below -60
     - -52
     - ``budget_frontend``
   * - DC, I/Q and gain loops in TRACK
     - -48.0
     - -50
     - -42.1
     - -53
     - ``budget_hold_others``
   * - Timing loop jitter in lock
     - -42.8
     - -50
     - -41.8
     - -53
     - ``budget_hold_others``
   * - Carrier loop jitter in TRACK
     - no added error
     - -50
     - -57.1
     - -53
     - ``budget_hold_others``
   * - Equalizer misadjustment
     - no added error
     - -47
     - no added error
     - -50
     - ``budget_hold_others``
   * - Rest, with all four loops held
     - -39.4
     -
     - -41.4
     -
     - ``budget_hold_others``, split by ``budget_rest``
   * - Total added to the channel noise
     - -40.1
     - -42.5
     - -39.4
     - -45.0
     - ``budget_hold_others``
   * - MER
     - 33.84 dB
     - 34
     - 35.62 dB
     - 37
     - ``budget_hold_others``

Neither case meets the requirement. 256-QAM misses 34 dB by 0.16 dB and
1024-QAM misses 37 dB by 1.38 dB. The timing loop is the largest loop
term on both, and on 1024-QAM the AGC term is as large. Note that with the other three
loops held the terms do not add up to the total, and on 256-QAM the
timing term and the rest together exceed it. The timing term is taken
with the equalizer held, so it also counts timing wander that a running
equalizer follows, and the rest holds errors that the running loops
remove. Held alone instead (``--hold one`` in ``budget_short``, over
4,000 symbols), the timing loop removes only -56.3 dB on 256-QAM at
6.952 Msym/s and -57.1 dB on 1024-QAM.

The rest is split by ``dv/budget/rest.py`` (``budget_rest``, long). It
repeats the budget's run with all four loops held, which reproduces the
rest of the table to 0.1 dB, and compares the slicer input over the same
symbols with a float copy of the held chain, with the same copy given
its best complex gain, and with the best fixed FFE and DFE of the
design's lengths fitted to the decisions by least squares.

.. list-table::
   :header-rows: 1
   :widths: 46 18 18 18

   * - Part of the rest
     - 256-QAM, 35 dB
     - 1024-QAM, 38 dB
     - Owner
   * - Symbol-side arithmetic against the float copy
     - below -60
     - below -60
     - equalizer, rotator
   * - Gain and phase of the held chain (best complex gain)
     - -41.0 (+0.027 dB, +0.48 deg)
     - -47.6 (+0.034 dB, +0.09 deg)
     - AGC
   * - Held average taps against the best fixed taps
     - -45.8
     - -43.2
     - equalizer
   * - Best fixed 16-tap FFE and DFE, less the channel noise
     - -52.1
     - -52.0
     - FFE length, generator
   * - Rest
     - -39.4
     - -41.4
     -

Apart from the arithmetic row, the parts are differences of error powers
on the same symbols, so they add up to the rest. We read them as follows.

* The gain and phase part belongs to the AGC. Averaged over the symbols
  before the freeze, the I/Q correction stands 0.71% and -0.65 degrees
  from identity on 256-QAM (0.57% and -0.39 degrees on 1024-QAM). The
  cases carry no I/Q error, so this is the noise of its blind estimate. The FFE and the carrier loop absorb the common gain and
  rotation of that error while they run. The budget then holds the I/Q
  correction at its ideal value, so the averaged taps and the carrier
  phase keep a correction for an error that is gone. With every AGC loop
  held at its average state instead (``budget_rest_agc_average``, long) this
  part falls to -51.6 and -53.7 dB, and the image of the I/Q error moves
  into the fixed-equalizer bound, which rises to -41.1 and -43.0 dB.
  Either way the error is the AGC's, and the ``--hold others`` AGC term
  does not count it.
* The held taps are the average of the 4,000 symbols before the freeze,
  which starts at the DD entry on 256-QAM and in the gated phase on
  1024-QAM. They are still converging. With the freeze at symbol 16,000
  (``budget_rest_late``, long) this part falls to -47.6 dB on 256-QAM
  and -46.7 dB on 1024-QAM. This is equalizer misadjustment that the
  equalizer term does not count, because that term compares the running
  equalizer with the same averaged taps.
* The fixed-equalizer bound holds the generator's truncated pulse and
  the FFE length. An FFE with 8 more T/2 taps removes -51.8 dB of it on
  256-QAM and -53.4 dB on 1024-QAM.

So there is no unexplained remainder left in the rest. The rest is the
AGC's I/Q estimate, the equalizer's convergence and the FFE length, and
the first two belong to terms whose ``--hold others`` figures leave them
out.
