AGC
---

The AGC (``sdm_agc``) is the first unit of the sample pipeline. It takes
one sample job per cycle at most and returns every job, in order, exactly
11 cycles later (``AGC_LATENCY``) with a 16-bit sample on the common grid. Three corrections
are applied in series to the 12-bit ingest sample:

* DC removal, one estimate per axis.
* I/Q imbalance correction by a 2x2 real matrix. I passes unchanged, and Q
  has a multiple of I removed (phase) and is then scaled (gain).
* A common gain that brings the mean output power to the target of the
  channel's modulation.

Four first-order loops keep the estimates: DC, I/Q gain, I/Q phase and
AGC. Each loop has its step as a right shift k taken from the global
``AGC_LOOP`` register, so its step is 2^-k in the normalized units below.
The I/Q and AGC loops take their errors from the output sample. Once the
AGC has settled the power there is near the target, and their speed no
longer depends on the input level. Every loop freezes on a sample marked LOS and on a repeat job.

Each loop's shift also follows the channel's age, the number of samples
that have updated its loops since the last reinit. Once the age passes
2^k for a loop of shift k, the shift grows with the bit length of the
age, up to ``GEAR`` steps beyond k. The loops therefore acquire at the
programmed speed and then average over a window that doubles with every
doubling of the age, which is close to the best a blind estimate of a
constant can do. Their noise in tracking falls by 3 dB per step.

The AGC also watches the level itself. A level-step detector compares the
output power of each block of 16 symbols with the target, and a channel
whose power stays outside a programmed ratio for a programmed number of
blocks in a row is given its acquisition shifts and its age gear back at
once. The step travels in-band to the symbol side, where the recovery
controller re-acquires (see Level step).

The per-channel state is one word of RAM 0, a 1R1W context RAM behind
``sdm_ram_1r1w`` (32 words of 233 bits plus parity). It is read 1 cycle
after the job enters and written 20 cycles after, so a channel's jobs must
be at least 20 cycles apart, which is the sample scheduler's spacing. An
assertion checks that no job reads while a job of its channel is between
its read and its write.

Ports
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 8 14 60

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``i_clk``
     - in
     - 1
     - Clock.
   * - ``i_rst_n``
     - in
     - 1
     - Synchronous reset, active low. Clears the valid pipeline and the
       parity injection acknowledge. RAM contents are not reset.
   * - ``i_valid``
     - in
     - 1
     - ``i_job`` holds a job in this cycle.
   * - ``i_job``
     - in
     - ``sample_job_t``
     - The job. Its word holds the ingest sample and the ``gap`` and
       ``los`` flags, and is zero on a repeat job.
   * - ``i_mod``
     - in
     - ``mod_e``
     - Modulation of the job's channel, from the active configuration,
       valid with ``i_valid``.
   * - ``i_agc_loop``
     - in
     - 19
     - ``AGC_LOOP`` bits 18:0. Sampled 1 cycle after the job enters.
   * - ``i_agc_track``
     - in
     - 20
     - ``AGC_TRACK`` fields, dc in bits 4:0, gain 9:5, phase 14:10 and agc
       19:15. Sampled 1 cycle after the job enters.
   * - ``i_level_step``
     - in
     - 20
     - ``LEVEL_STEP`` bits 19:0. Sampled 1 cycle after the job enters.
   * - ``i_inject_arm``
     - in
     - 1
     - ``PARITY_INJECT.ARM`` is set and ``PARITY_INJECT.RAM`` is 0.
   * - ``i_inject_ch``
     - in
     - 5
     - ``PARITY_INJECT.CH``.
   * - ``o_inject_done``
     - out
     - 1
     - Pulses 1 cycle after a write that stored inverted parity, so that
       the register block can clear ARM.
   * - ``o_valid``
     - out
     - 1
     - ``o_flow`` holds a job, 11 cycles after ``i_valid``.
   * - ``o_flow``
     - out
     - ``sample_flow_t``
     - The job with its corrected sample.

Every field of ``o_flow`` except ``i``, ``q``, ``sparity`` and ``step`` is
copied from the job (``los`` and ``gap`` from its word). ``sparity`` is set
when the job's read found bad parity and the job is not marked reinit.
``step`` is set on the job that follows a detected level step.

Context word
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 14 12 18 18 38

   * - Field
     - Bits
     - Format
     - Reset value
     - Meaning
   * - ``gain``
     - 29:0
     - UQ7.23
     - g0 of the modulation
     - AGC gain g.
   * - ``iq_gain``
     - 57:30
     - UQ1.27
     - 2^27 (1.0)
     - Q gain correction c.
   * - ``iq_phase``
     - 85:58
     - Q0.28
     - 0
     - Phase correction p, the part of I removed from Q.
   * - ``dc_q``
     - 109:86
     - Q12.12
     - 0
     - Q DC estimate, in input LSBs.
   * - ``dc_i``
     - 133:110
     - Q12.12
     - 0
     - I DC estimate.
   * - ``age``
     - 153:134
     - unsigned
     - 0
     - Samples that have updated the loops, saturating at 2^20 - 1.
   * - ``quarter``
     - 159:154
     - unsigned
     - 0
     - T/4 interpolants of the channel in the present block, modulo 64.
   * - ``acc_up``
     - 181:160
     - signed
     - 0
     - Block sum of p_n - h_up.
   * - ``acc_down``
     - 203:182
     - signed
     - 0
     - Block sum of p_n - h_down.
   * - ``run``
     - 207:204
     - unsigned
     - 0
     - Blocks in a row outside the ratio while ``armed`` is set, or near
       the target while it is clear.
   * - ``armed``
     - 208
     - flag
     - 0
     - The detector has armed since the last reinit, LOS or step (see
       Level step).
   * - ``pending``
     - 209
     - flag
     - 0
     - A step was detected on the previous job.
   * - ``hold``
     - 210
     - flag
     - 0
     - The tracking bit is ignored until a job arrives without it.
   * - ``acc_mid``
     - 232:211
     - signed
     - 0
     - Block sum of p_n - T_n.

A job marked reinit uses the reset values in place of its read and ignores
the read parity. A job that is not marked reinit and reads bad parity also
uses the reset values, and sets ``sparity``. In both cases the job then
runs as usual and writes its updated state with good parity. Every job is
read and written, repeat jobs included, so a reinit or a parity error on a
repeat job takes effect. The write stores inverted parity when
``i_inject_arm`` is high and ``i_inject_ch`` equals the job's channel in
the write cycle.

Arithmetic
~~~~~~~~~~

The operators ``trunc``, ``rnd`` and ``sat`` are those of the number formats
section. ``clamp(x, a, b)`` limits x to the range a to b. All fields below
are integers in the LSBs of the format given. x_i and x_q are the 12-bit
ingest sample, and (dc_i, dc_q, p, c, g) the state after the reinit and
parity selection.

DC removal works in sixteenths of an input LSB. The result needs no
saturation.

::

   d_i = 16 x_i - trunc(dc_i, 8)                      17 bits
   d_q = 16 x_q - trunc(dc_q, 8)

The I/Q correction uses the top 16 bits of p and c.

::

   p16 = trunc(p, 12)                                 Q0.16, signed
   c16 = trunc(c, 12)                                 UQ1.15, unsigned
   u_q = sat(d_q - trunc(d_i * p16, 16), 17)
   v_q = trunc(u_q * c16, 15)                         18 bits

The gain uses the top 24 bits of g. With g = 1.0 a full-scale input
reaches full scale at the output. A channel starts from the reset gain
g0 of its modulation, sqrt(T / T_256) with T_256 the target of 256-QAM
(rounded to UQ7.23, 1.0 for 256-QAM). It takes an input of 417 LSB rms to
the target T below, which is 0.4 dB above the channelizer's nominal level
of 400 LSB rms. The Gardner detector and the CMA, which run on the AGC's
output from the first sample, scale with the signal power, so every
constellation must start near its target at the nominal level.

::

   g24 = trunc(g, 6)                                  UQ7.17
   y_i = sat(rnd(d_i * g24, 17), 16)
   y_q = sat(rnd(v_q * g24, 17), 16)

On a repeat job y_i and y_q are 0 and the state is written back
unchanged. ``o_flow.i`` and ``o_flow.q`` are y_i and y_q.

The loop errors are formed from y_i and y_q and normalized by 2^S, where
2^S is the power of two just below the target T. The results are Q4.12.

::

   s_ii = y_i * y_i
   s_qq = y_q * y_q
   e_agc   = sat(trunc((T - s_ii) - s_qq, S - 12), 16)
   e_gain  = sat(trunc(s_ii - s_qq, S - 12), 16)
   e_phase = sat(trunc(y_i * y_q, S - 12), 16)

The target T is the mean symbol energy of the constellation on the common
grid, in LSB^2 (mean of I^2 + Q^2 over the points, in odd level units,
times 2^18). An RRC-shaped signal has this mean power at any sampling
phase, so the FFE starts near unit gain.

.. list-table::
   :header-rows: 1
   :widths: 16 18 18 8 18 22

   * - Modulation
     - Mean energy (levels^2)
     - T (LSB^2)
     - S
     - Target RMS (LSB)
     - g0 (UQ7.23)
   * - QPSK
     - 2
     - 524288
     - 19
     - 724.1
     - 909872 (0.108)
   * - 16-QAM
     - 10
     - 2621440
     - 21
     - 1619.1
     - 2034536 (0.243)
   * - 32-QAM
     - 20
     - 5242880
     - 22
     - 2289.7
     - 2877269 (0.343)
   * - 64-QAM
     - 42
     - 11010048
     - 23
     - 3318.1
     - 4169559 (0.497)
   * - 128-QAM
     - 82
     - 21495808
     - 24
     - 4636.3
     - 5826025 (0.695)
   * - 256-QAM
     - 170
     - 44564480
     - 25
     - 6675.6
     - 8388608 (1.000)
   * - 512-QAM
     - 330
     - 86507520
     - 26
     - 9300.9
     - 11687521 (1.393)
   * - 1024-QAM
     - 682
     - 178782208
     - 27
     - 13370.9
     - 16801870 (2.003)

The loops update only when the job is not a repeat job and its word is not
marked LOS. Otherwise every field is written back as selected. The
programmed shifts are the fields of ``AGC_LOOP``: dc in bits 3:0, gain in
bits 7:4, phase in bits 11:8 and agc in bits 15:12. ``GEAR`` is bits
18:16. Each loop's shift k comes from its field f and the age as read
(before this job's update), with L the bit length of the age (0 for an
age of 0, floor(log2(age)) + 1 otherwise):

::

   k = f                   when L <= f
   k = min(L, f + GEAR)    otherwise

This gives k_dc, k_gain, k_phase and k_agc, each at most 22.

A job that carries the channel's tracking bit (``track``, set while the
recovery controller is in TRACK, see the sample scheduler) takes the TRACK
shifts in place of the geared ones. Each loop whose field t of
``AGC_TRACK`` is not zero then has k = min(t, 22), where the fields are dc
in bits 4:0, gain in bits 12:8, phase in bits 20:16 and agc in bits 28:24.
The gear and the age play no part in these shifts. A loop whose field is
zero keeps its geared shift, and the reset value is zero in every field,
because no fixed TRACK shift we measured beat the age gear (see the
budget). The age is still read, updated and stored as
above, so the first job after the bit clears takes the geared shifts of
the age that the channel has reached. The bit is not stored in the
context word. It selects the shifts of the job that carries it and of no
other, so the landing job of a tracking change is the first whose update
uses the new shifts (a repeat job or a job marked LOS updates nothing). An updating
job stores age' = min(age + 1, 2^20 - 1). A job whose word is marked LOS
stores age' = 0, so the loops come back at their programmed speed after a
loss of signal, when the level may have changed. A repeat job leaves the
age as it is. A job that detects a level step also stores age' = 0 (see
Level step), and while ``hold`` is set a job's tracking bit is taken as 0
for the choice of shifts.

::

   dc_i' = dc_i + rnd(256 d_i, k_dc)
   dc_q' = dc_q + rnd(256 d_q, k_dc)
   p'    = sat(p + sat(trunc(65536 e_phase, k_phase), 29), 28)
   c'    = clamp(c + sat(trunc(32768 e_gain, k_gain), 29), 0, 2^28 - 1)
   g'    = clamp(g + sat(trunc(g24 * e_agc, 6 + k_agc), 31), 2^14, 2^30 - 1)

In real terms each loop moves its estimate by 2^-k times its error per
sample: the DC estimate towards the input, p by the normalized I/Q
correlation, c by the normalized difference of the I and Q powers, and g
by g times the normalized power error.

Some limits need a note.

* The DC step is rounded, not truncated. Truncation would leave a bias of
  about 2^(k_dc - 13) input LSBs on the estimate, which is -26 dB on a
  16-QAM input 20 dB below nominal at k_dc = 12.
* The DC estimate needs no saturation. Each update moves it towards
  4096 x_i plus its own 8 low bits, never past, so it stays within
  -2^23 to 2^23 - 3841.
* The inner saturation of each step only acts at shifts too small to be
  useful. It keeps every update add within 32 bits.
* The phase, gain and AGC steps truncate. At the largest shifts the gear
  reaches, the bias this leaves is an I/Q phase error below 0.05 degrees
  (an image below -65 dB) and a power error below 0.02 dB, both far below
  the loop noise.
* The lower limit of g (2^-9) keeps the AGC from sticking at zero gain.
  Because e_agc is at least -8, g cannot step below zero for k_agc of 3 or
  more. A k_agc below 3 is not useful.

Loop speed
~~~~~~~~~~

Near convergence the time constant of the DC loop is 2^k samples. The I/Q
loops take 1.5 to 2 times 2^k and the AGC 2^k / 2.7 to 2^k / 2, depending
on T / 2^S (1.0 to 1.33). At 14 Msample/s a shift of 10 gives 73 us for
the DC loop and 110 to 146 us for the I/Q loops.

The I/Q and DC estimates are blind, so they follow the signal's own
statistics over their averaging window. At 4 samples per symbol and shifts
of 14 the model gives an image 41 to 58 dB below the wanted signal and a
residual DC 32 to 47 dB below the target RMS, over three seeds and four
modulations. With the reset value of ``AGC_LOOP`` (0x4CEEE) the shifts
start at 14, 14, 14 and 12, and the gear takes them to 18, 18, 18 and 16
by an age of 2^18 samples (18.7 ms at 14 Msample/s). The DC and I/Q
shifts reach 15 at an age of 2^14 samples.

At the programmed shifts the four loops together leave an error about
37 dB below the signal at the T/2 output, which was the largest term of
the tracking budget before the TRACK shifts. ``GEAR`` = 0 keeps the
programmed shifts. A level step without LOS would be followed at the
geared speed (a time constant of about 1.7 ms for the AGC at shift 16).
The level-step detector below catches a step of 6 dB and sets the age back
to zero, so the loops follow it at their programmed speed.

Input range
~~~~~~~~~~~

The reset gain puts a channel at the nominal level of 400 LSB rms within
0.4 dB of its target from its first sample. At any other level the timing
loop and the CMA see a gain error until the AGC has converged. Above the
nominal level e_agc starts at its limit of -8, so at k_agc = 12 the gain
falls by 2^-9 of itself per sample (6 dB in about 350 samples). Below it
the gain rises by at most 2^-12 of itself per sample, which only slows
those loops. The input range of the interface specification is 200 to 800
LSB rms, 6 dB either side of the nominal level.

``dv/agc/levels.py`` starts the channel model from reset at the
recommended settings with a carrier offset within +-20 kHz, at 35 dB Es/N0
(38 dB for 512- and 1024-QAM), with four seeds per case at 7 Msym/s and
two at 1 Msym/s. It reports the fault events, the first TRACK record and
the largest magnitude of the timing integrator as a share of its limit
(``RUNAWAY`` x 2^8). The runs are 12,000 symbols long at 7 Msym/s, 24,000
for the cross constellations, whose lock windows are 8,192 symbols, and
10,000 at 1 Msym/s.

.. list-table::
   :header-rows: 1
   :widths: 20 14 14 22 14 16

   * - Rate (Msym/s)
     - Level (LSB rms)
     - ``RUNAWAY`` or ``DIVERGENCE``
     - QPSK, 16-, 64-, 256- and 1024-QAM in TRACK
     - 32- and 128-QAM in TRACK
     - Integrator peak
   * - 7
     - 200
     - none
     - 20 of 20
     - 5 of 8
     - 44.8%
   * - 7
     - 400
     - none
     - 20 of 20
     - 5 of 8
     - 48.3%
   * - 7
     - 800
     - none
     - 20 of 20
     - 5 of 8
     - 59.3%
   * - 1
     - 100 and 800 (QPSK, 16-QAM), 300 and 800 (others)
     - none
     - 19 of 20
     - not run
     - 73.9%

The channels that did not reach TRACK were in NARROW at the end of the
run, at the nominal level as at the ends of the range. No 512-QAM channel
reached TRACK in 24,000 symbols at any level (MER 25 to 28 dB against its
``MER_LOCK`` of 28 dB), and one to three of the four 1024-QAM channels at
each level left their first TRACK on loss of lock. At 7 Msym/s the
integrator's peak grows by about 10 points of its limit from the nominal
level to 800 LSB rms. At 1 Msym/s it is set by the pull-in from a random
phase (67 to 74% on one seed at every level, 100 LSB rms included), and
the level moves it by less than 5 points.

The 12-bit input sets the top of the range. Over 1.6 million samples at
35 dB, the larger component of a 256- or 1024-QAM sample reaches 2.2 times
the rms of the complex sample, so those constellations clip from about
930 LSB rms, and a clipped sample can turn a decision. At 1,200 LSB rms the
clipped samples of 16-QAM raised a false phase hit in TRACK. At 100 LSB
rms the AGC of a QPSK channel takes longer than SETTLE at 7 Msym/s to come
within 1 dB of its final gain, and 1 of 8 32- and 128-QAM channels
reached TRACK there.

Tracking error
~~~~~~~~~~~~~~

In TRACK the DC and I/Q loops still add the error of their own blind
estimates to the symbols. We split the AGC term of the tracking budget by
loop with ``dv/budget/track_gears.py``, holding one loop at its ideal value
from symbol 6,500 and taking the drop of the slicer error power over the
next 20,000 symbols. The runs used ``--shifts gear --sources
agc,agc_dc,agc_iq,agc_gain --start-taps rrc --track 6000 --freeze 6500
--measure 20000``, so every register is at its reset value (``AGC_TRACK``
0, each loop on its age gear) and the FFE starts from its RRC taps. The
cases carry no DC or I/Q imbalance, so every figure below is estimate
noise. Figures are in dB below the signal.

.. list-table::
   :header-rows: 1
   :widths: 30 8 11 11 11 11 18

   * - Case
     - Seed
     - DC
     - I/Q
     - Gain
     - All
     - Allocation
   * - 256-QAM, 35 dB, 5 Msym/s
     - 1
     - -49.3
     - -48.1
     - -65.4
     - -45.6
     - -50
   * - 256-QAM, 35 dB, 5 Msym/s
     - 2
     - -52.8
     - -46.8
     - -59.5
     - -45.7
     - -50
   * - 256-QAM, 35 dB, 5 Msym/s
     - 3
     - -45.3
     - -44.7
     - -67.2
     - -42.0
     - -50
   * - 256-QAM, 35 dB, 6.952 Msym/s
     - 3
     - -45.4
     - -45.3
     - below -60
     - -42.3
     - -50
   * - 1024-QAM, 38 dB, 5 Msym/s
     - 3
     - -44.3
     - -44.1
     - -61.5
     - -41.2
     - -53

The DC and I/Q loops share the term about equally, and the gain loop is
negligible because the equalizer's DD update follows a common gain. The
DC, I/Q and total figures agree within 0.3 dB with the split in the
budget notes (AGC in TRACK with the start taps), which ran seeds 3 and 1.
The gain loop's figure differs by up to 8 dB between the two, because a
share far below the total is the small difference of two error powers. The
DC estimate of a zero-mean signal averaged over N symbols has an error
power of about 1/N of the signal, and the I/Q correlations behave the
same way, so the blind loops reach -50 dB only after about 100,000
symbols whatever their shifts. Only an estimate that knows the symbols can
do better, and the AGC has no decisions.

We therefore propose to hold the DC and I/Q loops in TRACK and to let two
decision-aided terms on the FFE output take what they leave, so that the
equalizer sends y + w conj(y) + b to the rotator in place of its FFE
output y. The bias b removes a DC, and w conj(y) removes the image of a
frequency-flat I/Q imbalance, which reaches the FFE output as a multiple
of the conjugate of the filtered signal when the FFE is a real filter
turned by one phase, as it is on a flat channel. In DD mode both adapt from the
error rotated back into the FFE frame (e_ffe):

::

   b' = b - 2^-kb e_ffe
   w' = w - 2^-kw e_ffe y / T

The AGC part needs no new logic. ``AGC_TRACK`` fields of 22 on the DC,
gain and phase loops hold them (a time constant of 2^22 samples, 0.3 s),
and the reset value would become 0x00161616 once the equalizer carries the
two terms. ``dv/budget/agc_decision.py`` measures this design with the
two terms in floating point on top of the bit-accurate model, over the
same window as above, with ``--designs hold+da --bias-shift 8
--image-shift 8`` and the case and seeds of each row.

.. list-table::
   :header-rows: 1
   :widths: 34 10 18 18 20

   * - Case
     - Seed
     - Age gear
     - Held, kb = kw = 8
     - MER, ideal AGC
   * - 256-QAM, 35 dB, 5 Msym/s
     - 1
     - -45.6 (34.17)
     - -58.2 (34.48)
     - 34.50
   * - 256-QAM, 35 dB, 5 Msym/s
     - 2
     - -45.7 (33.91)
     - -59.2 (34.20)
     - 34.21
   * - 256-QAM, 35 dB, 5 Msym/s
     - 3
     - -42.0 (33.72)
     - -57.9 (34.41)
     - 34.43
   * - 256-QAM, 35 dB, 1 Msym/s
     - 3
     - -38.1 (32.95)
     - -53.6 (34.47)
     - 34.52
   * - 1024-QAM, 38 dB, 5 Msym/s
     - 3
     - -41.2 (35.57)
     - -58.6 (36.93)
     - 36.96

The figures are the AGC share in dB with the MER in dB in parentheses.
With the two terms every case meets its allocation, by 3.6 dB or more,
and the MER is within 0.05 dB of an ideal AGC. Holding the loops without
the terms freezes the error they had at TRACK entry, which is worse than
the gear (-39.5 dB on seed 3 and -41.3 dB on seed 2 of 256-QAM, -40.0 dB
on 1024-QAM). The slower steps kb = kw = 10 reached -57.7 and -61.2 dB on
seeds 3 and 1 of 256-QAM, -55.0 dB on 1024-QAM and -50.8 dB at 1 Msym/s,
but only -45.1 dB on seed 2, and the terms at 10 with the loops left on
their gear gave -31.7 dB there (MER 29.78 dB). We have not found the
mechanism, so the steps need the same check on more seeds once the terms
are built. The bias b is now built in the equalizer (equalizer datapath
specification, Output bias), with the DC and I/Q loops left on their
TRACK shifts. The image term w conj(y) and holding the loops are not
built.

Level step
~~~~~~~~~~

The detector works on blocks of 16 symbols, counted as 64 T/4
interpolants with the ``owed`` field of each job, so a block holds 32 to
224 input samples over the range of symbol rates and at least 16 symbols
at every rate. Fewer symbols would not do, because the mean power of a few
1024-QAM symbols varies too much. Over 16 symbols of an RRC-shaped 256- or
1024-QAM signal at 30 dB the block power has a standard deviation of 0.16
of its mean. Of 200,000 such blocks at 2, 4, 8 and 14 samples per symbol,
2 fell below the reset value of ``DOWN``, none rose above ``UP``, and no
two in a row were outside the ratio (``dv/agc/block_power.py``, in
floating point).

The thresholds are taken from ``LEVEL_STEP``: ``UP`` (bits 7:0, UQ2.6),
``DOWN`` (bits 15:8, UQ0.8) and ``COUNT`` (bits 19:16). With T_n the
target in the units of p_n below (T >> (S - 8), from 256 for QPSK to 341
for 1024-QAM), each job forms

::

   h_up   = trunc(T_n * UP, 6)                        11 bits
   h_down = trunc(T_n * DOWN, 8)                      9 bits
   p_n    = min(trunc(s_ii + s_qq, S - 8), 4095)      UQ4.8 of 2^S

An updating job (neither a repeat job nor marked LOS) adds p_n - h_up to
``acc_up``, p_n - h_down to ``acc_down`` and p_n - T_n to ``acc_mid``,
each add saturating at 22 bits. Every job that is not marked LOS adds its
``owed`` to ``quarter``. When that add carries past 63 the job ends the
block, and its own sample is the last one of it. The block is then judged as follows.

* It is outside the ratio when ``acc_up`` > 0 (mean power above
  ``UP`` x T) or ``acc_down`` < 0 (mean power below ``DOWN`` x T), both
  after the job's own add.
* While ``armed`` is clear, ``run`` counts the blocks in a row that are
  near the target, which is inside the ratio with 3 ``acc_mid`` +
  ``acc_down`` >= 0 and 3 ``acc_mid`` + ``acc_up`` <= 0, and whose age as
  read has reached 2^f, f being the AGC loop's field of ``AGC_LOOP``. The
  fourth such block sets ``armed``. A block inside the ratio whose age as
  read has reached 2^(f + 2) sets ``armed`` whether or not it is near.
  Every other block clears ``run``, and so does the block that arms.
* While ``armed`` is set, a block inside the ratio clears ``run``.
* A block outside the ratio with ``armed`` set counts ``run`` up by one.
  When the new count reaches ``COUNT`` the job detects a step.
* The three sums start again from zero for the next block.

A job that detects a step stores age' = 0, ``pending`` and ``hold`` set,
and ``armed`` and ``run`` cleared. The channel's next job, which reads
``pending``, sets ``step`` on its output and clears ``pending``. Because it
reads an age of 0 and ``hold`` set, it already runs at the programmed
(acquisition) shifts. ``hold`` is cleared by the first job without the
tracking bit, which is the landing of the track off that the recovery
controller sends when it leaves TRACK. Until then the loops ignore the
tracking bit. A job marked LOS clears ``quarter``, the three sums, ``run``,
``armed`` and ``pending`` (LOS outranks the step on the symbol side), and
it keeps ``hold`` under the same rule. ``COUNT`` = 0 turns the detector off.

``armed`` keeps a channel whose AGC is still converging, after a reinit,
after LOS or after a step, from being flagged again. The near condition
places the block's mean power within a quarter of the way from the target
to either threshold, from (3 T_n + h_down) / 4 to (3 T_n + h_up) / 4, which
is 0.85 T to 1.25 T (-0.71 to +0.97 dB) with the reset ratio. A channel
that approaches the target slowly therefore cannot arm near a threshold,
where the block noise of 1024-QAM makes two blocks in a row outside the
ratio likely. One block is not enough, because a 1024-QAM block can read
near the target while the AGC is still 2 dB off, so four in a row are
needed (64 symbols). The age of 2^f, about two time constants of the AGC
at its programmed shift, keeps the first blocks after a reinit from arming
while the gain still moves fast. By an age of 2^(f + 2) the AGC has had
about 5 time constants at its geared shifts, so any block inside the ratio
arms, as a bound for a channel whose AGC is slow to come near.

With the reset value of ``AGC_LOOP`` the two ages are 4,096 and 16,384
samples (0.29 and 1.17 ms). In ``dv/agc/arming.py`` the model started 150
channels of QPSK, 256-QAM and 1024-QAM at 30 dB, at input levels drawn
from -30 to -6 dBFS and at 1 to 7 Msym/s, with no step. None raised a
step, and the detector armed as below.

.. list-table::
   :header-rows: 1
   :widths: 20 16 24 20 20

   * - Symbol rate (Msym/s)
     - Channels
     - Armed before 16,384 samples
     - Median (samples)
     - Latest (samples)
   * - 1
     - 30
     - 27
     - 6,048
     - 16,576
   * - 2
     - 30
     - 29
     - 5,152
     - 16,464
   * - 3.5
     - 30
     - 26
     - 4,992
     - 16,448
   * - 4.67
     - 30
     - 28
     - 4,608
     - 16,416
   * - 7
     - 30
     - 27
     - 4,800
     - 16,416

The channels that arm late are those far below the level that the reset
gain maps to the target, where the geared AGC approaches slowly. At 4.67
Msym/s a step early in acquisition is therefore flagged from 1,536
symbols after the reinit at the median level, and from 5,472 symbols at
the latest.

The age of 2^(f + 2) is a weakness at low input levels. At -42 to -30
dBFS (16 to 65 LSB rms, well below the input range) the AGC is still
converging there, and 13 of 60 channels in the same script
(``--levels=-42:-30``) raised a false step soon after arming at that age.
Six QPSK channels below -38 dBFS had not armed after 36,000 samples. A
rule with the near blocks alone cannot arm a channel that is still far
from its target, but it leaves ``agc_random``, whose levels are random,
without a detection, so the test would need settled channels first. We
keep the age bound until that is done.

A channel that never comes inside the ratio (an input far outside the
AGC's range) is never flagged.

The reset value of ``LEVEL_STEP`` is 0x00026680: ``UP`` 2.0 (+3.0 dB),
``DOWN`` 0.398 (-4.0 dB) and ``COUNT`` 2. A step of 6 dB up or down is
then detected within 48 symbols of the step at every symbol rate, in
acquisition and in tracking, and the job that carries ``step`` follows
within one input sample. A block that holds at least a third of its
symbols after a step up, or four fifths after a step down, is already
outside the ratio, so the bound is reached only when the step falls near
the end of a block. Live data at 30 dB stays inside the ratio, and two
blocks in a row outside it are needed to trip.

Convergence test
~~~~~~~~~~~~~~~~

The testbench runs four channels (16, 64, 256 and 1024-QAM) for 100,000
samples each. The input is an RRC-shaped signal (roll-off 0.15, 4 samples
per symbol) with a DC offset of (0.25, -0.2) times its RMS, 1 dB I/Q gain
imbalance, 3 degrees of phase imbalance and a level 20 dB below the one
that the reset gain maps to the target. ``AGC_LOOP`` is 0xAAAA for the
first 30% of the samples and 0xAEEE after, with ``GEAR`` = 0. A dropout of 3,000 samples
marked LOS is placed at the middle of the run. The pass limits are:

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Measure
     - Limit
   * - Output power over the last 20% of the samples
     - Within 0.1 dB of T
   * - Image over the last 20%, from a least-squares fit to the sent signal
     - At least 38 dB below the wanted signal (24 dB at the input)
   * - Residual DC over the last 20%, from the same fit
     - At least 30 dB below the RMS of T
   * - Output power over the 1,000 samples after the dropout
     - Within 0.5 dB of T

Without the LOS freeze the power after the dropout is 4 dB high, so the
last limit shows the freeze.

Level-step test
~~~~~~~~~~~~~~~

``agc_step`` runs RRC-shaped QPSK, 256-QAM and 1024-QAM channels at 30 dB
Es/N0 with ``owed`` taken from the symbol rate at 1, 3.5 and 7 Msym/s,
through the RTL and the bit-accurate model (``dv/agc/agc_model.py``),
which must agree on every output. Each channel starts 6 dB above its final
level and steps down by 6 dB about 12,000 samples after its reinit, which is
early in acquisition. It then settles until 20,000 samples, runs 20,000
symbols without a step and takes steps of +6, -6, -6 and +6 dB, 24,000
samples apart. Every step falls at a random place in its block.
``AGC_TRACK`` gives every loop a TRACK shift, and half of the later steps
arrive with the tracking bit set, which stays set
until 8 symbols after the latency bound, as a track off would land. A
tenth channel at full scale owes no interpolants, so its block sums
saturate. The pass limits are:

* Every step is flagged exactly once, within 48 symbols and one sample of
  the step.
* The flagged job reads an age of 0 and ``hold`` set, and no job of a
  channel with the tracking bit set takes the TRACK shifts between the
  flag and the end of that bit.
* No job is flagged before the early step, and none between a step's flag
  and the next step.

The early step falls before an age of 2^(f + 2), so its flag needs the
near blocks to have armed the detector.

``agc_random`` draws ``LEVEL_STEP`` from the reset value, tight ratios
that trip on its random levels, one block, the largest count and 0, and
one channel in eight owes no interpolants. It must reach a detection and
a run of blocks outside the ratio.

Pipeline
~~~~~~~~

Cycle n is n cycles after the job enters. A multiply whose full product
is wider than 24 bits is split over two cycles. The narrower operand is cut
into a signed high half and an unsigned low half of 8 bits, both products
are registered, and the next cycle forms the shifted sum, which is the
exact product. There are two exceptions. The 24-bit gain's products with
d_i and v_q were already cut into two 12-bit parts whose sum carries the
rounding of y. The AGC product g24 * e_agc cuts e_agc into four 4-bit
parts (the top one signed), because its 25 x 8 half products missed
575 MHz in the full design, and cycle 17 adds the four parts. The stages
that shift by a loop or normalizing shift hold a barrel shifter and a
saturation but no adder.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Cycle
     - Work
   * - 0
     - Inputs are registered.
   * - 1
     - Context RAM read. Target, normalizing shift and programmed loop
       shifts looked up.
   * - 2
     - T_n * UP and T_n * DOWN.
   * - 3
     - Read data and parity arrive. Reset-value selection and DC removal.
       Bit length of the age, geared loop shifts or the TRACK shifts, and
       the new age. ``quarter`` + ``owed``, ``run`` + 1 and the age compare
       for arming. ``step`` from ``pending``.
   * - 4
     - d_i times the two halves of p16. DC step shifted.
   * - 5
     - d_i * p16. DC estimates updated.
   * - 6
     - u_q.
   * - 7
     - u_q times the two halves of c16.
   * - 8
     - u_q * c16.
   * - 9
     - d_i * g24 and v_q * g24, each as two 18 x 13 products of the high
       and low 12 bits of g24.
   * - 10
     - Sum of the two parts with the rounding half as a constant, and
       saturation to y. Output register loaded.
   * - 11
     - Output. Squares and cross product, as products of the halves of
       y_i and y_q.
   * - 12
     - s_ii, s_qq and y_i * y_q.
   * - 13
     - T - s_ii, s_ii - s_qq and s_ii + s_qq.
   * - 14
     - Power error. p_n.
   * - 15
     - Normalization of the three errors. p_n - h_up, p_n - h_down and
       p_n - T_n.
   * - 16
     - g24 times the four parts of e_agc. Phase and gain steps shifted.
       Block sums updated.
   * - 17
     - g24 * e_agc. p and c updated. Block verdict and the near condition.
   * - 18
     - AGC step shifted. Detector fields of the context word, and age' = 0
       on a detected step.
   * - 19
     - g updated.
   * - 20
     - Context RAM write.
